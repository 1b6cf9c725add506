// Ingress testbench: reset behaviour, request outcomes, class and DVM credits

module tb_ingress;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;
  localparam int RESET_GAP = 1500;
  localparam int DRAIN_GAP = 2500;
  localparam int DRAIN_START = 1200;
  localparam int DRAIN_LEN = 100;
  localparam int DRAIN_SETTLE = 8;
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
    taken.delete();
    retire_due.delete();
    retire_of.delete();
    err_expected = 1'b0;
    dvm_offering = 1'b0;
    dvm_rsp_due.delete();
  endtask

  // Draw a request. Most are mapped read requests; some are unmapped, and
  // some are ReadShared without ExpCompAck, which is illegal. About one in
  // eight is a DVMOp, legal or not by its source and the DVM registers.
  task automatic draw_request(output int requester);
    qos_class_t request_class;
    logic have_credit;
    int kind;
    requester = $urandom_range(NUM_RN - 1);
    request_class = qos_class_t'($urandom_range(QOS_CLASSES - 1));
    have_credit = (credits[requester][request_class] > 0) && ($urandom_range(1) == 0);
    kind = $urandom_range(99);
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
    if (kind < 5) begin
      req.addr = req.addr | UNMAPPED_BIT;
    end else if (kind < 8 && requester < NUM_RNF) begin
      req.opcode = REQ_READ_SHARED;
    end else if (kind >= 88) begin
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
    logic after_reset;
    logic last_reset;
    logic in_reset;
    logic in_drain;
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
    class_spills = 0;
    dvm_spills = 0;
    dvm_rsp_next = '0;
    dvm_rsp_wait = 0;
    foreach (txn_next[r]) txn_next[r] = $urandom_range(255);
    now = 0;
    req_percent = 50;
    hold = 100;
    reset_left = 4;
    drain_age = 0;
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
    $display("tb_ingress: %0d cycles, %0d requesters, %0d DVM slots, a reset every %0d cycles", CYCLES,
             NUM_RN, DVM_SLOTS, RESET_GAP);

    for (int cycle = 0; cycle < CYCLES + EPILOGUE; cycle++) begin
      logic epilogue;
      @(negedge clk);
      now++;
      epilogue = (cycle >= CYCLES);

      if (cycle % 1000 == 0) begin
        req_percent = 20 + 20 * $urandom_range(4);
        hold = 20 + 60 * $urandom_range(3);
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

      // Drain now and then. Once ingress is idle, the DVM registers may change.
      in_drain = !epilogue && (cycle % DRAIN_GAP >= DRAIN_START) &&
          (cycle % DRAIN_GAP < DRAIN_START + DRAIN_LEN);
      drain_age = in_drain ? drain_age + 1 : 0;
      if (drain_age == 1) begin
        drains++;
        mode_changed = 1'b0;
      end
      drain_req = in_drain;
      if (in_drain && idle && !mode_changed && drain_age > DRAIN_SETTLE) begin
        draw_dvm_mode(drains % 3 != 0);
        mode_changed = 1'b1;
      end
      if (epilogue && cycle == CYCLES) begin
        draw_dvm_mode(1'b1);
        cfg.dvm_rnd_mask = '1;
      end

      // A requester sends. A request is kept valid through every reset, drawn
      // again in each reset cycle because its credits are gone, and is sent
      // in the first cycle after the reset. In the last stretch, only DVM
      // credits are used.
      if (in_reset) begin
        draw_request(requester);
        req_valid = 1'b1;
      end else if (after_reset) begin
        req_valid = 1'b1;
      end else if (!req_valid || req_ready) begin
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
        end else if ($urandom_range(99) < req_percent) begin
          draw_request(requester);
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
      if (in_reset) continue;

      // Note a request taken this cycle
      if (req_valid && req_ready) begin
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
          taken.delete(idx);
        end
        retire_due.push_back(now + $urandom_range(hold / 2, hold));
        retire_of.push_back(alloc.qos_class);
        allocs++;
      end

      // Each slot given matches one taken legal DVMOp, and a credited one always gets it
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
            expect_true(!(in_drain && drain_age > DRAIN_SETTLE), $sformatf(
                        "cycle %0d: DVM credit granted %0d cycles into a drain", cycle, drain_age));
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
