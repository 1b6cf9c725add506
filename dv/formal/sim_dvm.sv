// DVM slot order properties under the DVM unit testbench

module sim_dvm;

  import ehn_pkg::*;

  logic [DVM_SLOTS-1:0][2:0] phase;
  logic sync_behind;
  int syncs_behind = 0;

  tb_dvm u_tb ();

  // Read the slot phases
  for (genvar s = 0; s < DVM_SLOTS; s++) begin : g_tap
    assign phase[s] = u_tb.u_dut.phase_r[s];
  end

  ehn_dvm_fv u_fv (
      .i_clk          (u_tb.clk),
      .i_rst_n        (u_tb.rst_n),
      .i_cfg          (u_tb.cfg),
      .i_alloc_valid  (u_tb.alloc_valid),
      .i_alloc        (u_tb.alloc),
      .i_slot_freed   (u_tb.slot_freed),
      .i_rsp_out_valid(u_tb.rsp_out_valid),
      .i_rsp_out      (u_tb.rsp_out),
      .i_rsp_out_ready(u_tb.rsp_out_ready),
      .i_rsp_valid    (u_tb.rsp_valid),
      .i_rsp          (u_tb.rsp),
      .i_dat_valid    (u_tb.dat_valid),
      .i_dat          (u_tb.dat),
      .i_txsnp_valid  (u_tb.txsnp_valid),
      .i_txsnp        (u_tb.txsnp),
      .i_txsnp_ready  (u_tb.txsnp_ready),
      .i_phase        (phase),
      .i_head         (u_tb.u_dut.head),
      .i_tail         (u_tb.u_dut.tail),
      .i_free         (u_tb.u_dut.free),
      .i_expire       (u_tb.u_dut.expire),
      .o_free_count   (),
      .o_sync_behind  (sync_behind)
  );

  // Count the Syncs broadcast behind an older operation
  always_ff @(posedge u_tb.clk) begin
    if (u_tb.rst_n && sync_behind) begin
      syncs_behind <= syncs_behind + 1;
    end
  end

  final begin
    $display("sim_dvm: %0d Syncs broadcast behind an older operation", syncs_behind);
    if (syncs_behind == 0) begin
      $error("sim_dvm: traffic never broadcast a Sync behind an older operation");
    end
  end

endmodule
