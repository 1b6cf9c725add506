rtl/ehn_pkg.sv
rtl/ehn_secded_pkg.sv
rtl/ehn_tagpipe_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_secded_enc.sv
rtl/ehn_secded_dec.sv
rtl/ehn_tagpipe_plru.sv
rtl/ehn_stash.sv
rtl/ehn_tagpipe_decide_line.sv
rtl/ehn_tagpipe_decide.sv
rtl/ehn_tagpipe_slcdec.sv
rtl/ehn_tagpipe_s4.sv
rtl/ehn_tagpipe_dispatch.sv
rtl/ehn_tagpipe_issue.sv
rtl/ehn_tagpipe_check.sv
rtl/ehn_tagpipe_fence.sv
rtl/ehn_tagpipe.sv
dv/unit/tagpipe/tb_tagpipe.sv
