rtl/ehn_pkg.sv
rtl/ehn_databuf_pool.sv
dv/formal/ehn_databuf_pool_fv.sv
dv/formal/sim_databuf_pool.sv
