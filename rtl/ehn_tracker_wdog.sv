// Tracker entry watchdog

module ehn_tracker_wdog (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_alloc,
    input  logic        i_live,
    input  logic        i_done,
    input  logic        i_retire,
    input  logic        i_tick,
    input  logic [11:0] i_limit,
    input  logic        i_taken,
    output logic        o_fired,
    output logic        o_pend,
    output logic        o_done,
    output logic        o_due
);

  // One bit wider than the limit, so that a completed entry's count reaches the
  // limit plus one at the largest limit too
  logic [12:0] count_r;
  logic fired_r;
  logic pend_r;
  logic done_r;
  logic flow_expiry;
  logic due;

  // Count ticks while live and report the expiry once. The count runs from the
  // allocation until the flow completes, and an entry whose flow completes in the
  // cycle its count reaches the limit does not expire. A completed entry counts
  // again from its completion, and one that has not retired when that count
  // passes the limit (one whole tick period more than the flow had, so that
  // waiting for the retire turn never reaches it) is due: it leaves the retire
  // pick, and expires in the next cycle unless a pick from before retires it then.
  assign flow_expiry = !fired_r && !done_r && !i_done && i_limit != '0 &&
      count_r >= {1'b0, i_limit};
  assign due = !fired_r && done_r && i_limit != '0 && count_r > {1'b0, i_limit};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      fired_r <= 1'b0;
      pend_r  <= 1'b0;
      done_r  <= 1'b0;
    end else if (i_alloc) begin
      count_r <= '0;
      fired_r <= 1'b0;
      pend_r  <= 1'b0;
      done_r  <= 1'b0;
    end else if (i_live) begin
      if (i_done && !done_r && !fired_r) begin
        done_r  <= 1'b1;
        count_r <= '0;
      end else if (i_tick && count_r != '1) begin
        count_r <= count_r + 1'b1;
      end
      if (flow_expiry || (due && !i_retire)) begin
        fired_r <= 1'b1;
        pend_r  <= 1'b1;
      end else if (i_taken) begin
        pend_r <= 1'b0;
      end
    end else begin
      pend_r <= 1'b0;
    end
  end

  assign o_fired = fired_r;
  assign o_pend  = pend_r;
  assign o_done  = done_r;
  assign o_due   = due;

  // Assertions
  a_pend_after_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> fired_r);

  a_pend_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r && !i_taken |=> pend_r)
  else $error("watchdog record dropped before the report took it");

  a_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live && done_r && !fired_r |-> i_done)
  else $error("completed flow of a live entry no longer complete");

endmodule
