[tasks]
bounded
reach

[options]
bounded: mode bmc
bounded: depth 9
reach: mode cover
reach: depth 9
timeout 900

[engines]
bounded: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang --ignore-assertions ehn_pkg.sv ehn_fifo.sv ehn_rr_arb.sv ehn_err_merge.sv ehn_memif_issue.sv ehn_memif_send.sv ehn_memif.sv --top ehn_memif
read_slang -DFORMAL ehn_pkg.sv ehn_memif_fv.sv --top ehn_memif_fv
prep -top ehn_memif_fv

[files]
../../rtl/ehn_pkg.sv
../../rtl/ehn_fifo.sv
../../rtl/ehn_rr_arb.sv
../../rtl/ehn_err_merge.sv
../../rtl/ehn_memif_issue.sv
../../rtl/ehn_memif_send.sv
../../rtl/ehn_memif.sv
ehn_memif_fv.sv
