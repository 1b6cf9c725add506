// Tracker entry chain and absorb state

module ehn_tracker_chain
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, chain and retire
    input logic i_alloc,
    input trk_alloc_t i_alloc_req,
    input logic i_live,
    input logic i_in_chain,
    input logic i_set_next,
    input logic i_wake,
    input logic i_wake_err,
    input logic i_retire,
    input logic i_err_new,
    input logic i_err_wake,

    // Expiry and the software clear
    input logic i_absorb_go,
    input logic i_absorb_clear,

    // Snoop gather
    input logic i_accept,
    input logic i_effective,
    input logic i_exp_snoop,
    input logic i_snp_cmd_en,
    input logic i_snp_en,
    input logic i_close_taken,

    // Chain and absorb state
    output logic o_tail,
    output logic o_has_next,
    output logic o_releasing,
    output logic o_released,
    output logic o_absorb,
    output logic o_cleared,
    output logic o_chained,
    output logic o_line_err,
    output logic o_keep,
    output logic o_chain_err,
    output logic o_absorbing,
    output logic o_snp_open,
    output logic o_snp_queued,
    output logic o_close_want,
    output logic o_held
);

  logic tail_r;
  logic has_next_r;
  logic absorb_r;
  logic released_r;
  logic releasing_r;
  logic cleared_r;
  logic clear_pend_r;
  logic chained_r;
  logic line_err_r;
  logic snp_open_r;
  logic snp_queued_r;
  logic snp_cmd_in_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= 1'b0;
      has_next_r <= 1'b0;
      absorb_r <= 1'b0;
      released_r <= 1'b0;
      releasing_r <= 1'b0;
      cleared_r <= 1'b0;
      clear_pend_r <= 1'b0;
      chained_r <= 1'b0;
      line_err_r <= 1'b0;
    end else if (i_alloc) begin
      tail_r <= (i_alloc_req.err == REQ_ERR_NONE);
      has_next_r <= 1'b0;
      absorb_r <= 1'b0;
      released_r <= 1'b0;
      releasing_r <= 1'b0;
      cleared_r <= 1'b0;
      clear_pend_r <= 1'b0;
      chained_r <= 1'b0;
      line_err_r <= 1'b0;
    end else begin

      // Track the chain tail. A release hands the chain on and leaves it, and the
      // link is dropped a cycle later, once the wake-up has read it.
      if (i_set_next) begin
        tail_r <= 1'b0;
        has_next_r <= 1'b1;
      end else if (i_retire && o_keep) begin
        tail_r <= 1'b0;
      end else if (releasing_r) begin
        has_next_r <= 1'b0;
      end
      if (i_err_new) begin
        tail_r <= 1'b0;
      end
      releasing_r <= i_retire && o_keep;
      if (i_retire && o_keep) begin
        released_r <= 1'b1;
      end

      // Absorb on expiry and wait for the software clear. A clear that comes
      // before the entry has released its chain waits for the release, so the
      // entries behind it always take the error flow.
      if (i_absorb_go) begin
        absorb_r <= 1'b1;
      end
      if (absorb_r && i_absorb_clear && !released_r) begin
        clear_pend_r <= 1'b1;
      end
      if (absorb_r && released_r && (i_absorb_clear || clear_pend_r)) begin
        cleared_r <= 1'b1;
      end
      if (i_absorb_go) begin
        chained_r <= i_in_chain && !i_wake;
      end else if (i_wake) begin
        chained_r <= 1'b0;
      end

      // Carry the error flow of the line on. An absorbed entry that the entry ahead
      // wakes as absorbing passes the error on to a request linked behind it.
      if (i_err_wake || (absorb_r && i_wake && i_wake_err)) begin
        line_err_r <= 1'b1;
      end
    end
  end

  // Release the chain before retiring. An absorbing entry or one completed behind
  // an absorbed line first releases its chain through the retire path and stays
  // live. An absorbing entry then retires only after the software clear.
  assign o_keep = (absorb_r || line_err_r) && !released_r;
  assign o_chain_err = line_err_r || (absorb_r && !cleared_r);
  assign o_absorbing = i_live && absorb_r && !cleared_r;

  // Hold the line for new requests once cleared while the entry ahead is still
  // live, because the released entry is no longer the chain tail. A new request
  // links behind it and starts only after the entry ahead has gone.
  assign o_held = i_live && absorb_r && cleared_r && chained_r && !has_next_r && !i_wake;

  assign o_tail = tail_r;
  assign o_has_next = has_next_r;
  assign o_releasing = releasing_r;
  assign o_released = released_r;
  assign o_absorb = absorb_r;
  assign o_cleared = cleared_r;
  assign o_chained = chained_r;
  assign o_line_err = line_err_r;

  // Follow the entry's snoop gather. The command may reach the snoop engine before
  // or after the outcome that asks for it, so a command still queued in the tag
  // pipe at the outcome is noted until it arrives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_open_r <= 1'b0;
      snp_queued_r <= 1'b0;
      snp_cmd_in_pass_r <= 1'b0;
    end else begin
      if (i_accept) begin
        snp_cmd_in_pass_r <= 1'b0;
      end else if (i_snp_cmd_en) begin
        snp_cmd_in_pass_r <= 1'b1;
      end
      if (i_snp_cmd_en) begin
        snp_queued_r <= 1'b0;
      end else if (i_effective && i_exp_snoop && !snp_cmd_in_pass_r) begin
        snp_queued_r <= 1'b1;
      end
      if (i_snp_cmd_en) begin
        snp_open_r <= 1'b1;
      end else if (i_snp_en || i_close_taken) begin
        snp_open_r <= 1'b0;
      end
    end
  end

  assign o_snp_open   = snp_open_r;
  assign o_snp_queued = snp_queued_r;

  // Close the gather of an absorbing entry. Late snoop responses then find no
  // gather and are dropped.
  assign o_close_want = absorb_r && snp_open_r;

  // Fields this module does not use
  logic unused_fields;
  assign unused_fields = ^i_alloc_req;

  // Assertions
  a_tail_or_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tail_r && has_next_r));

  a_alloc_no_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !snp_open_r && !snp_queued_r)
  else $error("entry allocated with its snoop gather open");

  a_snoop_command_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_cmd_en |-> !snp_open_r);

  a_cleared_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cleared_r |-> released_r)
  else $error("absorbing entry cleared before it released its chain");

  a_close_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_taken |-> o_close_want);

endmodule
