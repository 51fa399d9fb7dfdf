[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS jun_pkg.sv fv_cfg_pkg.sv jun_rxreq_excl.sv fv_reset.sv fv_rxreq_excl.sv --top fv_rxreq_excl
prep -top fv_rxreq_excl

[files]
../../rtl/jun_pkg.sv
fv_cfg_pkg.sv
../../rtl/units/jun_rxreq_excl.sv
fv_rxreq_excl.sv
fv_reset.sv
