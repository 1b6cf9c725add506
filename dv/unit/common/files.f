rtl/ehn_pkg.sv
rtl/ehn_secded_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_rr_arb.sv
rtl/ehn_err_merge.sv
rtl/ehn_secded_enc.sv
rtl/ehn_secded_dec.sv
dv/unit/common/tb_pkg.sv
dv/unit/common/tb_fifo.sv
dv/unit/common/tb_arb.sv
dv/unit/common/tb_secded.sv
dv/unit/common/tb_err_merge.sv
dv/unit/common/tb.sv
