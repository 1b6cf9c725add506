// Tracker entry watchdog

module ehn_tracker_wdog (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_alloc,
    input  logic        i_live,
    input  logic        i_done,
    input  logic        i_tick,
    input  logic [11:0] i_limit,
    input  logic        i_taken,
    output logic        o_fired,
    output logic        o_pend
);

  logic [11:0] count_r;
  logic fired_r;
  logic pend_r;

  // Count ticks while live and report the expiry once. An entry whose flow is done
  // only waits for its retire turn, so it never expires.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      fired_r <= 1'b0;
      pend_r  <= 1'b0;
    end else if (i_alloc) begin
      count_r <= '0;
      fired_r <= 1'b0;
      pend_r  <= 1'b0;
    end else if (i_live) begin
      if (i_tick && count_r != '1) begin
        count_r <= count_r + 1'b1;
      end
      if (!fired_r && !i_done && i_limit != '0 && count_r >= i_limit) begin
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

  // Assertions
  a_pend_after_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> fired_r);

  a_pend_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r && !i_taken |=> pend_r)
  else $error("watchdog record dropped before the report took it");

endmodule
