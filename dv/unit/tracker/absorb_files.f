rtl/ehn_pkg.sv
rtl/ehn_tracker_pkg.sv
rtl/ehn_tracker_arb.sv
rtl/ehn_tracker_issue.sv
rtl/ehn_tracker_tx.sv
rtl/ehn_tracker_resp.sv
rtl/ehn_tracker_wdog.sv
rtl/ehn_tracker_payload.sv
rtl/ehn_tracker_chain.sv
rtl/ehn_tracker_event.sv
rtl/ehn_tracker_entry.sv
rtl/ehn_tracker_link.sv
rtl/ehn_tracker_retire.sv
rtl/ehn_tracker_report.sv
rtl/ehn_tracker.sv
dv/formal/ehn_tracker_order_fv.sv
dv/unit/tracker/tb_tracker_absorb.sv
