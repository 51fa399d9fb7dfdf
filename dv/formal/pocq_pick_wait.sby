[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS -D FV_PICK_WAIT -D FV_PICK_DEFAULT jun_pkg.sv fv_cfg_pkg.sv jun_rr_arb.sv jun_pocq_pick.sv fv_reset.sv fv_pocq_pick.sv --top fv_pocq_pick
prep -top fv_pocq_pick

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_pocq_pick.sv
fv_pocq_pick.sv
fv_reset.sv
