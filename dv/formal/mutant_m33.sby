[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --blackboxed-module ehn_secded_dec ehn_pkg.sv ehn_secded_pkg.sv ehn_tagpipe_pkg.sv ehn_secded_enc.sv ehn_secded_dec.sv ehn_fifo.sv ehn_tagpipe_plru.sv ehn_tagpipe_slcdec.sv ehn_stash.sv ehn_tagpipe_decide_line.sv ehn_tagpipe_decide.sv ehn_tagpipe_s4.sv ehn_tagpipe_dispatch.sv ehn_tagpipe_issue.sv ehn_tagpipe_check.sv ehn_tagpipe_fence.sv ehn_tagpipe.sv ehn_tagpipe_m33_fv.sv --top ehn_tagpipe_m33_probe
read_slang -DFORMAL ehn_pkg.sv ehn_tagpipe_m33_fv.sv --top ehn_tagpipe_m33_fv
hierarchy -top ehn_tagpipe_m33_fv
flatten
cutpoint -blackbox
setundef -undriven -anyseq
cutpoint w:u_probe.u_dut.init_start_r w:u_probe.u_dut.init_busy_r
opt_clean
prep -top ehn_tagpipe_m33_fv
prove: chformal -cover -remove

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_secded_pkg.sv
../../rtl/ehn_tagpipe_pkg.sv
../../rtl/ehn_secded_enc.sv
../../rtl/ehn_secded_dec.sv
../../rtl/ehn_fifo.sv
../../rtl/ehn_tagpipe_plru.sv
../../rtl/ehn_tagpipe_slcdec.sv
../../rtl/ehn_stash.sv
../../rtl/ehn_tagpipe_decide_line.sv
../../rtl/ehn_tagpipe_decide.sv
../../rtl/ehn_tagpipe_s4.sv
../../rtl/ehn_tagpipe_dispatch.sv
../../rtl/ehn_tagpipe_issue.sv
../../rtl/ehn_tagpipe_check.sv
../../rtl/ehn_tagpipe_fence.sv
../../rtl/ehn_tagpipe.sv
ehn_tagpipe_m33_fv.sv
