// Tracker absorb clear and expiry testbench

module tb_tracker_absorb;

  import ehn_pkg::*;

  localparam int N = TRK_ENTRIES;
  localparam node_id_t HOME_ID = 7'h50;
  localparam int PIPE_DELAY = 6;
  localparam int SEND_DONE_DELAY = 3;
  localparam logic [11:0] WDOG_LIMIT = 12'd2;
  localparam int TICK_CYCLES = 256;
  localparam int EXPIRY_WAIT = (int'(WDOG_LIMIT) + 3) * TICK_CYCLES;

  // Entry states of the RTL that the order check reads
  localparam logic [2:0] STATE_NEW = 3'd1;
  localparam logic [2:0] STATE_CHAIN = 3'd2;
  localparam logic [2:0] STATE_PASS = 3'd6;

  // DUT signals
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic alloc_valid;
  trk_alloc_t alloc;
  logic retire_valid;
  qos_class_t retire_class;
  logic irsp_ready;
  logic pres_valid;
  pass_req_t pres;
  logic preq_valid;
  pass_req_t preq;
  logic out_valid;
  pass_out_t out;
  way_mask_t lock_sf_mask;
  way_mask_t lock_slc_mask;
  logic [3:0] resv;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic txrsp_valid;
  rsp_flit_t txrsp;
  logic send_valid;
  db_send_t send;
  logic send_done_valid;
  owner_t send_done_tag;
  logic free_valid;
  db_line_t free_line;
  logic close_valid;
  owner_t close_owner;
  logic err_valid;
  err_rpt_t err;
  logic proto_valid;
  err_rpt_t proto;
  logic absorb_clear;
  logic mem_done_valid;
  trk_id_t mem_done_trk;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  logic [N-1:0] absorbing;
  logic idle;

  ehn_tracker u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_node_id        (HOME_ID),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .o_retire_valid   (retire_valid),
      .o_retire_class   (retire_class),
      .i_irsp_valid     (1'b0),
      .i_irsp           ('0),
      .o_irsp_ready     (irsp_ready),
      .i_vb_valid       ('0),
      .i_vb_addr        ('0),
      .i_vb_freed       ('0),
      .o_pres_valid     (pres_valid),
      .o_pres           (pres),
      .i_pres_ready     (1'b1),
      .o_preq_valid     (preq_valid),
      .o_preq           (preq),
      .i_preq_ready     (1'b1),
      .i_out_valid      (out_valid),
      .i_out            (out),
      .i_lock_sf_set    ('0),
      .o_lock_sf_mask   (lock_sf_mask),
      .i_lock_slc_set   ('0),
      .o_lock_slc_mask  (lock_slc_mask),
      .o_resv           (resv),
      .i_db_freed       (1'b0),
      .i_memrd_freed    (1'b0),
      .i_memwr_freed    (1'b0),
      .i_snp_cmd_valid  (1'b0),
      .i_snp_cmd_owner  ('0),
      .i_snp_done_valid (1'b0),
      .i_snp_done       ('0),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp),
      .i_dat_evt_valid  (dat_evt_valid),
      .i_dat_evt        (dat_evt),
      .i_mem_done_valid (mem_done_valid),
      .i_mem_done_trk   (mem_done_trk),
      .i_slc_done_valid (1'b0),
      .i_slc_done       ('0),
      .i_monitor_valid  (1'b0),
      .i_monitor        ('0),
      .i_alu_done_valid (1'b0),
      .i_alu_done       ('0),
      .o_txrsp_valid    (txrsp_valid),
      .o_txrsp          (txrsp),
      .i_txrsp_ready    (1'b1),
      .o_send_valid     (send_valid),
      .o_send           (send),
      .i_send_ready     (1'b1),
      .i_send_done_valid(send_done_valid),
      .i_send_done_tag  (send_done_tag),
      .o_free_valid     (free_valid),
      .o_free_line      (free_line),
      .o_close_valid    (close_valid),
      .o_close_owner    (close_owner),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_proto_err_valid(proto_valid),
      .o_proto_err      (proto),
      .i_absorb_clear   (absorb_clear),
      .o_absorbing      (absorbing),
      .o_idle           (idle)
  );

  // Same-line order properties on the entries' chain state
  logic [N-1:0][2:0] state;
  line_addr_t [N-1:0] entry_line;
  logic [N-1:0] absorb;
  logic [N-1:0] err_flow;
  trk_id_t [N-1:0] next;
  logic [N-1:0] fired;
  logic [N-1:0] ack_wait;
  logic [N-1:0][12:0] wdog_count;
  logic [N-1:0] has_operand;
  logic [N-1:0] flow_done;

  for (genvar e = 0; e < N; e++) begin : g_tap
    assign state[e] = u_dut.g_entry[e].u_entry.state_r;
    assign entry_line[e] = u_dut.line_addr[e];
    assign absorb[e] = u_dut.g_entry[e].u_entry.absorb;
    assign err_flow[e] = u_dut.g_entry[e].u_entry.err_flow;
    assign next[e] = u_dut.next_id[e];
    assign fired[e] = u_dut.g_entry[e].u_entry.wdog_fired;
    assign ack_wait[e] = u_dut.g_entry[e].u_entry.ack_wait;
    assign wdog_count[e] = u_dut.g_entry[e].u_entry.u_wdog.count_r;
    assign has_operand[e] = u_dut.g_entry[e].u_entry.has_operand;
    assign flow_done[e] = u_dut.g_entry[e].u_entry.flow_done;
  end

  ehn_tracker_order_fv u_order (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_alloc      (u_dut.alloc_en),
      .i_live       (u_dut.live),
      .i_state      (state),
      .i_line       (entry_line),
      .i_absorb     (absorb),
      .i_err_flow   (err_flow),
      .i_retire     (u_dut.retire_sel),
      .i_has_next   (u_dut.has_next),
      .i_next       (next),
      .o_chain_start(),
      .o_chain_wake ()
  );

  // Requests of the test, indexed by their TxnID
  typedef struct {
    int trk;
    line_addr_t line;
    req_op_e opcode;
    bit exp_ack;
    bit hold;
    int passes;
    int comps;
    resp_err_e comp_err;
    int cdatas;
    resp_err_e cdata_err;
    bit cdata_released;
    bit wait_mem;
    bit operand;
    int dbids;
    rsp_op_e dbid_op;
    txn_id_t dbid;
    resp_err_e dbid_err;
    int dbid_cyc;
    int comp_cyc;
    resp_t comp_resp;
  } req_t;

  req_t reqs[int];
  int next_txn;
  int cyc;
  int checks;
  int errors;
  int pair_cycles;
  int wdog_reports;
  int wdog_ack_reports;
  int proto_errors;
  int allocs;
  int retires;
  int frees[$];
  int pipe_due[N];
  logic [31:0] wdog_info[N];
  int wdog_by_entry[N];
  int last_tick;
  int send_done_due[$];
  int send_done_cyc[N];
  int hold_done_tag;
  int hold_done_until;
  owner_t send_done_tags[$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count a check and report a failure
  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_tracker_absorb: cycle %0d: FAIL: %s", cyc, what);
    end
  endfunction

  // Newest request served by an entry
  function automatic int txn_of_trk(input int trk);
    int found;
    found = -1;
    foreach (reqs[t]) begin
      if (reqs[t].trk == trk) found = t;
    end
    return found;
  endfunction

  // Outcome of a request's single pass: CompData from a data-buffer line for a
  // read, Comp for a dataless request
  function automatic pass_out_t outcome_of(input int trk);
    pass_out_t o;
    int t;
    t = txn_of_trk(trk);
    o = '0;
    o.kind = PASS_REQUEST;
    o.trk = trk_id_t'(trk);
    if (t >= 0 && has_rdata(reqs[t].opcode)) begin
      o.then_compdata = 1'b1;
      o.resp = RESP_SC;
      o.has_line = 1'b1;
      o.line = db_line_t'(trk);
    end else begin
      o.then_comp = 1'b1;
      o.resp = RESP_I;
    end
    o.exp_mem  = t >= 0 && reqs[t].wait_mem;
    o.resp_err = RESP_ERR_OK;

    // An atomic's operand line, which the entry frees once its flow has completed
    if (t >= 0 && reqs[t].operand) begin
      o.has_operand  = 1'b1;
      o.operand_line = db_line_t'(DB_LINES - 1 - trk);
    end
    return o;
  endfunction

  // Pairs of live entries of one line that are both active, read from the RTL
  function automatic int active_pairs();
    int count;
    bit active[N];
    count = 0;
    for (int e = 0; e < N; e++) begin
      active[e] = u_dut.live[e] && !(state[e] inside {STATE_NEW, STATE_CHAIN}) && !absorb[e] &&
          !err_flow[e];
    end
    for (int e = 0; e < N; e++) begin
      for (int f = e + 1; f < N; f++) begin
        if (active[e] && active[f] && entry_line[e] == entry_line[f]) count++;
      end
    end
    return count;
  endfunction

  // One cycle: read what the tracker did in the cycle that ends now, then drive
  // the next one. Inputs change at the falling edge.
  task automatic step();
    int t;
    @(negedge clk);
    cyc++;

    // Check one active entry per line
    if (active_pairs() != 0) begin
      pair_cycles++;
      expect_true(1'b0, "two entries of one line active");
    end

    // Passes taken by the pipe model
    if (preq_valid || pres_valid) begin
      pass_req_t p;
      p = preq_valid ? preq : pres;
      t = txn_of_trk(int'(p.trk));
      expect_true(t >= 0, $sformatf("pass of entry %0d, which serves no request", p.trk));
      if (t >= 0) begin
        reqs[t].passes++;
        if (!reqs[t].hold) pipe_due[p.trk] = cyc + PIPE_DELAY;
      end
    end

    // Completions on RSP and CompData sends
    if (txrsp_valid && txrsp.opcode == RSP_COMP) begin
      t = int'(txrsp.txn_id);
      expect_true(reqs.exists(t), $sformatf("Comp for TxnID %0d", t));
      if (reqs.exists(t)) begin
        reqs[t].comps++;
        reqs[t].comp_err = txrsp.resp_err;
        reqs[t].comp_resp = txrsp.resp;
        reqs[t].comp_cyc = cyc;
      end
    end
    if (txrsp_valid && txrsp.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP}) begin
      t = int'(txrsp.txn_id);
      expect_true(reqs.exists(t), $sformatf("%s for TxnID %0d", txrsp.opcode.name(), t));
      if (reqs.exists(t)) begin
        reqs[t].dbids++;
        reqs[t].dbid_op = rsp_op_e'(txrsp.opcode);
        reqs[t].dbid = txrsp.dbid;
        reqs[t].dbid_err = txrsp.resp_err;
        reqs[t].dbid_cyc = cyc;
        if (txrsp.opcode == RSP_COMP_DBID_RESP) begin
          reqs[t].comps++;
          reqs[t].comp_err = txrsp.resp_err;
          reqs[t].comp_cyc = cyc;
        end
      end
    end
    if (send_valid) begin
      t = int'(send.txn_id);
      expect_true(reqs.exists(t) && send.opcode == DAT_COMP_DATA, $sformatf(
                  "CompData for TxnID %0d", t));
      if (reqs.exists(t)) begin
        reqs[t].cdatas++;
        reqs[t].cdata_err = send.resp_err;
        reqs[t].cdata_released = send.release_line;
      end
      send_done_due.push_back(cyc + SEND_DONE_DELAY);
      send_done_tags.push_back(send.tag);
    end

    // Reports and freed lines
    if (err_valid) begin
      wdog_reports++;
      if (err.info[19]) wdog_ack_reports++;
      wdog_info[err.info[5:0]] = err.info;
      wdog_by_entry[err.info[5:0]]++;
      $display("tb_tracker_absorb: cycle %0d: watchdog report for entry %0d, info %h", cyc,
               err.info[5:0], err.info);
    end
    if (proto_valid) proto_errors++;
    if (retire_valid) retires++;
    if (alloc_valid) allocs++;
    if (free_valid) frees.push_back(int'(free_line));
    if (u_dut.tick) last_tick = cyc;

    // Drive the next cycle
    alloc_valid = 1'b0;
    rsp_valid = 1'b0;
    absorb_clear = 1'b0;
    out_valid = 1'b0;
    send_done_valid = 1'b0;
    mem_done_valid = 1'b0;
    dat_evt_valid = 1'b0;
    for (int e = 0; e < N; e++) begin
      if (pipe_due[e] == cyc + 1 && !out_valid) begin
        out_valid = 1'b1;
        out = outcome_of(e);
        pipe_due[e] = -1;
      end else if (pipe_due[e] == cyc + 1) begin
        pipe_due[e] = cyc + 2;
      end
    end
    if (send_done_due.size() > 0 && send_done_due[0] <= cyc + 1 &&
        !(int'(send_done_tags[0]) == hold_done_tag && cyc < hold_done_until)) begin
      send_done_valid = 1'b1;
      send_done_tag   = send_done_tags.pop_front();
      void'(send_done_due.pop_front());
      if (int'(send_done_tag) < N) send_done_cyc[send_done_tag] = cyc;
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Allocate a request in the next cycle and return its TxnID
  function automatic int add(input line_addr_t line, input req_op_e opcode, input bit exp_ack,
                             input bit hold);
    int t;
    t = next_txn++;
    alloc = '0;
    alloc.opcode = opcode;
    alloc.addr = {line, 6'h0};
    alloc.src_id = node_id_t'(t % 8);
    alloc.txn_id = txn_id_t'(t);
    alloc.rn = rn_idx_t'(t % 8);
    alloc.is_rnf = 1'b1;
    alloc.size = 3'd6;
    alloc.exp_comp_ack = exp_ack;
    alloc.err = REQ_ERR_NONE;
    alloc_valid = 1'b1;
    reqs[t] = '{
        trk: int'(u_dut.alloc_id),
        line: line,
        opcode: opcode,
        exp_ack: exp_ack,
        hold: hold,
        passes: 0,
        comps: 0,
        comp_err: RESP_ERR_OK,
        cdatas: 0,
        cdata_err: RESP_ERR_OK,
        cdata_released: 1'b0,
        wait_mem: 1'b0,
        operand: 1'b0,
        dbids: 0,
        dbid_op: RSP_COMP,
        dbid: '0,
        dbid_err: RESP_ERR_OK,
        dbid_cyc: -1,
        comp_cyc: -1,
        comp_resp: RESP_I
    };
    return t;
  endfunction

  // Send the requester's CompAck for a request in the next cycle
  function automatic void comp_ack(input int t);
    rsp = '0;
    rsp.opcode = RSP_COMP_ACK;
    rsp.tgt_id = HOME_ID;
    rsp.src_id = node_id_t'(t % 8);
    rsp.txn_id = txn_id_t'(reqs[t].trk);
    rsp_valid = 1'b1;
  endfunction

  // Deliver one write-data beat for a request's entry in the next cycle, as the
  // data buffer reports the last beat of a transfer
  function automatic void data_beat(input int t);
    dat_evt = '0;
    dat_evt.owner = owner_t'(reqs[t].trk);
    dat_evt.opcode = DAT_NON_COPY_BACK_WR_DATA;
    dat_evt.resp = RESP_I;
    dat_evt.resp_err = RESP_ERR_OK;
    dat_evt.last = 1'b1;
    dat_evt.src_id = node_id_t'(t % 8);
    dat_evt_valid = 1'b1;
  endfunction

  // Let a held pass return its outcome
  function automatic void release_pass(input int t);
    reqs[t].hold = 1'b0;
    if (state[reqs[t].trk] == STATE_PASS) pipe_due[reqs[t].trk] = cyc + 2;
  endfunction

  function automatic void pulse_clear();
    absorb_clear = 1'b1;
  endfunction

  // Wait until no entry is live, issuing the clear once the tracker is idle
  task automatic drain_all(input string what);
    int start;
    start = cyc;
    while (u_dut.live != '0 && cyc - start < 4 * EXPIRY_WAIT) begin
      if (idle && absorbing != '0) pulse_clear();
      step();
    end
    run(10);
    expect_true(u_dut.live == '0 && idle, $sformatf("%s: every entry retired", what));
    expect_true(retires == allocs, $sformatf(
                "%s: %0d retirements reported for %0d allocations", what, retires, allocs));
    allocs  = 0;
    retires = 0;
    $display("tb_tracker_absorb: %s done at cycle %0d, %0d checks, %0d errors", what, cyc, checks,
             errors);
  endtask

  // Every request got exactly one completion
  function automatic void check_completions(input int first, input int last, input string what);
    for (int t = first; t <= last; t++) begin
      if (reqs.exists(t)) begin
        expect_true(
            reqs[t].comps + reqs[t].cdatas == 1, $sformatf(
            "%s: request %0d got %0d Comps and %0d CompData", what, t, reqs[t].comps, reqs[t].cdatas
            ));
      end
    end
  endfunction

  function automatic bit errored(input int t);
    return (reqs[t].comps > 0 && reqs[t].comp_err == RESP_ERR_NDERR) ||
        (reqs[t].cdatas > 0 && reqs[t].cdata_err == RESP_ERR_NDERR);
  endfunction

  // An entry chained behind one whose pass is held in the pipe expires and is
  // absorbed. The clear comes some cycles after that expiry, and new requests to
  // the line follow it. None of them may start while the held pass is in flight.
  task automatic test_clear_behind(input int chained, input int clear_at, input int late_at);
    int a;
    int behind[$];
    int c;
    int d;
    int first;
    int fire_cyc;
    string what;
    line_addr_t line;
    what = $sformatf("%0d chained, clear %0d cycles after the expiry", chained, clear_at);
    $display("tb_tracker_absorb: %s", what);
    line = line_addr_t'(42'h1234_0 + clear_at);
    first = next_txn;

    // Hold the first request in the pipe and chain the others behind it
    a = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b1);
    step();
    while (reqs[a].passes == 0) step();
    for (int k = 0; k < chained; k++) begin
      behind.push_back(add(line, REQ_READ_ONCE, 1'b0, 1'b0));
      step();
    end
    run(3);
    for (int k = 0; k < chained; k++) begin
      expect_true(state[reqs[behind[k]].trk] == STATE_CHAIN, $sformatf(
                  "%s: request %0d chained", what, behind[k]));
    end

    // Expire, then clear at the chosen cycle
    while (!fired[reqs[behind[0]].trk]) step();
    fire_cyc = cyc;
    while (cyc < fire_cyc + clear_at) step();
    pulse_clear();
    step();
    expect_true(state[reqs[a].trk] == STATE_PASS, $sformatf("%s: first pass still held", what));

    // New requests to the line right after the clear and later
    c = add(line, REQ_READ_SHARED, 1'b0, 1'b0);
    step();
    run(late_at);
    d = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b0);
    step();
    run(60);
    expect_true(reqs[c].passes == 0 && reqs[d].passes == 0, $sformatf(
                "%s: no pass of a new request while the first pass is held", what));

    // The held pass returns, and its entry, expired, is absorbed
    release_pass(a);
    run(60);
    expect_true(absorbing[reqs[a].trk], $sformatf("%s: first entry absorbing", what));
    foreach (behind[k]) begin
      expect_true(errored(behind[k]), $sformatf(
                  "%s: request %0d behind completed with NDERR", what, behind[k]));
    end
    expect_true(reqs[c].passes == 0 && reqs[d].passes == 0 && errored(c) && errored(d), $sformatf(
                "%s: new requests completed through the error flow", what));
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // The chained entry expires one watchdog tick before the request chained behind
  // it, and the clear comes before, with or after its release. The release must
  // still wake that request into the error flow while the held pass is in flight.
  task automatic test_clear_before_release(input int clear_at);
    int a;
    int b;
    int d;
    int first;
    int fire_cyc;
    string what;
    line_addr_t line;
    what = $sformatf("clear %0d cycles after an expiry with a younger request behind", clear_at);
    $display("tb_tracker_absorb: %s", what);
    line = line_addr_t'(42'h4567_0 + clear_at);
    first = next_txn;
    a = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b1);
    step();
    while (reqs[a].passes == 0) step();
    b = add(line, REQ_READ_ONCE, 1'b0, 1'b0);
    step();
    while (!u_dut.tick) step();
    run(2);
    d = add(line, REQ_READ_SHARED, 1'b0, 1'b0);
    step();

    // Clear around the release of the expired entry
    while (!fired[reqs[b].trk]) step();
    fire_cyc = cyc;
    expect_true(!fired[reqs[d].trk], $sformatf("%s: the younger request not yet expired", what));
    while (cyc < fire_cyc + clear_at) step();
    pulse_clear();
    step();
    run(40);
    expect_true(reqs[d].passes == 0 && errored(d), $sformatf(
                "%s: request behind completed through the error flow, with no pass", what));
    release_pass(a);
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // The outcome of a request returns at each cycle around its watchdog expiry, so
  // that the expiry meets the retire pick and the retirement. The entry either
  // retires or absorbs, and reports its retirement once either way.
  task automatic test_expiry_at_retire(input int lead);
    int a;
    int b;
    int first;
    string what;
    line_addr_t line;
    what = $sformatf("outcome %0d cycles before the watchdog tick that expires it", lead);
    $display("tb_tracker_absorb: %s", what);
    line = line_addr_t'(42'h5678_0 + lead);
    first = next_txn;
    a = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b1);
    step();
    while (reqs[a].passes == 0) step();
    while (!u_dut.tick) step();
    run(2);
    b = add(line, REQ_READ_ONCE, 1'b0, 1'b0);
    step();
    while (!(wdog_count[reqs[a].trk] == WDOG_LIMIT - 1 &&
             u_dut.u_report.tick_count_r == 8'(255 - lead))) begin
      step();
    end
    release_pass(a);
    run(60);
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // The held pass returns while the chained entry is absorbing, and the clear comes
  // some cycles after the outcome: in the cycle the first entry absorbs, releases
  // its chain or wakes the chained entry, or once both are absorbing. A new request
  // follows the clear at once.
  task automatic test_clear_around_outcome(input int clear_at);
    int a;
    int b;
    int c;
    int first;
    int out_cyc;
    string what;
    line_addr_t line;
    what = $sformatf("clear %0d cycles after the held outcome", clear_at);
    $display("tb_tracker_absorb: %s", what);
    line = line_addr_t'(42'h2345_0 + clear_at);
    first = next_txn;
    a = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b1);
    step();
    while (reqs[a].passes == 0) step();
    b = add(line, REQ_READ_ONCE, 1'b0, 1'b0);
    step();
    while (!absorbing[reqs[b].trk]) step();
    run(10);

    // Return the outcome, then clear and send a new request
    release_pass(a);
    while (!out_valid) step();
    out_cyc = cyc;
    while (cyc < out_cyc + clear_at) step();
    pulse_clear();
    step();
    c = add(line, REQ_READ_SHARED, 1'b0, 1'b0);
    step();
    run(60);
    expect_true(errored(a) && errored(b), $sformatf(
                "%s: expired requests completed with NDERR", what));
    drain_all(what);
    check_completions(first, next_txn - 1, what);
    expect_true(errored(c) || reqs[c].passes == 1, $sformatf(
                "%s: new request completed through the error flow or served", what));
  endtask

  // A read whose CompData has gone out expires while its requester withholds
  // CompAck. It logs with the CompAck bit, completes nobody, absorbs and frees its
  // line, and a CompAck that arrives later is dropped.
  task automatic test_comp_ack_expiry();
    int a;
    int b;
    int c;
    int ack_reports;
    int protos;
    int trk;
    line_addr_t line;
    $display("tb_tracker_absorb: expiry while waiting only for CompAck");
    line = line_addr_t'(42'h3456_0);
    ack_reports = wdog_ack_reports;
    a = add(line, REQ_READ_SHARED, 1'b1, 1'b0);
    step();
    trk = reqs[a].trk;
    while (reqs[a].cdatas == 0) step();
    run(10);
    expect_true(u_dut.live[trk] && ack_wait[trk], "entry waits for CompAck");

    // A request to the line chains behind it
    frees.delete();
    b = add(line, REQ_READ_ONCE, 1'b0, 1'b0);
    step();
    while (!absorbing[trk]) step();
    run(20);
    expect_true(
        wdog_ack_reports == ack_reports + 1 && wdog_info[trk][19] && wdog_info[trk][14:12] == 3'd7,
        "watchdog report with the CompAck bit");
    expect_true(reqs[a].cdatas == 1 && reqs[a].comps == 0, "no second completion");
    expect_true(errored(b) && reqs[b].passes == 0,
                "chained request completed through the error flow");
    expect_true(reqs[a].cdata_released && !(trk inside {frees}),
                "line let go by the CompData send and not freed again");

    // A late CompAck reaches the entry and changes nothing
    protos = proto_errors;
    comp_ack(a);
    step();
    run(20);
    expect_true(proto_errors == protos, "late CompAck not logged");
    expect_true(absorbing[trk] && idle, "entry still absorbing and idle");

    // A new request to the line completes through the error flow until the clear
    c = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b0);
    step();
    run(20);
    expect_true(errored(c) && reqs[c].passes == 0, "new request completed through the error flow");
    pulse_clear();
    step();
    run(10);
    expect_true(!u_dut.live[trk], "entry retired after the clear");
    c = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b0);
    step();
    run(30);
    expect_true(reqs[c].passes == 1 && reqs[c].comps == 1 && !errored(c),
                "request after the clear served");
    drain_all("expiry while waiting for CompAck");
    check_completions(a, next_txn - 1, "expiry while waiting for CompAck");
  endtask


  // Wait for a watchdog tick and return the cycle in which an entry allocated two
  // cycles later expires: the cycle after the WDOG_LIMIT-th tick that follows it
  task automatic expiry_window(output int expiry);
    step();
    while (!u_dut.tick) step();
    expiry = cyc + int'(WDOG_LIMIT) * TICK_CYCLES + 1;
    run(2);
  endtask

  // Start a case with no records counted. The TxnIDs start again from 1, because
  // they are 8 bits wide and every earlier request has completed.
  function automatic void clear_reports();
    foreach (wdog_by_entry[e]) wdog_by_entry[e] = 0;
    reqs.delete();
    next_txn = 1;
  endfunction

  // Check an entry that took its last CompAck ack_lead cycles after its expiry
  // cycle: before it, the entry retires with no record, and from the expiry cycle
  // on it logs once and absorbs
  function automatic void check_ack_outcome(input int t, input int ack_lead, input string what);
    int trk;
    trk = reqs[t].trk;
    if (ack_lead < 0) begin
      expect_true(!u_dut.live[trk] && wdog_by_entry[trk] == 0, $sformatf(
                  "%s: entry %0d retired with %0d records", what, trk, wdog_by_entry[trk]));
    end else begin
      expect_true(absorbing[trk] && wdog_by_entry[trk] == 1, $sformatf(
                  "%s: entry %0d absorbing with %0d records", what, trk, wdog_by_entry[trk]));
    end
  endfunction

  // A read waits only for its CompAck, which arrives at a cycle around its expiry.
  // A neighbour allocated in the same tick window expires in the same cycle with
  // its pass held, so its record competes for the report in that cycle. The
  // neighbour takes the lower entry number when it is allocated first.
  task automatic test_ack_at_expiry(input int ack_lead, input bit neighbour_first);
    int a;
    int z;
    int first;
    int expiry;
    string side;
    string what;
    side = neighbour_first ? "first" : "second";
    what = $sformatf("CompAck %0d cycles from the expiry, neighbour %s", ack_lead, side);
    $display("tb_tracker_absorb: %s", what);
    clear_reports();
    first = next_txn;
    expiry_window(expiry);
    if (neighbour_first) begin
      z = add(line_addr_t'(42'h6789_0 + ack_lead), REQ_READ_ONCE, 1'b0, 1'b1);
      step();
    end
    a = add(line_addr_t'(42'h789a_0 + ack_lead), REQ_READ_SHARED, 1'b1, 1'b0);
    step();
    if (!neighbour_first) begin
      z = add(line_addr_t'(42'h6789_0 + ack_lead), REQ_READ_ONCE, 1'b0, 1'b1);
      step();
    end
    while (reqs[a].cdatas == 0) step();
    run(10);
    expect_true(ack_wait[reqs[a].trk], $sformatf("%s: entry waits for CompAck", what));

    // Send the CompAck in the chosen cycle
    while (cyc < expiry + ack_lead) step();
    comp_ack(a);
    step();
    run(40);
    check_ack_outcome(a, ack_lead, what);
    expect_true(wdog_by_entry[reqs[z].trk] == 1, $sformatf(
                "%s: neighbour logged once (%0d records)", what, wdog_by_entry[reqs[z].trk]));
    release_pass(z);
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // The same race for an entry that completed through the error flow behind an
  // absorbed line and has released its chain. Once released it no longer holds
  // the line, so an expiry in the cycle its retirement is picked must not free it.
  task automatic test_error_flow_ack_at_expiry(input int ack_lead);
    int a;
    int b;
    int d;
    int first;
    int expiry;
    string what;
    line_addr_t line;
    what = $sformatf("error-flow CompAck %0d cycles from the expiry", ack_lead);
    $display("tb_tracker_absorb: %s", what);
    line = line_addr_t'(42'h89ab_0 + ack_lead);
    clear_reports();
    first = next_txn;
    a = add(line, REQ_CLEAN_SHARED, 1'b0, 1'b1);
    step();
    while (reqs[a].passes == 0) step();
    b = add(line, REQ_READ_ONCE, 1'b0, 1'b0);
    step();
    expiry_window(expiry);
    d = add(line, REQ_READ_SHARED, 1'b1, 1'b0);
    step();

    // The chained entry expires a tick earlier and wakes this one into the error flow
    while (reqs[d].cdatas == 0) step();
    run(10);
    expect_true(errored(d) && ack_wait[reqs[d].trk] && err_flow[reqs[d].trk], $sformatf(
                "%s: request behind completed with NDERR and waits for CompAck", what));
    expect_true(cyc < expiry - 8, $sformatf("%s: error flow started well before the expiry", what));
    while (cyc < expiry + ack_lead) step();
    comp_ack(d);
    step();
    run(40);
    check_ack_outcome(d, ack_lead, what);
    expect_true(wdog_by_entry[reqs[b].trk] == 1, $sformatf("%s: chained entry logged once", what));
    release_pass(a);
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // A read waits for its memory response, which arrives at a cycle around the
  // expiry. A response before the expiry cycle lets the CompData go out with its
  // data, and one in the expiry cycle or later leaves the entry to complete with
  // NDERR. The entry expires unless its CompData has gone out and its send done
  // has arrived before the expiry cycle.
  task automatic test_mem_at_expiry(input int mem_lead);
    int a;
    int trk;
    int first;
    int expiry;
    string what;
    what = $sformatf("memory response %0d cycles from the expiry", mem_lead);
    $display("tb_tracker_absorb: %s", what);
    clear_reports();
    first = next_txn;
    expiry_window(expiry);
    a = add(line_addr_t'(42'hcdef_0 + 16 + mem_lead), REQ_READ_ONCE, 1'b0, 1'b0);
    reqs[a].wait_mem = 1'b1;
    step();
    trk = reqs[a].trk;
    send_done_cyc[trk] = -1;
    while (reqs[a].passes == 0) step();

    // Answer from memory in the chosen cycle
    while (cyc < expiry + mem_lead) step();
    mem_done_valid = 1'b1;
    mem_done_trk   = trk_id_t'(trk);
    step();
    run(40);
    if (mem_lead < 0) begin
      expect_true(reqs[a].cdatas == 1 && reqs[a].cdata_err == RESP_ERR_OK, $sformatf(
                  "%s: CompData with the data", what));
    end else begin
      expect_true(reqs[a].cdatas == 1 && reqs[a].cdata_err == RESP_ERR_NDERR, $sformatf(
                  "%s: CompData with NDERR", what));
    end
    if (send_done_cyc[trk] >= 0 && send_done_cyc[trk] < expiry) begin
      expect_true(!u_dut.live[trk] && wdog_by_entry[trk] == 0, $sformatf(
                  "%s: entry retired with %0d records", what, wdog_by_entry[trk]));
    end else begin
      expect_true(absorbing[trk] && wdog_by_entry[trk] == 1, $sformatf(
                  "%s: entry absorbing with %0d records", what, wdog_by_entry[trk]));
    end
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // Two reads complete in the same cycle, the older by its CompAck and the younger
  // by its send done, so the younger waits a cycle for its retire turn. A
  // completion before the expiry cycle retires both with no record, even where the
  // younger's retirement falls after the expiry cycle.
  task automatic test_retire_behind_older(input int done_lead);
    int a;
    int y;
    int first;
    int expiry;
    string what;
    what = $sformatf("two completions %0d cycles from the expiry", done_lead);
    $display("tb_tracker_absorb: %s", what);
    clear_reports();
    first = next_txn;
    expiry_window(expiry);
    a = add(line_addr_t'(42'hdef0_0 + 16 + done_lead), REQ_READ_SHARED, 1'b1, 1'b0);
    step();
    y = add(line_addr_t'(42'hdef1_0 + 16 + done_lead), REQ_READ_ONCE, 1'b0, 1'b0);
    hold_done_tag = reqs[y].trk;
    hold_done_until = expiry + done_lead;
    step();
    while (reqs[a].cdatas == 0 || reqs[y].cdatas == 0) step();

    // Complete both in the chosen cycle
    while (cyc < expiry + done_lead) step();
    comp_ack(a);
    step();
    hold_done_tag = -1;
    expect_true(send_done_cyc[reqs[y].trk] == expiry + done_lead, $sformatf(
                "%s: send done of the younger read in the chosen cycle", what));
    run(40);
    check_ack_outcome(a, done_lead, what);
    check_ack_outcome(y, done_lead, what);
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // Nine reads expire in one cycle while waiting for CompAck. The oldest has the
  // highest entry number, so its record is reported last, after it could have
  // released its chain and been cleared. The clear comes a few cycles after the
  // expiry, and every record must still be reported once.
  task automatic test_records_before_clear(input int clear_at);
    int fillers[$];
    int reads[$];
    int old;
    int first;
    int expiry;
    int total;
    line_addr_t base;
    string what;
    what = $sformatf("nine expiries and a clear %0d cycles later", clear_at);
    $display("tb_tracker_absorb: %s", what);
    clear_reports();
    first = next_txn;
    base  = line_addr_t'(42'h9abc_00 + 32 * clear_at);
    expiry_window(expiry);

    // Take the low entry numbers with short reads while the oldest is allocated
    for (int k = 0; k < 8; k++) begin
      fillers.push_back(add(base + k, REQ_READ_ONCE, 1'b0, 1'b0));
      step();
    end
    old = add(base + 8, REQ_READ_SHARED, 1'b1, 1'b0);
    step();
    foreach (fillers[k]) begin
      while (u_dut.live[reqs[fillers[k]].trk]) step();
    end
    for (int k = 0; k < 8; k++) begin
      reads.push_back(add(base + 16 + k, REQ_READ_SHARED, 1'b1, 1'b0));
      step();
    end
    foreach (reads[k]) begin
      expect_true(reqs[reads[k]].trk < reqs[old].trk, $sformatf(
                  "%s: younger read on a lower entry number", what));
    end
    expect_true(cyc < expiry - 20, $sformatf("%s: all allocated in one tick window", what));

    // Clear after the expiry
    while (cyc < expiry + clear_at) step();
    pulse_clear();
    step();
    run(60);
    total = 0;
    foreach (wdog_by_entry[e]) total += wdog_by_entry[e];
    expect_true(wdog_by_entry[reqs[old].trk] == 1, $sformatf(
                "%s: oldest entry logged once (%0d records)", what, wdog_by_entry[reqs[old].trk]));
    foreach (reads[k]) begin
      expect_true(wdog_by_entry[reqs[reads[k]].trk] == 1, $sformatf(
                  "%s: entry %0d logged once", what, reqs[reads[k]].trk));
    end
    expect_true(total == 9, $sformatf("%s: %0d records for nine expiries", what, total));
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // Sweeps of one case across a range of offsets from the expiry or the clear
  typedef enum {
    SWEEP_CLEAR_BEHIND_ONE,
    SWEEP_CLEAR_BEHIND_TWO,
    SWEEP_CLEAR_AROUND_OUTCOME,
    SWEEP_CLEAR_BEFORE_RELEASE,
    SWEEP_EXPIRY_AT_RETIRE,
    SWEEP_ACK_AT_EXPIRY,
    SWEEP_ERROR_FLOW_ACK,
    SWEEP_RECORDS_BEFORE_CLEAR,
    SWEEP_MEM_AT_EXPIRY,
    SWEEP_RETIRE_BEHIND_OLDER
  } sweep_e;

  // Run the case of a sweep once for every offset from first to last
  task automatic sweep(input sweep_e kind, input int first, input int last);
    for (int k = first; k <= last; k++) begin
      unique case (kind)
        SWEEP_CLEAR_BEHIND_ONE: test_clear_behind(1, k, 0);
        SWEEP_CLEAR_BEHIND_TWO: test_clear_behind(2, k, 4);
        SWEEP_CLEAR_AROUND_OUTCOME: test_clear_around_outcome(k);
        SWEEP_CLEAR_BEFORE_RELEASE: test_clear_before_release(k);
        SWEEP_EXPIRY_AT_RETIRE: test_expiry_at_retire(k);
        SWEEP_ACK_AT_EXPIRY: begin
          test_ack_at_expiry(k, 1'b0);
          test_ack_at_expiry(k, 1'b1);
        end
        SWEEP_ERROR_FLOW_ACK: test_error_flow_ack_at_expiry(k);
        SWEEP_RECORDS_BEFORE_CLEAR: test_records_before_clear(k);
        SWEEP_MEM_AT_EXPIRY: test_mem_at_expiry(k);
        SWEEP_RETIRE_BEHIND_OLDER: test_retire_behind_older(k);
      endcase
    end
  endtask

  // An AtomicStore completes with Comp, and the free of its operand line then
  // stalls for stall_ticks tick periods from the completion. A stall shorter than
  // WDOG_LIMIT periods ends with the entry retiring with no record. A longer one
  // expires the completed entry: it logs once with the completed bit, completes
  // nobody, absorbs, and a new request to its line completes at once through the
  // error flow, while a request to another line is served meanwhile. The operand
  // line is freed once the stall ends, and the clear retires the entry.
  task automatic test_completed_stall(input int stall_ticks);
    int a;
    int c;
    int o;
    int trk;
    int first;
    int done_cyc;
    int fire_cyc;
    bit expire;
    string what;
    line_addr_t line;
    what = $sformatf("operand free stalled %0d tick periods after the completion", stall_ticks);
    $display("tb_tracker_absorb: %s", what);
    expire = stall_ticks > int'(WDOG_LIMIT);
    line = line_addr_t'(42'h9abc_0 + stall_ticks);
    clear_reports();
    first = next_txn;
    frees.delete();
    force u_dut.u_retire.drop_pick = '0;
    a = add(line, REQ_ATOMIC_STORE, 1'b0, 1'b0);
    reqs[a].operand = 1'b1;
    trk = reqs[a].trk;
    step();
    while (reqs[a].comps == 0) step();
    done_cyc = cyc;
    run(10);
    expect_true(u_dut.live[trk] && has_operand[trk] && flow_done[trk], $sformatf(
                "%s: completed entry holds its operand line", what));

    // Another line is served while the operand free stalls
    o = add(line + 1, REQ_READ_ONCE, 1'b0, 1'b0);
    step();
    while (reqs[o].cdatas == 0 && cyc - done_cyc < 2 * TICK_CYCLES) step();
    expect_true(reqs[o].cdatas == 1 && reqs[o].cdata_err == RESP_ERR_OK, $sformatf(
                "%s: a request to another line is served during the stall", what));

    // Hold the stall for its length, or until the completed entry expires
    fire_cyc = -1;
    while (cyc < done_cyc + stall_ticks * TICK_CYCLES) begin
      step();
      if (fire_cyc < 0 && fired[trk]) fire_cyc = cyc;
    end
    if (expire) begin
      expect_true(fire_cyc >= done_cyc + int'(WDOG_LIMIT) * TICK_CYCLES &&
                  fire_cyc <= done_cyc + (int'(WDOG_LIMIT) + 1) * TICK_CYCLES + 2, $sformatf(
                  "%s: expired at cycle %0d, %0d cycles after the completion", what, fire_cyc,
                  fire_cyc - done_cyc));
      run(10);
      expect_true(wdog_by_entry[trk] == 1 && wdog_info[trk][23] && !wdog_info[trk][21] &&
                  !wdog_info[trk][20], $sformatf(
                  "%s: one record with the completed bit, info %h", what, wdog_info[trk]));
      expect_true(absorbing[trk], $sformatf("%s: completed entry absorbing", what));

      // A new request to the line completes at once through the error flow
      c = add(line, REQ_READ_ONCE, 1'b0, 1'b0);
      step();
      run(PIPE_DELAY + 4);
      expect_true(reqs[c].cdatas == 1 && err_flow[reqs[c].trk], $sformatf(
                  "%s: request to the absorbed line completed at once", what));
      expect_true(errored(c) && wdog_by_entry[reqs[c].trk] == 0, $sformatf(
                  "%s: request to the absorbed line completed with NDERR and no record", what));
    end else begin
      expect_true(fire_cyc < 0 && wdog_by_entry[trk] == 0 && u_dut.live[trk], $sformatf(
                  "%s: entry still waits, with no record", what));
    end

    // End the stall: the operand line is freed and the entry retires, at once or on
    // the clear
    release u_dut.u_retire.drop_pick;
    run(20);
    expect_true(frees.size() > 0 && (int'(DB_LINES - 1 - trk) inside {frees}), $sformatf(
                "%s: operand line freed once the stall ends", what));
    if (!expire) begin
      expect_true(!u_dut.live[trk] && wdog_by_entry[trk] == 0, $sformatf(
                  "%s: entry retired with no record", what));
    end
    expect_true(reqs[a].comps == 1 && reqs[a].comp_err == RESP_ERR_OK, $sformatf(
                "%s: the atomic's one Comp, with no error", what));
    drain_all(what);
    check_completions(first, next_txn - 1, what);
  endtask

  // An illegal DVMOp takes the error flow: DBIDResp with DBID = its entry, then Comp I with NDERR, never
  // CompDBIDResp, one data beat and no CompAck, even where the request asks for
  // one. Its data beat arrives beat_at cycles after the allocation, or never
  // (beat_at < 0), when the entry expires waiting for it with its Comp already
  // sent, as a write given DBIDResp without Comp, and absorbs. The entry frees
  // once the beat is in and both responses have left.
  task automatic test_dvm_error(input int beat_at, input bit ask_ack);
    int t;
    int trk;
    int first;
    int start;
    int passes_before;
    string what;
    what = $sformatf("illegal DVMOp, data beat at %0d%s", beat_at,
                     ask_ack ? ", CompAck asked" : "");
    $display("tb_tracker_absorb: %s", what);
    clear_reports();
    first = next_txn;
    t = add(line_addr_t'(42'hdd00_0 + beat_at + 100), REQ_DVM_OP, ask_ack, 1'b0);
    alloc.err = REQ_ERR_ILLEGAL;
    alloc.size = 3'd3;
    trk = reqs[t].trk;
    start = cyc;
    step();
    while (cyc < start + 12 && !(beat_at >= 0 && cyc == start + beat_at)) step();
    if (beat_at >= 0 && beat_at < 12) begin
      data_beat(t);
      step();
    end
    while (cyc < start + 12) step();

    // Both responses have left, apart and in order, and the entry made no pass
    expect_true(reqs[t].dbids == 1 && reqs[t].dbid_op == RSP_DBID_RESP &&
                reqs[t].dbid == (TXN_TRK_BASE | txn_id_t'(trk)), $sformatf(
                "%s: one DBIDResp with DBID = entry %0d (%0d, %s, DBID %0d)", what, trk,
                reqs[t].dbids, reqs[t].dbid_op.name(), reqs[t].dbid));
    expect_true(reqs[t].comps == 1 && reqs[t].comp_err == RESP_ERR_NDERR &&
                reqs[t].comp_resp == RESP_I && reqs[t].comp_cyc > reqs[t].dbid_cyc, $sformatf(
                "%s: one Comp I with NDERR after the DBIDResp", what));
    expect_true(reqs[t].passes == 0 && err_flow[trk], $sformatf(
                "%s: error flow, no pass", what));

    if (beat_at >= 12) begin
      // Comp has left and the entry still waits for the beat
      expect_true(u_dut.live[trk], $sformatf("%s: entry waits for its data beat", what));
      while (cyc < start + beat_at) step();
      data_beat(t);
      step();
    end
    if (beat_at >= 0) begin
      run(8);
      expect_true(!u_dut.live[trk] && wdog_by_entry[trk] == 0, $sformatf(
                  "%s: entry freed after its one beat, with no record", what));
    end else begin
      // No beat: the entry expires waiting for it and completes nobody again
      while (!fired[trk] && cyc - start < EXPIRY_WAIT) step();
      run(10);
      expect_true(wdog_by_entry[trk] == 1 && wdog_info[trk][18] && !wdog_info[trk][19] &&
                  !wdog_info[trk][21] && absorbing[trk], $sformatf(
                  "%s: expired waiting for write data only, absorbing, info %h", what,
                  wdog_info[trk]));
      expect_true(reqs[t].comps == 1 && reqs[t].dbids == 1, $sformatf(
                  "%s: no further response at the expiry", what));

      // A beat after the expiry is dropped
      data_beat(t);
      step();
      run(4);
      expect_true(absorbing[trk], $sformatf("%s: late beat dropped, still absorbing", what));
    end
    drain_all(what);
    check_completions(first, next_txn - 1, what);
    expect_true(reqs[t].dbids == 1 && reqs[t].comps == 1, $sformatf(
                "%s: DBIDResp and Comp once each", what));
  endtask

  initial begin
    $display("tb_tracker_absorb: start");
    checks = 0;
    errors = 0;
    cyc = 0;
    next_txn = 1;
    pair_cycles = 0;
    last_tick = -1;
    wdog_reports = 0;
    wdog_ack_reports = 0;
    proto_errors = 0;
    allocs = 0;
    retires = 0;
    foreach (pipe_due[e]) pipe_due[e] = -1;
    cfg = '0;
    cfg.wdog_limit = WDOG_LIMIT;
    alloc_valid = 1'b0;
    alloc = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    out_valid = 1'b0;
    out = '0;
    send_done_valid = 1'b0;
    send_done_tag = '0;
    mem_done_valid = 1'b0;
    mem_done_trk = '0;
    hold_done_tag = -1;
    hold_done_until = 0;
    absorb_clear = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    run(2);
    expect_true(idle, "idle after reset");

    test_comp_ack_expiry();
    sweep(SWEEP_CLEAR_BEHIND_ONE, 0, 8);
    sweep(SWEEP_CLEAR_BEHIND_TWO, 0, 8);
    test_clear_behind(3, 3, 20);
    sweep(SWEEP_CLEAR_AROUND_OUTCOME, 0, 12);
    sweep(SWEEP_CLEAR_BEFORE_RELEASE, 0, 4);
    sweep(SWEEP_EXPIRY_AT_RETIRE, 0, 14);
    sweep(SWEEP_ACK_AT_EXPIRY, -6, 3);
    sweep(SWEEP_ERROR_FLOW_ACK, -4, 2);
    sweep(SWEEP_RECORDS_BEFORE_CLEAR, 0, 8);
    sweep(SWEEP_MEM_AT_EXPIRY, -10, 2);
    sweep(SWEEP_RETIRE_BEHIND_OLDER, -3, 1);
    for (int k = 1; k <= 4; k++) begin
      test_dvm_error(k, 1'b0);
    end
    test_dvm_error(40, 1'b0);
    test_dvm_error(40, 1'b1);
    test_dvm_error(-1, 1'b0);
    test_completed_stall(int'(WDOG_LIMIT) - 1);
    test_completed_stall(int'(WDOG_LIMIT) + 2);

    $display(
        "tb_tracker_absorb: %0d watchdog reports, %0d with the CompAck bit, %0d cycles with two active entries of a line",
        wdog_reports, wdog_ack_reports, pair_cycles);
    $display("tb_tracker_absorb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_tracker_absorb: FAIL");
    $display("tb_tracker_absorb: PASS");
    $finish;
  end

endmodule
