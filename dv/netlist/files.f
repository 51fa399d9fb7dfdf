+define+JUN_TB_NETLIST
+incdir+dv/top
+incdir+rtl/common
rtl/jun_pkg.sv
-f rtl/common/sim/macro_models.f
dv/top/jun_hn_if.sv
dv/top/jun_tb_pkg.sv
dv/top/jun_hn_checker.sv
dv/netlist/jun_tb_known_outputs.sv
dv/netlist/tb_jun_hn_x_start.sv
dv/top/tb_jun_hn.sv
