rtl/jun_pkg.sv
+incdir+rtl/common
rtl/common/jun_fifo.sv
rtl/common/jun_fifo_head.sv
rtl/common/jun_rr_arb.sv
rtl/common/jun_secded_enc.sv
rtl/common/jun_secded_dec.sv
rtl/common/jun_ram_sp.sv
rtl/common/jun_ram_1r1w.sv
rtl/common/jun_link_rx.sv
rtl/common/jun_link_rx_stage.sv
rtl/common/jun_link_tx.sv
rtl/common/jun_reset_sync.sv
