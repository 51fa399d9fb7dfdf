rtl/jun_pkg.sv
+incdir+rtl/common
rtl/common/jun_fifo.sv
rtl/common/jun_fifo_head.sv
rtl/common/jun_rr_arb.sv
rtl/common/jun_secded_enc.sv
rtl/common/jun_secded_dec.sv
rtl/common/jun_ram_sp.sv
rtl/units/jun_slc_scrub.sv
rtl/units/jun_slc_data_fetch.sv
rtl/units/jun_slc_data_return.sv
rtl/units/jun_slc_data.sv
