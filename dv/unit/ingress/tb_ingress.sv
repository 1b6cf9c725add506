// Ingress testbench: reset behaviour, request outcomes and credits

module tb_ingress;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;
  localparam int RESET_GAP = 1500;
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
  logic rsp_valid;
  ingress_rsp_t rsp;
  logic rsp_ready;
  logic err_valid;
  err_rpt_t err;
  logic idle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_ingress u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_node_id     (NODE_ID_W'(7'h7f)),
      .i_slice_idx   (4'd0),
      .i_drain_req   (drain_req),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .o_req_ready   (req_ready),
      .o_alloc_valid (alloc_valid),
      .o_alloc       (alloc),
      .i_retire_valid(retire_valid),
      .i_retire_class(retire_class),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .i_rsp_ready   (rsp_ready),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_idle        (idle)
  );

  // Request that was taken and still owes its outcome
  typedef struct {
    req_flit_t flit;
    int requester;
    req_err_e err;
  } taken_t;

  int checks;
  int errors;
  int credits[NUM_RN][QOS_CLASSES];
  int unsigned txn_next[NUM_RN];
  taken_t taken[$];
  int unsigned retire_due[$];
  qos_class_t retire_of[$];
  req_err_e err_due;
  addr_t err_addr_due;
  logic err_expected;

  int accepted;
  int allocs;
  int retries;
  int grants;
  int logged;
  int resets;
  int reset_cycles;
  int first_cycle_takes;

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

  // Find the taken request with this source and TxnID, or -1
  function automatic int find_taken(input node_id_t src, input txn_id_t txn);
    foreach (taken[i]) begin
      if (taken[i].flit.src_id == src && taken[i].flit.txn_id == txn) return i;
    end
    return -1;
  endfunction

  // Forget everything the design loses in reset
  task automatic restart();
    foreach (credits[r, c]) credits[r][c] = 0;
    taken.delete();
    retire_due.delete();
    retire_of.delete();
    err_expected = 1'b0;
  endtask

  // Draw a request. Most are mapped read requests; some are unmapped, and
  // some are ReadShared without ExpCompAck, which is illegal.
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
    if (kind < 5) begin
      req.addr = req.addr | UNMAPPED_BIT;
    end else if (kind < 8 && requester < NUM_RNF) begin
      req.opcode = REQ_READ_SHARED;
    end
    req.qos = {request_class, 2'b00};
    req.allow_retry = !have_credit;
    req.pcrd_type = have_credit ? request_class : 2'd0;
  endtask

  // Error class the specification gives the request, from its fields alone
  function automatic req_err_e expected_err(input req_flit_t flit);
    if (flit.opcode == REQ_READ_SHARED && !flit.exp_comp_ack) return REQ_ERR_ILLEGAL;
    if ((flit.addr & UNMAPPED_BIT) != '0) return REQ_ERR_UNMAPPED;
    return REQ_ERR_NONE;
  endfunction

  initial begin
    int unsigned now;
    int req_percent;
    int hold;
    int requester;
    int reset_left;
    logic after_reset;
    logic last_reset;
    logic in_reset;

    cfg = '0;
    cfg.region[0].valid = 1'b1;
    cfg.region[0].base = '0;
    cfg.region[0].mask = UNMAPPED_BIT;
    cfg.rnf_base = RNF_BASE;
    cfg.rni_base = RNI_BASE;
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
    foreach (txn_next[r]) txn_next[r] = $urandom_range(255);
    now = 0;
    req_percent = 50;
    hold = 100;
    reset_left = 4;
    after_reset = 1'b0;
    last_reset = 1'b0;
    resets = 1;
    rst_n = 1'b0;
    drain_req = 1'b0;
    req_valid = 1'b0;
    req = '0;
    retire_valid = 1'b0;
    retire_class = '0;
    rsp_ready = 1'b0;
    restart();
    $display("tb_ingress: %0d cycles, %0d requesters, a reset every %0d cycles with a request held",
             CYCLES, NUM_RN, RESET_GAP);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      now++;

      if (cycle % 1000 == 0) begin
        req_percent = 20 + 20 * $urandom_range(4);
        hold = 20 + 60 * $urandom_range(3);
        $display("tb_ingress: cycle %0d, request %0d%%, hold %0d, %0d taken, %0d RetryAcks, %0d PCrdGrants",
                 cycle, req_percent, hold, accepted, retries, grants);
      end

      // Reset in mid-traffic for one to three cycles
      if (cycle % RESET_GAP == RESET_GAP - 1) begin
        reset_left = $urandom_range(1, 3);
        resets++;
      end
      after_reset = last_reset;
      in_reset = (reset_left > 0);
      rst_n = !in_reset;
      if (in_reset) begin
        reset_left--;
        restart();
      end
      last_reset = in_reset && (reset_left == 0);

      // A requester sends. A request is kept valid through every reset, drawn
      // again in each reset cycle because its credits are gone, and is sent
      // in the first cycle after the reset.
      if (in_reset) begin
        draw_request(requester);
        req_valid = 1'b1;
      end else if (after_reset) begin
        req_valid = 1'b1;
      end else if (!req_valid || req_ready) begin
        req_valid = 1'b0;
        if ($urandom_range(99) < req_percent) begin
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

      rsp_ready = ($urandom_range(99) < 70);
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
        entry.err = expected_err(req);
        taken.push_back(entry);
        accepted++;
        if (!req.allow_retry) credits[requester][req.pcrd_type]--;
      end

      // Each entry given matches one taken request
      if (alloc_valid) begin
        int idx;
        idx = find_taken(alloc.src_id, alloc.txn_id);
        expect_true(idx >= 0, $sformatf("cycle %0d: entry for %h/%h, which was never taken", cycle,
                                        alloc.src_id, alloc.txn_id));
        if (idx >= 0) begin
          expect_true(alloc.addr == taken[idx].flit.addr && alloc.opcode == taken[idx].flit.opcode
                      && int'(alloc.rn) == taken[idx].requester && alloc.err == taken[idx].err,
                      $sformatf("cycle %0d: entry for %h/%h differs from its request", cycle,
                                alloc.src_id, alloc.txn_id));
          expect_true(alloc.with_credit == !taken[idx].flit.allow_retry, $sformatf(
                      "cycle %0d: entry for %h/%h with credit %0b", cycle, alloc.src_id,
                      alloc.txn_id, alloc.with_credit));
          err_expected = (taken[idx].err != REQ_ERR_NONE);
          err_due = taken[idx].err;
          err_addr_due = taken[idx].flit.addr;
          taken.delete(idx);
        end
        retire_due.push_back(now + $urandom_range(hold / 2, hold));
        retire_of.push_back(alloc.qos_class);
        allocs++;
      end

      // Each RetryAck answers one retryable request, and each grant is a credit
      if (rsp_valid && rsp_ready) begin
        if (rsp.opcode == RSP_RETRY_ACK) begin
          int idx;
          idx = find_taken(rsp.tgt_id, rsp.txn_id);
          expect_true(idx >= 0 && taken[idx].flit.allow_retry, $sformatf(
                      "cycle %0d: RetryAck to %h/%h, which was never taken with AllowRetry",
                      cycle, rsp.tgt_id, rsp.txn_id));
          if (idx >= 0) taken.delete(idx);
          retries++;
        end else begin
          expect_true(rsp.opcode == RSP_PCRD_GRANT, $sformatf(
                      "cycle %0d: response opcode %0d", cycle, rsp.opcode));
          for (int r = 0; r < NUM_RN; r++) begin
            if (node_of(r) == rsp.tgt_id) credits[r][rsp.pcrd_type]++;
          end
          grants++;
        end
      end
    end

    // Let the outcomes still owed arrive
    for (int drain = 0; drain < 200 && taken.size() > 0; drain++) begin
      @(negedge clk);
      req_valid = 1'b0;
      rsp_ready = 1'b1;
      retire_valid = 1'b0;
      if (retire_due.size() > 0) begin
        void'(retire_due.pop_front());
        retire_valid = 1'b1;
        retire_class = retire_of.pop_front();
      end
      #1;
      if (alloc_valid) begin
        int idx;
        idx = find_taken(alloc.src_id, alloc.txn_id);
        if (idx >= 0) taken.delete(idx);
        allocs++;
      end
      if (rsp_valid && rsp.opcode == RSP_RETRY_ACK) begin
        int idx;
        idx = find_taken(rsp.tgt_id, rsp.txn_id);
        if (idx >= 0) taken.delete(idx);
        retries++;
      end
    end
    expect_true(taken.size() == 0, $sformatf("%0d taken requests never got an outcome", taken.size()));
    expect_true(resets > 0 && first_cycle_takes == resets && retries > 0 && grants > 0 && logged > 0,
                $sformatf("%0d resets, %0d first-cycle takes, %0d RetryAcks, %0d grants, %0d logged",
                          resets, first_cycle_takes, retries, grants, logged));

    $display("tb_ingress: %0d taken, %0d entries, %0d RetryAcks, %0d PCrdGrants, %0d logged",
             accepted, allocs, retries, grants, logged);
    $display("tb_ingress: %0d resets over %0d cycles, %0d first-cycle requests taken", resets,
             reset_cycles, first_cycle_takes);
    $display("tb_ingress: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_ingress: failed");
    $display("tb_ingress: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #5_000_000;
    $fatal(1, "tb_ingress: timed out");
  end

endmodule
