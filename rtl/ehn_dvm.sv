// DVM slots

module ehn_dvm
  import ehn_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  node_id_t     i_node_id,
    input  cfg_t         i_cfg,
    input  logic         i_alloc_valid,
    input  dvm_alloc_t   i_alloc,
    output logic         o_slot_freed,
    output logic         o_rsp_valid,
    output ingress_rsp_t o_rsp,
    input  logic         i_rsp_ready,
    input  logic         i_rsp_valid,
    input  rsp_flit_t    i_rsp,
    input  logic         i_dat_valid,
    input  dat_flit_t    i_dat,
    input  logic         i_snp_valid,
    input  snp_flit_t    i_snp,
    output logic         o_snp_ready,
    output logic         o_txsnp_valid,
    output snp_flit_t    o_txsnp,
    input  logic         i_txsnp_ready,
    output logic         o_err_valid,
    output err_rpt_t     o_err,
    output logic         o_idle
);

  localparam int TICK_W = 8;
  localparam int WDOG_W = 12;
  localparam int PTR_W = DVM_SLOT_W + 1;
  localparam int TYPE_W = 3;

  // Slot phases
  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_BEAT   = 3'd1,
    SLOT_READY  = 3'd2,
    SLOT_CAST   = 3'd3,
    SLOT_GATHER = 3'd4,
    SLOT_DONE   = 3'd5
  } slot_phase_e;

  // DVM record causes
  typedef enum logic [3:0] {
    CAUSE_EXPIRED   = 4'd1,
    CAUSE_STRAY     = 4'd2,
    CAUSE_STRAY_DAT = 4'd3,
    CAUSE_BAD       = 4'd4,
    CAUSE_POISON    = 4'd5,
    CAUSE_RESERVED  = 4'd6
  } cause_e;

  // Report sources into the record
  localparam int RPT_EXPIRY = 0;
  localparam int RPT_DAT = 1;
  localparam int RPT_RSP = 2;
  localparam int RPT_SOURCES = 3;

  typedef logic [NUM_RN-1:0] rn_vec_t;
  typedef logic [DVM_SLOTS-1:0] slot_mask_t;
  typedef logic [DVM_SLOT_W-1:0] slot_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [DVM_ID_W-1:0] id_t;

  // Lowest set bit of a target mask
  function automatic rn_idx_t first_index(input rn_vec_t mask);
    rn_idx_t index;
    index = '0;
    for (int i = NUM_RN - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = RN_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // First set slot in ring order from a start slot
  function automatic slot_t first_from(input slot_mask_t mask, input slot_t start);
    slot_t index;
    index = start;
    for (int k = DVM_SLOTS - 1; k >= 0; k--) begin
      if (mask[start+slot_t'(k)]) begin
        index = start + slot_t'(k);
      end
    end
    return index;
  endfunction

  // Node ID of a target: caching requesters first, then I/O requesters
  function automatic node_id_t node_of(input rn_idx_t index, input node_id_t rnf_base,
                                       input node_id_t rni_base);
    if (32'(index) < NUM_RNF) begin
      return rnf_base + NODE_ID_W'(index);
    end
    return rni_base + NODE_ID_W'(index - RN_IDX_W'(NUM_RNF));
  endfunction

  // One-hot target bit of a node, zero for a node that is no requester
  function automatic rn_vec_t target_of(input node_id_t node, input node_id_t rnf_base,
                                        input node_id_t rni_base);
    node_id_t rnf_offset;
    node_id_t rni_offset;
    rn_vec_t  target;
    rnf_offset = node - rnf_base;
    rni_offset = node - rni_base;
    target = '0;
    if (32'(rnf_offset) < NUM_RNF) begin
      target[RN_IDX_W'(rnf_offset[RNF_IDX_W-1:0])] = 1'b1;
    end else if (32'(rni_offset) < NUM_RNI) begin
      target[RN_IDX_W'(NUM_RNF)+RN_IDX_W'(rni_offset[RN_IDX_W-3:0])] = 1'b1;
    end
    return target;
  endfunction

  function automatic txn_id_t slot_id(input logic gen, input slot_t slot);
    return TXN_DVM_BASE + TXN_ID_W'({gen, slot});
  endfunction

  // Slot state
  slot_phase_e [DVM_SLOTS-1:0] phase_r;
  slot_phase_e [DVM_SLOTS-1:0] phase_nxt;
  slot_mask_t gen_r;
  slot_mask_t gen_nxt;
  node_id_t [DVM_SLOTS-1:0] src_r;
  rn_idx_t [DVM_SLOTS-1:0] rn_r;
  rn_idx_t [DVM_SLOTS-1:0] first_r;
  txn_id_t [DVM_SLOTS-1:0] txn_r;
  logic [DVM_SLOTS-1:0][QOS_W-1:0] qos_r;
  logic [DVM_SLOTS-1:0][DVM_PART_W-1:0] part1_r;
  logic [DVM_SLOTS-1:0][DVM_PART_W-1:0] part2_r;
  rn_vec_t [DVM_SLOTS-1:0] waiting_r;
  rn_vec_t [DVM_SLOTS-1:0] waiting_nxt;
  slot_mask_t no_target_r;
  slot_mask_t cast_r;
  slot_mask_t cast_nxt;
  slot_mask_t nderr_r;
  slot_mask_t nderr_nxt;
  slot_mask_t derr_r;
  slot_mask_t derr_nxt;
  slot_mask_t dbid_due_r;
  slot_mask_t dbid_due_nxt;
  slot_mask_t comp_due_r;
  slot_mask_t comp_due_nxt;
  slot_mask_t report_r;
  slot_mask_t report_nxt;
  logic report_valid_r;
  slot_t report_slot_r;
  logic [DVM_SLOTS-1:0][WDOG_W-1:0] wdog_r;
  logic [DVM_SLOTS-1:0][WDOG_W-1:0] wdog_nxt;

  // Notes of expired uses, by slot ID: targets that still owe an answer, and
  // requesters that still owe a data beat
  rn_vec_t [DVM_IDS-1:0] note_rsp_r;
  rn_vec_t [DVM_IDS-1:0] note_rsp_nxt;
  rn_vec_t [DVM_IDS-1:0] note_dat_r;
  rn_vec_t [DVM_IDS-1:0] note_dat_nxt;

  // Ring pointers, each with a wrap bit
  ptr_t head_r;
  ptr_t tail_r;
  ptr_t bcast_r;
  slot_t head;
  slot_t tail;
  slot_t cand;

  assign head = head_r[DVM_SLOT_W-1:0];
  assign tail = tail_r[DVM_SLOT_W-1:0];
  assign cand = bcast_r[DVM_SLOT_W-1:0];

  // Targets of a new operation: every participant but its requester
  rn_vec_t alloc_targets;

  assign alloc_targets = {i_cfg.dvm_rnd_mask, i_cfg.dvm_rnf_mask} & ~(rn_vec_t'(1) << i_alloc.rn);

  // Watchdog tick every 256 cycles
  logic [TICK_W-1:0] tick_count_r;
  logic tick;
  slot_mask_t expire;

  assign tick = &tick_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
    end
  end

  // Compare each count with the limit as it is written, to keep the compare off
  // the broadcast start
  slot_mask_t limit_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_hit_r <= '0;
    end else begin
      for (int s = 0; s < DVM_SLOTS; s++) begin
        limit_hit_r[s] <= i_cfg.wdog_limit != '0 && wdog_nxt[s] >= i_cfg.wdog_limit;
      end
    end
  end

  // Expire an unfinished slot in the cycle after the tick that brings it to the
  // limit. A slot whose last answer is in is finishing and does not expire.
  always_comb begin
    for (int s = 0; s < DVM_SLOTS; s++) begin
      expire[s] = (phase_r[s] inside {SLOT_BEAT, SLOT_READY, SLOT_CAST, SLOT_GATHER}) &&
          !(phase_r[s] == SLOT_GATHER && waiting_r[s] == '0) && limit_hit_r[s];
    end
  end

  // Data beat, checked at the port. A beat from a requester noted under its ID
  // is the late beat of an expired use.
  slot_t   beat_slot;
  id_t     beat_id;
  rn_vec_t beat_source;
  logic    beat_noted;
  logic    beat_fits;
  logic    beat_hit;
  logic    beat_reserved;
  logic    beat_poison;

  assign beat_slot = i_dat.txn_id[DVM_SLOT_W-1:0];
  assign beat_id = i_dat.txn_id[DVM_ID_W-1:0];
  assign beat_source = target_of(i_dat.src_id, i_cfg.rnf_base, i_cfg.rni_base);
  assign beat_noted = i_dat_valid && (note_dat_r[beat_id] & beat_source) != '0;
  assign beat_fits = i_dat_valid && phase_r[beat_slot] == SLOT_BEAT &&
      gen_r[beat_slot] == i_dat.txn_id[DVM_SLOT_W] && i_dat.src_id == src_r[beat_slot] &&
      !beat_noted;
  assign beat_hit = beat_fits && !expire[beat_slot];
  assign beat_reserved = part1_r[beat_slot][TYPE_W-1:0] > DVM_SYNC;
  assign beat_poison = i_dat.poison[0];

  // Answers: register the flit with its target bit, its decoded slot ID, and
  // whether that target had both parts when the answer arrived
  logic rsp_valid_r;
  rsp_flit_t rsp_r;
  rn_vec_t rsp_target_r;
  rn_vec_t rsp_target;
  logic [DVM_IDS-1:0] rsp_id_onehot_r;
  logic rsp_got_r;
  logic rsp_got;
  slot_t arrive_slot;
  rn_vec_t cast_got;
  rn_vec_t cast_todo;

  assign rsp_target = target_of(i_rsp.src_id, i_cfg.rnf_base, i_cfg.rni_base);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
    end
  end

  assign arrive_slot = i_rsp.txn_id[DVM_SLOT_W-1:0];
  assign rsp_got = phase_r[arrive_slot] == SLOT_GATHER ||
      (phase_r[arrive_slot] == SLOT_CAST && (cast_got & rsp_target) != '0);

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      rsp_r <= i_rsp;
      rsp_target_r <= rsp_target;
      rsp_id_onehot_r <= DVM_IDS'(1) << i_rsp.txn_id[DVM_ID_W-1:0];
      rsp_got_r <= rsp_got;
    end
  end

  // Count an answer from a target that has both parts and has not answered,
  // unless the target is noted under the answer's ID. Each slot and each ID
  // checks the answer on its own, so the slot update never waits on a mux by
  // the answer's ID.
  rn_vec_t    answer_note;
  rn_vec_t    answer_clear;
  slot_mask_t answer_fits;
  slot_mask_t answer_slot_hit;
  logic       answer_hit;
  logic       answer_good;

  always_comb begin
    answer_note = '0;
    for (int i = 0; i < DVM_IDS; i++) begin
      if (rsp_id_onehot_r[i]) begin
        answer_note = answer_note | note_rsp_r[i];
      end
    end
  end

  // Clear only the answer's own target bit, as the target is one-hot
  assign answer_clear = rsp_target_r & ~answer_note;

  always_comb begin
    for (int s = 0; s < DVM_SLOTS; s++) begin
      answer_fits[s] = rsp_valid_r && rsp_got_r && rsp_id_onehot_r[{gen_r[s], slot_t'(s)}] &&
          (phase_r[s] inside {SLOT_CAST, SLOT_GATHER}) && !expire[s];
      answer_slot_hit[s] = answer_fits[s] && (waiting_r[s] & answer_clear) != '0;
    end
  end

  assign answer_hit = answer_slot_hit != '0;
  assign answer_good = rsp_r.opcode == RSP_SNP_RESP && rsp_r.resp == RESP_I &&
      rsp_r.resp_err == RESP_ERR_OK;

  // Broadcast the next slot in ring order once its beat is in. A Sync waits
  // until every older slot has finished.
  logic  cand_live;
  logic  cand_sync;
  logic  older_done;
  logic  skip;
  logic  start;
  logic  cast_busy;
  logic  cast_finish;
  logic  cast_stop;
  slot_t cast_slot_r;
  slot_t dist_cand;

  assign cand_live = bcast_r != tail_r;
  assign cand_sync = part1_r[cand][TYPE_W-1:0] == DVM_SYNC;
  assign dist_cand = cand - head;

  always_comb begin
    older_done = 1'b1;
    for (int s = 0; s < DVM_SLOTS; s++) begin
      if (slot_t'(slot_t'(s) - head) < dist_cand && phase_r[s] != SLOT_DONE) begin
        older_done = 1'b0;
      end
    end
  end

  assign skip = cand_live && phase_r[cand] == SLOT_DONE;
  assign start = cand_live && phase_r[cand] == SLOT_READY && !limit_hit_r[cand] &&
      (!cast_busy || cast_finish) && (!cand_sync || older_done);
  assign cast_stop = phase_r[cast_slot_r] == SLOT_DONE || expire[cast_slot_r];

  ehn_dvm_cast u_cast (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_node_id      (i_node_id),
      .i_rnf_base     (i_cfg.rnf_base),
      .i_rni_base     (i_cfg.rni_base),
      .i_start        (start),
      .i_start_id     (slot_id(gen_r[cand], cand)),
      .i_start_src    (src_r[cand]),
      .i_start_qos    (qos_r[cand]),
      .i_start_part1  (part1_r[cand]),
      .i_start_part2  (part2_r[cand]),
      .i_start_targets(waiting_r[cand]),
      .i_start_first  (first_r[cand]),
      .i_stop         (cast_stop),
      .o_busy         (cast_busy),
      .o_finish       (cast_finish),
      .o_got          (cast_got),
      .o_todo         (cast_todo),
      .i_snp_valid    (i_snp_valid),
      .i_snp          (i_snp),
      .o_snp_ready    (o_snp_ready),
      .o_txsnp_valid  (o_txsnp_valid),
      .o_txsnp        (o_txsnp),
      .i_txsnp_ready  (i_txsnp_ready)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cast_slot_r <= '0;
    end else if (start) begin
      cast_slot_r <= cand;
    end
  end

  // Outbound DBIDResp and Comp, oldest slot first, from a register. A DBIDResp
  // goes straight from the allocation when nothing else waits.
  logic rsp_out_valid_r;
  ingress_rsp_t rsp_out_r;
  slot_t rsp_out_slot_r;
  logic rsp_load;
  slot_mask_t rsp_due;
  slot_t rsp_slot;
  logic rsp_bypass;

  assign rsp_load = !rsp_out_valid_r || i_rsp_ready;
  assign rsp_due = dbid_due_r | comp_due_r;
  assign rsp_slot = first_from(rsp_due, head);
  assign rsp_bypass = rsp_load && rsp_due == '0 && i_alloc_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_out_valid_r <= 1'b0;
    end else if (rsp_load) begin
      rsp_out_valid_r <= (rsp_due != '0) || i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load) begin
      rsp_out_r <= '0;
      if (rsp_due != '0) begin
        rsp_out_slot_r   <= rsp_slot;
        rsp_out_r.tgt_id <= src_r[rsp_slot];
        rsp_out_r.txn_id <= txn_r[rsp_slot];
        rsp_out_r.dbid   <= slot_id(gen_r[rsp_slot], rsp_slot);
        if (dbid_due_r[rsp_slot]) begin
          rsp_out_r.opcode <= RSP_DBID_RESP;
        end else begin
          rsp_out_r.opcode <= RSP_COMP;
          rsp_out_r.resp_err <= derr_r[rsp_slot] ? RESP_ERR_DERR :
              nderr_r[rsp_slot] ? RESP_ERR_NDERR : RESP_ERR_OK;
        end
      end else begin
        rsp_out_slot_r   <= tail;
        rsp_out_r.opcode <= RSP_DBID_RESP;
        rsp_out_r.tgt_id <= i_alloc.src_id;
        rsp_out_r.txn_id <= i_alloc.txn_id;
        rsp_out_r.dbid   <= slot_id(!gen_r[tail], tail);
      end
    end
  end

  assign o_rsp_valid = rsp_out_valid_r;
  assign o_rsp = rsp_out_r;

  // Free the oldest slot once it has finished, sent its Comp and been reported,
  // and the broadcast has moved past it
  logic free;
  logic slot_freed_r;

  assign free = head_r != tail_r && phase_r[head] == SLOT_DONE && !dbid_due_r[head] &&
      !comp_due_r[head] && !report_r[head] && !(report_valid_r && report_slot_r == head) &&
      !(rsp_out_valid_r && rsp_out_slot_r == head) &&
      bcast_r != head_r && !(cast_busy && cast_slot_r == head);

  // Expiry reports, oldest slot first
  slot_t report_slot;

  assign report_slot = first_from(report_r, head);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
      report_slot_r  <= '0;
    end else begin
      report_valid_r <= report_r != '0;
      report_slot_r  <= report_slot;
    end
  end

  // Slot updates. Later steps of the list take precedence.
  always_comb begin
    phase_nxt = phase_r;
    gen_nxt = gen_r;
    waiting_nxt = waiting_r;
    cast_nxt = cast_r;
    nderr_nxt = nderr_r;
    derr_nxt = derr_r;
    dbid_due_nxt = dbid_due_r;
    comp_due_nxt = comp_due_r;
    report_nxt = report_r;
    wdog_nxt = wdog_r;

    // Count ticks
    for (int s = 0; s < DVM_SLOTS; s++) begin
      if (tick && phase_r[s] != SLOT_FREE && wdog_r[s] != '1) begin
        wdog_nxt[s] = wdog_r[s] + 1'b1;
      end
    end

    // Take the data beat
    if (beat_hit) begin
      if (beat_reserved) begin
        phase_nxt[beat_slot] = SLOT_DONE;
        comp_due_nxt[beat_slot] = 1'b1;
        nderr_nxt[beat_slot] = 1'b1;
      end else if (beat_poison) begin
        phase_nxt[beat_slot] = SLOT_DONE;
        comp_due_nxt[beat_slot] = 1'b1;
        derr_nxt[beat_slot] = 1'b1;
      end else if (no_target_r[beat_slot]) begin
        phase_nxt[beat_slot] = SLOT_DONE;
        comp_due_nxt[beat_slot] = 1'b1;
      end else begin
        phase_nxt[beat_slot] = SLOT_READY;
      end
    end

    // Start and end a broadcast
    if (start) begin
      phase_nxt[cand] = SLOT_CAST;
      cast_nxt[cand]  = 1'b1;
    end
    if (cast_finish && phase_r[cast_slot_r] == SLOT_CAST) begin
      phase_nxt[cast_slot_r] = SLOT_GATHER;
    end

    // Count answers, and finish once every target has answered. A slot that
    // fits the answer clears the target bit without checking that it was set,
    // as clearing a clear bit changes nothing.
    for (int s = 0; s < DVM_SLOTS; s++) begin
      if (answer_fits[s]) begin
        waiting_nxt[s] = waiting_r[s] & ~answer_clear;
      end
      if (answer_slot_hit[s] && !answer_good) begin
        nderr_nxt[s] = 1'b1;
      end
    end
    for (int s = 0; s < DVM_SLOTS; s++) begin
      if (phase_r[s] == SLOT_GATHER && waiting_r[s] == '0) begin
        phase_nxt[s] = SLOT_DONE;
        comp_due_nxt[s] = 1'b1;
      end
    end

    // Expire
    for (int s = 0; s < DVM_SLOTS; s++) begin
      if (expire[s]) begin
        phase_nxt[s] = SLOT_DONE;
        comp_due_nxt[s] = 1'b1;
        nderr_nxt[s] = 1'b1;
        report_nxt[s] = 1'b1;
      end
    end
    if (report_r != '0) begin
      report_nxt[report_slot] = 1'b0;
    end

    // Send
    if (rsp_load && rsp_due != '0) begin
      if (dbid_due_r[rsp_slot]) begin
        dbid_due_nxt[rsp_slot] = 1'b0;
      end else begin
        comp_due_nxt[rsp_slot] = 1'b0;
      end
    end

    // Free and allocate
    if (free) begin
      phase_nxt[head] = SLOT_FREE;
    end
    if (i_alloc_valid) begin
      phase_nxt[tail] = SLOT_BEAT;
      gen_nxt[tail] = !gen_r[tail];
      waiting_nxt[tail] = alloc_targets;
      cast_nxt[tail] = 1'b0;
      nderr_nxt[tail] = 1'b0;
      derr_nxt[tail] = 1'b0;
      dbid_due_nxt[tail] = !rsp_bypass;
      comp_due_nxt[tail] = 1'b0;
      report_nxt[tail] = 1'b0;
      wdog_nxt[tail] = '0;
    end
  end

  // Note what an expiring use is still owed: the targets that were sent part 1
  // and have not answered, or the requester's beat. An answer that fits the use
  // in the cycle of expiry is owed no more. A noted message clears its note.
  // Both are worked out bit by bit, as the answer's target is one-hot, which
  // keeps the wide answer checks off the note registers.
  always_comb begin
    note_rsp_nxt = note_rsp_r;
    note_dat_nxt = note_dat_r;

    // Clear on the late message
    for (int i = 0; i < DVM_IDS; i++) begin
      if (rsp_valid_r && rsp_id_onehot_r[i]) begin
        note_rsp_nxt[i] = note_rsp_r[i] & ~rsp_target_r;
      end
    end
    if (i_dat_valid) begin
      note_dat_nxt[beat_id] = note_dat_r[beat_id] & ~beat_source;
    end

    // Set on expiry
    for (int s = 0; s < DVM_SLOTS; s++) begin
      rn_vec_t owed;
      id_t id;
      id   = {gen_r[s], slot_t'(s)};
      owed = waiting_r[s];
      if (cast_busy && cast_slot_r == slot_t'(s)) begin
        owed = owed & ~cast_todo;
      end
      if (rsp_valid_r && rsp_got_r && rsp_id_onehot_r[id]) begin
        owed = owed & ~(rsp_target_r & ~note_rsp_r[id]);
      end
      if (expire[s] && (phase_r[s] inside {SLOT_CAST, SLOT_GATHER})) begin
        note_rsp_nxt[id] = note_rsp_nxt[id] | owed;
      end
      if (expire[s] && phase_r[s] == SLOT_BEAT && !(beat_fits && beat_slot == slot_t'(s))) begin
        note_dat_nxt[id] = note_dat_nxt[id] | (rn_vec_t'(1) << rn_r[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_rsp_r <= '0;
      note_dat_r <= '0;
    end else begin
      note_rsp_r <= note_rsp_nxt;
      note_dat_r <= note_dat_nxt;
    end
  end

  // The generation bit starts at 1, so a slot's first use after reset has
  // generation 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '{default: SLOT_FREE};
      gen_r <= '1;
      cast_r <= '0;
      nderr_r <= '0;
      derr_r <= '0;
      dbid_due_r <= '0;
      comp_due_r <= '0;
      report_r <= '0;
      wdog_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      bcast_r <= '0;
      slot_freed_r <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      gen_r <= gen_nxt;
      cast_r <= cast_nxt;
      nderr_r <= nderr_nxt;
      derr_r <= derr_nxt;
      dbid_due_r <= dbid_due_nxt;
      comp_due_r <= comp_due_nxt;
      report_r <= report_nxt;
      wdog_r <= wdog_nxt;
      head_r <= head_r + ptr_t'(free);
      tail_r <= tail_r + ptr_t'(i_alloc_valid);
      bcast_r <= bcast_r + ptr_t'(start || skip);
      slot_freed_r <= free;
    end
  end

  // Slot payload
  always_ff @(posedge i_clk) begin
    waiting_r <= waiting_nxt;
    if (i_alloc_valid) begin
      src_r[tail] <= i_alloc.src_id;
      rn_r[tail] <= i_alloc.rn;
      first_r[tail] <= first_index(alloc_targets);
      txn_r[tail] <= i_alloc.txn_id;
      qos_r[tail] <= i_alloc.qos;
      part1_r[tail] <= i_alloc.part1;
      no_target_r[tail] <= alloc_targets == '0;
    end
    if (beat_hit) begin
      part2_r[beat_slot] <= i_dat.data[DVM_PART_W-1:0];
    end
  end

  assign o_slot_freed = slot_freed_r;

  // Error reports: expiry, data beats and answers, one register each
  logic [RPT_SOURCES-1:0] rpt_valid_r;
  err_rpt_t [RPT_SOURCES-1:0] rpt_r;
  rn_vec_t report_waiting;
  node_id_t report_missing;

  assign report_waiting = waiting_r[report_slot_r];
  assign report_missing = (cast_r[report_slot_r] && report_waiting != '0) ? node_of(
      first_index(report_waiting), i_cfg.rnf_base, i_cfg.rni_base
  ) : src_r[report_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_valid_r <= '0;
    end else begin
      rpt_valid_r[RPT_EXPIRY] <= report_valid_r;
      rpt_valid_r[RPT_DAT] <= i_dat_valid && (!beat_hit || beat_reserved || beat_poison);
      rpt_valid_r[RPT_RSP] <= rsp_valid_r && (!answer_hit || !answer_good);
    end
  end

  always_ff @(posedge i_clk) begin
    rpt_r[RPT_EXPIRY].sev <= ERR_SEV_UNCORR;
    rpt_r[RPT_EXPIRY].addr <= {part1_r[report_slot_r], DVM_TYPE_LSB'(0)};
    rpt_r[RPT_EXPIRY].info <= {
      CAUSE_EXPIRED,
      4'b0,
      1'b0,
      report_missing,
      slot_id(gen_r[report_slot_r], report_slot_r),
      1'b0,
      src_r[report_slot_r]
    };

    rpt_r[RPT_DAT].sev <= ERR_SEV_UNCORR;
    if (beat_hit) begin
      rpt_r[RPT_DAT].addr <= {part1_r[beat_slot], DVM_TYPE_LSB'(0)};
      rpt_r[RPT_DAT].info <= {
        beat_reserved ? CAUSE_RESERVED : CAUSE_POISON,
        4'b0,
        1'b0,
        NODE_ID_W'(0),
        slot_id(gen_r[beat_slot], beat_slot),
        1'b0,
        src_r[beat_slot]
      };
    end else begin
      rpt_r[RPT_DAT].addr <= '0;
      rpt_r[RPT_DAT].info <= {
        CAUSE_STRAY_DAT, i_dat.opcode, 1'b0, i_dat.src_id, i_dat.txn_id, 8'b0
      };
    end

    rpt_r[RPT_RSP].sev <= ERR_SEV_UNCORR;
    rpt_r[RPT_RSP].addr <= '0;
    rpt_r[RPT_RSP].info <= {
      answer_hit ? CAUSE_BAD : CAUSE_STRAY,
      rsp_r.opcode,
      1'b0,
      rsp_r.src_id,
      rsp_r.txn_id,
      3'b0,
      rsp_r.resp_err,
      rsp_r.resp
    };
  end

  // Take reports that arise together in turn
  ehn_err_merge #(
      .N(RPT_SOURCES)
  ) u_err_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rpt_valid_r),
      .i_rpt  (rpt_r),
      .o_valid(o_err_valid),
      .o_rpt  (o_err)
  );

  assign o_idle = head_r == tail_r && !cast_busy && !rsp_out_valid_r && !rsp_valid_r &&
      !slot_freed_r && !report_valid_r && rpt_valid_r == '0 && !o_err_valid;

  // Configuration fields that the unit does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  logic unused_flits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg = ^{i_cfg.region, i_cfg.hash_check_en, i_cfg.floor, i_cfg.policy, i_cfg.way_mask,
                        i_cfg.group_of, i_cfg.dct_en, i_cfg.dmt_en, i_cfg.dwt_en, i_cfg.stash_en,
                        i_cfg.bcast_all, i_cfg.poison_mode_err, i_cfg.scrub_en, i_cfg.scrub_interval,
                        i_cfg.dvm_en, i_alloc.is_rnf};
  assign unused_flits = ^{i_dat.qos, i_dat.tgt_id, i_dat.txn_id[TXN_ID_W-1:DVM_ID_W], i_dat.home_nid,
                          i_dat.resp_err, i_dat.resp, i_dat.dbid, i_dat.data_id, i_dat.poison[GRANS_PER_BEAT-1:1],
                          i_dat.be, i_dat.data[DATA_W-1:DVM_PART_W], rsp_r.qos, rsp_r.tgt_id,
                          rsp_r.fwd_state, rsp_r.data_pull, rsp_r.dbid, rsp_r.pcrd_type};

  // Assertions
  slot_mask_t in_ring;

  always_comb begin
    for (int s = 0; s < DVM_SLOTS; s++) begin
      in_ring[s] = ptr_t'(slot_t'(slot_t'(s) - head)) < ptr_t'(tail_r - head_r);
    end
  end

  // Every slot older than the one in broadcast has finished, when that one is a Sync
  logic sync_in_cast;
  logic sync_older_open;

  always_comb begin
    sync_in_cast = 1'b0;
    sync_older_open = 1'b0;
    for (int s = 0; s < DVM_SLOTS; s++) begin
      if (phase_r[s] == SLOT_CAST && part1_r[s][TYPE_W-1:0] == DVM_SYNC) begin
        sync_in_cast = 1'b1;
        for (int o = 0; o < DVM_SLOTS; o++) begin
          if (slot_t'(slot_t'(o) - head) < slot_t'(slot_t'(s) - head) && phase_r[o] != SLOT_DONE) begin
            sync_older_open = 1'b1;
          end
        end
      end
    end
  end

  a_alloc_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc_valid |-> phase_r[tail] == SLOT_FREE && ptr_t'(tail_r - head_r) < PTR_W'(DVM_SLOTS))
  else $error("DVM slot allocated with no free slot");

  a_ring_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_t'(tail_r - head_r) <= PTR_W'(DVM_SLOTS) &&
                   ptr_t'(bcast_r - head_r) <= ptr_t'(tail_r - head_r))
  else $error("DVM ring pointers out of order");

  for (genvar s = 0; s < DVM_SLOTS; s++) begin : g_slot
    a_live_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r[s] != SLOT_FREE) == in_ring[s])
    else $error("DVM slot %0d live outside the ring, or free inside it", s);

    a_answer_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     phase_r[s] != SLOT_FREE && !(i_alloc_valid && tail == slot_t'(s)) |->
                     (waiting_nxt[s] & ~waiting_r[s]) == '0 && $countones(
        waiting_r[s] & ~waiting_nxt[s]
    ) <= 1)
    else $error("DVM slot %0d counted an answer twice, or more than one in a cycle", s);

    a_done_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     phase_r[s] == SLOT_DONE |=> phase_r[s] inside {SLOT_DONE, SLOT_FREE})
    else $error("DVM slot %0d left the finished phase before it was freed", s);
  end

  a_free_oldest_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   free |-> phase_r[head] == SLOT_DONE && !comp_due_r[head])
  else $error("DVM slot freed before it finished and sent Comp");

  a_one_cast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {phase_r[3] == SLOT_CAST, phase_r[2] == SLOT_CAST, phase_r[1] == SLOT_CAST, phase_r[0] == SLOT_CAST}
  ) <= 1)
  else $error("two DVM slots in broadcast");

  a_sync_after_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sync_in_cast |-> !sync_older_open)
  else $error("Sync broadcast while an older DVM slot was unfinished");

  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ))
  else $error("DVM response changed before it was taken");

  a_dat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dat_valid |-> i_dat.txn_id[TXN_ID_W-1:DVM_ID_W] == TXN_DVM_BASE[TXN_ID_W-1:DVM_ID_W])
  else $error("data beat outside the DVM range reached the DVM slots");

  a_rsp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rsp_valid |-> i_rsp.txn_id[TXN_ID_W-1:DVM_ID_W] == TXN_DVM_BASE[TXN_ID_W-1:DVM_ID_W])
  else $error("answer outside the DVM range reached the DVM slots");

  // The slot checks above rely on both of these
  a_answer_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rsp_valid_r |-> (rsp_target_r & (rsp_target_r - 1'b1)) == '0 &&
                   rsp_id_onehot_r == DVM_IDS'(1) << rsp_r.txn_id[DVM_ID_W-1:0])
  else $error("DVM answer decode differs from its flit, or names more than one target");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc_valid, i_rsp_ready, i_rsp_valid, i_dat_valid, i_snp_valid, i_txsnp_ready}
  ));

endmodule
