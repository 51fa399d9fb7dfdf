[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS jun_pkg.sv fv_cfg_pkg.sv jun_fifo.sv jun_rr_arb.sv jun_fifo_head.sv jun_rxreq_retry.sv fv_reset.sv fv_rxreq_retry.sv --top fv_rxreq_retry
prep -top fv_rxreq_retry

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_fifo.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/common/jun_fifo_head.sv
../../rtl/units/jun_rxreq_retry.sv
fv_rxreq_retry.sv
fv_reset.sv
