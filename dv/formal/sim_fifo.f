rtl/ehn_fifo.sv
dv/formal/ehn_fifo_fv.sv
dv/formal/sim_fifo.sv
