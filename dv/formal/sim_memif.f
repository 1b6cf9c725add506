rtl/ehn_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_rr_arb.sv
rtl/ehn_err_merge.sv
rtl/ehn_memif_issue.sv
rtl/ehn_memif_send.sv
rtl/ehn_memif.sv
dv/formal/ehn_memif_fv.sv
dv/formal/sim_memif.sv
