[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions ehn_pkg.sv ehn_tracker_pkg.sv ehn_tracker_arb.sv ehn_tracker_resp.sv ehn_tracker_wdog.sv ehn_tracker_payload.sv ehn_tracker_chain.sv ehn_tracker_event.sv ehn_tracker_entry.sv ehn_tracker_issue.sv ehn_tracker_tx.sv ehn_tracker_link.sv ehn_tracker_retire.sv ehn_tracker_report.sv ehn_tracker.sv ehn_tracker_m29_fv.sv --top ehn_tracker_m29_probe
read_slang -DFORMAL ehn_pkg.sv ehn_tracker_m29_fv.sv --top ehn_tracker_m29_fv
hierarchy -top ehn_tracker_m29_fv
flatten
setundef -undriven -anyseq
cutpoint w:u_probe.u_dut.rsp_want w:u_probe.u_dut.alloc_en
opt_clean
prep -top ehn_tracker_m29_fv
prove: chformal -cover -remove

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
ehn_tracker_m29_fv.sv
