[options]
mode cover
depth 15
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS -D FV_COVER jun_pkg.sv fv_cfg_pkg.sv jun_rr_arb.sv jun_pocq_pick.sv jun_pocq_held.sv jun_pocq.sv fv_reset.sv fv_pocq.sv --top fv_pocq
prep -top fv_pocq

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_pocq_pick.sv
../../rtl/units/jun_pocq_held.sv
../../rtl/units/jun_pocq.sv
fv_pocq.sv
fv_reset.sv
