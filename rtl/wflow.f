rtl/jun_pkg.sv
rtl/common/jun_rr_arb.sv
rtl/units/jun_wflow_offer.sv
rtl/units/jun_wflow_victim.sv
rtl/units/jun_wflow_errors.sv
rtl/units/jun_wflow_rx.sv
rtl/units/jun_wflow_place.sv
rtl/units/jun_wflow_sn_next.sv
rtl/units/jun_wflow_entry.sv
rtl/units/jun_wflow_down.sv
rtl/units/jun_wflow_snoop_req.sv
rtl/units/jun_wflow.sv
