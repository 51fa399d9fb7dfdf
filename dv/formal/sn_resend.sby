[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D JUN_FV_IMMEDIATE -D FV_INDUCTION -D FV_RESEND jun_pkg.sv fv_cfg_pkg.sv jun_fifo.sv jun_fifo_head.sv jun_rr_arb.sv jun_link_rx.sv jun_link_rx_stage.sv jun_link_tx.sv jun_sn_issue.sv jun_sn_txdat.sv jun_sn_report.sv jun_sn_errors.sv jun_sn_slot.sv jun_sn_rx.sv jun_sn_wait.sv jun_sn_event.sv jun_sn_put_back.sv jun_sn.sv jun_tb_sn_slots.sv fv_reset.sv fv_sn.sv --top fv_sn
prep -top fv_sn

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_fifo.sv
../../rtl/common/jun_fifo_head.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/common/jun_link_rx.sv
../../rtl/common/jun_link_rx_stage.sv
../../rtl/common/jun_link_tx.sv
../../rtl/units/jun_sn_issue.sv
../../rtl/units/jun_sn_txdat.sv
../../rtl/units/jun_sn_report.sv
../../rtl/units/jun_sn_errors.sv
../../rtl/units/jun_sn_slot.sv
../../rtl/units/jun_sn_rx.sv
../../rtl/units/jun_sn_wait.sv
../../rtl/units/jun_sn_event.sv
../../rtl/units/jun_sn_put_back.sv
../../rtl/units/jun_sn.sv
../top/jun_tb_sn_slots.sv
fv_sn.sv
fv_reset.sv
