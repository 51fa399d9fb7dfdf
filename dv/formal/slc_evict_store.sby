[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS -D FV_STORE_WAIT jun_pkg.sv fv_cfg_pkg.sv jun_rr_arb.sv jun_buffer_offer.sv jun_buffer_queue.sv jun_slc_tag_evict.sv fv_reset.sv fv_slc_evict.sv --top fv_slc_evict
prep -top fv_slc_evict

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_buffer_offer.sv
../../rtl/units/jun_buffer_queue.sv
../../rtl/units/jun_slc_tag_evict.sv
fv_slc_evict.sv
fv_reset.sv
