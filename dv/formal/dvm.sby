[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 12
reach: mode cover
reach: depth 12
timeout 900

[engines]
bmc: abc bmc3
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS --ignore-assertions ehn_pkg.sv ehn_rr_arb.sv ehn_err_merge.sv ehn_dvm_cast.sv ehn_dvm.sv ehn_dvm_fv.sv --top ehn_dvm_probe
read_slang -DFORMAL ehn_pkg.sv ehn_dvm_fv.sv --top ehn_dvm_formal
hierarchy -top ehn_dvm_formal
flatten
opt_clean
prep -top ehn_dvm_formal

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_rr_arb.sv
../../rtl/ehn_err_merge.sv
../../rtl/ehn_dvm_cast.sv
../../rtl/ehn_dvm.sv
ehn_dvm_fv.sv
