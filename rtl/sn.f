rtl/jun_pkg.sv
rtl/common/jun_fifo.sv
rtl/common/jun_fifo_head.sv
rtl/common/jun_rr_arb.sv
rtl/common/jun_link_rx.sv
rtl/common/jun_link_rx_stage.sv
rtl/common/jun_link_tx.sv
rtl/units/jun_sn_issue.sv
rtl/units/jun_sn_txdat.sv
rtl/units/jun_sn_report.sv
rtl/units/jun_sn_errors.sv
rtl/units/jun_sn_slot.sv
rtl/units/jun_sn_rx.sv
rtl/units/jun_sn_wait.sv
rtl/units/jun_sn_event.sv
rtl/units/jun_sn_put_back.sv
rtl/units/jun_sn.sv
