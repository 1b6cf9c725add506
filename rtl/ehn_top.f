rtl/ehn_pkg.sv
rtl/ehn_secded_pkg.sv
rtl/ehn_tagpipe_pkg.sv
rtl/ehn_fifo.sv
rtl/ehn_rr_arb.sv
rtl/ehn_err_merge.sv
rtl/ehn_secded_enc.sv
rtl/ehn_secded_dec.sv
rtl/ehn_link.sv
rtl/ehn_ingress_decode.sv
rtl/ehn_ingress_owed.sv
rtl/ehn_ingress_dvm.sv
rtl/ehn_ingress.sv
rtl/ehn_dvm_cast.sv
rtl/ehn_dvm.sv
rtl/ehn_tracker_pkg.sv
rtl/ehn_tracker_arb.sv
rtl/ehn_tracker_issue.sv
rtl/ehn_tracker_tx.sv
rtl/ehn_tracker_resp.sv
rtl/ehn_tracker_wdog.sv
rtl/ehn_tracker_payload.sv
rtl/ehn_tracker_chain.sv
rtl/ehn_tracker_event.sv
rtl/ehn_tracker_entry.sv
rtl/ehn_tracker_link.sv
rtl/ehn_tracker_retire.sv
rtl/ehn_tracker_report.sv
rtl/ehn_tracker.sv
rtl/ehn_tagpipe_plru.sv
rtl/ehn_stash.sv
rtl/ehn_tagpipe_decide_line.sv
rtl/ehn_tagpipe_decide.sv
rtl/ehn_tagpipe_slcdec.sv
rtl/ehn_tagpipe_s4.sv
rtl/ehn_tagpipe_dispatch.sv
rtl/ehn_tagpipe_issue.sv
rtl/ehn_tagpipe_check.sv
rtl/ehn_tagpipe_fence.sv
rtl/ehn_tagpipe.sv
rtl/ehn_tag_banks.sv
rtl/ehn_tag_syndrome.sv
rtl/ehn_tag_correct.sv
rtl/ehn_sf_vb.sv
rtl/ehn_sf.sv
rtl/ehn_slc_tag.sv
rtl/ehn_slc_data.sv
rtl/ehn_slc_scrub.sv
rtl/ehn_slc.sv
rtl/ehn_snoop_gather.sv
rtl/ehn_snoop.sv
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
rtl/ehn_memif_issue.sv
rtl/ehn_memif_send.sv
rtl/ehn_memif.sv
rtl/ehn_ras_csr.sv
rtl/ehn_top.sv
