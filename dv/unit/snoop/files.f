rtl/ehn_pkg.sv
rtl/ehn_secded_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_rr_arb.sv
rtl/ehn_err_merge.sv
rtl/ehn_snoop_gather.sv
rtl/ehn_snoop.sv
dv/unit/snoop/tb_snoop.sv
