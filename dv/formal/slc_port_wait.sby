[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D SYNTHESIS jun_pkg.sv fv_cfg_pkg.sv jun_rr_arb.sv jun_wflow_down.sv fv_reset.sv fv_wflow_down.sv --top fv_wflow_down
prep -top fv_wflow_down

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_wflow_down.sv
fv_wflow_down.sv
fv_reset.sv
