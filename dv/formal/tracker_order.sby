[options]
mode bmc
depth 12
timeout 900

[engines]
abc bmc3

[script]
read_slang --ignore-assertions ehn_pkg.sv ehn_tracker_pkg.sv ehn_tracker_arb.sv ehn_tracker_resp.sv ehn_tracker_wdog.sv ehn_tracker_payload.sv ehn_tracker_chain.sv ehn_tracker_event.sv ehn_tracker_entry.sv ehn_tracker_issue.sv ehn_tracker_tx.sv ehn_tracker_link.sv ehn_tracker_retire.sv ehn_tracker_report.sv ehn_tracker.sv ehn_tracker_order_fv.sv --top ehn_tracker_order_probe
read_slang -DFORMAL ehn_pkg.sv ehn_tracker_order_fv.sv --top ehn_tracker_order_formal
hierarchy -top ehn_tracker_order_formal
flatten
opt_clean
prep -top ehn_tracker_order_formal

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_tracker_pkg.sv
../../rtl/ehn_tracker_arb.sv
../../rtl/ehn_tracker_resp.sv
../../rtl/ehn_tracker_wdog.sv
../../rtl/ehn_tracker_payload.sv
../../rtl/ehn_tracker_chain.sv
../../rtl/ehn_tracker_event.sv
../../rtl/ehn_tracker_entry.sv
../../rtl/ehn_tracker_issue.sv
../../rtl/ehn_tracker_tx.sv
../../rtl/ehn_tracker_link.sv
../../rtl/ehn_tracker_retire.sv
../../rtl/ehn_tracker_report.sv
../../rtl/ehn_tracker.sv
ehn_tracker_order_fv.sv
