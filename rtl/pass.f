rtl/jun_pkg.sv
rtl/units/jun_pass_sf.sv
rtl/units/jun_pass_flow.sv
rtl/units/jun_pass.sv
