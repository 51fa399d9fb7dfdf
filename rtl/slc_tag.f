rtl/jun_pkg.sv
+incdir+rtl/common
rtl/common/jun_rr_arb.sv
rtl/common/jun_secded_enc.sv
rtl/common/jun_secded_dec.sv
rtl/common/jun_ram_sp.sv
rtl/units/jun_buffer_offer.sv
rtl/units/jun_lookup_check.sv
rtl/units/jun_buffer_queue.sv
rtl/units/jun_slc_tag_evict.sv
rtl/units/jun_slc_tag_store.sv
rtl/units/jun_slc_tag.sv
