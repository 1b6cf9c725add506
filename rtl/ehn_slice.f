-f rtl/ehn_top.f
rtl/ehn_ram_1rw.sv
rtl/ehn_ram_1rw_2cycle.sv
rtl/ehn_ram_1r1w.sv
rtl/ehn_slice.sv
