// SLC scrubber and maintenance requests

module ehn_slc_scrub
  import ehn_pkg::*;
#(
    parameter  int SLC_SETS  = SLC_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scrub_en,
    input logic [15:0] i_scrub_interval,
    input logic i_drain_req,

    // Poison requests from the data pipeline
    input logic i_poison_valid,
    input slc_maint_t i_poison,
    output logic o_poison_ready,

    // Maintenance passes toward the tag pipe
    output logic o_maint_valid,
    output slc_maint_t o_maint,
    input logic i_maint_ready,

    output logic o_idle
);

  localparam logic [SLC_SET_W-1:0] LAST_SET = SLC_SET_W'(SLC_SETS - 1);

  logic [15:0] wait_r;
  logic [SLC_SET_W-1:0] set_r;
  way_t way_r;
  logic step_due;
  logic take;
  logic scrub_valid_r;

  // Count the interval while the scrubber is on and no drain is requested
  assign step_due = i_scrub_en && !i_drain_req && ((17'(wait_r) + 17'd1) >= 17'(i_scrub_interval));

  // Raise a scrub step only while no poison request is shown, so that a
  // request shown stays as it is until it is taken
  assign take = step_due && !scrub_valid_r && !i_poison_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_valid_r <= 1'b0;
    end else begin
      scrub_valid_r <= take || (scrub_valid_r && !i_maint_ready);
    end
  end

  assign o_maint_valid  = scrub_valid_r || i_poison_valid;
  assign o_poison_ready = !scrub_valid_r && i_maint_ready;

  always_comb begin
    o_maint = i_poison;
    if (scrub_valid_r) begin
      o_maint = '0;
      o_maint.kind = MAINT_SCRUB;
      o_maint.set[SLC_SET_W-1:0] = set_r;
      o_maint.way = way_r;
    end
  end

  // Walk set by set and way by way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      set_r  <= '0;
      way_r  <= '0;
    end else begin
      if (scrub_valid_r && i_maint_ready) begin
        way_r <= way_r + 1'b1;
        if (way_r == WAY_W'(WAYS - 1)) begin
          set_r <= (set_r == LAST_SET) ? '0 : set_r + 1'b1;
        end
      end
      if (take) begin
        wait_r <= '0;
      end else if (i_scrub_en && !i_drain_req && !step_due) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  assign o_idle = !scrub_valid_r;

  // Assertions

`ifndef SYNTHESIS
  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_maint_valid && !i_maint_ready |=> o_maint_valid && $stable(
      o_maint
  ));

  a_no_step_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req |-> !take)
  else $error("scrub step raised while a drain is requested");

  a_step_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_scrub_en)
  else $error("scrub step raised with the scrubber off");

  a_poison_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_poison_valid && !scrub_valid_r |-> o_maint == i_poison)
  else $error("poison request changed on its way to the tag pipe");

  a_poison_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_poison_valid |-> i_poison.kind inside {MAINT_POISON, MAINT_POISON_SET})
  else $error("poison request of another maintenance kind");

  a_scrub_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   scrub_valid_r && i_maint_ready |=>
                   way_r == $past(way_r) + 1'b1 && set_r == ($past(way_r) != WAY_W'(WAYS - 1) ?
                   $past(set_r) : ($past(set_r) == LAST_SET ? '0 : $past(set_r) + 1'b1)))
  else $error("scrubber skipped a way or a set");

  a_scrub_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(scrub_valid_r && i_maint_ready) |=> $stable(way_r) && $stable(set_r));

  if (2 ** SLC_SET_W != SLC_SETS) begin : g_set_range
    a_set_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) set_r <= LAST_SET)
    else $error("scrub set past the last set");
  end
`endif

endmodule
