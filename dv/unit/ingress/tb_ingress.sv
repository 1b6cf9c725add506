// Ingress testbench: reset behaviour, request outcomes, class and DVM credits

module tb_ingress;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;
  localparam int RESET_GAP = 1500;
  localparam int DRAIN_GAP = 1250;
  localparam int DRAIN_START = 500;
  localparam int PRELUDE = 150;
  localparam int DRAIN_SETTLE = 8;
  localparam int DVM_PERCENT = 12;
  localparam int DVM_FEW_PERCENT = 2;
  localparam int PRELUDE_DVM_PERCENT = 40;
  localparam int DRAIN_DVM_PERCENT = 25;
  localparam int GRANT_WAIT_MAX = 12;
  localparam int ROOMY_FREE = 5;
  localparam int ROOMY_CYCLES = 8;
  localparam int EPILOGUE = 6000;
  localparam node_id_t RNF_BASE = 7'h00;
  localparam node_id_t RNI_BASE = 7'h30;
  localparam addr_t UNMAPPED_BIT = addr_t'(1) << (ADDR_W - 1);

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic drain_req;
  logic req_valid;
  req_flit_t req;
  logic req_ready;
  logic alloc_valid;
  trk_alloc_t alloc;
  logic retire_valid;
  qos_class_t retire_class;
  logic dvm_alloc_valid;
  dvm_alloc_t dvm_alloc;
  logic dvm_slot_freed;
  logic dvm_rsp_valid;
  ingress_rsp_t dvm_rsp;
  logic dvm_rsp_ready;
  logic rsp_valid;
  ingress_rsp_t rsp;
  logic rsp_ready;
  logic err_valid;
  err_rpt_t err;
  logic idle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_ingress u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_node_id        (NODE_ID_W'(7'h7f)),
      .i_slice_idx      (4'd0),
      .i_drain_req      (drain_req),
      .i_req_valid      (req_valid),
      .i_req            (req),
      .o_req_ready      (req_ready),
      .o_alloc_valid    (alloc_valid),
      .o_alloc          (alloc),
      .i_retire_valid   (retire_valid),
      .i_retire_class   (retire_class),
      .o_dvm_alloc_valid(dvm_alloc_valid),
      .o_dvm_alloc      (dvm_alloc),
      .i_dvm_slot_freed (dvm_slot_freed),
      .i_dvm_rsp_valid  (dvm_rsp_valid),
      .i_dvm_rsp        (dvm_rsp),
      .o_dvm_rsp_ready  (dvm_rsp_ready),
      .o_rsp_valid      (rsp_valid),
      .o_rsp            (rsp),
      .i_rsp_ready      (rsp_ready),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_idle           (idle)
  );

  // Request that was taken and still owes its outcome
  typedef struct {
    req_flit_t flit;
    int requester;
    req_err_e err;
    logic dvm;
  } taken_t;

  int checks;
  int errors;
  int credits[NUM_RN][QOS_CLASSES];
  int dvm_credits[NUM_RN];
  int unsigned txn_next[NUM_RN];
  taken_t taken[$];
  int unsigned retire_due[$];
  qos_class_t retire_of[$];
  req_err_e err_due;
  addr_t err_addr_due;
  logic err_expected;

  // Class credit model: one element per owed credit, in order of RetryAck.
  // Past the owed-credit queue the order is free, so the check then only asks
  // that the credit was owed, until every owed credit has been granted.
  typedef struct {
    int requester;
    int qos_class;
  } owed_t;
  owed_t class_owed[$];
  logic class_spilled;
  int class_spills;

  // DVM credit model: one element per owed DVM credit in order of RetryAck,
  // owed counts per requester, and reservations granted and not yet used
  int dvm_queue[$];
  logic dvm_spilled;
  int dvm_spills;
  int dvm_owed[NUM_RN];
  int dvm_resv_seen;

  // DVM slot model: free cycle of each live slot, in allocation order
  int unsigned slot_free_at[$];

  // Drain model. A slot counts as live from the cycle after ingress gives it
  // until the cycle its free is driven, as ingress sees the slot count.
  int drain_left;
  int live_slots;
  logic held;
  logic last_held;
  int own_since_drain;
  int own_since_held;
  int drain_old;
  int held_old;
  int grant_wait;
  int grant_wait_max;
  int roomy_cycles;

  // Decode stage model: the request taken last, until its outcome is seen
  logic decode_busy;
  node_id_t decode_src;
  txn_id_t decode_txn;
  logic credited_due;
  node_id_t credited_src;
  txn_id_t credited_txn;

  // DVM unit responses offered to ingress, and those still to come out
  ingress_rsp_t dvm_offer;
  logic dvm_offering;
  txn_id_t dvm_rsp_next;
  txn_id_t dvm_rsp_due[$];
  int dvm_rsp_wait;

  int accepted;
  int allocs;
  int retries;
  int grants;
  int logged;
  int resets;
  int reset_cycles;
  int first_cycle_takes;
  int dvm_sent;
  int dvm_slots_taken;
  int dvm_retries;
  int dvm_grants;
  int dvm_credited;
  int dvm_illegal;
  int dvm_returned;
  int dvm_rsps;
  int drains;
  int slots_live_max;
  int drains_live;
  int drains_class_owed;
  int drains_dvm_owed;
  int drains_dvm_decode;
  int drains_freed;
  int live_takes;
  int live_grants;
  int drain_dvm_retries;
  int drain_dvm_free_retries;
  int drain_credited_slots;
  int held_cycles;
  int live_cycles;

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_ingress: %s", what);
    end
  endfunction

  function automatic node_id_t node_of(input int r);
    return (r < NUM_RNF) ? RNF_BASE + NODE_ID_W'(r) : RNI_BASE + NODE_ID_W'(r - NUM_RNF);
  endfunction

  function automatic int requester_of(input node_id_t node);
    for (int r = 0; r < NUM_RN; r++) begin
      if (node_of(r) == node) return r;
    end
    return -1;
  endfunction

  // Find the taken request with this source and TxnID, or -1
  function automatic int find_taken(input node_id_t src, input txn_id_t txn);
    foreach (taken[i]) begin
      if (taken[i].flit.src_id == src && taken[i].flit.txn_id == txn) return i;
    end
    return -1;
  endfunction

  // A DVMOp is legal from a caching requester, or from an I/O requester with
  // its RN-D bit, while DVM is on, and without ExpCompAck
  function automatic logic dvm_legal(input int requester, input req_flit_t flit);
    if (!cfg.dvm_en || flit.exp_comp_ack) return 1'b0;
    if (requester < NUM_RNF) return 1'b1;
    return cfg.dvm_rnd_mask[requester-NUM_RNF];
  endfunction

  // Forget everything the design loses in reset
  task automatic restart();
    foreach (credits[r, c]) credits[r][c] = 0;
    foreach (dvm_credits[r]) dvm_credits[r] = 0;
    foreach (dvm_owed[r]) dvm_owed[r] = 0;
    class_owed.delete();
    class_spilled = 1'b0;
    dvm_queue.delete();
    dvm_spilled = 1'b0;
    dvm_resv_seen = 0;
    slot_free_at.delete();
    decode_busy = 1'b0;
    credited_due = 1'b0;
    grant_wait = 0;
    roomy_cycles = 0;
    taken.delete();
    retire_due.delete();
    retire_of.delete();
    err_expected = 1'b0;
    dvm_offering = 1'b0;
    dvm_rsp_due.delete();
  endtask

  // Draw a request. Most are mapped read requests; some are unmapped, and
  // some are ReadShared without ExpCompAck, which is illegal. The given share
  // are DVMOps, legal or not by their source and the DVM registers.
  task automatic draw_request(input int dvm_percent, output int requester);
    qos_class_t request_class;
    logic have_credit;
    logic dvm;
    int kind;
    requester = $urandom_range(NUM_RN - 1);
    request_class = qos_class_t'($urandom_range(QOS_CLASSES - 1));
    have_credit = (credits[requester][request_class] > 0) && ($urandom_range(1) == 0);
    dvm = ($urandom_range(99) < dvm_percent);
    kind = $urandom_range(99);

    // Send half the DVMOps from a requester that holds a DVM credit, if any does
    if (dvm && $urandom_range(1) == 0) begin
      int first;
      first = $urandom_range(NUM_RN - 1);
      for (int i = 0; i < NUM_RN; i++) begin
        if (dvm_credits[(first+i)%NUM_RN] > 0) begin
          requester = (first + i) % NUM_RN;
          break;
        end
      end
    end

    req = '0;
    req.src_id = node_of(requester);
    req.txn_id = TXN_ID_W'(txn_next[requester]);
    txn_next[requester]++;
    req.opcode = REQ_READ_NO_SNP;
    req.size = 3'd6;
    req.addr = addr_t'({$urandom, $urandom}) & ~addr_t'(63) & ~UNMAPPED_BIT;
    req.qos = {request_class, 2'b00};
    req.allow_retry = !have_credit;
    req.pcrd_type = have_credit ? pcrd_type_t'(request_class) : '0;
    if (dvm) begin
      // The address carries payload, unmapped or not
      req.opcode = REQ_DVM_OP;
      req.addr = addr_t'({$urandom, $urandom});
      req.size = '0;
      req.exp_comp_ack = ($urandom_range(49) == 0);
      req.allow_retry = 1'b1;
      req.pcrd_type = '0;
      if (dvm_credits[requester] > 0 && $urandom_range(3) != 0) begin
        req.allow_retry = 1'b0;
        req.pcrd_type = PCRD_DVM;
      end
    end else if (kind < 5) begin
      req.addr = req.addr | UNMAPPED_BIT;
    end else if (kind < 8 && requester < NUM_RNF) begin
      req.opcode = REQ_READ_SHARED;
    end
  endtask

  // Error class the specification gives the request, from its fields alone
  function automatic req_err_e expected_err(input int requester, input req_flit_t flit);
    if (flit.opcode == REQ_DVM_OP) return dvm_legal(requester, flit) ? REQ_ERR_NONE : REQ_ERR_ILLEGAL;
    if (flit.opcode == REQ_READ_SHARED && !flit.exp_comp_ack) return REQ_ERR_ILLEGAL;
    if ((flit.addr & UNMAPPED_BIT) != '0) return REQ_ERR_UNMAPPED;
    return REQ_ERR_NONE;
  endfunction

  // Draw the DVM registers that hold until the next reset or drain
  task automatic draw_dvm_mode(input logic enable);
    cfg.dvm_en = enable;
    cfg.dvm_rnf_mask = $urandom;
    cfg.dvm_rnd_mask = NUM_RNI'($urandom);
  endtask

  initial begin
    int unsigned now;
    int req_percent;
    int hold;
    int requester;
    int reset_left;
    int drain_age;
    int dvm_percent;
    int dvm_base;
    int dvm_prelude;
    int free_seen;
    logic decided;
    logic class_granted;
    logic after_reset;
    logic last_reset;
    logic in_reset;
    logic in_drain;
    logic prelude;
    logic live;
    logic took;
    logic mode_changed;

    cfg = '0;
    cfg.region[0].valid = 1'b1;
    cfg.region[0].base = '0;
    cfg.region[0].mask = UNMAPPED_BIT;
    cfg.rnf_base = RNF_BASE;
    cfg.rni_base = RNI_BASE;
    draw_dvm_mode(1'b1);
    checks = 0;
    errors = 0;
    accepted = 0;
    allocs = 0;
    retries = 0;
    grants = 0;
    logged = 0;
    resets = 0;
    reset_cycles = 0;
    first_cycle_takes = 0;
    dvm_sent = 0;
    dvm_slots_taken = 0;
    dvm_retries = 0;
    dvm_grants = 0;
    dvm_credited = 0;
    dvm_illegal = 0;
    dvm_returned = 0;
    dvm_rsps = 0;
    drains = 0;
    slots_live_max = 0;
    drains_live = 0;
    drains_class_owed = 0;
    drains_dvm_owed = 0;
    drains_dvm_decode = 0;
    drains_freed = 0;
    live_takes = 0;
    live_grants = 0;
    drain_dvm_retries = 0;
    drain_dvm_free_retries = 0;
    drain_credited_slots = 0;
    held_cycles = 0;
    live_cycles = 0;
    grant_wait_max = 0;
    class_spills = 0;
    dvm_spills = 0;
    dvm_rsp_next = '0;
    dvm_rsp_wait = 0;
    foreach (txn_next[r]) txn_next[r] = $urandom_range(255);
    now = 0;
    req_percent = 50;
    hold = 100;
    dvm_base = DVM_PERCENT;
    dvm_prelude = PRELUDE_DVM_PERCENT;
    reset_left = 4;
    drain_age = 0;
    drain_left = 0;
    held = 1'b0;
    took = 1'b0;
    after_reset = 1'b0;
    last_reset = 1'b0;
    mode_changed = 1'b0;
    resets = 1;
    rst_n = 1'b0;
    drain_req = 1'b0;
    req_valid = 1'b0;
    req = '0;
    retire_valid = 1'b0;
    retire_class = '0;
    rsp_ready = 1'b0;
    dvm_slot_freed = 1'b0;
    dvm_rsp_valid = 1'b0;
    dvm_rsp = '0;
    restart();
    $display("tb_ingress: %0d cycles, %0d requesters, %0d DVM slots, a reset every %0d cycles, a drain every %0d",
             CYCLES, NUM_RN, DVM_SLOTS, RESET_GAP, DRAIN_GAP);

    for (int cycle = 0; cycle < CYCLES + EPILOGUE; cycle++) begin
      logic epilogue;
      @(negedge clk);
      now++;
      epilogue = (cycle >= CYCLES);

      if (cycle % 1000 == 0) begin
        req_percent = 20 + 20 * $urandom_range(4);
        hold = 20 + 60 * $urandom_range(3);
        dvm_base = ($urandom_range(2) == 0) ? DVM_FEW_PERCENT : DVM_PERCENT;
        $display("tb_ingress: cycle %0d, request %0d%%, hold %0d, %0d taken, %0d RetryAcks, %0d PCrdGrants, %0d DVM slots taken",
                 cycle, req_percent, hold, accepted, retries, grants, dvm_slots_taken);
      end

      // Reset in mid-traffic for one to three cycles, with new DVM registers
      if (!epilogue && cycle % RESET_GAP == RESET_GAP - 1) begin
        reset_left = $urandom_range(1, 3);
        resets++;
        draw_dvm_mode($urandom_range(4) != 0);
      end
      after_reset = last_reset;
      in_reset = (reset_left > 0);
      rst_n = !in_reset;
      if (in_reset) begin
        reset_left--;
        restart();
      end
      last_reset = in_reset && (reset_left == 0);

      // Drain now and then, short or long, until a reset clears the request.
      // Before each drain, send more requests, and most times more DVMOps, so
      // that the drain meets live slots, owed credits and a DVMOp in the
      // decode stage. With few DVMOps the drain may meet free slots and no
      // owed DVM credit instead.
      prelude = !epilogue && (cycle % DRAIN_GAP >= DRAIN_START - PRELUDE) &&
          (cycle % DRAIN_GAP < DRAIN_START);
      if (prelude && cycle % DRAIN_GAP == DRAIN_START - PRELUDE) begin
        if ($urandom_range(1) == 0) hold = 200;
        dvm_prelude = ($urandom_range(1) == 0) ? DVM_FEW_PERCENT : PRELUDE_DVM_PERCENT;
      end
      if (in_reset || epilogue) begin
        drain_left = 0;
      end else if (!after_reset && cycle % DRAIN_GAP == DRAIN_START) begin
        drain_left = ($urandom_range(1) == 0) ? $urandom_range(40, 120) : $urandom_range(200, 700);
      end
      in_drain = (drain_left > 0);
      if (in_drain) drain_left--;
      drain_age = in_drain ? drain_age + 1 : 0;
      drain_req = in_drain;
      if (epilogue && cycle == CYCLES) begin
        draw_dvm_mode(1'b1);
        cfg.dvm_rnd_mask = '1;
      end

      // A requester sends. A request is kept valid through every reset, drawn
      // again in each reset cycle because its credits are gone, and is sent
      // in the first cycle after the reset. In the last stretch, only DVM
      // credits are used. A request is held until the cycle after it was taken.
      dvm_percent = prelude ? dvm_prelude : in_drain ? DRAIN_DVM_PERCENT : dvm_base;
      if (prelude && cycle % DRAIN_GAP >= DRAIN_START - 2) dvm_percent = 100;
      if (in_reset) begin
        draw_request(dvm_base, requester);
        req_valid = 1'b1;
      end else if (after_reset) begin
        req_valid = 1'b1;
      end else if (!req_valid || took) begin
        req_valid = 1'b0;
        if (epilogue) begin
          for (int r = 0; r < NUM_RN && !req_valid; r++) begin
            if (dvm_credits[r] > 0) begin
              requester = r;
              req = '0;
              req.src_id = node_of(r);
              req.txn_id = TXN_ID_W'(txn_next[r]);
              txn_next[r]++;
              req.opcode = REQ_DVM_OP;
              req.allow_retry = 1'b0;
              req.pcrd_type = PCRD_DVM;
              req_valid = 1'b1;
            end
          end
        end else if (dvm_percent == 100 || $urandom_range(99) < (prelude ? 90 : req_percent)) begin
          draw_request(dvm_percent, requester);
          req_valid = 1'b1;
        end
      end

      // The tracker retires entries some time after it took them
      retire_valid = 1'b0;
      retire_class = '0;
      if (!in_reset && retire_due.size() > 0 && retire_due[0] <= now) begin
        void'(retire_due.pop_front());
        retire_valid = 1'b1;
        retire_class = retire_of.pop_front();
      end

      // Note whether ingress must hold the link and the class grants, in a drain
      // with every slot free. Once ingress is idle there, the DVM registers may change.
      live_slots = slot_free_at.size();
      last_held = held;
      held = in_drain && (live_slots == 0);
      live = in_drain && (live_slots > 0);
      if (drain_age == 1) begin
        drains++;
        mode_changed = 1'b0;
        own_since_drain = 0;
        if (live) drains_live++;
        if (class_owed.size() > 0) drains_class_owed++;
        if (dvm_queue.size() > 0) drains_dvm_owed++;
        if (took && taken.size() > 0 && taken[$].dvm) drains_dvm_decode++;
      end
      if (held && !last_held) begin
        own_since_held = 0;
        if (drain_age > 1) drains_freed++;
      end
      if (held && idle && !mode_changed && drain_age > DRAIN_SETTLE) begin
        draw_dvm_mode(drains % 3 != 0);
        mode_changed = 1'b1;
      end

      // The DVM unit frees its oldest slot when due, one a cycle
      dvm_slot_freed = 1'b0;
      if (!in_reset && slot_free_at.size() > 0 && slot_free_at[0] <= now) begin
        void'(slot_free_at.pop_front());
        dvm_slot_freed = 1'b1;
      end

      // The DVM unit offers DBIDResp and Comp now and then, held until taken
      if (in_reset) begin
        dvm_offering = 1'b0;
      end else if (!dvm_offering && $urandom_range(99) < 15) begin
        dvm_offer = '0;
        dvm_offer.opcode = ($urandom_range(1) == 0) ? RSP_COMP : RSP_DBID_RESP;
        dvm_offer.tgt_id = node_of($urandom_range(NUM_RN - 1));
        dvm_offer.txn_id = dvm_rsp_next;
        dvm_offer.dbid = TXN_DVM_BASE + TXN_ID_W'($urandom_range(DVM_IDS - 1));
        dvm_offer.resp_err = resp_err_e'($urandom_range(3));
        dvm_rsp_due.push_back(dvm_rsp_next);
        dvm_rsp_next++;
        dvm_offering = 1'b1;
        dvm_rsp_wait = 0;
      end
      dvm_rsp_valid = dvm_offering;
      dvm_rsp = dvm_offering ? dvm_offer : '0;

      rsp_ready = in_drain || epilogue || ($urandom_range(99) < 70);
      #1;

      // Check the port in reset and in the first cycle after it
      if (in_reset) begin
        reset_cycles++;
        expect_true(!req_ready, $sformatf("cycle %0d: o_req_ready high in reset", cycle));
      end else if (after_reset) begin
        expect_true(req_ready, $sformatf(
                    "cycle %0d: request not taken in the first cycle after reset", cycle));
        if (req_ready) first_cycle_takes++;
      end

      // Check the error record of the request decided in the cycle before
      if (!in_reset) begin
        expect_true(err_valid == err_expected, $sformatf(
                    "cycle %0d: error report %0b, expected %0b", cycle, err_valid, err_expected));
        if (err_valid && err_expected) begin
          expect_true(err.addr == err_addr_due && err.info[25:24] == 2'(err_due), $sformatf(
                      "cycle %0d: error report for %h cause %0d, expected %h cause %0d", cycle,
                      err.addr, err.info[25:24], err_addr_due, err_due));
          logged++;
        end
      end
      err_expected = 1'b0;
      took = !in_reset && req_valid && req_ready;
      if (in_reset) continue;
      decided = 1'b0;
      class_granted = 1'b0;

      // Note how many responses may have been sent to the response slots before
      // the drain or the hold began: none if no response is on offer, else up to two
      if (drain_age == 1) drain_old = rsp_valid ? 2 : 0;
      if (held && !last_held) held_old = rsp_valid ? 2 : 0;

      // Count the tracker entries the model knows to be free. Ingress may count
      // up to four fewer: a retire driven this cycle, a credit in use in the
      // decode stage, and two grants in the response slots.
      free_seen = TRK_ENTRIES - retire_due.size();
      foreach (credits[r, c]) free_seen -= credits[r][c];

      // Note a request taken this cycle
      if (took) begin
        taken_t entry;
        entry.flit = req;
        entry.requester = requester;
        entry.err = expected_err(requester, req);
        entry.dvm = (req.opcode == REQ_DVM_OP) && (entry.err == REQ_ERR_NONE);
        taken.push_back(entry);
        accepted++;
        if (req.opcode == REQ_DVM_OP) dvm_sent++;
        if (!req.allow_retry && req.pcrd_type == PCRD_DVM) begin
          dvm_credits[requester]--;
        end else if (!req.allow_retry && !entry.dvm) begin
          credits[requester][req.pcrd_type[1:0]]--;
        end
        if (live) live_takes++;
      end

      // Each entry given matches one taken request that is not a legal DVMOp
      if (alloc_valid) begin
        int idx;
        idx = find_taken(alloc.src_id, alloc.txn_id);
        expect_true(idx >= 0, $sformatf("cycle %0d: entry for %h/%h, which was never taken", cycle,
                                        alloc.src_id, alloc.txn_id));
        if (idx >= 0) begin
          logic class_credit;
          class_credit = !taken[idx].flit.allow_retry && taken[idx].flit.pcrd_type != PCRD_DVM;
          expect_true(!taken[idx].dvm, $sformatf(
                      "cycle %0d: legal DVMOp %h/%h took a tracker entry", cycle, alloc.src_id,
                      alloc.txn_id));
          expect_true(alloc.addr == taken[idx].flit.addr && alloc.opcode == taken[idx].flit.opcode
                      && int'(alloc.rn) == taken[idx].requester && alloc.err == taken[idx].err,
                      $sformatf("cycle %0d: entry for %h/%h differs from its request", cycle,
                                alloc.src_id, alloc.txn_id));
          expect_true(alloc.with_credit == class_credit, $sformatf(
                      "cycle %0d: entry for %h/%h with credit %0b", cycle, alloc.src_id,
                      alloc.txn_id, alloc.with_credit));
          if (taken[idx].flit.opcode == REQ_DVM_OP) dvm_illegal++;
          // An illegal DVMOp sent with a DVM credit hands its reservation back
          if (taken[idx].flit.opcode == REQ_DVM_OP && !taken[idx].flit.allow_retry &&
              taken[idx].flit.pcrd_type == PCRD_DVM) begin
            dvm_resv_seen--;
            dvm_returned++;
          end
          err_expected = (taken[idx].err != REQ_ERR_NONE);
          err_due = taken[idx].err;
          err_addr_due = taken[idx].flit.addr;
          if (decode_busy && alloc.src_id == decode_src && alloc.txn_id == decode_txn) decided = 1'b1;
          taken.delete(idx);
        end
        retire_due.push_back(now + $urandom_range(hold / 2, hold));
        retire_of.push_back(alloc.qos_class);
        allocs++;
      end

      // A legal DVMOp with a DVM credit takes its slot in the cycle after it was taken
      if (credited_due) begin
        expect_true(dvm_alloc_valid && dvm_alloc.src_id == credited_src &&
                    dvm_alloc.txn_id == credited_txn, $sformatf(
                    "cycle %0d: DVMOp %h/%h with a DVM credit did not take its slot", cycle,
                    credited_src, credited_txn));
        credited_due = 1'b0;
      end

      // Each slot given matches one taken legal DVMOp, and a credited one always
      // gets it. During a drain only a DVMOp without AllowRetry takes a slot.
      if (dvm_alloc_valid) begin
        int idx;
        idx = find_taken(dvm_alloc.src_id, dvm_alloc.txn_id);
        expect_true(idx >= 0 && taken[idx].dvm, $sformatf(
                    "cycle %0d: DVM slot for %h/%h, which was never taken as a legal DVMOp", cycle,
                    dvm_alloc.src_id, dvm_alloc.txn_id));
        if (idx >= 0) begin
          expect_true(int'(dvm_alloc.rn) == taken[idx].requester &&
                      dvm_alloc.is_rnf == (taken[idx].requester < NUM_RNF) &&
                      dvm_alloc.qos == taken[idx].flit.qos &&
                      dvm_alloc.part1 == taken[idx].flit.addr[ADDR_W-1:DVM_TYPE_LSB], $sformatf(
                      "cycle %0d: DVM slot for %h/%h differs from its request", cycle,
                      dvm_alloc.src_id, dvm_alloc.txn_id));
          if (!taken[idx].flit.allow_retry && taken[idx].flit.pcrd_type == PCRD_DVM) begin
            dvm_resv_seen--;
            dvm_credited++;
            if (in_drain) drain_credited_slots++;
          end
          expect_true(!(in_drain && taken[idx].flit.allow_retry), $sformatf(
                      "cycle %0d: DVMOp %h/%h with AllowRetry took a slot %0d cycles into a drain",
                      cycle, dvm_alloc.src_id, dvm_alloc.txn_id, drain_age));
          if (decode_busy && dvm_alloc.src_id == decode_src && dvm_alloc.txn_id == decode_txn) begin
            decided = 1'b1;
          end
          taken.delete(idx);
        end
        slot_free_at.push_back(now + (epilogue ? $urandom_range(2, 20) : $urandom_range(2, 3 * hold)));
        dvm_slots_taken++;
        if (slot_free_at.size() > slots_live_max) slots_live_max = slot_free_at.size();
        expect_true(slot_free_at.size() + dvm_resv_seen <= DVM_SLOTS, $sformatf(
                    "cycle %0d: %0d live slots and %0d reserved, past the %0d slots", cycle,
                    slot_free_at.size(), dvm_resv_seen, DVM_SLOTS));
      end

      // Each RetryAck answers one retryable request, with the DVM type for a
      // legal DVMOp, and each grant is a credit of its type
      if (rsp_valid && rsp_ready) begin
        if (rsp.opcode == RSP_RETRY_ACK) begin
          int idx;
          idx = find_taken(rsp.tgt_id, rsp.txn_id);
          expect_true(idx >= 0 && taken[idx].flit.allow_retry, $sformatf(
                      "cycle %0d: RetryAck to %h/%h, which was never taken with AllowRetry",
                      cycle, rsp.tgt_id, rsp.txn_id));
          if (idx >= 0) begin
            expect_true((rsp.pcrd_type == PCRD_DVM) == taken[idx].dvm, $sformatf(
                        "cycle %0d: RetryAck to %h/%h of type %0d", cycle, rsp.tgt_id, rsp.txn_id,
                        rsp.pcrd_type));
            if (decode_busy && rsp.tgt_id == decode_src && rsp.txn_id == decode_txn) decided = 1'b1;
            if (in_drain && taken[idx].dvm) begin
              drain_dvm_retries++;
              if (dvm_queue.size() == 0 && slot_free_at.size() + dvm_resv_seen < DVM_SLOTS) begin
                drain_dvm_free_retries++;
              end
            end
            // With a slot live in a drain a class request is retried only while no
            // entry is free, as outside a drain
            expect_true(taken[idx].dvm || roomy_cycles < ROOMY_CYCLES, $sformatf(
                        "cycle %0d: RetryAck to %h/%h after %0d cycles of a drain with a live slot and %0d free entries",
                        cycle, rsp.tgt_id, rsp.txn_id, roomy_cycles, free_seen));
            if (taken[idx].dvm) begin
              dvm_queue.push_back(taken[idx].requester);
              dvm_owed[taken[idx].requester]++;
              if (!dvm_spilled && dvm_queue.size() + 2 >= NUM_RN - 1) begin
                dvm_spilled = 1'b1;
                dvm_spills++;
              end
              dvm_retries++;
            end else begin
              owed_t credit;
              credit.requester = taken[idx].requester;
              credit.qos_class = int'(rsp.pcrd_type[1:0]);
              class_owed.push_back(credit);
              // Two more RetryAcks may sit in the response slots, already queued,
              // and the last row of each class is kept for a class with none
              if (!class_spilled && class_owed.size() + 2 >= 2 * NUM_RN - QOS_CLASSES) begin
                class_spilled = 1'b1;
                class_spills++;
              end
            end
            taken.delete(idx);
          end
          retries++;
        end else if (rsp.opcode == RSP_PCRD_GRANT) begin
          int r;
          r = requester_of(rsp.tgt_id);
          expect_true(r >= 0 && rsp.pcrd_type <= PCRD_DVM, $sformatf(
                      "cycle %0d: PCrdGrant to %h of type %0d", cycle, rsp.tgt_id, rsp.pcrd_type));
          if (r >= 0 && rsp.pcrd_type == PCRD_DVM) begin
            int found;
            found = -1;
            foreach (dvm_queue[i]) begin
              if (found < 0 && dvm_queue[i] == r) found = i;
            end
            expect_true(found == 0 || (found > 0 && dvm_spilled), $sformatf(
                        "cycle %0d: DVM credit to requester %0d, expected the oldest owed, %0d",
                        cycle, r, dvm_queue.size() > 0 ? dvm_queue[0] : -1));
            // Only a grant sent before the drain, still in the response slots, may leave in it
            expect_true(!in_drain || own_since_drain < drain_old, $sformatf(
                        "cycle %0d: DVM credit granted %0d cycles into a drain, after %0d own responses",
                        cycle, drain_age, own_since_drain));
            if (found >= 0) begin
              dvm_queue.delete(found);
              dvm_owed[r]--;
            end
            if (dvm_queue.size() == 0) dvm_spilled = 1'b0;
            dvm_credits[r]++;
            dvm_resv_seen++;
            dvm_grants++;
            expect_true(slot_free_at.size() + dvm_resv_seen <= DVM_SLOTS, $sformatf(
                        "cycle %0d: DVM credit with %0d live slots and %0d reserved", cycle,
                        slot_free_at.size(), dvm_resv_seen));
          end else if (r >= 0) begin
            int found;
            found = -1;
            foreach (class_owed[i]) begin
              if (found < 0 && class_owed[i].requester == r &&
                  class_owed[i].qos_class == int'(rsp.pcrd_type[1:0])) begin
                found = i;
              end
            end
            // With every floor zero each class may take an entry whenever one is free
            expect_true(found == 0 || (found > 0 && class_spilled), $sformatf(
                        "cycle %0d: class %0d credit to requester %0d, owed %0d places down",
                        cycle, rsp.pcrd_type, r, found));
            expect_true(!held || own_since_held < held_old, $sformatf(
                        "cycle %0d: class %0d credit granted in a drain with every slot free, after %0d own responses",
                        cycle, rsp.pcrd_type, own_since_held));
            if (live) live_grants++;
            class_granted = 1'b1;
            if (found >= 0) class_owed.delete(found);
            if (class_owed.size() == 0) class_spilled = 1'b0;
            credits[r][rsp.pcrd_type[1:0]]++;
            grants++;
          end
        end else begin
          // The DVM unit's responses come out whole and in order
          expect_true(dvm_rsp_due.size() > 0 && rsp.txn_id == dvm_rsp_due[0] &&
                      rsp == dvm_offer && dvm_rsp_ready, $sformatf(
                      "cycle %0d: DVM unit response %0d out of order or changed", cycle, rsp.txn_id));
          if (dvm_rsp_due.size() > 0) void'(dvm_rsp_due.pop_front());
          dvm_rsps++;
        end
      end
      expect_true(dvm_rsp_ready == (dvm_rsp_valid && rsp_ready && rsp_valid &&
                                    rsp.opcode != RSP_RETRY_ACK && rsp.opcode != RSP_PCRD_GRANT),
                  $sformatf("cycle %0d: DVM response ready %0b", cycle, dvm_rsp_ready));

      // Check the request port: held in a drain while every slot is free, and
      // otherwise ready whenever the decode stage is known to be empty
      if (held) begin
        expect_true(!req_ready, $sformatf(
                    "cycle %0d: request port ready %0d cycles into a drain with every DVM slot free",
                    cycle, drain_age));
      end else if (!decode_busy || decided) begin
        expect_true(req_ready, $sformatf(
                    "cycle %0d: request port not ready with the decode stage empty%s", cycle,
                    in_drain ? $sformatf(", %0d cycles into a drain with %0d live slots", drain_age,
                                         live_slots) : ""));
      end
      if (took) begin
        decode_busy = 1'b1;
        decode_src = req.src_id;
        decode_txn = req.txn_id;
        credited_due = taken[$].dvm && !req.allow_retry;
        credited_src = req.src_id;
        credited_txn = req.txn_id;
      end else if (decided) begin
        decode_busy = 1'b0;
      end

      // Check that with a slot live in a drain an owed class credit is granted
      // within a few cycles once entries are free, as outside a drain
      if (live && class_owed.size() > 0 && free_seen >= ROOMY_FREE && !class_granted) begin
        grant_wait++;
      end else begin
        grant_wait = 0;
      end
      if (grant_wait > grant_wait_max) grant_wait_max = grant_wait;
      expect_true(grant_wait <= GRANT_WAIT_MAX, $sformatf(
                  "cycle %0d: no class credit granted for %0d cycles of a drain with %0d live slots, %0d owed and %0d free entries",
                  cycle, grant_wait, live_slots, class_owed.size(), free_seen));
      roomy_cycles = (live && free_seen >= ROOMY_FREE) ? roomy_cycles + 1 : 0;
      if (held) held_cycles++;
      if (live) live_cycles++;
      if (rsp_valid && rsp_ready && rsp.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT}) begin
        own_since_drain++;
        own_since_held++;
      end

      // The DVM unit's offer waits at most two of the own responses
      if (dvm_offering && dvm_rsp_ready) begin
        dvm_offering = 1'b0;
      end else if (dvm_offering && rsp_valid && rsp_ready) begin
        dvm_rsp_wait++;
        expect_true(dvm_rsp_wait <= 2, $sformatf(
                    "cycle %0d: DVM response passed over %0d times", cycle, dvm_rsp_wait));
      end
    end

    // Every owed DVM credit has been granted and used
    expect_true(dvm_queue.size() == 0 && dvm_resv_seen == 0, $sformatf(
                "%0d requesters still owed DVM credits, %0d reservations unused", dvm_queue.size(),
                dvm_resv_seen));
    foreach (dvm_credits[r]) begin
      expect_true(dvm_credits[r] == 0 && dvm_owed[r] == 0, $sformatf(
                  "requester %0d holds %0d DVM credits and is owed %0d", r, dvm_credits[r],
                  dvm_owed[r]));
    end
    expect_true(taken.size() == 0, $sformatf("%0d taken requests never got an outcome", taken.size()));
    expect_true(resets > 0 && first_cycle_takes == resets && retries > 0 && grants > 0 && logged > 0,
                $sformatf("%0d resets, %0d first-cycle takes, %0d RetryAcks, %0d grants, %0d logged",
                          resets, first_cycle_takes, retries, grants, logged));
    expect_true(dvm_retries > 0 && dvm_grants > 0 && dvm_credited > 0 && dvm_illegal > 0 &&
                dvm_returned > 0 && dvm_rsps > 0 && slots_live_max == DVM_SLOTS, $sformatf(
                "%0d DVM RetryAcks, %0d DVM grants, %0d credited, %0d illegal, %0d handed back, %0d responses, %0d slots at most",
                dvm_retries, dvm_grants, dvm_credited, dvm_illegal, dvm_returned, dvm_rsps,
                slots_live_max));

    expect_true(drains_live > 0 && drains_class_owed > 0 && drains_dvm_owed > 0 && drains_dvm_decode > 0 &&
                drains_freed > 0 && live_takes > 0 && live_grants > 0 && drain_dvm_retries > 0 &&
                drain_dvm_free_retries > 0 && drain_credited_slots > 0, $sformatf(
                "drains: %0d with a live slot, %0d with class and %0d with DVM credits owed, %0d with a DVMOp in decode, %0d held after the last slot freed; in drains %0d taken and %0d class grants with a live slot, %0d DVM RetryAcks (%0d with a slot free), %0d credited slots",
                drains_live, drains_class_owed, drains_dvm_owed, drains_dvm_decode, drains_freed,
                live_takes, live_grants, drain_dvm_retries, drain_dvm_free_retries,
                drain_credited_slots));

    $display("tb_ingress: %0d taken, %0d entries, %0d RetryAcks, %0d PCrdGrants, %0d logged",
             accepted, allocs, retries, grants, logged);
    $display("tb_ingress: %0d DVMOps, %0d slots taken, %0d DVM RetryAcks, %0d DVM grants, %0d credited",
             dvm_sent, dvm_slots_taken, dvm_retries, dvm_grants, dvm_credited);
    $display("tb_ingress: %0d illegal DVMOps, %0d DVM reservations handed back, %0d DVM unit responses",
             dvm_illegal, dvm_returned, dvm_rsps);
    $display("tb_ingress: %0d class credits still owed, %0d class and %0d DVM stretches past the owed-credit queues",
             class_owed.size(), class_spills, dvm_spills);
    $display("tb_ingress: %0d resets over %0d cycles, %0d first-cycle requests taken, %0d drains",
             resets, reset_cycles, first_cycle_takes, drains);
    $display("tb_ingress: drains started with a live slot %0d times, with class credits owed %0d, with DVM credits owed %0d, with a DVMOp in decode %0d",
             drains_live, drains_class_owed, drains_dvm_owed, drains_dvm_decode);
    $display("tb_ingress: %0d drains held the link after their last slot freed", drains_freed);
    $display("tb_ingress: in drains %0d cycles with a live slot and %0d held, %0d requests taken and %0d class grants with a live slot",
             live_cycles, held_cycles, live_takes, live_grants);
    $display("tb_ingress: in drains %0d DVM RetryAcks, %0d of them with a slot free and no DVM credit owed, %0d credited DVMOps given slots",
             drain_dvm_retries, drain_dvm_free_retries, drain_credited_slots);
    $display("tb_ingress: longest wait for an owed class grant with a live slot in a drain %0d cycles",
             grant_wait_max);
    $display("tb_ingress: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_ingress: failed");
    $display("tb_ingress: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #10_000_000;
    $fatal(1, "tb_ingress: timed out");
  end

endmodule
