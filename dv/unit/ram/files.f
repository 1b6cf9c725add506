dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
rtl/ehn_ram_1rw.sv
rtl/ehn_ram_1rw_2cycle.sv
rtl/ehn_ram_1r1w.sv
dv/unit/ram/tb_ram_case.sv
dv/unit/ram/tb_ram.sv
