[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 10
timeout 900

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang --ignore-assertions ehn_pkg.sv ehn_sf_vb.sv --top ehn_sf_vb
read_slang -DFORMAL ehn_pkg.sv ehn_sf_vb_fv.sv --top ehn_sf_vb_fv
prep -top ehn_sf_vb_fv

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_sf_vb.sv
ehn_sf_vb_fv.sv
