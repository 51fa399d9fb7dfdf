+incdir+dv/top
-f rtl/jun_hn.f
dv/top/jun_hn_if.sv
dv/top/jun_tb_pkg.sv
dv/top/jun_tb_ram_backdoor.sv
dv/top/jun_tb_pass_watch.sv
dv/top/jun_tb_covers.sv
dv/top/jun_hn_checker.sv
dv/top/jun_tb_pick_wait.sv
dv/top/jun_tb_sn_slots.sv
dv/top/jun_tb_slc_wait.sv
dv/top/jun_tb_victim_wait.sv
dv/top/jun_tb_evict_wait.sv
dv/top/tb_jun_hn.sv
