rtl/ehn_tracker_arb.sv
dv/unit/tracker/tb_tracker_arb.sv
