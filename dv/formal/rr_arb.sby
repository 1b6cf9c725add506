[tasks]
n4
n5

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
n4: read_slang --ignore-assertions ehn_rr_arb.sv --top ehn_rr_arb -GN=4
n4: read_slang -DFORMAL ehn_rr_arb_fv.sv --top ehn_rr_arb_fv -GN=4
n5: read_slang --ignore-assertions ehn_rr_arb.sv --top ehn_rr_arb -GN=5
n5: read_slang -DFORMAL ehn_rr_arb_fv.sv --top ehn_rr_arb_fv -GN=5
prep -top ehn_rr_arb_fv

[files]
../../rtl/ehn_rr_arb.sv
ehn_rr_arb_fv.sv
