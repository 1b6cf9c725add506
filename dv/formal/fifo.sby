[tasks]
depth3
depth4

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions ehn_fifo.sv --top ehn_fifo -GWIDTH=4 -GDEPTH=3
depth3: read_slang -DFORMAL ehn_fifo_fv.sv --top ehn_fifo_fv -GWIDTH=4 -GDEPTH=3
depth4: read_slang --ignore-assertions ehn_fifo.sv --top ehn_fifo -GWIDTH=4 -GDEPTH=4
depth4: read_slang -DFORMAL ehn_fifo_fv.sv --top ehn_fifo_fv -GWIDTH=4 -GDEPTH=4
prep -top ehn_fifo_fv

[files]
../../rtl/ehn_fifo.sv
ehn_fifo_fv.sv
