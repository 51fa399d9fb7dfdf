rtl/jun_pkg.sv
rtl/common/jun_fifo.sv
rtl/common/jun_fifo_head.sv
rtl/common/jun_rr_arb.sv
rtl/common/jun_link_rx.sv
rtl/common/jun_link_rx_stage.sv
rtl/units/jun_snp_collect.sv
rtl/units/jun_snp.sv
