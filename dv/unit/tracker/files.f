rtl/ehn_pkg.sv
rtl/ehn_tracker_arb.sv
rtl/ehn_tracker_entry.sv
rtl/ehn_tracker.sv
dv/unit/tracker/tb_tracker.sv
