rtl/ehn_pkg.sv
rtl/ehn_atomic_mon.sv
rtl/ehn_atomic_alu.sv
rtl/ehn_atomic.sv
dv/unit/atomic/tb_atomic_ref.sv
dv/unit/atomic/ehn_atomic_mon_fv.sv
dv/unit/atomic/tb_atomic.sv
dv/unit/atomic/tb_atomic_mon.sv
