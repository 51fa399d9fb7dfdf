[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS jun_pkg.sv fv_cfg_pkg.sv jun_fifo.sv jun_fifo_head.sv jun_link_rx.sv jun_rr_arb.sv jun_rxreq_excl.sv jun_rxreq_retry.sv jun_rxreq.sv fv_reset.sv fv_rxreq_reserve.sv --top fv_rxreq_reserve
prep -top fv_rxreq_reserve

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_fifo.sv
../../rtl/common/jun_fifo_head.sv
../../rtl/common/jun_link_rx.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_rxreq_excl.sv
../../rtl/units/jun_rxreq_retry.sv
../../rtl/units/jun_rxreq.sv
fv_rxreq_reserve.sv
fv_reset.sv
