[tasks]
bounded
reach

[options]
bounded: mode bmc
bounded: depth 9
reach: mode cover
reach: depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions ehn_pkg.sv ehn_rr_arb.sv ehn_ingress_decode.sv ehn_ingress_owed.sv ehn_ingress_dvm.sv ehn_ingress.sv --top ehn_ingress
read_slang -DFORMAL ehn_pkg.sv ehn_ingress_fv.sv --top ehn_ingress_fv
prep -top ehn_ingress_fv

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_rr_arb.sv
../../rtl/ehn_ingress_decode.sv
../../rtl/ehn_ingress_owed.sv
../../rtl/ehn_ingress_dvm.sv
../../rtl/ehn_ingress.sv
ehn_ingress_fv.sv
