rtl/ehn_rr_arb.sv
dv/formal/ehn_rr_arb_fv.sv
dv/formal/sim_rr_arb.sv
