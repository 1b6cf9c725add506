// Tracker entry events

module ehn_tracker_event
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and flow starts
    input logic i_alloc,
    input trk_alloc_t i_alloc_req,
    input logic i_rdata_op,
    input logic i_wdata_op,
    input logic i_err_start,
    input logic i_absorb_go,
    input logic i_absorb_cdata,
    input logic i_effective,
    input pass_out_t i_out,
    input logic i_run_then,

    // Events
    input logic i_snp_en,
    input logic i_snp_fwded,
    input logic i_mem_en,
    input logic i_wdata_en,
    input logic i_mon_en,
    input logic i_alu_en,

    // Flow state
    output logic  o_err_flow,
    output logic  o_satisfied,
    output logic  o_alu_wait,
    output then_e o_then,
    output logic  o_exp_snp,
    output logic  o_exp_mem,
    output logic  o_exp_wdata,
    output logic  o_ev_snp,
    output logic  o_ev_mem,
    output logic  o_ev_wdata,
    output logic  o_mon_done,
    output logic  o_alu_done,
    output logic  o_direct,
    output logic  o_dwt
);

  logic  err_flow_r;
  logic  exp_snp_r;
  logic  exp_mem_r;
  logic  exp_wdata_r;
  logic  ev_snp_r;
  logic  ev_mem_r;
  logic  ev_wdata_r;
  logic  exp_mon_r;
  logic  exp_alu_r;
  logic  ev_mon_r;
  logic  ev_alu_r;
  logic  mon_done_r;
  logic  alu_done_r;
  logic  direct_r;
  logic  dwt_r;
  then_e then_r;
  logic  snp_declined;

  // Check every expected event
  assign o_satisfied = (!exp_snp_r || ev_snp_r) && (!exp_mem_r || ev_mem_r) &&
      (!exp_wdata_r || ev_wdata_r) && (!exp_mon_r || ev_mon_r) && (!exp_alu_r || ev_alu_r);
  assign o_alu_wait = exp_alu_r && !ev_alu_r;

  // End a direct transfer at the owner's answer without forwarding. The answer counts
  // in its own cycle too, so an absorb in that cycle completes the requester.
  assign snp_declined = i_snp_en && !i_snp_fwded;

  // Update the flow state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_flow_r <= 1'b0;
      exp_snp_r <= 1'b0;
      exp_mem_r <= 1'b0;
      exp_wdata_r <= 1'b0;
      ev_snp_r <= 1'b0;
      ev_mem_r <= 1'b0;
      ev_wdata_r <= 1'b0;
      exp_mon_r <= 1'b0;
      exp_alu_r <= 1'b0;
      ev_mon_r <= 1'b0;
      ev_alu_r <= 1'b0;
      mon_done_r <= 1'b0;
      alu_done_r <= 1'b0;
      direct_r <= 1'b0;
      dwt_r <= 1'b0;
      then_r <= THEN_NONE;
    end else if (i_alloc) begin

      // Set up a new request; the error flow starts active
      err_flow_r <= (i_alloc_req.err != REQ_ERR_NONE);
      exp_snp_r <= 1'b0;
      exp_mem_r <= 1'b0;
      exp_wdata_r <= (i_alloc_req.err != REQ_ERR_NONE) &&
          (has_wdata(i_alloc_req.opcode) || is_dvm_op(i_alloc_req.opcode));
      ev_snp_r <= 1'b0;
      ev_mem_r <= 1'b0;
      ev_wdata_r <= 1'b0;
      exp_mon_r <= 1'b0;
      exp_alu_r <= 1'b0;
      ev_mon_r <= 1'b0;
      ev_alu_r <= 1'b0;
      mon_done_r <= 1'b0;
      alu_done_r <= 1'b0;
      direct_r <= 1'b0;
      dwt_r <= 1'b0;
      if (i_alloc_req.err == REQ_ERR_NONE) begin
        then_r <= THEN_NONE;
      end else if (has_rdata(i_alloc_req.opcode)) begin
        then_r <= THEN_COMPDATA;
      end else if (has_wdata(i_alloc_req.opcode) || is_dvm_op(i_alloc_req.opcode)) begin
        then_r <= THEN_NONE;
      end else begin
        then_r <= THEN_COMP;
      end
    end else begin

      // Record events; an effective outcome consumes what the last one expected
      if (i_err_start) begin
        err_flow_r <= 1'b1;
        exp_snp_r <= 1'b0;
        exp_mem_r <= 1'b0;
        exp_wdata_r <= i_wdata_op;
        exp_mon_r <= 1'b0;
        exp_alu_r <= 1'b0;
        ev_snp_r <= 1'b0;
        ev_mem_r <= 1'b0;
        ev_wdata_r <= 1'b0;
        ev_mon_r <= 1'b0;
        ev_alu_r <= 1'b0;
        if (i_rdata_op) begin
          then_r <= THEN_COMPDATA;
        end else if (i_wdata_op) begin
          then_r <= THEN_NONE;
        end else begin
          then_r <= THEN_COMP;
        end
      end else if (i_absorb_go) begin
        ev_snp_r <= ev_snp_r || i_snp_en;
        ev_mem_r <= ev_mem_r || i_mem_en;
        ev_wdata_r <= ev_wdata_r || i_wdata_en;
        ev_mon_r <= ev_mon_r || i_mon_en;
        ev_alu_r <= ev_alu_r || i_alu_en;
        then_r <= THEN_NONE;
        if (i_absorb_cdata) begin
          err_flow_r <= 1'b1;
        end
      end else if (i_effective) begin
        ev_snp_r <= (ev_snp_r && !exp_snp_r) || i_snp_en;
        ev_mem_r <= (ev_mem_r && !exp_mem_r) || i_mem_en;
        ev_wdata_r <= (ev_wdata_r && !exp_wdata_r) || i_wdata_en;
        ev_mon_r <= (ev_mon_r && !exp_mon_r) || i_mon_en;
        ev_alu_r <= (ev_alu_r && !exp_alu_r) || i_alu_en;
        exp_snp_r <= i_out.exp_snoop;
        exp_mem_r <= i_out.exp_mem;
        exp_wdata_r <= i_out.exp_wdata;
        exp_mon_r <= i_out.exp_monitor;
        exp_alu_r <= i_out.exp_alu;
        if (i_out.exp_monitor) begin
          then_r <= THEN_REQUEST;
        end else if (i_out.then_result) begin
          then_r <= THEN_RESULT;
        end else if (i_out.then_compdata) begin
          then_r <= THEN_COMPDATA;
        end else if (i_out.then_comp) begin
          then_r <= THEN_COMP;
        end else begin
          then_r <= THEN_NONE;
        end
      end else begin
        ev_snp_r   <= ev_snp_r || i_snp_en;
        ev_mem_r   <= ev_mem_r || i_mem_en;
        ev_wdata_r <= ev_wdata_r || i_wdata_en;
        ev_mon_r   <= ev_mon_r || i_mon_en;
        ev_alu_r   <= ev_alu_r || i_alu_en;
        if (i_run_then) begin
          then_r <= THEN_NONE;
        end
      end

      // Keep the monitor and ALU answers for every later pass, and note a direct
      // transfer from each outcome
      if (i_mon_en) begin
        mon_done_r <= 1'b1;
      end
      if (i_alu_en) begin
        alu_done_r <= 1'b1;
      end
      if (i_effective) begin
        direct_r <= i_out.direct;
      end else if (snp_declined) begin
        direct_r <= 1'b0;
      end
      if (i_effective && i_out.dwt) begin
        dwt_r <= 1'b1;
      end
    end
  end

  assign o_err_flow = err_flow_r;
  assign o_then = then_r;
  assign o_exp_snp = exp_snp_r;
  assign o_exp_mem = exp_mem_r;
  assign o_exp_wdata = exp_wdata_r;
  assign o_ev_snp = ev_snp_r;
  assign o_ev_mem = ev_mem_r;
  assign o_ev_wdata = ev_wdata_r;
  assign o_mon_done = mon_done_r;
  assign o_alu_done = alu_done_r;
  assign o_direct = direct_r && !snp_declined;
  assign o_dwt = dwt_r;

  // Fields this module does not use
  logic unused_fields;
  assign unused_fields = ^{i_alloc_req, i_out};

  // Assertions
  a_monitor_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mon_en |-> exp_mon_r && !ev_mon_r)
  else $error("monitor answer for an entry that waits for none");

  a_alu_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alu_en |-> exp_alu_r && !ev_alu_r)
  else $error("atomic compute done for an entry that waits for none");

endmodule
