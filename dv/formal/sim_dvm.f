rtl/ehn_pkg.sv
rtl/ehn_rr_arb.sv
rtl/ehn_err_merge.sv
rtl/ehn_dvm_cast.sv
rtl/ehn_dvm.sv
dv/unit/dvm/tb_dvm.sv
dv/formal/ehn_dvm_fv.sv
dv/formal/sim_dvm.sv
