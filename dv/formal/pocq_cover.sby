[options]
mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
! sed -e 's/TRACKER_MAX = 64;/TRACKER_MAX = 8;/' -e 's/ENTRY_W = 6;/ENTRY_W = 3;/' jun_pkg.sv > jun_pkg_8.sv && grep -q 'TRACKER_MAX = 8;' jun_pkg_8.sv && grep -q 'ENTRY_W = 3;' jun_pkg_8.sv
read_slang --unroll-limit=100000 -D SYNTHESIS -D FV_COVER jun_pkg_8.sv jun_rr_arb.sv jun_pocq_pick.sv jun_pocq_held.sv jun_pocq.sv fv_pocq.sv --top fv_pocq
prep -top fv_pocq

[files]
../../rtl/jun_pkg.sv
../../rtl/common/jun_rr_arb.sv
../../rtl/units/jun_pocq_pick.sv
../../rtl/units/jun_pocq_held.sv
../../rtl/units/jun_pocq.sv
fv_pocq.sv
