rtl/ehn_pkg.sv
rtl/ehn_secded_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_rr_arb.sv
rtl/ehn_err_merge.sv
rtl/ehn_secded_enc.sv
rtl/ehn_secded_dec.sv
rtl/ehn_databuf_pool.sv
rtl/ehn_databuf_row_dec.sv
rtl/ehn_databuf_wr.sv
rtl/ehn_databuf_tx.sv
rtl/ehn_databuf_slc.sv
rtl/ehn_databuf_alu.sv
rtl/ehn_databuf_fix.sv
rtl/ehn_databuf.sv
rtl/ehn_atomic_mon.sv
rtl/ehn_atomic_alu.sv
rtl/ehn_atomic.sv
dv/unit/atomic/tb_atomic_ref.sv
dv/unit/atomic/tb_atomic_databuf.sv
