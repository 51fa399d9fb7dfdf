[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS jun_pkg.sv fv_cfg_pkg.sv jun_fifo.sv jun_fifo_head.sv jun_rr_arb.sv jun_link_tx.sv jun_link_rx.sv jun_link_rx_stage.sv jun_tx_arb.sv jun_tx.sv fv_reset.sv fv_link.sv --top fv_link
prep -top fv_link

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_fifo.sv
../../rtl/common/jun_fifo_head.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/common/jun_link_tx.sv
../../rtl/common/jun_link_rx.sv
../../rtl/common/jun_link_rx_stage.sv
../../rtl/units/jun_tx_arb.sv
../../rtl/units/jun_tx.sv
fv_link.sv
fv_reset.sv
