rtl/ehn_pkg.sv
rtl/ehn_atomic_mon.sv
rtl/ehn_atomic_alu.sv
rtl/ehn_atomic.sv
