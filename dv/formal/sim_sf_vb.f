rtl/ehn_pkg.sv
rtl/ehn_sf_vb.sv
dv/formal/ehn_sf_vb_fv.sv
dv/formal/sim_sf_vb.sv
