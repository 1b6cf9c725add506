// Tracker entry

module ehn_tracker_entry
  import ehn_pkg::*;
  import ehn_tracker_pkg::*;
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
    input logic i_wbeat_en,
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
    input logic i_contain_taken,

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
    output logic o_held,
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
    output logic o_contain_want,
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

  localparam trk_id_t SELF = trk_id_t'(ID);
  localparam int SLC_PEND_W = 2;

  // Stored payload and flow state
  req_op_e opcode;
  addr_t addr;
  node_id_t src_id;
  txn_id_t txn_id;
  qos_class_t req_class;
  logic [QOS_W-1:0] qos;
  logic exp_ack;
  node_id_t stash_nid;
  db_line_t line;
  db_line_t operand;
  vb_id_t vb_idx;
  trk_id_t next_id;
  way_t sf_way;
  way_t slc_way;
  logic err_flow;
  logic satisfied;
  logic alu_wait;
  then_e then_step;
  logic exp_snp;
  logic exp_mem;
  logic exp_wdata;
  logic ev_snp;
  logic ev_mem;
  logic ev_wdata;
  logic mon_done;
  logic alu_done;
  logic direct;
  logic dwt;
  logic has_line;
  logic has_operand;
  logic sf_lock;
  logic slc_lock;
  logic tail;
  logic has_next;
  logic releasing;
  logic released;
  logic absorb;
  logic cleared;
  logic chained;
  logic line_err;
  logic snp_open;
  logic snp_queued;

  // Control state
  state_e state_r;
  state_e state_nxt;
  logic offered_r;
  pass_kind_e kind_r;
  logic [3:0] lacked_r;
  logic [3:0] lack_rem_r;
  logic [3:0] lack_rem_nxt;
  logic wdog_fired;
  logic wdog_pend;
  logic wdog_done;
  logic wdog_due;
  logic retire_ok;
  logic [SLC_PEND_W-1:0] slc_pend_r;
  logic contain_pend_r;
  logic owed_r;
  logic owed_to_req_r;

  logic effective;
  logic atomic_op;
  logic ack_wait;
  logic run_then;
  logic live;
  logic slc_clear;
  logic cdata_now;
  logic comp_now;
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
  logic flow_done;
  logic copy_back_op;
  logic comp_write_op;
  logic owe_alloc;
  logic owe_comp_dbid;
  logic owe_snoop;
  logic owe_take;
  logic owed_written;
  logic owed;
  logic contain_lost;
  logic contain_error;
  logic owed_pass_req;
  logic owed_clear;
  logic contain_need;
  logic dvm_op;
  logic ack_exp;

  // A copy-back whose data may be dirty: every copy-back but WriteEvictFull
  function automatic logic dirty_copy_back(input req_op_e op);
    return is_copy_back(op) && (op != REQ_WRITE_EVICT_FULL);
  endfunction

  // Flow conditions
  assign live = (state_r != ST_FREE);
  assign effective = i_out_en && !i_out.vb_wait && !i_out.replay;

  // CompData waits for every SLC access of the entry, and so does an atomic's result
  // pass, which computes on the line that an SLC read fills. The last done may
  // arrive in the cycle the send is decided, which saves a cycle on a read hit.
  assign slc_clear = (slc_pend_r == '0) || (slc_pend_r == SLC_PEND_W'(1) && i_slc_en);
  assign atomic_op = is_atomic(opcode);
  assign run_then = (state_r == ST_ACTIVE) && satisfied && (then_step != THEN_NONE) &&
      (!(then_step == THEN_COMPDATA || (then_step == THEN_RESULT && atomic_op)) || slc_clear) &&
      !expired;
  assign cdata_now = run_then && (then_step == THEN_COMPDATA);
  assign comp_now = run_then && (then_step == THEN_COMP);
  assign lack_rem_nxt = lack_rem_r & ~i_res_wake;

  // Absorb an expired entry once no pass of it is offered or in the pipe. Its flow
  // stops at expiry, and it completes its requester with an error where nothing
  // has completed it yet. After a DMT read or a forwarding snoop the data may
  // still reach the requester from elsewhere, so the entry then completes nobody.
  assign rdata_op = has_rdata(opcode);
  assign wdata_op = has_wdata(opcode);

  // An illegal DVMOp expects no CompAck, whatever its request asked
  assign dvm_op = is_dvm_op(opcode);
  assign ack_exp = exp_ack && !dvm_op;

  // Count write beats in the error flow. Such an entry holds no line, so the data
  // buffer's beat parity for it may be off by the single beat of an earlier DVMOp
  // or atomic of this entry, and its last flag is ignored. A DVMOp and every atomic
  // end on their one beat.
  logic err_count_r;
  logic err_beat_r;
  logic single_beat;
  logic wdata_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_count_r <= 1'b0;
      err_beat_r  <= 1'b0;
    end else if (i_alloc) begin
      err_count_r <= (i_alloc_req.err != REQ_ERR_NONE);
      err_beat_r  <= 1'b0;
    end else if (err_start) begin
      err_count_r <= 1'b1;
      err_beat_r  <= 1'b0;
    end else if (err_count_r && i_wbeat_en) begin
      err_beat_r <= 1'b1;
    end
  end

  assign single_beat = dvm_op || atomic_op;
  assign wdata_hit = err_count_r ? (i_wbeat_en && (single_beat || err_beat_r)) : i_wdata_en;
  assign expired = wdog_fired;
  assign out_of_pipe = (state_r inside {ST_CHAIN, ST_VB_WAIT, ST_RES_WAIT, ST_ACTIVE}) ||
      (state_r == ST_READY && !offered_r);
  assign absorb_go = expired && !absorb && out_of_pipe;
  assign completes = owe && !direct && !wdog_done;
  assign absorb_cdata = absorb_go && completes && rdata_op;
  assign absorb_dbid = absorb_go && completes && !rdata_op && wdata_op && !dbid_done && !dbid_pend &&
      !dwt;
  assign absorb_comp = absorb_go && completes && !absorb_cdata && !absorb_dbid;

  // Note data that the entry owes the line. A copy-back owes it from allocation,
  // because the snoop filter drops the writer's ownership at the first pass, before
  // the data comes. A WriteUnique, stash or not, or a WriteNoSnp owes it once
  // CompDBIDResp is decided, because its requester then takes the write as done.
  // Snoop data that passes the dirty state is owed as it arrives.
  assign copy_back_op = dirty_copy_back(opcode);
  assign comp_write_op = opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                                        REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH,
                                        REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  assign owe_alloc = i_alloc && (i_alloc_req.err == REQ_ERR_NONE) &&
      dirty_copy_back(i_alloc_req.opcode);
  assign owe_comp_dbid = effective && i_out.send_dbid && (i_out.dbid_op == RSP_COMP_DBID_RESP) &&
      comp_write_op;
  assign owe_snoop = i_snp_en && i_snp_res.got_data && (i_snp_res.data_pd || i_snp_res.data_ptl);
  assign owe_take = (owe_comp_dbid || owe_snoop) && live && !absorb;

  // A result pass has written the data once its outcome ends the chain of result
  // passes or hands the line to memory. An atomic's ALU pass and a stash offer
  // still hold the data in the line, so their outcomes leave it owed.
  assign owed_written = effective && (!i_out.then_result || i_out.line_handed);
  assign owed = owed_r || owe_take;

  // Owed data is dropped when the entry absorbs, when the error flow drops it and
  // when the entry retires
  assign owed_clear = absorb_go || absorb || err_start || (i_retire && !o_keep);

  // A CompData that passes the dirty state carries the owed data to the requester,
  // so the data stays owed until that CompData starts
  assign owed_pass_req = effective && i_out.then_compdata && i_out.resp[2] && owed;

  // Contain the line of an entry whose snoop was decided and not answered at expiry,
  // because the caches may have changed the line's state meanwhile, and of an entry
  // that drops data it owes the line. A copy-back that completes through the error
  // flow behind an absorbed line drops its data too.
  assign contain_lost = absorb_go && ((exp_snp && !ev_snp && !i_snp_en) || owed || owed_to_req_r);
  assign contain_error = err_start && copy_back_op;
  assign contain_need = contain_lost || contain_error;

  // Complete through the error flow behind an absorbed line: a chained request
  // woken by the entry ahead of it, or a new request to an absorbed line
  assign err_wake = (state_r == ST_CHAIN) && i_wake && i_wake_err && !absorb_go;
  assign err_new = (state_r == ST_NEW) && i_line_err;
  assign err_start = err_wake || err_new;

  // Nothing left to send or report
  assign quiet = !dbid_pend && !comp_pend && !cdata_pend && !cdata_busy && !rsp_busy &&
      (slc_pend_r == '0) && !alu_wait;

  // Flow complete, with every response sent and the CompAck in. Such an entry only
  // waits for its chain release, its operand free, its containment pass or its
  // retire turn. Its watchdog counts again from the completion, and expires only
  // if these steps take longer than the watchdog limit plus one tick, so an entry
  // that completed expires only if one of them has stalled. It then completes
  // nobody, since its requester has its completion, and absorbs like any other.
  assign flow_done = (state_r == ST_ACTIVE) && !absorb && satisfied && (then_step == THEN_NONE) &&
      quiet && !ack_wait;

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
        if (!i_vb_valid[vb_idx] || i_vb_freed[vb_idx]) begin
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
        end else if (run_then && (then_step == THEN_RESULT || then_step == THEN_REQUEST)) begin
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
      offered_r <= 1'b0;
      kind_r <= PASS_REQUEST;
      lacked_r <= '0;
      lack_rem_r <= '0;
      slc_pend_r <= '0;
      contain_pend_r <= 1'b0;
      owed_r <= 1'b0;
      owed_to_req_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      // Hold owed data until a result pass has written it, the entry absorbs or the
      // error flow drops it
      if (i_alloc) begin
        owed_r <= owe_alloc;
      end else if (owed_clear) begin
        owed_r <= 1'b0;
      end else begin
        owed_r <= owe_take || (owed_r && !owed_written);
      end
      if (i_alloc || owed_clear || cdata_now) begin
        owed_to_req_r <= 1'b0;
      end else if (owed_pass_req) begin
        owed_to_req_r <= 1'b1;
      end

      // Hold the containment request until the tag pipe has taken its pass
      if (i_alloc) begin
        contain_pend_r <= 1'b0;
      end else if (contain_need) begin
        contain_pend_r <= 1'b1;
      end else if (i_contain_taken) begin
        contain_pend_r <= 1'b0;
      end

      // Count SLC accesses still to report. The SLC reports each access once, and an
      // entry is freed only with none left, so the count is not cleared at allocation.
      slc_pend_r <= slc_pend_r + SLC_PEND_W'(i_out_en && i_out.exp_slc) - SLC_PEND_W'(i_slc_en);

      // Set up a new request
      if (i_alloc) begin
        offered_r <= 1'b0;
        kind_r <= PASS_REQUEST;
        lacked_r <= '0;
        lack_rem_r <= '0;
      end else begin

        // Track the offer register and the pass kind
        if (i_accept) begin
          offered_r <= 1'b0;
        end else if (i_offer_load) begin
          offered_r <= 1'b1;
        end
        if (state_r == ST_ACTIVE && run_then && then_step == THEN_RESULT) begin
          kind_r <= PASS_RESULT;
        end else if (state_r == ST_ACTIVE && run_then && then_step == THEN_REQUEST) begin
          kind_r <= PASS_REQUEST;
        end else if (i_out_en && !i_out.vb_wait && i_out.replay) begin
          kind_r <= PASS_REPLAY;
        end else if (effective) begin
          kind_r <= PASS_REQUEST;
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
      end
    end
  end

  // Store the request and the outcome payloads
  ehn_tracker_payload #(
      .ID(ID)
  ) u_payload (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (i_alloc),
      .i_alloc_req    (i_alloc_req),
      .i_effective    (effective),
      .i_out_en       (i_out_en),
      .i_out          (i_out),
      .i_snp_en       (i_snp_en),
      .i_snp_res      (i_snp_res),
      .i_wdata_en     (wdata_hit),
      .i_wdata_res    (i_wdata_res),
      .i_mon_en       (i_mon_en),
      .i_mon_exok     (i_mon_exok),
      .i_alu_en       (i_alu_en),
      .i_alu_derr     (i_alu_derr),
      .i_alu_malformed(i_alu_malformed),
      .i_set_next     (i_set_next),
      .i_next_id      (i_next_id),
      .i_new          (state_r == ST_NEW),
      .i_vb_hit_idx   (i_vb_hit_idx),
      .i_err_flow     (err_flow),
      .i_send_load    (i_send_load),
      .i_line_drop    (i_line_drop),
      .i_kind         (kind_r),
      .i_ev_snp       (ev_snp),
      .i_ev_wdata     (ev_wdata),
      .i_lacked       (lacked_r),
      .i_mon_done     (mon_done),
      .i_alu_done     (alu_done),
      .o_opcode       (opcode),
      .o_addr         (addr),
      .o_src_id       (src_id),
      .o_txn_id       (txn_id),
      .o_class        (req_class),
      .o_qos          (qos),
      .o_exp_ack      (exp_ack),
      .o_stash_nid    (stash_nid),
      .o_has_line     (has_line),
      .o_has_operand  (has_operand),
      .o_sf_lock      (sf_lock),
      .o_slc_lock     (slc_lock),
      .o_line         (line),
      .o_operand      (operand),
      .o_next         (next_id),
      .o_vb_idx       (vb_idx),
      .o_sf_way       (sf_way),
      .o_slc_way      (slc_way),
      .o_pass         (o_pass)
  );

  // Record expected and arrived events
  ehn_tracker_event u_event (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_alloc_req   (i_alloc_req),
      .i_rdata_op    (rdata_op),
      .i_wdata_op    (wdata_op),
      .i_err_start   (err_start),
      .i_absorb_go   (absorb_go),
      .i_absorb_cdata(absorb_cdata),
      .i_effective   (effective),
      .i_out         (i_out),
      .i_run_then    (run_then),
      .i_snp_en      (i_snp_en),
      .i_snp_fwded   (i_snp_res.fwded),
      .i_mem_en      (i_mem_en),
      .i_wdata_en    (wdata_hit),
      .i_mon_en      (i_mon_en),
      .i_alu_en      (i_alu_en),
      .o_err_flow    (err_flow),
      .o_satisfied   (satisfied),
      .o_alu_wait    (alu_wait),
      .o_then        (then_step),
      .o_exp_snp     (exp_snp),
      .o_exp_mem     (exp_mem),
      .o_exp_wdata   (exp_wdata),
      .o_ev_snp      (ev_snp),
      .o_ev_mem      (ev_mem),
      .o_ev_wdata    (ev_wdata),
      .o_mon_done    (mon_done),
      .o_alu_done    (alu_done),
      .o_direct      (direct),
      .o_dwt         (dwt)
  );

  // Follow the line chain, the absorb of an expired entry and its snoop gather
  ehn_tracker_chain u_chain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_alloc_req   (i_alloc_req),
      .i_live        (live),
      .i_in_chain    (state_r == ST_CHAIN),
      .i_set_next    (i_set_next),
      .i_wake        (i_wake),
      .i_wake_err    (i_wake_err),
      .i_retire      (i_retire),
      .i_err_new     (err_new),
      .i_err_wake    (err_wake),
      .i_absorb_go   (absorb_go),
      .i_absorb_clear(i_absorb_clear),
      .i_accept      (i_accept),
      .i_effective   (effective),
      .i_exp_snoop   (i_out.exp_snoop),
      .i_snp_cmd_en  (i_snp_cmd_en),
      .i_snp_en      (i_snp_en),
      .i_close_taken (i_close_taken),
      .o_tail        (tail),
      .o_has_next    (has_next),
      .o_releasing   (releasing),
      .o_released    (released),
      .o_absorb      (absorb),
      .o_cleared     (cleared),
      .o_chained     (chained),
      .o_line_err    (line_err),
      .o_keep        (o_keep),
      .o_chain_err   (o_chain_err),
      .o_absorbing   (o_absorbing),
      .o_snp_open    (snp_open),
      .o_snp_queued  (snp_queued),
      .o_close_want  (o_close_want),
      .o_held        (o_held)
  );

  // Count watchdog ticks while live
  ehn_tracker_wdog u_wdog (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc(i_alloc),
      .i_live (live),
      .i_done  (flow_done),
      .i_retire(i_retire),
      .i_tick  (i_tick),
      .i_limit (i_wdog_limit),
      .i_taken (i_wdog_taken),
      .o_fired (wdog_fired),
      .o_pend  (wdog_pend),
      .o_done  (wdog_done),
      .o_due   (wdog_due)
  );

  // Responses and the data send. An atomic's CompData leaves from its operand line.
  assign send_line = has_operand ? operand : line;

  ehn_tracker_resp #(
      .ID(ID)
  ) u_resp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (i_alloc),
      .i_alloc_req   (i_alloc_req),
      .i_src_id      (src_id),
      .i_txn_id      (txn_id),
      .i_stash_nid   (stash_nid),
      .i_exp_ack     (ack_exp),
      .i_live        (live),
      .i_ack_en      (i_ack_en),
      .i_ack_src     (i_ack_src),
      .i_qos         (qos),
      .i_line        (send_line),
      .i_rdata_op    (rdata_op),
      .i_wdata_op    (wdata_op),
      .i_err_flow    (err_flow),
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
  assign o_tail = tail && live;
  assign o_has_next = has_next;
  assign o_next = next_id;
  assign o_line_addr = line_of(addr);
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
  assign o_resv = (state_r == ST_RES_WAIT ||
                   ((state_r == ST_READY || state_r == ST_PASS || state_r == ST_VB_WAIT) &&
                    kind_r == PASS_REPLAY)) ? lacked_r : '0;
  assign o_class = req_class;
  assign o_has_line = has_line;
  assign o_line = line;
  assign o_sf_lock = sf_lock && live;
  assign o_sf_way = sf_way;
  assign o_slc_lock = slc_lock && live;
  assign o_slc_way = slc_way;

  // Arm a read hit to load its CompData straight from the SLC done, past the arbiter
  assign o_send_armed = (state_r == ST_ACTIVE) && satisfied && (then_step == THEN_COMPDATA) &&
      (slc_pend_r == SLC_PEND_W'(1)) && !cdata_busy && !expired;

  // Retire once the flow is complete. An entry that expired with its flow not yet
  // complete waits to absorb instead, and an absorbing entry waits for its
  // watchdog record to be taken, which another entry's record may hold back. A
  // completed entry whose watchdog is due leaves the pick, so it expires in the
  // next cycle, unless an earlier pick retires it in that cycle.
  assign retire_ok = (state_r == ST_ACTIVE) && (o_keep || (absorb ?
      (cleared && quiet && !chained && !releasing && !snp_open && !snp_queued &&
       !has_operand && !contain_pend_r && !wdog_pend) :
      (flow_done && !releasing && !has_operand && !expired && !contain_pend_r)));
  assign o_retire_ready = retire_ok && !wdog_due;

  // Free the line of an absorbing entry once its completion has left. Late data
  // for the entry then finds no line and is dropped.
  assign o_drop_want = (absorb && quiet && ((has_line && !cleared) || has_operand)) || operand_free;
  assign o_drop_line = has_operand ? operand : line;

  // Free an atomic's operand line through the same port once the flow has decided
  // its completion and nothing is sent from it. The other line is freed at retire.
  assign operand_free = has_operand && !absorb && (state_r == ST_ACTIVE) && satisfied &&
      (then_step == THEN_NONE) && quiet;

  // Busy for the drain: every live entry but an absorbing one that holds no line,
  // no gather, no containment pass and nothing left to send
  assign o_busy = live && !(absorb && released && quiet && !wdog_pend && !has_line &&
                            !has_operand && !snp_open && !snp_queued && !contain_pend_r);
  assign o_contain_want = contain_pend_r;

  // Watchdog report
  assign o_wdog_fire = wdog_pend;
  always_comb begin
    o_wdog_err = '0;
    o_wdog_err.sev = ERR_SEV_UNCORR;
    o_wdog_err.addr = {line_of(addr), LINE_OFF_W'(0)};
    o_wdog_err.info[5:0] = SELF;
    o_wdog_err.info[11:6] = opcode;
    o_wdog_err.info[14:12] = state_r;
    o_wdog_err.info[15] = err_flow;
    o_wdog_err.info[16] = exp_snp && !ev_snp;
    o_wdog_err.info[17] = exp_mem && !ev_mem;
    o_wdog_err.info[18] = exp_wdata && !ev_wdata;
    o_wdog_err.info[19] = ack_wait;
    o_wdog_err.info[20] = cdata_pend || cdata_busy;
    o_wdog_err.info[21] = dbid_pend || comp_pend || rsp_busy;
    o_wdog_err.info[22] = (slc_pend_r != '0);
    o_wdog_err.info[23] = wdog_done;
  end

  // Fields this build does not use
  logic unused_fields;
  assign unused_fields = ^{i_alloc_req, i_out};

  // Assertions
  a_dvm_error_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc && is_dvm_op(i_alloc_req.opcode) |-> i_alloc_req.err != REQ_ERR_NONE)
  else $error("DVMOp allocated outside the error flow");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> state_r == ST_FREE);

  a_outcome_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_en |-> state_r == ST_PASS);

  a_accept_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_accept |-> state_r == ST_NEW || (state_r == ST_READY && offered_r));

  a_retire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> retire_ok);

  a_completed_expiry_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   absorb_go && wdog_done |-> !owe || direct)
  else $error("entry that completed its flow still owed its requester a completion at expiry");

  a_retire_not_expired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_retire && !o_keep |-> !expired || absorb)
  else $error("entry retired in the cycle it was due to absorb");

  a_free_record_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire && !o_keep |-> !wdog_pend)
  else $error("entry retired with its watchdog record not yet reported");

  a_operand_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) has_operand |-> live);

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake |-> state_r == ST_CHAIN || absorb);

  a_absorb_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   live && (absorb || line_err) |-> state_r == ST_ACTIVE);

  a_absorb_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   absorb |-> !o_req_ready && !o_replay_ready && !o_result_ready && !i_out_en);

  a_drop_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_drop |-> o_drop_want);

  a_contain_absorbing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   contain_pend_r |-> live && (absorb || err_flow));

  a_contain_dropped_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) absorb_go && owed |=> contain_pend_r)
  else $error("expired entry dropped data it owes the line without a containment pass");

  a_contain_error_copy_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_start && copy_back_op |=> contain_pend_r)
  else $error("copy-back behind an absorbed line dropped its data without a containment pass");

  a_copy_back_owes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   live && copy_back_op && !err_flow && !absorb && (state_r != ST_ACTIVE) &&
                   (kind_r == PASS_REQUEST) |-> owed_r)
  else $error("copy-back before its first outcome does not owe its data");

  a_owed_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r |-> live && !absorb);

  a_contain_before_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire && !o_keep |-> !contain_pend_r)
  else $error("entry retired before the tag pipe took its containment pass");

  a_owed_to_req_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_to_req_r |-> live && !absorb);

  a_contain_taken_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_contain_taken |-> contain_pend_r);

  a_error_completion_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   absorb_go && owe |-> !cdata_pend && !comp_pend);

endmodule
