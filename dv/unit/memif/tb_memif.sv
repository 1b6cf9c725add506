// Memory interface unit testbench

module tb_memif;

  import ehn_pkg::*;

  localparam int CYCLES = 30000;
  localparam int LINES = 6;
  localparam node_id_t NODE_ID = 7'h40;
  localparam node_id_t MEM_NID = 7'h50;
  localparam logic [TXN_ID_W-MEM_WR_ID_W-1:0] WR_TXN_HIGH = TXN_MEMIF_BASE[TXN_ID_W-1:MEM_WR_ID_W];

  // Operation kinds
  typedef enum int {
    OP_READ,
    OP_DMT,
    OP_WRITE,
    OP_DWT
  } op_kind_e;

  // One accepted command, as the model keeps it
  typedef struct {
    op_kind_e kind;
    mem_cmd_t cmd;
    bit sent;
    bit done;
    bit dbid_got;
    bit comp_got;
    bit data_sent;
    bit data_done;
    txn_id_t mem_dbid;
    txn_id_t wr_txn;
  } op_t;

  // Memory response or data beat waiting to be delivered
  typedef struct {
    int unsigned due;
    int id;
    int stage;
  } mem_job_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic cmd_valid;
  mem_cmd_t cmd;
  logic [5:0] rd_free;
  logic [4:0] wr_free;
  logic rd_freed;
  logic wr_freed;
  logic txreq_valid;
  req_flit_t txreq;
  logic txreq_ready;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  logic send_valid;
  db_send_t send;
  logic send_ready;
  logic send_done_valid;
  owner_t send_done_tag;
  logic slc_done_valid;
  slc_ddone_t slc_done;
  logic done_valid;
  trk_id_t done_trk;
  logic err_valid;
  err_rpt_t err;
  logic idle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_memif u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_node_id        (NODE_ID),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_rd_free        (rd_free),
      .o_wr_free        (wr_free),
      .o_rd_freed       (rd_freed),
      .o_wr_freed       (wr_freed),
      .o_txreq_valid    (txreq_valid),
      .o_txreq          (txreq),
      .i_txreq_ready    (txreq_ready),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp),
      .i_dat_evt_valid  (dat_evt_valid),
      .i_dat_evt        (dat_evt),
      .o_send_valid     (send_valid),
      .o_send           (send),
      .i_send_ready     (send_ready),
      .i_send_done_valid(send_done_valid),
      .i_send_done_tag  (send_done_tag),
      .i_slc_done_valid (slc_done_valid),
      .i_slc_done       (slc_done),
      .i_trk_absorbing  ('0),
      .o_done_valid     (done_valid),
      .o_done_trk       (done_trk),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_idle           (idle)
  );

  // Model state
  op_t ops[$];
  int line_queue[LINES][$];
  bit trk_live[TRK_ENTRIES];
  bit line_held[DB_LINES];
  bit fill_wait[DB_LINES];
  mem_job_t rsp_jobs[$];
  mem_job_t dat_jobs[$];
  mem_job_t done_jobs[$];
  mem_job_t fill_jobs[$];
  int expect_done[$];
  int direct_done[$];
  int model_rd_free;
  int model_wr_free;
  int rd_freed_next;
  int wr_freed_next;
  int unsigned now;
  int errors;
  int checks;
  int count_sent[4];
  int count_done[4];
  int count_events;
  line_addr_t base;

  task automatic fail(input string what);
    errors++;
    $display("tb_memif: ERROR cycle %0d: %s", now, what);
  endtask

  function automatic int line_of(input line_addr_t addr);
    return int'(addr - base);
  endfunction

  // The op that must leave next on a line: the oldest one not complete
  function automatic int line_head(input int line);
    foreach (line_queue[line][i]) begin
      if (!ops[line_queue[line][i]].done) return line_queue[line][i];
    end
    return -1;
  endfunction

  // A completed slot shows in the free counts a cycle after it frees
  function automatic void complete(input int id);
    ops[id].done = 1'b1;
    count_done[ops[id].kind]++;
    if (ops[id].kind inside {OP_READ, OP_DMT}) begin
      rd_freed_next++;
      trk_live[ops[id].cmd.trk] = 1'b0;
    end else begin
      wr_freed_next++;
      if (ops[id].kind == OP_DWT) trk_live[ops[id].cmd.trk] = 1'b0;
    end
  endfunction

  function automatic bit all_done();
    foreach (ops[i]) if (!ops[i].done) return 1'b0;
    return 1'b1;
  endfunction

  // Forget everything, as a reset does
  function automatic void restart();
    ops.delete();
    for (int l = 0; l < LINES; l++) line_queue[l].delete();
    foreach (trk_live[t]) trk_live[t] = 1'b0;
    foreach (line_held[l]) line_held[l] = 1'b0;
    foreach (fill_wait[l]) fill_wait[l] = 1'b0;
    rsp_jobs.delete();
    dat_jobs.delete();
    done_jobs.delete();
    fill_jobs.delete();
    expect_done.delete();
    direct_done.delete();
    model_rd_free = MEM_RD_MAX;
    model_wr_free = MEM_WR_MAX;
    rd_freed_next = 0;
    wr_freed_next = 0;
  endfunction

  // Make a random command, or none when its resource is taken
  function automatic bit make_command(input int direct_pct, output mem_cmd_t c, output op_kind_e k);
    int trk;
    c = '0;
    k = op_kind_e'($urandom_range(0, 3));
    if (k inside {OP_DMT, OP_DWT} && $urandom_range(99) >= direct_pct) k = op_kind_e'(int'(k) - 1);
    c.write = k inside {OP_WRITE, OP_DWT};
    c.direct = k inside {OP_DMT, OP_DWT};
    c.full = (k == OP_DWT) ? 1'($urandom_range(1)) : 1'($urandom_range(1));
    c.addr = base + line_addr_t'($urandom_range(LINES - 1));
    trk = $urandom_range(TRK_ENTRIES - 1);
    c.trk = trk_id_t'(trk);
    if (c.direct) begin
      c.return_nid = node_id_t'($urandom_range(8, 39));
      c.return_txn_id = txn_id_t'($urandom);
    end
    if (k inside {OP_READ, OP_DMT, OP_DWT} && trk_live[trk]) return 1'b0;
    if (c.write && model_wr_free == 0) return 1'b0;
    if (!c.write && model_rd_free == 0) return 1'b0;
    if (k == OP_WRITE) begin
      c.line = db_line_t'($urandom);
      for (int i = 0; i < DB_LINES && line_held[c.line]; i++) c.line = c.line + 1'b1;
      if (line_held[c.line]) return 1'b0;
      c.data_pending = ($urandom_range(3) == 0);
    end
    return 1'b1;
  endfunction

  // Check a REQ flit against the op that must leave on its line
  task automatic check_req();
    int line;
    int id;
    req_flit_t want;
    checks++;
    line = line_of(txreq.addr[ADDR_W-1:LINE_OFF_W]);
    if (line < 0 || line >= LINES) begin
      fail($sformatf("REQ to unknown line %h", txreq.addr));
      return;
    end
    id = line_head(line);
    if (id < 0 || ops[id].sent) begin
      fail($sformatf("REQ to line %0d while an older operation is in flight or none waits", line));
      return;
    end
    want = '0;
    want.tgt_id = MEM_NID;
    want.src_id = NODE_ID;
    want.size = 3'd6;
    want.addr = {ops[id].cmd.addr, LINE_OFF_W'(0)};
    want.allow_retry = 1'b1;
    case (ops[id].kind)
      OP_READ, OP_DMT: begin
        want.opcode = REQ_READ_NO_SNP;
        want.txn_id = txn_id_t'(ops[id].cmd.trk);
      end
      OP_DWT: begin
        want.opcode = ops[id].cmd.full ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
        want.txn_id = txn_id_t'(ops[id].cmd.trk);
      end
      default: begin
        want.opcode = ops[id].cmd.full ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
        want.txn_id = txreq.txn_id;
        if (txreq.txn_id[TXN_ID_W-1:MEM_WR_ID_W] != WR_TXN_HIGH) begin
          fail($sformatf("posted write with TxnID %h outside the write slots", txreq.txn_id));
        end
      end
    endcase
    want.return_nid = ops[id].cmd.direct ? ops[id].cmd.return_nid : NODE_ID;
    want.return_txn_id = ops[id].cmd.direct ? ops[id].cmd.return_txn_id : want.txn_id;
    if (txreq !== want) begin
      fail($sformatf(
           "REQ for a %s: got op %h txn %h ret %h/%h, want op %h txn %h ret %h/%h",
           ops[id].kind.name(),
           txreq.opcode,
           txreq.txn_id,
           txreq.return_nid,
           txreq.return_txn_id,
           want.opcode,
           want.txn_id,
           want.return_nid,
           want.return_txn_id
           ));
    end
    ops[id].sent   = 1'b1;
    ops[id].wr_txn = txreq.txn_id;
    count_sent[ops[id].kind]++;
    rsp_jobs.push_back('{due: now + $urandom_range(2, 40), id: id, stage: 0});
  endtask

  // Check write data leaving for memory
  task automatic check_send();
    int id;
    checks++;
    id = -1;
    foreach (ops[i]) begin
      if (ops[i].kind == OP_WRITE && ops[i].sent && !ops[i].done && ops[i].dbid_got &&
          !ops[i].data_sent && ops[i].cmd.line == send.line) begin
        id = i;
      end
    end
    if (id < 0) begin
      fail($sformatf("write data from line %0d that no posted write waits to send", send.line));
      return;
    end
    if (fill_wait[send.line])
      fail($sformatf("write data from line %0d before its fill", send.line));
    if (send.txn_id !== ops[id].mem_dbid || send.tgt_id !== MEM_NID ||
        send.opcode !== DAT_NON_COPY_BACK_WR_DATA || send.use_line_be !== !ops[id].cmd.full ||
        !send.release_line) begin
      fail($sformatf("write data fields for line %0d", send.line));
    end
    ops[id].data_sent = 1'b1;
    line_held[send.line] = 1'b0;
    done_jobs.push_back('{due: now + $urandom_range(1, 10), id: id, stage: int'(send.tag)});
  endtask

  // A direct operation completes a cycle after its ReadReceipt or Comp, and
  // its memory event shows a cycle after that
  function automatic void finish_direct();
    foreach (direct_done[i]) begin
      complete(direct_done[i]);
      expect_done.push_back(int'(ops[direct_done[i]].cmd.trk));
    end
    direct_done.delete();
  endfunction

  // Deliver at most one memory response and one data beat, in due order
  task automatic drive_memory();
    model_rd_free += rd_freed_next;
    model_wr_free += wr_freed_next;
    rd_freed_next = 0;
    wr_freed_next = 0;
    finish_direct();
    rsp_valid = 1'b0;
    rsp = '0;
    dat_evt_valid = 1'b0;
    dat_evt = '0;
    send_done_valid = 1'b0;
    send_done_tag = '0;
    slc_done_valid = 1'b0;
    slc_done = '0;

    foreach (rsp_jobs[i]) begin
      if (rsp_jobs[i].due <= now) begin
        mem_job_t job;
        int id;
        job = rsp_jobs[i];
        rsp_jobs.delete(i);
        id = job.id;
        case (ops[id].kind)
          OP_READ: begin
            dat_jobs.push_back('{due: now, id: id, stage: 0});
          end
          OP_DMT: begin
            rsp_valid  = 1'b1;
            rsp.tgt_id = NODE_ID;
            rsp.src_id = MEM_NID;
            rsp.opcode = RSP_READ_RECEIPT;
            rsp.txn_id = txn_id_t'(ops[id].cmd.trk);
            direct_done.push_back(id);
          end
          OP_DWT: begin
            rsp_valid  = 1'b1;
            rsp.tgt_id = NODE_ID;
            rsp.src_id = MEM_NID;
            rsp.opcode = RSP_COMP;
            rsp.txn_id = txn_id_t'(ops[id].cmd.trk);
            direct_done.push_back(id);
          end
          default: begin
            rsp_valid  = 1'b1;
            rsp.tgt_id = NODE_ID;
            rsp.src_id = MEM_NID;
            rsp.txn_id = ops[id].wr_txn;
            rsp.dbid   = txn_id_t'($urandom);
            if (job.stage == 1) begin
              rsp.opcode = RSP_COMP;
              ops[id].comp_got = 1'b1;
            end else if ($urandom_range(1) == 0) begin
              rsp.opcode = RSP_COMP_DBID_RESP;
              ops[id].dbid_got = 1'b1;
              ops[id].comp_got = 1'b1;
              ops[id].mem_dbid = rsp.dbid;
            end else begin
              rsp.opcode = RSP_DBID_RESP;
              ops[id].dbid_got = 1'b1;
              ops[id].mem_dbid = rsp.dbid;
              rsp_jobs.push_back('{due: now + $urandom_range(1, 20), id: id, stage: 1});
            end
            if (ops[id].comp_got && ops[id].data_done) complete(id);
          end
        endcase
        break;
      end
    end

    // Send stray answers that the slice must ignore. A direct write's DBIDResp
    // goes to the requester, and so does a direct read's CompData.
    if (!rsp_valid && $urandom_range(99) < 5) begin
      rsp_valid  = 1'b1;
      rsp.src_id = MEM_NID;
      rsp.opcode = ($urandom_range(1) == 0) ? RSP_DBID_RESP : RSP_COMP_ACK;
      rsp.txn_id = txn_id_t'($urandom_range(TRK_ENTRIES - 1));
    end

    if ((dat_jobs.size() == 0 || dat_jobs[0].due > now) && $urandom_range(99) < 5) begin
      foreach (ops[i]) begin
        if (ops[i].kind == OP_DMT && ops[i].sent && !ops[i].done) begin
          dat_evt_valid  = 1'b1;
          dat_evt.owner  = owner_t'(ops[i].cmd.trk);
          dat_evt.opcode = DAT_COMP_DATA;
          dat_evt.last   = 1'b1;
          dat_evt.src_id = MEM_NID;
          break;
        end
      end
    end else if (dat_jobs.size() > 0 && dat_jobs[0].due <= now) begin
      mem_job_t job;
      job = dat_jobs.pop_front();
      dat_evt_valid = 1'b1;
      dat_evt.owner = owner_t'(ops[job.id].cmd.trk);
      dat_evt.opcode = DAT_COMP_DATA;
      dat_evt.data_id = 1'(job.stage);
      dat_evt.last = (job.stage == 1);
      dat_evt.src_id = MEM_NID;
      if (job.stage == 0) begin
        job.stage = 1;
        job.due   = now + $urandom_range(1, 3);
        dat_jobs.push_front(job);
      end else begin
        complete(job.id);
      end
    end

    if (done_jobs.size() > 0 && done_jobs[0].due <= now) begin
      mem_job_t job;
      job = done_jobs.pop_front();
      send_done_valid = 1'b1;
      send_done_tag = owner_t'(job.stage);
      ops[job.id].data_done = 1'b1;
      if (ops[job.id].comp_got) complete(job.id);
    end

    if (fill_jobs.size() > 0 && fill_jobs[0].due <= now) begin
      mem_job_t job;
      job = fill_jobs.pop_front();
      slc_done_valid = 1'b1;
      slc_done.op = SLC_DCMD_VICTIM;
      slc_done.line = db_line_t'(job.id);
      fill_wait[job.id] = 1'b0;
    end
  endtask

  initial begin
    int cmd_pct;
    int ready_pct;
    int direct_pct;
    op_kind_e kind;
    mem_cmd_t c;

    cfg = '0;
    cfg.region[0].valid = 1'b1;
    cfg.region[0].mem_nid = MEM_NID;
    now = 0;
    errors = 0;
    checks = 0;
    count_events = 0;
    foreach (count_sent[k]) count_sent[k] = 0;
    foreach (count_done[k]) count_done[k] = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    txreq_ready = 1'b0;
    send_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    dat_evt_valid = 1'b0;
    dat_evt = '0;
    send_done_valid = 1'b0;
    send_done_tag = '0;
    slc_done_valid = 1'b0;
    slc_done = '0;
    base = line_addr_t'({$urandom, $urandom}) & ~line_addr_t'(7);
    cmd_pct = 50;
    ready_pct = 70;
    direct_pct = 50;
    restart();
    $display("tb_memif: %0d cycles over %0d lines, reads, writes, DMT and DWT", CYCLES, LINES);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      now++;

      // Registered outputs show what the last edge took
      if (rst_n) begin
        checks++;
        if (int'(rd_free) != model_rd_free || int'(wr_free) != model_wr_free) begin
          fail($sformatf(
               "free slots %0d/%0d, model %0d/%0d", rd_free, wr_free, model_rd_free, model_wr_free
               ));
        end
        if (done_valid) begin
          count_events++;
          if (expect_done.size() == 0)
            fail($sformatf("memory event for entry %0d unasked", done_trk));
          else if (int'(done_trk) != expect_done[0])
            fail($sformatf("memory event for entry %0d, want %0d", done_trk, expect_done[0]));
          if (expect_done.size() > 0) void'(expect_done.pop_front());
        end else if (expect_done.size() > 0) begin
          fail($sformatf("no memory event for entry %0d", expect_done[0]));
          void'(expect_done.pop_front());
        end
      end

      if (cycle % 1000 == 0) begin
        cmd_pct = 10 + 20 * $urandom_range(4);
        ready_pct = 30 + 35 * $urandom_range(2);
        direct_pct = 25 * $urandom_range(4);
        $display(
            "tb_memif: cycle %0d, command %0d%%, ready %0d%%, direct %0d%%, sent %0d/%0d/%0d/%0d",
            cycle, cmd_pct, ready_pct, direct_pct, count_sent[OP_READ], count_sent[OP_DMT],
            count_sent[OP_WRITE], count_sent[OP_DWT]);
      end

      // Reset in mid-traffic, then a command in the first cycle after it
      if (cycle % 10000 == 9999) begin
        rst_n = 1'b0;
        cmd_valid = 1'b0;
        restart();
        repeat (2) @(negedge clk);
        now += 2;
        checks++;
        if (!idle || txreq_valid || send_valid) fail("memory interface busy in reset");
        rst_n = 1'b1;
      end

      // New command
      cmd_valid = 1'b0;
      cmd = '0;
      if ($urandom_range(99) < cmd_pct && make_command(direct_pct, c, kind)) begin
        op_t op;
        op = '{
            kind: kind,
            cmd: c,
            sent: 0,
            done: 0,
            dbid_got: 0,
            comp_got: 0,
            data_sent: 0,
            data_done: 0,
            mem_dbid: 0,
            wr_txn: 0
        };
        ops.push_back(op);
        line_queue[line_of(c.addr)].push_back(ops.size() - 1);
        if (kind != OP_WRITE) trk_live[c.trk] = 1'b1;
        if (kind == OP_WRITE) line_held[c.line] = 1'b1;
        if (c.write) model_wr_free--;
        else model_rd_free--;
        if (c.data_pending) begin
          fill_wait[c.line] = 1'b1;
          fill_jobs.push_back('{due: now + $urandom_range(1, 50), id: int'(c.line), stage: 0});
        end
        cmd_valid = 1'b1;
        cmd = c;
      end

      drive_memory();
      txreq_ready = ($urandom_range(99) < ready_pct);
      send_ready  = ($urandom_range(99) < ready_pct);
      #1;

      // Take what the design sends this cycle
      if (txreq_valid && txreq_ready) check_req();
      if (send_valid && send_ready) check_send();
    end

    // Let everything finish. The last command is dropped only after the edge
    // that takes it, and the run ends once the model has nothing left.
    for (int cycle = 0; cycle < 2000 && (cycle == 0 || !idle || !all_done()); cycle++) begin
      @(negedge clk);
      now++;
      cmd_valid   = 1'b0;
      txreq_ready = 1'b1;
      send_ready  = 1'b1;
      if (done_valid) begin
        count_events++;
        if (expect_done.size() == 0 || int'(done_trk) != expect_done[0]) fail("late memory event");
        if (expect_done.size() > 0) void'(expect_done.pop_front());
      end else if (expect_done.size() > 0) begin
        fail($sformatf("no memory event for entry %0d", expect_done[0]));
        void'(expect_done.pop_front());
      end
      drive_memory();
      #1;
      if (txreq_valid && txreq_ready) check_req();
      if (send_valid && send_ready) check_send();
    end
    repeat (3) @(negedge clk);
    checks++;
    if (!idle) fail("memory interface not idle at the end");
    foreach (ops[i])
    if (!ops[i].done) fail($sformatf("%s %0d never completed", ops[i].kind.name(), i));

    $display("tb_memif: sent %0d reads, %0d DMT reads, %0d posted writes, %0d DWT writes",
             count_sent[OP_READ], count_sent[OP_DMT], count_sent[OP_WRITE], count_sent[OP_DWT]);
    $display("tb_memif: %0d memory events, %0d checks, %0d errors", count_events, checks, errors);
    if (count_sent[OP_DMT] == 0 || count_sent[OP_DWT] == 0 || count_sent[OP_WRITE] == 0)
      fail("traffic missing");
    if (errors != 0) $fatal(1, "tb_memif: failed");
    $display("tb_memif: passed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_memif: timed out");
  end

endmodule
