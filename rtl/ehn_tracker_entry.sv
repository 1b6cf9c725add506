// Tracker entry

module ehn_tracker_entry
  import ehn_pkg::*;
#(
    parameter int ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and the compare result of a new entry
    input logic i_alloc,
    input trk_alloc_t i_alloc_req,
    input logic i_link,
    input logic i_line_err,
    input logic i_vb_hit,
    input vb_id_t i_vb_hit_idx,

    // Line chain
    input logic i_set_next,
    input trk_id_t i_next_id,
    input logic i_wake,
    input logic i_wake_err,

    // Passes and outcomes
    input logic i_offer_load,
    input logic i_accept,
    input logic i_out_en,
    input pass_out_t i_out,

    // Events
    input logic i_snp_cmd_en,
    input logic i_snp_en,
    input snp_result_t i_snp_res,
    input logic i_mem_en,
    input logic i_wdata_en,
    input wdata_result_t i_wdata_res,
    input logic i_ack_en,
    input node_id_t i_ack_src,
    input logic i_slc_en,
    input logic i_mon_en,
    input logic i_mon_exok,
    input logic i_alu_en,
    input logic i_alu_derr,
    input logic i_alu_malformed,

    // Resources and victim buffer
    input logic [3:0] i_res_wake,
    input logic [3:0] i_res_freed,
    input logic [VB_ENTRIES-1:0] i_vb_valid,
    input logic [VB_ENTRIES-1:0] i_vb_freed,

    // Sends and retire
    input logic i_rsp_load,
    input logic i_rsp_done,
    input logic i_send_load,
    input logic i_send_done,
    input logic i_retire,
    input logic i_close_taken,
    input logic i_line_drop,

    // Watchdog
    input logic i_tick,
    input logic [11:0] i_wdog_limit,
    input logic i_wdog_taken,
    input logic i_absorb_clear,

    // Status
    output logic o_live,
    output logic o_tail,
    output logic o_has_next,
    output trk_id_t o_next,
    output line_addr_t o_line_addr,
    output logic o_req_ready,
    output logic o_replay_ready,
    output logic o_result_ready,
    output logic [3:0] o_res_wait,
    output logic [3:0] o_resv,
    output logic [3:0] o_lacked,
    output logic [3:0] o_freed_in_pass,
    output logic [3:0] o_drop_turn,
    output pass_req_t o_pass,
    output logic o_rsp_want,
    output rsp_flit_t o_rsp,
    output logic o_send_want,
    output logic o_send_armed,
    output db_send_t o_send,
    output logic o_retire_ready,
    output logic o_keep,
    output logic o_chain_err,
    output logic o_absorbing,
    output logic o_close_want,
    output logic o_drop_want,
    output db_line_t o_drop_line,
    output logic o_busy,
    output qos_class_t o_class,
    output logic o_has_line,
    output db_line_t o_line,
    output logic o_sf_lock,
    output way_t o_sf_way,
    output logic o_slc_lock,
    output way_t o_slc_way,
    output logic o_wdog_fire,
    output err_rpt_t o_wdog_err,
    output logic o_ack_stray
);

  typedef enum logic [2:0] {
    ST_FREE     = 3'd0,
    ST_NEW      = 3'd1,
    ST_CHAIN    = 3'd2,
    ST_VB_WAIT  = 3'd3,
    ST_RES_WAIT = 3'd4,
    ST_READY    = 3'd5,
    ST_PASS     = 3'd6,
    ST_ACTIVE   = 3'd7
  } state_e;

  typedef enum logic [2:0] {
    THEN_NONE     = 3'd0,
    THEN_RESULT   = 3'd1,
    THEN_COMPDATA = 3'd2,
    THEN_COMP     = 3'd3,
    THEN_REQUEST  = 3'd4
  } then_e;

  localparam trk_id_t SELF = trk_id_t'(ID);
  localparam int SLC_PEND_W = 2;

  // Request payload, written at allocation and not reset
  req_op_e opcode_r;
  addr_t addr_r;
  node_id_t src_id_r;
  txn_id_t txn_id_r;
  rn_idx_t rn_r;
  logic is_rnf_r;
  qos_class_t class_r;
  logic [QOS_W-1:0] qos_r;
  logic exp_ack_r;
  logic excl_r;
  logic lpid_r;
  logic [2:0] size_r;
  atomic_op_e atomic_op_r;
  node_id_t stash_nid_r;
  logic stash_valid_r;
  snp_result_t snp_res_r;
  wdata_result_t wdata_res_r;
  flow_ctx_t ctx_r;
  db_line_t line_r;
  db_line_t operand_r;
  logic exok_r;
  logic alu_derr_r;
  logic alu_malformed_r;
  vb_id_t vb_idx_r;
  trk_id_t next_r;
  way_t sf_way_r;
  way_t slc_way_r;

  // Control state
  state_e state_r;
  state_e state_nxt;
  logic err_flow_r;
  logic tail_r;
  logic has_next_r;
  logic offered_r;
  pass_kind_e kind_r;
  logic [3:0] lacked_r;
  logic [3:0] lack_rem_r;
  logic [3:0] lack_rem_nxt;
  logic [3:0] freed_in_pass_r;
  logic exp_snp_r;
  logic exp_mem_r;
  logic exp_wdata_r;
  logic ev_snp_r;
  logic ev_mem_r;
  logic ev_wdata_r;
  logic exp_mon_r;
  logic exp_alu_r;
  logic ev_mon_r;
  logic ev_alu_r;
  logic mon_done_r;
  logic alu_done_r;
  logic direct_r;
  logic dwt_r;
  then_e then_r;
  logic has_line_r;
  logic has_operand_r;
  logic sf_lock_r;
  logic slc_lock_r;
  logic wdog_fired;
  logic wdog_pend;
  logic [SLC_PEND_W-1:0] slc_pend_r;
  logic absorb_r;
  logic released_r;
  logic releasing_r;
  logic cleared_r;
  logic chained_r;
  logic line_err_r;
  logic snp_open_r;
  logic snp_queued_r;
  logic snp_cmd_in_pass_r;

  logic effective;
  logic satisfied;
  logic atomic_op;
  logic ack_wait;
  logic run_then;
  logic live;
  logic slc_clear;
  logic cdata_now;
  logic comp_now;
  logic alu_wait;
  logic completes;
  logic operand_free;
  db_line_t send_line;
  logic rdata_op;
  logic wdata_op;
  logic expired;
  logic out_of_pipe;
  logic absorb_go;
  logic owe;
  logic dbid_pend;
  logic dbid_done;
  logic comp_pend;
  logic cdata_pend;
  logic cdata_busy;
  logic rsp_busy;
  logic absorb_cdata;
  logic absorb_dbid;
  logic absorb_comp;
  logic err_wake;
  logic err_new;
  logic err_start;
  logic quiet;

  // Flow conditions
  assign live = (state_r != ST_FREE);
  assign effective = i_out_en && !i_out.vb_wait && !i_out.replay;
  assign satisfied = (!exp_snp_r || ev_snp_r) && (!exp_mem_r || ev_mem_r) &&
      (!exp_wdata_r || ev_wdata_r) && (!exp_mon_r || ev_mon_r) && (!exp_alu_r || ev_alu_r);
  assign alu_wait = exp_alu_r && !ev_alu_r;

  // CompData waits for every SLC access of the entry, and so does an atomic's result
  // pass, which computes on the line that an SLC read fills. The last done may
  // arrive in the cycle the send is decided, which saves a cycle on a read hit.
  assign slc_clear = (slc_pend_r == '0) || (slc_pend_r == SLC_PEND_W'(1) && i_slc_en);
  assign atomic_op = is_atomic(opcode_r);
  assign run_then = (state_r == ST_ACTIVE) && satisfied && (then_r != THEN_NONE) &&
      (!(then_r == THEN_COMPDATA || (then_r == THEN_RESULT && atomic_op)) || slc_clear) &&
      !expired;
  assign cdata_now = run_then && (then_r == THEN_COMPDATA);
  assign comp_now = run_then && (then_r == THEN_COMP);
  assign lack_rem_nxt = lack_rem_r & ~i_res_wake;

  // Absorb an expired entry once no pass of it is offered or in the pipe. Its flow
  // stops at expiry, and it completes its requester with an error where nothing
  // has completed it yet. After a DMT read or a forwarding snoop the data may still
  // reach the requester from elsewhere, so the entry then completes nobody.
  assign rdata_op = has_rdata(opcode_r);
  assign wdata_op = has_wdata(opcode_r);
  assign expired = wdog_fired;
  assign out_of_pipe = (state_r inside {ST_CHAIN, ST_VB_WAIT, ST_RES_WAIT, ST_ACTIVE}) ||
      (state_r == ST_READY && !offered_r);
  assign absorb_go = expired && !absorb_r && out_of_pipe;
  assign completes = owe && !direct_r;
  assign absorb_cdata = absorb_go && completes && rdata_op;
  assign absorb_dbid = absorb_go && completes && !rdata_op && wdata_op && !dbid_done && !dbid_pend &&
      !dwt_r;
  assign absorb_comp = absorb_go && completes && !absorb_cdata && !absorb_dbid;

  // Complete through the error flow behind an absorbed line: a chained request
  // woken by the entry ahead of it, or a new request to an absorbed line
  assign err_wake = (state_r == ST_CHAIN) && i_wake && i_wake_err && !absorb_go;
  assign err_new = (state_r == ST_NEW) && i_line_err;
  assign err_start = err_wake || err_new;

  // Nothing left to send or report
  assign quiet = !dbid_pend && !comp_pend && !cdata_pend && !cdata_busy && !rsp_busy &&
      (slc_pend_r == '0) && !alu_wait;

  // Store the request
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      opcode_r <= i_alloc_req.opcode;
      addr_r <= i_alloc_req.addr;
      src_id_r <= i_alloc_req.src_id;
      txn_id_r <= i_alloc_req.txn_id;
      rn_r <= i_alloc_req.rn;
      is_rnf_r <= i_alloc_req.is_rnf;
      class_r <= i_alloc_req.qos_class;
      qos_r <= i_alloc_req.qos;
      exp_ack_r <= i_alloc_req.exp_comp_ack;
      excl_r <= i_alloc_req.excl;
      lpid_r <= i_alloc_req.lpid[0];
      size_r <= i_alloc_req.size;
      atomic_op_r <= i_alloc_req.atomic_op;
      stash_nid_r <= i_alloc_req.stash_nid;
      stash_valid_r <= i_alloc_req.stash_nid_valid;
    end
  end

  // Store outcome and event payloads
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      ctx_r <= '0;
    end else if (effective) begin
      ctx_r <= i_out.ctx;
    end
    if (effective && i_out.has_line) begin
      line_r <= i_out.line;
    end
    if (effective && i_out.has_operand) begin
      operand_r <= i_out.operand_line;
    end
    if (i_mon_en) begin
      exok_r <= i_mon_exok;
    end
    if (i_alu_en) begin
      alu_derr_r <= i_alu_derr;
      alu_malformed_r <= i_alu_malformed;
    end
    if (effective && i_out.sf_lock) begin
      sf_way_r <= i_out.sf_way;
    end
    if (effective && i_out.slc_lock) begin
      slc_way_r <= i_out.slc_way;
    end
    if (i_snp_en) begin
      snp_res_r <= i_snp_res;
    end
    if (i_wdata_en) begin
      wdata_res_r <= i_wdata_res;
    end
    if (i_set_next) begin
      next_r <= i_next_id;
    end
    if (state_r == ST_NEW) begin
      vb_idx_r <= i_vb_hit_idx;
    end else if (i_out_en && i_out.vb_wait) begin
      vb_idx_r <= i_out.vb_idx;
    end
  end

  // Step the entry state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_FREE: begin
        if (i_alloc) begin
          state_nxt = (i_alloc_req.err != REQ_ERR_NONE) ? ST_ACTIVE : ST_NEW;
        end
      end
      ST_NEW: begin
        if (i_accept) begin
          state_nxt = ST_PASS;
        end else if (i_offer_load) begin
          state_nxt = ST_READY;
        end else if (i_line_err) begin
          state_nxt = ST_ACTIVE;
        end else if (i_link) begin
          state_nxt = ST_CHAIN;
        end else if (i_vb_hit) begin
          state_nxt = ST_VB_WAIT;
        end else begin
          state_nxt = ST_READY;
        end
      end
      ST_CHAIN: begin
        if (i_wake) begin
          state_nxt = i_wake_err ? ST_ACTIVE : ST_READY;
        end
      end
      ST_VB_WAIT: begin
        if (!i_vb_valid[vb_idx_r] || i_vb_freed[vb_idx_r]) begin
          state_nxt = ST_READY;
        end
      end
      ST_RES_WAIT: begin
        if (lack_rem_nxt == '0) begin
          state_nxt = ST_READY;
        end
      end
      ST_READY: begin
        if (i_accept) begin
          state_nxt = ST_PASS;
        end
      end
      ST_PASS: begin
        if (i_out_en) begin
          if (i_out.vb_wait) begin
            state_nxt = ST_VB_WAIT;
          end else if (i_out.replay) begin
            state_nxt = (i_out.lack == '0) ? ST_READY : ST_RES_WAIT;
          end else begin
            state_nxt = ST_ACTIVE;
          end
        end
      end
      ST_ACTIVE: begin
        if (i_retire && !o_keep) begin
          state_nxt = ST_FREE;
        end else if (run_then && (then_r == THEN_RESULT || then_r == THEN_REQUEST)) begin
          state_nxt = ST_READY;
        end
      end
      default: state_nxt = state_r;
    endcase
    if (absorb_go) begin
      state_nxt = ST_ACTIVE;
    end
  end

  // Update control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_FREE;
      err_flow_r <= 1'b0;
      tail_r <= 1'b0;
      has_next_r <= 1'b0;
      offered_r <= 1'b0;
      kind_r <= PASS_REQUEST;
      lacked_r <= '0;
      lack_rem_r <= '0;
      freed_in_pass_r <= '0;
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
      has_line_r <= 1'b0;
      has_operand_r <= 1'b0;
      sf_lock_r <= 1'b0;
      slc_lock_r <= 1'b0;
      slc_pend_r <= '0;
      absorb_r <= 1'b0;
      released_r <= 1'b0;
      releasing_r <= 1'b0;
      cleared_r <= 1'b0;
      chained_r <= 1'b0;
      line_err_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      // Count SLC accesses still to report. The SLC reports each access once, and an
      // entry is freed only with none left, so the count is not cleared at allocation.
      slc_pend_r <= slc_pend_r + SLC_PEND_W'(i_out_en && i_out.exp_slc) - SLC_PEND_W'(i_slc_en);

      // Set up a new request; the error flow starts active
      if (i_alloc) begin
        err_flow_r <= (i_alloc_req.err != REQ_ERR_NONE);
        tail_r <= (i_alloc_req.err == REQ_ERR_NONE);
        has_next_r <= 1'b0;
        offered_r <= 1'b0;
        kind_r <= PASS_REQUEST;
        lacked_r <= '0;
        lack_rem_r <= '0;
        exp_snp_r <= 1'b0;
        exp_mem_r <= 1'b0;
        exp_wdata_r <= (i_alloc_req.err != REQ_ERR_NONE) && has_wdata(i_alloc_req.opcode);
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
        end else if (has_wdata(i_alloc_req.opcode)) begin
          then_r <= THEN_NONE;
        end else begin
          then_r <= THEN_COMP;
        end
        has_line_r <= 1'b0;
        has_operand_r <= 1'b0;
        sf_lock_r <= 1'b0;
        slc_lock_r <= 1'b0;
        absorb_r <= 1'b0;
        released_r <= 1'b0;
        releasing_r <= 1'b0;
        cleared_r <= 1'b0;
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
        if (err_new) begin
          tail_r <= 1'b0;
        end
        releasing_r <= i_retire && o_keep;
        if (i_retire && o_keep) begin
          released_r <= 1'b1;
        end

        // Absorb on expiry and wait for the software clear
        if (absorb_go) begin
          absorb_r <= 1'b1;
        end
        if (absorb_r && i_absorb_clear) begin
          cleared_r <= 1'b1;
        end
        if (absorb_go) begin
          chained_r <= (state_r == ST_CHAIN) && !i_wake;
        end else if (i_wake) begin
          chained_r <= 1'b0;
        end
        if (err_wake) begin
          line_err_r <= 1'b1;
        end

        // Track the offer register and the pass kind
        if (i_accept) begin
          offered_r <= 1'b0;
        end else if (i_offer_load) begin
          offered_r <= 1'b1;
        end
        if (state_r == ST_ACTIVE && run_then && then_r == THEN_RESULT) begin
          kind_r <= PASS_RESULT;
        end else if (state_r == ST_ACTIVE && run_then && then_r == THEN_REQUEST) begin
          kind_r <= PASS_REQUEST;
        end else if (i_out_en && !i_out.vb_wait && i_out.replay) begin
          kind_r <= PASS_REPLAY;
        end else if (effective) begin
          kind_r <= PASS_REQUEST;
        end

        // Note frees while the pass is in the pipe
        if (i_accept) begin
          freed_in_pass_r <= i_res_freed;
        end else if (state_r == ST_PASS) begin
          freed_in_pass_r <= freed_in_pass_r | i_res_freed;
        end

        // Wait for lacked resources
        if (i_out_en && !i_out.vb_wait && i_out.replay) begin
          lacked_r   <= i_out.lack;
          lack_rem_r <= i_out.lack;
        end else begin
          if (effective) begin
            lacked_r <= '0;
          end
          lack_rem_r <= lack_rem_nxt;
        end

        // Record events; an effective outcome consumes what the last one expected
        if (err_start) begin
          err_flow_r <= 1'b1;
          exp_snp_r <= 1'b0;
          exp_mem_r <= 1'b0;
          exp_wdata_r <= wdata_op;
          exp_mon_r <= 1'b0;
          exp_alu_r <= 1'b0;
          ev_snp_r <= 1'b0;
          ev_mem_r <= 1'b0;
          ev_wdata_r <= 1'b0;
          ev_mon_r <= 1'b0;
          ev_alu_r <= 1'b0;
          if (rdata_op) begin
            then_r <= THEN_COMPDATA;
          end else if (wdata_op) begin
            then_r <= THEN_NONE;
          end else begin
            then_r <= THEN_COMP;
          end
        end else if (absorb_go) begin
          ev_snp_r <= ev_snp_r || i_snp_en;
          ev_mem_r <= ev_mem_r || i_mem_en;
          ev_wdata_r <= ev_wdata_r || i_wdata_en;
          ev_mon_r <= ev_mon_r || i_mon_en;
          ev_alu_r <= ev_alu_r || i_alu_en;
          then_r <= THEN_NONE;
          if (absorb_cdata) begin
            err_flow_r <= 1'b1;
          end
        end else if (effective) begin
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
          if (run_then) begin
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
        if (effective) begin
          direct_r <= i_out.direct;
        end
        if (effective && i_out.dwt) begin
          dwt_r <= 1'b1;
        end

        // Hold the data-buffer line and the way locks
        if (effective && i_out.line_handed) begin
          has_line_r <= 1'b0;
        end else if (effective && i_out.has_line) begin
          has_line_r <= 1'b1;
        end else if (((i_send_load && !err_flow_r) || i_line_drop) && !has_operand_r) begin
          has_line_r <= 1'b0;
        end

        // Hold the atomic's operand line. A CompData from it or a drop frees it first.
        if (effective && i_out.has_operand) begin
          has_operand_r <= 1'b1;
        end else if ((i_send_load && !err_flow_r) || i_line_drop) begin
          has_operand_r <= 1'b0;
        end
        if (effective && i_out.sf_lock) begin
          sf_lock_r <= 1'b1;
        end
        if (effective && i_out.slc_lock) begin
          slc_lock_r <= 1'b1;
        end
      end
    end
  end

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
      end else if (effective && i_out.exp_snoop && !snp_cmd_in_pass_r) begin
        snp_queued_r <= 1'b1;
      end
      if (i_snp_cmd_en) begin
        snp_open_r <= 1'b1;
      end else if (i_snp_en || i_close_taken) begin
        snp_open_r <= 1'b0;
      end
    end
  end

  // Count watchdog ticks while live
  ehn_tracker_wdog u_wdog (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(i_alloc),
      .i_live (live),
      .i_tick (i_tick),
      .i_limit(i_wdog_limit),
      .i_taken(i_wdog_taken),
      .o_fired(wdog_fired),
      .o_pend (wdog_pend)
  );

  // Responses and the data send. An atomic's CompData leaves from its operand line.
  assign send_line = has_operand_r ? operand_r : line_r;

  ehn_tracker_resp #(
      .ID(ID)
  ) u_resp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_alloc_req   (i_alloc_req),
      .i_src_id      (src_id_r),
      .i_txn_id      (txn_id_r),
      .i_stash_nid   (stash_nid_r),
      .i_exp_ack     (exp_ack_r),
      .i_live        (live),
      .i_ack_en      (i_ack_en),
      .i_ack_src     (i_ack_src),
      .i_qos         (qos_r),
      .i_line        (send_line),
      .i_rdata_op    (rdata_op),
      .i_wdata_op    (wdata_op),
      .i_err_flow    (err_flow_r),
      .i_err_start   (err_start),
      .i_effective   (effective),
      .i_out         (i_out),
      .i_comp_now    (comp_now),
      .i_cdata_now   (cdata_now),
      .i_absorb_cdata(absorb_cdata),
      .i_absorb_dbid (absorb_dbid),
      .i_absorb_comp (absorb_comp),
      .i_rsp_load    (i_rsp_load),
      .i_rsp_done    (i_rsp_done),
      .i_send_load   (i_send_load),
      .i_send_done   (i_send_done),
      .o_dbid_pend   (dbid_pend),
      .o_dbid_done   (dbid_done),
      .o_comp_pend   (comp_pend),
      .o_cdata_pend  (cdata_pend),
      .o_cdata_busy  (cdata_busy),
      .o_rsp_busy    (rsp_busy),
      .o_owe         (owe),
      .o_ack_wait    (ack_wait),
      .o_ack_stray   (o_ack_stray),
      .o_rsp_want    (o_rsp_want),
      .o_rsp         (o_rsp),
      .o_send_want   (o_send_want),
      .o_send        (o_send)
  );

  // Status to the shared logic
  assign o_live = live;
  assign o_tail = tail_r && live;
  assign o_has_next = has_next_r;
  assign o_next = next_r;
  assign o_line_addr = line_of(addr_r);
  assign o_req_ready = (state_r == ST_READY) && !offered_r && (kind_r == PASS_REQUEST) && !expired;
  assign o_replay_ready = (state_r == ST_READY) && !offered_r && (kind_r == PASS_REPLAY) &&
      !expired;
  assign o_result_ready = (state_r == ST_READY) && !offered_r && (kind_r == PASS_RESULT) &&
      !expired;
  assign o_res_wait = (state_r == ST_RES_WAIT) ? lack_rem_r : '0;

  // Hand on the resource turns that an absorbed replay held, this cycle's included
  assign o_drop_turn = (absorb_go && kind_r == PASS_REPLAY &&
                        state_r inside {ST_READY, ST_RES_WAIT, ST_VB_WAIT}) ?
      (lacked_r & ~((state_r == ST_RES_WAIT) ? lack_rem_nxt : 4'b0)) : '0;
  assign o_lacked = lacked_r;
  assign o_freed_in_pass = freed_in_pass_r;
  assign o_resv = (state_r == ST_RES_WAIT ||
                   ((state_r == ST_READY || state_r == ST_PASS || state_r == ST_VB_WAIT) &&
                    kind_r == PASS_REPLAY)) ? lacked_r : '0;
  assign o_class = class_r;
  assign o_has_line = has_line_r;
  assign o_line = line_r;
  assign o_sf_lock = sf_lock_r && live;
  assign o_sf_way = sf_way_r;
  assign o_slc_lock = slc_lock_r && live;
  assign o_slc_way = slc_way_r;

  // Pass request
  always_comb begin
    o_pass = '0;
    o_pass.kind = kind_r;
    o_pass.trk = SELF;
    o_pass.opcode = opcode_r;
    o_pass.addr = line_of(addr_r);
    o_pass.rn = rn_r;
    o_pass.is_rnf = is_rnf_r;
    o_pass.qos_class = class_r;
    o_pass.exp_comp_ack = exp_ack_r;
    o_pass.ctx = ctx_r;
    o_pass.has_line = has_line_r;
    o_pass.line = line_r;
    o_pass.snp_valid = ev_snp_r;
    o_pass.snp = snp_res_r;
    o_pass.wdata_valid = ev_wdata_r;
    o_pass.wdata = wdata_res_r;
    o_pass.lacked = (kind_r == PASS_REPLAY) ? lacked_r : '0;
    o_pass.monitor_done = mon_done_r;
    o_pass.exok = exok_r;
    o_pass.alu_done = alu_done_r;
    o_pass.alu_derr = alu_derr_r;
    o_pass.alu_malformed = alu_malformed_r;
    o_pass.has_operand = has_operand_r;
    o_pass.operand_line = operand_r;
    o_pass.src_id = src_id_r;
    o_pass.txn_id = txn_id_r;
    o_pass.excl = excl_r;
    o_pass.lpid = lpid_r;
    o_pass.size = size_r;
    o_pass.offset = addr_r[LINE_OFF_W-1:0];
    o_pass.atomic_op = atomic_op_r;
    o_pass.stash_nid = stash_nid_r;
    o_pass.stash_nid_valid = stash_valid_r;
  end

  // Arm a read hit to load its CompData straight from the SLC done, past the arbiter
  assign o_send_armed = (state_r == ST_ACTIVE) && satisfied && (then_r == THEN_COMPDATA) &&
      (slc_pend_r == SLC_PEND_W'(1)) && !cdata_busy && !expired;

  // Retire once the flow is complete. An absorbing entry or one completed behind
  // an absorbed line first releases its chain through the retire path and stays
  // live. An absorbing entry then retires only after the software clear.
  assign o_keep = (absorb_r || line_err_r) && !released_r;
  assign o_chain_err = line_err_r || (absorb_r && !cleared_r);
  assign o_absorbing = live && absorb_r && !cleared_r;
  assign o_retire_ready = (state_r == ST_ACTIVE) && (o_keep || (absorb_r ?
      (cleared_r && quiet && !chained_r && !releasing_r && !snp_open_r && !snp_queued_r &&
       !has_operand_r) :
      (satisfied && (then_r == THEN_NONE) && quiet && !ack_wait && !releasing_r &&
       !has_operand_r)));

  // Close the gather of an absorbing entry, and free its line once its completion
  // has left. Late data for the entry then finds no line and late snoop responses
  // find no gather, so both are dropped.
  assign o_close_want = absorb_r && snp_open_r;
  assign o_drop_want = (absorb_r && quiet && ((has_line_r && !cleared_r) || has_operand_r)) ||
      operand_free;
  assign o_drop_line = has_operand_r ? operand_r : line_r;

  // Free an atomic's operand line through the same port once the flow has decided
  // its completion and nothing is sent from it. The other line is freed at retire.
  assign operand_free = has_operand_r && !absorb_r && (state_r == ST_ACTIVE) && satisfied &&
      (then_r == THEN_NONE) && quiet;

  // Busy for the drain: every live entry but an absorbing one that holds no line,
  // no gather and nothing left to send
  assign o_busy = live && !(absorb_r && released_r && quiet && !wdog_pend && !has_line_r &&
                            !has_operand_r && !snp_open_r && !snp_queued_r);

  // Watchdog report
  assign o_wdog_fire = wdog_pend;
  always_comb begin
    o_wdog_err = '0;
    o_wdog_err.sev = ERR_SEV_UNCORR;
    o_wdog_err.addr = addr_r;
    o_wdog_err.info[5:0] = SELF;
    o_wdog_err.info[11:6] = opcode_r;
    o_wdog_err.info[14:12] = state_r;
    o_wdog_err.info[15] = err_flow_r;
    o_wdog_err.info[16] = exp_snp_r && !ev_snp_r;
    o_wdog_err.info[17] = exp_mem_r && !ev_mem_r;
    o_wdog_err.info[18] = exp_wdata_r && !ev_wdata_r;
    o_wdog_err.info[19] = ack_wait;
    o_wdog_err.info[20] = cdata_pend || cdata_busy;
    o_wdog_err.info[21] = dbid_pend || comp_pend || rsp_busy;
    o_wdog_err.info[22] = (slc_pend_r != '0);
  end

  // Fields this build does not use
  logic unused_fields;
  assign unused_fields = ^{i_alloc_req, i_out};

  // Assertions
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> state_r == ST_FREE);

  a_outcome_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_en |-> state_r == ST_PASS);

  a_accept_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_accept |-> state_r == ST_NEW || (state_r == ST_READY && offered_r));

  a_retire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> o_retire_ready);

  a_monitor_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mon_en |-> exp_mon_r && !ev_mon_r)
  else $error("monitor answer for an entry that waits for none");

  a_alu_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alu_en |-> exp_alu_r && !ev_alu_r)
  else $error("atomic compute done for an entry that waits for none");

  a_operand_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) has_operand_r |-> live);

  a_tail_or_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tail_r && has_next_r));

  a_pending_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dbid_pend || comp_pend || cdata_pend |-> live)
  else $error("response or send pending in a free entry");

  a_slc_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slc_en |-> slc_pend_r != '0)
  else $error("SLC done for an entry that waits for none");

  a_slc_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_out_en && i_out.exp_slc && !i_slc_en |-> slc_pend_r != '1);

  a_send_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_send_load |-> cdata_pend || (o_send_armed && i_slc_en));

  a_wake_in_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake |-> state_r == ST_CHAIN || absorb_r);

  a_absorb_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   live && (absorb_r || line_err_r) |-> state_r == ST_ACTIVE);

  a_absorb_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   absorb_r |-> !o_req_ready && !o_replay_ready && !o_result_ready && !i_out_en);

  a_alloc_no_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !snp_open_r && !snp_queued_r)
  else $error("entry allocated with its snoop gather open");

  a_snoop_command_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_cmd_en |-> !snp_open_r);

  a_close_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_taken |-> o_close_want);

  a_drop_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_drop |-> o_drop_want);

  a_error_completion_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   absorb_go && owe |-> !cdata_pend && !comp_pend);

endmodule
