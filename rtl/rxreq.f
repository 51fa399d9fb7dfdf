rtl/jun_pkg.sv
rtl/common/jun_fifo.sv
rtl/common/jun_rr_arb.sv
rtl/units/jun_rxreq_excl.sv
rtl/units/jun_rxreq_queue.sv
rtl/units/jun_rxreq_buffer.sv
rtl/units/jun_rxreq_retry.sv
rtl/units/jun_rxreq.sv
