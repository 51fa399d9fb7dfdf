-f rtl/sn.f
dv/unit/sn/tb_sn.sv
