rtl/jun_pkg.sv
rtl/common/jun_fifo.sv
rtl/common/jun_fifo_head.sv
rtl/common/jun_link_rx.sv
rtl/common/jun_rr_arb.sv
rtl/units/jun_rxreq_excl.sv
rtl/units/jun_rxreq_retry.sv
rtl/units/jun_rxreq.sv
