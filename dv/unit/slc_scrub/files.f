-f rtl/slc_data.f
dv/unit/slc_scrub/tb_slc_scrub.sv
