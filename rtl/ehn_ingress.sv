// Request ingress and protocol credits

module ehn_ingress
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    // Requests are routed by the slice hash, so the target ID is not checked
    // verilator lint_off UNUSEDSIGNAL
    input node_id_t i_node_id,
    // verilator lint_on UNUSEDSIGNAL
    input logic [3:0] i_slice_idx,
    input logic i_drain_req,
    input logic i_req_valid,
    // Target ID unused, as above
    // verilator lint_off UNUSEDSIGNAL
    input req_flit_t i_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_req_ready,
    output logic o_alloc_valid,
    output trk_alloc_t o_alloc,
    input logic i_retire_valid,
    input qos_class_t i_retire_class,
    output logic o_dvm_alloc_valid,
    output dvm_alloc_t o_dvm_alloc,
    input logic i_dvm_slot_freed,
    input logic i_dvm_rsp_valid,
    input ingress_rsp_t i_dvm_rsp,
    output logic o_dvm_rsp_ready,
    output logic o_rsp_valid,
    output ingress_rsp_t o_rsp,
    input logic i_rsp_ready,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_idle
);

  localparam int CLASSES = QOS_CLASSES;
  localparam int COUNT_W = TRK_ID_W + 1;
  localparam int MARGIN_W = COUNT_W + 1;
  localparam int NEED_W = COUNT_W + 2;
  localparam logic [COUNT_W-1:0] ENTRIES = COUNT_W'(TRK_ENTRIES);

  // Error info layout
  localparam int INFO_TXN_LSB = 0;
  localparam int INFO_SRC_LSB = 8;
  localparam int INFO_OP_LSB = 16;
  localparam int INFO_CAUSE_LSB = 24;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic [NEED_W-1:0] need_t;

  // Decoded request waiting for its credit decision
  typedef struct packed {
    trk_alloc_t alloc;
    logic allow_retry;
    pcrd_type_t pcrd_type;
    logic rn_known;
    logic dvm;
    logic retry_ok;
    logic [QOS_CLASSES-1:0] credit_class;
    logic [QOS_CLASSES-1:0] alloc_class;
  } dec_t;

  // Drain
  logic dvm_live;
  logic drain_hold;

  // Decode
  logic dec_load;
  dec_t dec_nxt;
  logic dec_valid_r;
  dec_t dec_r;

  // Credit decision
  logic resync;
  logic recalc;
  logic recalc_q_r;
  logic credit_ok;
  logic class_typed;
  logic class_may_take;
  logic hold_clear;
  logic trk_req;
  logic no_retry;
  logic no_retry_wait;
  qos_class_t req_class;
  logic owed_may_take;
  logic owed_grant;
  logic slot_free;
  logic new_alloc;
  logic credit_alloc;
  logic retry_want;
  logic grant_want;
  logic retry_fire;
  logic grant_fire;
  logic dec_done;

  // DVM slots and credits
  logic dvm_req;
  logic dvm_credit_alloc;
  logic dvm_new_alloc;
  logic dvm_grant_want;
  logic dvm_retry_want;
  logic dvm_grant_fire;
  logic dvm_retry_fire;
  logic dvm_release;
  rn_idx_t dvm_head;

  // Turns between the class and DVM responses
  logic class_want;
  logic dvm_want;
  logic dvm_turn_r;

  // Entry accounting
  count_t [CLASSES-1:0] occ_r;
  count_t [CLASSES-1:0] occ_nxt;
  count_t [CLASSES-1:0] resv_r;
  count_t [CLASSES-1:0] resv_nxt;
  margin_t [CLASSES-1:0] margin_r;
  margin_t [CLASSES-1:0] margin_nxt;
  count_t free_r;
  count_t free_nxt;
  logic free_any_r;
  logic free_any_nxt;
  logic [CLASSES-1:0] resv_any_r;
  logic [CLASSES-1:0] resv_any_nxt;
  need_t need_r;
  need_t need_nxt;
  need_t need_up;
  need_t need_down;
  need_t need_sum;
  logic [CLASSES-1:0] below;
  logic [CLASSES-1:0] may_take;
  logic [CLASSES-1:0] may_take_r;
  logic [CLASSES-1:0] may_take_nxt;
  logic [CLASSES-1:0] up;
  logic [CLASSES-1:0] down;
  logic up_valid;
  qos_class_t up_class;
  logic need_dec;
  logic need_inc;
  logic [CLASSES-1:0] margin_sign;
  logic floors_full_r;
  logic [CLASSES-1:0] floor_zero_r;
  logic [CLASSES-1:0] holds_none;

  // Owed credits
  logic [CLASSES-1:0] queued;
  logic [CLASSES-1:0] ahead;
  logic [CLASSES-1:0] eligible;
  qos_class_t grant_class;
  rn_idx_t grant_rn;

  // RSP slots: the one presented and a spare behind it
  logic rsp_push;
  ingress_rsp_t rsp_push_data;
  logic rsp_valid_r;
  ingress_rsp_t rsp_r;
  logic spare_valid_r;
  ingress_rsp_t spare_r;

  // RSP merge with the DVM unit
  logic own_ready;
  logic pick_dvm;
  logic pick_hold_r;
  logic pick_dvm_r;
  logic merge_turn_r;

  // Error log
  logic err_valid_r;
  err_rpt_t err_r;

  // Map a requester index to its node ID
  function automatic node_id_t rn_node(input node_id_t rnf_base, input node_id_t rni_base,
                                       input rn_idx_t rn);
    if (rn < RN_IDX_W'(NUM_RNF)) begin
      return rnf_base + NODE_ID_W'(rn);
    end
    return rni_base + NODE_ID_W'(rn - RN_IDX_W'(NUM_RNF));
  endfunction

  // Entries a class still needs to reach its floor
  function automatic need_t deficit(input margin_t margin);
    return margin[MARGIN_W-1] ? '0 : need_t'(unsigned'(margin));
  endfunction

  // Decode and check the request
  ehn_ingress_decode u_decode (
      .i_cfg        (i_cfg),
      .i_slice_idx  (i_slice_idx),
      .i_req        (i_req),
      .o_alloc      (dec_nxt.alloc),
      .o_allow_retry(dec_nxt.allow_retry),
      .o_pcrd_type  (dec_nxt.pcrd_type),
      .o_rn_known   (dec_nxt.rn_known),
      .o_dvm        (dec_nxt.dvm)
  );

  // Decode ahead what the credit decision needs, so that the allocation valid
  // is a few gates from registers. A credit class is set only for a tracker
  // request that carries a class credit.
  assign dec_nxt.retry_ok = dec_nxt.allow_retry && dec_nxt.rn_known;

  for (genvar c = 0; c < CLASSES; c++) begin : g_dec_class
    assign dec_nxt.credit_class[c] = !dec_nxt.dvm && !dec_nxt.allow_retry && dec_nxt.rn_known &&
        (dec_nxt.pcrd_type == pcrd_type_t'(c));
    assign dec_nxt.alloc_class[c] = (dec_nxt.alloc.qos_class == qos_class_t'(c));
  end

  // Hold requests and class grants during a drain only while no DVM slot is live.
  // A participant may hold its Sync answer until its own requests complete, so
  // they are served as outside a drain until the slots are free.
  assign drain_hold = i_drain_req && !dvm_live;

  // Take a request while the decode register is free or being emptied. The
  // reset is read directly, because a register would still show ready in the
  // first cycle of a synchronous reset.
  assign o_req_ready = i_rst_n && !drain_hold && (!dec_valid_r || dec_done);
  assign dec_load = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else if (dec_load) begin
      dec_valid_r <= 1'b1;
    end else if (dec_done) begin
      dec_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_load) begin
      dec_r <= dec_nxt;
    end
  end

  // Recompute the class margins while drained, because the floors may change then
  assign recalc = drain_hold && !dec_valid_r;
  assign resync = recalc || recalc_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recalc_q_r <= 1'b0;
    end else begin
      recalc_q_r <= recalc;
    end
  end

  // Decide which classes may take a free entry. The decision is registered
  // from the next counts, which keeps the compares off the grant path.
  always_comb begin
    need_sum = '0;
    for (int c = 0; c < CLASSES; c++) begin
      need_sum = need_sum + deficit(margin_r[c]);
    end
  end

  // Decide for each entry event this cycle can bring (none, or one for class 0
  // to 3), and pick by the event last, because the event is known late
  localparam int EVENTS = CLASSES + 1;

  logic [ EVENTS-1:0][CLASSES-1:0] may_take_if;
  logic [CLASSES-1:0][CLASSES-1:0] may_take_if_up;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      below[c] = (margin_r[c] > margin_t'(0));
      margin_sign[c] = margin_r[c][MARGIN_W-1];
      holds_none[c] = floors_full_r && floor_zero_r[c] && (margin_r[c] == '0);
    end
  end

  // Note floors that add up to the whole tracker. A class of floor zero would
  // then never be served, so it may take an entry while it holds none.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floors_full_r <= 1'b0;
      floor_zero_r  <= '0;
    end else begin
      floors_full_r <= (need_t'(i_cfg.floor[0]) + need_t'(i_cfg.floor[1]) + need_t'(i_cfg.floor[2]) +
                        need_t'(i_cfg.floor[3])) >= need_t'(TRK_ENTRIES);
      for (int c = 0; c < CLASSES; c++) begin
        floor_zero_r[c] <= (i_cfg.floor[c] == '0);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      logic [CLASSES-1:0] hyp_up;
      count_t hyp_free;
      need_t hyp_need;
      margin_t hyp_margin;
      logic hyp_dec;
      logic hyp_inc;
      hyp_up = '0;
      if (e < CLASSES) begin
        hyp_up[e] = 1'b1;
      end
      hyp_free = free_r - count_t'(e < CLASSES) + count_t'(i_retire_valid);
      hyp_dec = |(hyp_up & ~down & below);
      hyp_inc = |(down & ~hyp_up & ~margin_sign);
      hyp_need = resync ? (need_sum + need_t'(hyp_inc)) :
          (need_r - need_t'(hyp_dec) + need_t'(hyp_inc));
      for (int c = 0; c < CLASSES; c++) begin
        if (recalc) begin
          hyp_margin = margin_t'(i_cfg.floor[c]) - margin_t'(occ_r[c]) - margin_t'(resv_r[c]) +
              margin_t'(down[c]);
        end else begin
          hyp_margin = margin_r[c] - margin_t'(hyp_up[c]) + margin_t'(down[c]);
        end
        may_take_if[e][c] = (hyp_free != '0) &&
            ((hyp_margin > margin_t'(0)) || (need_t'(hyp_free) > hyp_need) ||
             (floors_full_r && floor_zero_r[c] && (hyp_margin == '0)));
      end
    end
  end

  assign may_take_if_up = may_take_if[CLASSES-1:0];
  assign may_take_nxt   = up_valid ? may_take_if_up[up_class] : may_take_if[CLASSES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      may_take_r <= '1;
    end else begin
      may_take_r <= may_take_nxt;
    end
  end

  assign may_take = may_take_r;

  // Grant the oldest owed credit in reach whose class may take an entry. A
  // credit behind one that may not be passed again is out of reach.
  assign eligible = queued & may_take;
  assign owed_may_take = |eligible;
  assign owed_grant = |(ahead & may_take);

  // Send one RetryAck or PCrdGrant per cycle, grants first. A slot is free while
  // the spare is empty, so that the tracker's ready does not reach the owed counters.
  assign slot_free = !spare_valid_r;
  assign grant_want = owed_grant && slot_free && !drain_hold && !resync && !no_retry_wait;

  // Decide the request in the decode register. A legal DVMOp goes to the DVM
  // slots, and every other request, an illegal DVMOp included, to the tracker.
  // Only the four class types are class credits.
  assign trk_req = !dec_r.dvm;
  assign class_typed = !dec_r.pcrd_type[2];
  assign credit_ok = |(dec_r.credit_class & resv_any_r);
  assign req_class = credit_ok ? dec_r.pcrd_type[1:0] : dec_r.alloc.qos_class;
  assign no_retry = !credit_ok && !dec_r.retry_ok;
  assign no_retry_wait = dec_valid_r && trk_req && no_retry;
  assign credit_alloc = dec_valid_r && !resync && credit_ok;

  // Check the request's own class, which is the class of every new request
  assign class_may_take = |(dec_r.alloc_class & may_take);
  assign hold_clear = drain_hold ? !owed_may_take : !owed_grant;

  // A request that cannot be retried (an unknown source, or AllowRetry = 0 with no
  // reserved entry) takes the next free entry ahead of grants. Holding it behind
  // the floors would block the credited requests queued behind it for good.
  assign new_alloc = dec_valid_r && trk_req && !resync && !credit_ok &&
      (dec_r.retry_ok ? (hold_clear && class_may_take) : free_any_r);
  // Grants stop during a drain, so a request that would wait for them is retried
  // instead, and the drain can complete with credits still owed. While an older
  // credit holds the grants back, a request is accepted or retried by its own
  // class alone, because the held class may need a request queued behind this
  // one to free its entries.
  assign retry_want = dec_valid_r && trk_req && !resync && !credit_ok && !no_retry && slot_free &&
      (drain_hold ? (owed_may_take || !class_may_take) : (!owed_grant && !class_may_take));

  // Decide a legal DVMOp by the DVM slots and their credits
  assign dvm_req = dec_valid_r && dec_r.dvm;

  ehn_ingress_dvm u_dvm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_drain_req     (i_drain_req),
      .i_req_valid     (dvm_req),
      .i_allow_retry   (dec_r.allow_retry),
      .i_pcrd_type     (dec_r.pcrd_type),
      .i_rn            (dec_r.alloc.rn),
      .i_rsp_free      (slot_free),
      .i_release_credit(dvm_release),
      .i_slot_freed    (i_dvm_slot_freed),
      .o_credit_alloc  (dvm_credit_alloc),
      .o_new_alloc     (dvm_new_alloc),
      .o_grant_want    (dvm_grant_want),
      .o_retry_want    (dvm_retry_want),
      .i_grant_fire    (dvm_grant_fire),
      .i_retry_fire    (dvm_retry_fire),
      .o_grant_rn      (dvm_head),
      .o_slot_live     (dvm_live)
  );

  // Share the response slot between the class and DVM sides, taking turns when both want it
  assign class_want = grant_want || retry_want;
  assign dvm_want = dvm_grant_want || dvm_retry_want;
  assign grant_fire = grant_want && !(dvm_want && dvm_turn_r);
  assign retry_fire = retry_want && !(dvm_want && dvm_turn_r);
  assign dvm_grant_fire = dvm_grant_want && !(class_want && !dvm_turn_r);
  assign dvm_retry_fire = dvm_retry_want && !(class_want && !dvm_turn_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvm_turn_r <= 1'b0;
    end else if (class_want && dvm_want) begin
      dvm_turn_r <= !dvm_turn_r;
    end
  end

  assign dec_done = credit_alloc || new_alloc || retry_fire || dvm_credit_alloc || dvm_new_alloc ||
      dvm_retry_fire;

  always_comb begin
    o_alloc = dec_r.alloc;
    o_alloc.with_credit = credit_ok;
    o_alloc.qos_class = req_class;
  end

  assign o_alloc_valid = credit_alloc || new_alloc;

  // Hand a legal DVMOp to its slot
  assign o_dvm_alloc_valid = dvm_credit_alloc || dvm_new_alloc;

  always_comb begin
    o_dvm_alloc.src_id = dec_r.alloc.src_id;
    o_dvm_alloc.txn_id = dec_r.alloc.txn_id;
    o_dvm_alloc.rn = dec_r.alloc.rn;
    o_dvm_alloc.is_rnf = dec_r.alloc.is_rnf;
    o_dvm_alloc.qos = dec_r.alloc.qos;
    o_dvm_alloc.part1 = dec_r.alloc.addr[ADDR_W-1:DVM_TYPE_LSB];
  end

  // An illegal DVMOp sent with a DVM credit, after the DVM mode changed in a
  // drain, returns the slot reserved for it
  assign dvm_release = o_alloc_valid && (dec_r.alloc.opcode == REQ_DVM_OP) &&
      !dec_r.allow_retry && (dec_r.pcrd_type == PCRD_DVM);

  // Count entries and reservations per class
  assign up_valid = grant_fire || new_alloc;
  assign up_class = grant_fire ? grant_class : req_class;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      up[c]   = up_valid && (up_class == qos_class_t'(c));
      down[c] = i_retire_valid && (i_retire_class == qos_class_t'(c));
    end
  end

  assign need_dec  = |(up & ~down & below);

  // Step the need by a choice among its values one up and one down
  assign need_up   = need_r + 1'b1;
  assign need_down = need_r - 1'b1;

  always_comb begin
    need_inc = 1'b0;
    for (int c = 0; c < CLASSES; c++) begin
      if (down[c] && !up[c] && !margin_r[c][MARGIN_W-1]) begin
        need_inc = 1'b1;
      end
    end
  end

  // Step the entry and reservation counts by a choice among their values one up
  // and one down, each added from the registers alone, so the late decisions
  // only drive the select and no carry chain follows them
  logic [CLASSES-1:0] occ_inc;
  logic [CLASSES-1:0] resv_inc;
  logic [CLASSES-1:0] resv_dec;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      occ_inc[c]  = (new_alloc || credit_alloc) && (req_class == qos_class_t'(c));
      resv_inc[c] = grant_fire && (grant_class == qos_class_t'(c));
      resv_dec[c] = credit_alloc && (req_class == qos_class_t'(c));
      occ_nxt[c]  = occ_r[c];
      resv_nxt[c] = resv_r[c];
      if (occ_inc[c] && !down[c]) begin
        occ_nxt[c] = occ_r[c] + 1'b1;
      end else if (down[c] && !occ_inc[c]) begin
        occ_nxt[c] = occ_r[c] - 1'b1;
      end
      if (resv_inc[c] && !resv_dec[c]) begin
        resv_nxt[c] = resv_r[c] + 1'b1;
      end else if (resv_dec[c] && !resv_inc[c]) begin
        resv_nxt[c] = resv_r[c] - 1'b1;
      end
      if (recalc) begin
        margin_nxt[c] = margin_t'(i_cfg.floor[c]) - margin_t'(occ_r[c]) - margin_t'(resv_r[c]) +
            margin_t'(down[c]);
      end else begin
        margin_nxt[c] = margin_r[c] - margin_t'(up[c]) + margin_t'(down[c]);
      end
    end
    free_nxt = free_r - count_t'(up_valid) + count_t'(i_retire_valid);
    if (resync) begin
      need_nxt = need_sum + need_t'(need_inc);
    end else if (need_dec && !need_inc) begin
      need_nxt = need_down;
    end else if (need_inc && !need_dec) begin
      need_nxt = need_up;
    end else begin
      need_nxt = need_r;
    end
  end

  // Flag the nonzero counts for the credit decision, each from the count
  // register and the step taken
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      if (resv_inc[c] && !resv_dec[c]) begin
        resv_any_nxt[c] = 1'b1;
      end else if (resv_dec[c] && !resv_inc[c]) begin
        resv_any_nxt[c] = (resv_r[c] != count_t'(1));
      end else begin
        resv_any_nxt[c] = (resv_r[c] != '0);
      end
    end
    if (i_retire_valid && !up_valid) begin
      free_any_nxt = 1'b1;
    end else if (up_valid && !i_retire_valid) begin
      free_any_nxt = (free_r != count_t'(1));
    end else begin
      free_any_nxt = (free_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
      resv_r <= '0;
      resv_any_r <= '0;
      margin_r <= '0;
      free_r <= ENTRIES;
      free_any_r <= 1'b1;
      need_r <= '0;
    end else begin
      occ_r <= occ_nxt;
      resv_r <= resv_nxt;
      resv_any_r <= resv_any_nxt;
      margin_r <= margin_nxt;
      free_r <= free_nxt;
      free_any_r <= free_any_nxt;
      need_r <= need_nxt;
    end
  end

  // Queue one row per owed credit. Two rows per requester keep the order of
  // RetryAck while each requester holds up to three requests the full tracker refused.
  ehn_ingress_owed #(
      .CLASSES(CLASSES),
      .DEPTH  (2 * NUM_RN)
  ) u_owed (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_retry      (retry_fire),
      .i_retry_rn   (dec_r.alloc.rn),
      .i_retry_class(req_class),
      .i_may_take   (may_take),
      .o_queued     (queued),
      .o_ahead      (ahead),
      .o_grant_rn   (grant_rn),
      .o_grant_class(grant_class),
      .i_grant      (grant_fire)
  );

  // Form RetryAck or PCrdGrant
  assign rsp_push = grant_fire || retry_fire || dvm_grant_fire || dvm_retry_fire;

  always_comb begin
    rsp_push_data = '0;
    if (grant_fire) begin
      rsp_push_data.opcode = RSP_PCRD_GRANT;
      rsp_push_data.tgt_id = rn_node(i_cfg.rnf_base, i_cfg.rni_base, grant_rn);
      rsp_push_data.pcrd_type = {1'b0, grant_class};
    end else if (dvm_grant_fire) begin
      rsp_push_data.opcode = RSP_PCRD_GRANT;
      rsp_push_data.tgt_id = rn_node(i_cfg.rnf_base, i_cfg.rni_base, dvm_head);
      rsp_push_data.pcrd_type = PCRD_DVM;
    end else begin
      rsp_push_data.opcode = RSP_RETRY_ACK;
      rsp_push_data.tgt_id = dec_r.alloc.src_id;
      rsp_push_data.txn_id = dec_r.alloc.txn_id;
      rsp_push_data.pcrd_type = dvm_retry_fire ? PCRD_DVM : {1'b0, req_class};
    end
  end

  // Hold each response until the tracker takes it, in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      rsp_valid_r   <= (rsp_valid_r && !own_ready) || spare_valid_r || rsp_push;
      spare_valid_r <= rsp_valid_r && !own_ready && (spare_valid_r || rsp_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rsp_valid_r || own_ready) begin
      rsp_r <= spare_valid_r ? spare_r : rsp_push_data;
    end
    if (rsp_push) begin
      spare_r <= rsp_push_data;
    end
  end

  // Offer the DVM unit's DBIDResp and Comp and the own responses in turn. A
  // response offered and not taken stays offered until it is taken.
  assign pick_dvm = pick_hold_r ? pick_dvm_r : (i_dvm_rsp_valid && (!rsp_valid_r || merge_turn_r));
  assign own_ready = i_rsp_ready && !pick_dvm;
  assign o_dvm_rsp_ready = i_rsp_ready && pick_dvm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_hold_r  <= 1'b0;
      pick_dvm_r   <= 1'b0;
      merge_turn_r <= 1'b0;
    end else begin
      pick_hold_r <= o_rsp_valid && !i_rsp_ready;
      pick_dvm_r  <= pick_dvm;
      if (rsp_valid_r && i_dvm_rsp_valid && i_rsp_ready) begin
        merge_turn_r <= !pick_dvm;
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r || i_dvm_rsp_valid;
  assign o_rsp = pick_dvm ? i_dvm_rsp : rsp_r;

  // Log each error-flow request once, when it takes its entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= o_alloc_valid && (dec_r.alloc.err != REQ_ERR_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_alloc_valid) begin
      err_r.sev <= ERR_SEV_UNCORR;
      err_r.addr <= dec_r.alloc.addr;
      err_r.info <= '0;
      err_r.info[INFO_TXN_LSB+:TXN_ID_W] <= dec_r.alloc.txn_id;
      err_r.info[INFO_SRC_LSB+:NODE_ID_W] <= dec_r.alloc.src_id;
      err_r.info[INFO_OP_LSB+:6] <= dec_r.alloc.opcode;
      err_r.info[INFO_CAUSE_LSB+:2] <= dec_r.alloc.err;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Owed credits and reservations survive a drain
  assign o_idle = !dec_valid_r && !rsp_valid_r && !err_valid_r;

  // Assertions
  logic rsp_stall;

  // An illegal DVMOp may carry a DVM credit granted before the DVM mode changed
  a_credit_has_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dec_valid_r && trk_req && !dec_r.allow_retry && dec_r.rn_known &&
                   !(dec_r.alloc.opcode == REQ_DVM_OP && dec_r.pcrd_type == PCRD_DVM) |->
                   class_typed && resv_r[dec_r.pcrd_type[1:0]] != '0)
  else $error("request without retry permission holds no reserved entry");

  a_free_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_any_r == (free_r != '0));

  a_alloc_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_alloc |-> free_r != '0);

  a_one_entry_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_fire && new_alloc));

  a_one_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_fire, retry_fire, dvm_grant_fire, dvm_retry_fire}
  ));

  a_dvm_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dvm_rsp_valid && !o_dvm_rsp_ready |=> i_dvm_rsp_valid && $stable(
      i_dvm_rsp
  ))
  else $error("DVM response withdrawn or changed before it was taken");

  assign rsp_stall = o_rsp_valid && !i_rsp_ready;

  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_stall |=> o_rsp_valid);

  a_rsp_hold_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_stall |=> $stable(o_rsp));

  a_spare_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> rsp_valid_r);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> !spare_valid_r);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(free_r) + 32'(occ_r[0]) + 32'(occ_r[1]) + 32'(occ_r[2]) + 32'(occ_r[3])
                   + 32'(resv_r[0]) + 32'(resv_r[1]) + 32'(resv_r[2]) + 32'(resv_r[3])
                   == TRK_ENTRIES);

  // The floor flags lag a floor write in a drain by a cycle
  a_may_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      floor_zero_r
  ) && $stable(
      floors_full_r
  ) |-> may_take_r ==
      ((free_r == '0) ? '0 : (below | holds_none | {CLASSES{need_t'(free_r) > need_r}})));

  a_need_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !resync |-> need_r == need_sum);

  a_retire_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_retire_valid |-> occ_r[i_retire_class] != '0);

  a_no_take_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_hold |-> !dec_load);

  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready)
  else $error("request port ready in reset");

  for (genvar c = 0; c < CLASSES; c++) begin : g_assert
    a_resv_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) resv_any_r[c] == (resv_r[c] != '0));

    a_margin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !resync |-> margin_r[c] == margin_t'(i_cfg.floor[c]) - margin_t'(occ_r[c])
                     - margin_t'(resv_r[c]));
  end

endmodule
