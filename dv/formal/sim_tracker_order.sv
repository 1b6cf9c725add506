// Tracker serialization properties under the tracker testbench

module sim_tracker_order;

  import ehn_pkg::*;

  logic [TRK_ENTRIES-1:0][2:0] state;
  line_addr_t [TRK_ENTRIES-1:0] line;
  logic [TRK_ENTRIES-1:0] absorb;
  logic [TRK_ENTRIES-1:0] err_flow;
  trk_id_t [TRK_ENTRIES-1:0] next;
  logic chain_start;
  logic chain_wake;
  int starts = 0;
  int wakes = 0;

  tb_tracker u_tb ();

  // Read the chain state of every entry
  for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_tap
    assign state[e] = u_tb.u_dut.g_entry[e].u_entry.state_r;
    assign line[e] = u_tb.u_dut.line_addr[e];
    assign absorb[e] = u_tb.u_dut.g_entry[e].u_entry.absorb;
    assign err_flow[e] = u_tb.u_dut.g_entry[e].u_entry.err_flow;
    assign next[e] = u_tb.u_dut.next_id[e];
  end

  ehn_tracker_order_fv u_fv (
      .i_clk        (u_tb.clk),
      .i_rst_n      (u_tb.rst_n),
      .i_alloc      (u_tb.u_dut.alloc_en),
      .i_live       (u_tb.u_dut.live),
      .i_state      (state),
      .i_line       (line),
      .i_absorb     (absorb),
      .i_err_flow   (err_flow),
      .i_retire     (u_tb.u_dut.retire_sel),
      .i_has_next   (u_tb.u_dut.has_next),
      .i_next       (next),
      .o_chain_start(chain_start),
      .o_chain_wake (chain_wake)
  );

  // Count the tracked cases
  always_ff @(posedge u_tb.clk) begin
    if (u_tb.rst_n && chain_start) begin
      starts <= starts + 1;
    end
    if (u_tb.rst_n && chain_wake) begin
      wakes <= wakes + 1;
    end
  end

  final begin
    $display("sim_tracker_order: %0d chain wake-ups, %0d chained starts", wakes, starts);
    if (starts == 0 || wakes == 0) begin
      $error("sim_tracker_order: traffic never started a chained request");
    end
  end

endmodule
