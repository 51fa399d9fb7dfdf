[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS jun_pkg.sv fv_cfg_pkg.sv jun_rr_arb.sv jun_buffer_offer.sv jun_buffer_queue.sv jun_sf_victim.sv fv_reset.sv fv_sf_victim.sv --top fv_sf_victim
prep -top fv_sf_victim

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_buffer_offer.sv
../../rtl/units/jun_buffer_queue.sv
../../rtl/units/jun_sf_victim.sv
fv_sf_victim.sv
fv_reset.sv
