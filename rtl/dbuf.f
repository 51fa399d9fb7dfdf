rtl/jun_pkg.sv
+incdir+rtl/common
rtl/common/jun_rr_arb.sv
rtl/common/jun_secded_enc.sv
rtl/common/jun_secded_dec.sv
rtl/common/jun_ram_1r1w.sv
rtl/units/jun_dbuf_bank.sv
rtl/units/jun_dbuf_merge.sv
rtl/units/jun_dbuf_errors.sv
rtl/units/jun_dbuf.sv
