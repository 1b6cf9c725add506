// Ingress protocol-credit properties under random requesters

module sim_ingress;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;
  localparam int STRETCH = 2500;
  localparam int LOAD_DRAIN = 4;
  localparam int DRAIN_GAP = STRETCH / 2;
  localparam int DRAIN_AT = 600;
  localparam node_id_t RNF_BASE = 7'h00;
  localparam node_id_t RNI_BASE = 7'h20;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic drain_req;
  logic req_valid;
  req_flit_t req;
  logic retire_valid;
  qos_class_t retire_class;
  logic rsp_ready;
  logic dvm_slot_freed;
  logic dvm_rsp_valid;
  ingress_rsp_t dvm_rsp;
  logic dvm_alloc_valid;
  logic dvm_rsp_ready;
  node_id_t watch_node;
  pcrd_type_t watch_type;
  logic req_ready;
  logic alloc_valid;
  trk_alloc_t alloc;
  logic rsp_valid;
  ingress_rsp_t rsp;
  logic [8:0] owed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_ingress_fv u_fv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_drain_req   (drain_req),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .i_retire_valid(retire_valid),
      .i_retire_class(retire_class),
      .i_dvm_slot_freed(dvm_slot_freed),
      .i_dvm_rsp_valid(dvm_rsp_valid),
      .i_dvm_rsp(dvm_rsp),
      .i_rsp_ready   (rsp_ready),
      .i_watch_node  (watch_node),
      .i_watch_type  (watch_type),
      .o_req_ready   (req_ready),
      .o_alloc_valid (alloc_valid),
      .o_alloc       (alloc),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .o_dvm_alloc_valid(dvm_alloc_valid),
      .o_dvm_rsp_ready(dvm_rsp_ready),
      .o_owed        (owed)
  );

  // Node ID of requester index r
  function automatic node_id_t node_of(input int r);
    return (r < NUM_RNF) ? RNF_BASE + NODE_ID_W'(r) : RNI_BASE + NODE_ID_W'(r - NUM_RNF);
  endfunction

  // Credits held per requester and type, the last type being DVM
  int credits[NUM_RN][QOS_CLASSES+1];
  int unsigned retire_due[$];
  qos_class_t retire_of[$];
  int unsigned slot_due[$];
  int retries;
  int grants;
  int dvm_grants;
  logic dvm_rsp_taken;
  int watched_grants;
  int class_owed;
  int in_order_checks;
  int stretch;
  int watch_rn;
  int zero_floor_grants;
  int drain_left;
  int dvm_one_in;
  int live_takes;
  int live_class_grants;
  int held_cycles;
  int holds_after_live;
  int drain_dvm_retries;
  int drain_free_retries;
  int drain_credited_slots;

  // Restart the requester, tracker and DVM slot models with the design
  task automatic restart();
    foreach (credits[r, c]) credits[r][c] = 0;
    class_owed = 0;
    retire_due.delete();
    retire_of.delete();
    slot_due.delete();
    dvm_rsp_valid = 1'b0;
    dvm_rsp_taken = 1'b0;
  endtask

  // Draw the watched pair, a DVM type one time in five
  task automatic draw_watch();
    watch_rn = $urandom_range(NUM_RN - 1);
    watch_node = node_of(watch_rn);
    watch_type = ($urandom_range(4) == 0) ? PCRD_DVM : pcrd_type_t'($urandom_range(QOS_CLASSES - 1));
  endtask

  initial begin
    int unsigned now;
    int req_percent;
    int hold;
    int requester;
    qos_class_t request_class;
    int credit_type;
    logic have_credit;
    logic dvm;

    cfg = '0;
    cfg.region[0].valid = 1'b1;
    cfg.rnf_base = RNF_BASE;
    cfg.rni_base = RNI_BASE;
    cfg.floor[0] = 7'd8;
    cfg.floor[1] = 7'd16;
    cfg.floor[2] = 7'd8;
    cfg.floor[3] = 7'd0;
    cfg.dvm_en = 1'b1;
    cfg.dvm_rnd_mask = 16'h00ff;
    now = 0;
    retries = 0;
    grants = 0;
    dvm_grants = 0;
    watched_grants = 0;
    in_order_checks = 0;
    zero_floor_grants = 0;
    drain_left = 0;
    live_takes = 0;
    live_class_grants = 0;
    held_cycles = 0;
    holds_after_live = 0;
    drain_dvm_retries = 0;
    drain_free_retries = 0;
    drain_credited_slots = 0;
    dvm_one_in = 5;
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
    draw_watch();
    req_percent = 50;
    hold = 200;
    stretch = 0;
    restart();
    $display("sim_ingress: %0d cycles, %0d requesters, %0d tracker entries", CYCLES, NUM_RN,
             TRK_ENTRIES);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Drain once at the start so that the floors take effect
    drain_req = 1'b1;
    repeat (4) @(negedge clk);
    drain_req = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      now++;

      if (cycle % 1000 == 0) begin
        req_percent = 20 + 20 * $urandom_range(4);
        hold = 50 + 100 * $urandom_range(3);
        $display("sim_ingress: cycle %0d, request %0d%%, hold %0d, %0d RetryAcks, %0d PCrdGrants",
                 cycle, req_percent, hold, retries, grants);
      end

      // Reset in mid-traffic, then drain again to load the floors. After the
      // first stretch the floors are zero or 32, 32, 0 and 0 in turn, and
      // retried requests are held back while 48 class credits are owed, so that
      // the owed credits fit the queue and their order is checked.
      rst_n = !(cycle % STRETCH == STRETCH - 1);
      if (!rst_n) begin
        restart();
        draw_watch();
        stretch = cycle / STRETCH + 1;
        dvm_one_in = (stretch % 4 >= 2) ? 50 : 5;
        for (int c = 0; c < QOS_CLASSES; c++) begin
          cfg.floor[c] = (stretch % 2 == 1 || c >= 2) ? 7'd0 : 7'd32;
        end
      end
      // Drain twice more in each stretch for a while, with requests still sent,
      // so that drains meet live DVM slots and slots free within drains. In
      // every other pair of stretches DVMOps are rare, and the DVMOp sent just
      // before a drain finds a slot free and no DVM credit owed.
      if (!rst_n) begin
        drain_left = 0;
      end else if (cycle % DRAIN_GAP == DRAIN_AT) begin
        drain_left = $urandom_range(50, 400);
      end
      drain_req = (cycle % STRETCH < LOAD_DRAIN) || (drain_left > 0);
      if (drain_left > 0) drain_left--;

      // A requester sends, with a credit where it holds one, else retryable
      req_valid = 1'b0;
      req = '0;
      if (rst_n && cycle % STRETCH >= LOAD_DRAIN &&
          ($urandom_range(99) < req_percent || cycle % DRAIN_GAP == DRAIN_AT - 1)) begin
        requester = $urandom_range(NUM_RN - 1);
        request_class = qos_class_t'($urandom_range(QOS_CLASSES - 1));
        dvm = ($urandom_range(dvm_one_in - 1) == 0) || (drain_left > 0 && $urandom_range(1) == 0);

        // Send one request in four from the watched pair, and a DVMOp just before the drain
        if ($urandom_range(3) == 0) begin
          requester = watch_rn;
          dvm = (watch_type == PCRD_DVM);
          request_class = qos_class_t'(watch_type[1:0]);
        end
        if (cycle % DRAIN_GAP == DRAIN_AT - 1) dvm = 1'b1;

        // In a drain, send half the DVMOps from a requester that holds a DVM credit, if any does
        if (dvm && drain_left > 0 && $urandom_range(1) == 0) begin
          int first;
          first = $urandom_range(NUM_RN - 1);
          for (int i = 0; i < NUM_RN; i++) begin
            if (credits[(first+i)%NUM_RN][QOS_CLASSES] > 0) begin
              requester = (first + i) % NUM_RN;
              break;
            end
          end
        end
        credit_type = dvm ? QOS_CLASSES : int'(request_class);
        have_credit = (credits[requester][credit_type] > 0) && (dvm || $urandom_range(1) == 0);
        req_valid = have_credit || dvm || stretch == 0 || class_owed < 48;
        req.src_id = node_of(requester);
        req.txn_id = TXN_ID_W'($urandom);
        req.opcode = dvm ? REQ_DVM_OP : REQ_READ_NO_SNP;
        req.size = 3'd6;
        req.addr = addr_t'({$urandom, $urandom}) & ~addr_t'(63);
        req.qos = {request_class, 2'b00};
        req.allow_retry = !have_credit;
        req.pcrd_type = have_credit ? pcrd_type_t'(credit_type) : '0;
      end

      // The tracker retires entries some time after they were given
      retire_valid = 1'b0;
      retire_class = '0;
      if (rst_n && retire_due.size() > 0 && retire_due[0] <= now) begin
        void'(retire_due.pop_front());
        retire_valid = 1'b1;
        retire_class = retire_of.pop_front();
      end

      // DVM slots free after a while, one a cycle, and the DVM unit offers a response now and then
      dvm_slot_freed = 1'b0;
      if (rst_n && slot_due.size() > 0 && slot_due[0] <= now) begin
        void'(slot_due.pop_front());
        dvm_slot_freed = 1'b1;
      end
      if (dvm_rsp_taken) begin
        dvm_rsp_valid = 1'b0;
        dvm_rsp_taken = 1'b0;
      end
      if (rst_n && !dvm_rsp_valid && $urandom_range(99) < 10) begin
        dvm_rsp_valid = 1'b1;
        dvm_rsp = '0;
        dvm_rsp.opcode = RSP_COMP;
        dvm_rsp.tgt_id = node_of($urandom_range(NUM_RN - 1));
        dvm_rsp.txn_id = TXN_ID_W'($urandom);
      end

      rsp_ready = ($urandom_range(99) < 80);
      #1;

      // Note what the design did in this cycle
      if (rst_n && req_valid && req_ready && !req.allow_retry) begin
        credits[requester][req.pcrd_type]--;
      end
      if (rst_n && drain_req) begin
        if (u_fv.live && req_valid && req_ready) live_takes++;
        if (u_fv.held) held_cycles++;
        if (u_fv.held && !u_fv.held_q_r && u_fv.drain_q_r) holds_after_live++;
        if (dvm_alloc_valid && !u_fv.last_retry_r) drain_credited_slots++;
        if (rsp_valid && rsp_ready && rsp.opcode == RSP_RETRY_ACK && rsp.pcrd_type == PCRD_DVM) begin
          drain_dvm_retries++;
        end
        if (u_fv.u_dut.dvm_retry_fire && u_fv.u_dut.u_dvm.open_r != '0 && !u_fv.u_dut.u_dvm.head_valid) begin
          drain_free_retries++;
        end
        if (u_fv.live && u_fv.class_grant) live_class_grants++;
      end
      if (rst_n && dvm_alloc_valid) begin
        slot_due.push_back(now + $urandom_range(hold / 4, hold));
      end
      dvm_rsp_taken = dvm_rsp_ready;
      if (rst_n && alloc_valid) begin
        retire_due.push_back(now + $urandom_range(hold / 2, hold));
        retire_of.push_back(alloc.qos_class);
      end
      if (rst_n && u_fv.fits_r && u_fv.follow_r && u_fv.same_order && u_fv.ahead_r == '0) begin
        in_order_checks++;
      end
      if (rst_n && rsp_valid && rsp_ready) begin
        if (rsp.opcode == RSP_RETRY_ACK) begin
          retries++;
          if (rsp.pcrd_type != PCRD_DVM) class_owed++;
        end else if (rsp.opcode == RSP_PCRD_GRANT) begin
          grants++;
          if (rsp.pcrd_type == PCRD_DVM) dvm_grants++;
          else class_owed--;
          if (cfg.floor[0] == 7'd32 && rsp.pcrd_type inside {3'd2, 3'd3}) zero_floor_grants++;
          for (int r = 0; r < NUM_RN; r++) begin
            if (node_of(r) == rsp.tgt_id) credits[r][rsp.pcrd_type]++;
          end
          if (rsp.tgt_id == watch_node && rsp.pcrd_type == watch_type) watched_grants++;
        end
      end
    end

    $display("sim_ingress: %0d RetryAcks, %0d PCrdGrants (%0d DVM), %0d to the watched pair",
             retries, grants, dvm_grants, watched_grants);
    $display("sim_ingress: %0d class grants checked in order, %0d to classes 2 and 3 under floors 32, 32, 0 and 0",
             in_order_checks, zero_floor_grants);
    $display("sim_ingress: in drains %0d requests taken and %0d class grants with a live slot, %0d cycles held, %0d holds after a live slot",
             live_takes, live_class_grants, held_cycles, holds_after_live);
    $display("sim_ingress: in drains %0d DVM RetryAcks (%0d with a slot free and no DVM credit owed) and %0d credited DVMOps given slots",
             drain_dvm_retries, drain_free_retries, drain_credited_slots);
    if (grants == 0 || dvm_grants == 0) $fatal(1, "sim_ingress: no class or no DVM PCrdGrant was sent");
    if (live_takes == 0 || live_class_grants == 0 || holds_after_live == 0 || drain_dvm_retries == 0 ||
        drain_free_retries == 0 || drain_credited_slots == 0) begin
      $fatal(1, "sim_ingress: a drain case was never reached");
    end
    if (in_order_checks == 0) $fatal(1, "sim_ingress: no class grant was checked in order");
    if (zero_floor_grants == 0) $fatal(1, "sim_ingress: classes 2 and 3 were never served under floors 32, 32, 0 and 0");
    $display("sim_ingress: passed");
    $finish;
  end

endmodule
