// Memory-interface order properties against a random memory

module sim_memif;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;
  localparam int LINES = 4;
  localparam logic [TXN_ID_W-MEM_WR_ID_W-1:0] WR_TXN_HIGH = TXN_MEMIF_BASE[TXN_ID_W-1:MEM_WR_ID_W];

  // Operation waiting in the memory model
  typedef struct {
    int unsigned due;
    logic write;
    logic direct;
    txn_id_t txn_id;
    int stage;
  } mem_op_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic cmd_valid;
  mem_cmd_t cmd;
  logic txreq_ready;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  logic send_ready;
  logic send_done_valid;
  owner_t send_done_tag;
  logic slc_done_valid;
  slc_ddone_t slc_done;
  line_addr_t watch;
  logic mark;
  logic [5:0] rd_free;
  logic [4:0] wr_free;
  logic txreq_valid;
  req_flit_t txreq;
  logic send_valid;
  db_send_t send;
  logic track_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_memif_fv u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_node_id        (NODE_ID_W'(7'h40)),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .i_txreq_ready    (txreq_ready),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp),
      .i_dat_evt_valid  (dat_evt_valid),
      .i_dat_evt        (dat_evt),
      .i_send_ready     (send_ready),
      .i_send_done_valid(send_done_valid),
      .i_send_done_tag  (send_done_tag),
      .i_slc_done_valid (slc_done_valid),
      .i_slc_done       (slc_done),
      .i_watch          (watch),
      .i_mark           (mark),
      .o_rd_free        (rd_free),
      .o_wr_free        (wr_free),
      .o_txreq_valid    (txreq_valid),
      .o_txreq          (txreq),
      .o_send_valid     (send_valid),
      .o_send           (send),
      .o_track_done     (track_done)
  );

  line_addr_t base;
  logic [TRK_ENTRIES-1:0] trk_live;
  mem_op_t reads[$];
  mem_op_t writes[$];
  int unsigned sends[$];
  owner_t send_tags[$];
  int unsigned now;
  int sent_ops;
  int tracked = 0;
  int filled;
  logic [DB_LINES-1:0] fill_wait;
  logic [DB_LINES-1:0] line_held;
  int unsigned fill_due[$];
  db_line_t fill_line[$];

  always_ff @(posedge clk) begin
    if (track_done) begin
      tracked <= tracked + 1;
    end
  end

  // Map every address to one memory node
  initial begin
    cfg = '0;
    cfg.region[0].valid = 1'b1;
    cfg.region[0].mem_nid = NODE_ID_W'(7'h50);
  end

  // Restart the memory model with the design
  task automatic restart();
    trk_live = '0;
    reads.delete();
    writes.delete();
    sends.delete();
    send_tags.delete();
    fill_wait = '0;
    line_held = '0;
    fill_due.delete();
    fill_line.delete();
  endtask

  initial begin
    int cmd_percent;
    int ready_percent;
    int trk;
    mem_op_t op;

    now = 0;
    sent_ops = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    txreq_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    dat_evt_valid = 1'b0;
    dat_evt = '0;
    send_ready = 1'b0;
    send_done_valid = 1'b0;
    send_done_tag = '0;
    slc_done_valid = 1'b0;
    slc_done = '0;
    filled = 0;
    mark = 1'b0;
    base = line_addr_t'({$urandom, $urandom}) & ~line_addr_t'(LINES - 1);
    watch = base + line_addr_t'($urandom_range(LINES - 1));
    cmd_percent = 50;
    ready_percent = 70;
    restart();
    $display("sim_memif: %0d cycles over %0d lines", CYCLES, LINES);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      now++;

      if (cycle % 500 == 0) begin
        cmd_percent   = 10 + 20 * $urandom_range(4);
        ready_percent = 30 + 35 * $urandom_range(2);
        $display("sim_memif: cycle %0d, command %0d%%, ready %0d%%, %0d operations sent", cycle,
                 cmd_percent, ready_percent, sent_ops);
      end

      // Reset in mid-traffic and watch another line
      if (cycle % 7000 == 6999) begin
        rst_n = 1'b0;
        watch = base + line_addr_t'($urandom_range(LINES - 1));
        restart();
      end else begin
        rst_n = 1'b1;
      end

      // New command into a free slot, reads with a tracker entry not in use
      cmd_valid = 1'b0;
      cmd = '0;
      if ($urandom_range(99) < cmd_percent) begin
        cmd.write = $urandom_range(2) == 0;
        cmd.full  = $urandom_range(1);
        cmd.addr  = base + line_addr_t'($urandom_range(LINES - 1));
        cmd.line  = DB_LINE_W'($urandom);
        while (line_held[cmd.line]) cmd.line = cmd.line + 1'b1;
        trk = $urandom_range(TRK_ENTRIES - 1);
        cmd.trk = TRK_ID_W'(trk);
        cmd.direct = ($urandom_range(3) == 0);
        if (cmd.direct) begin
          cmd.return_nid = NODE_ID_W'($urandom_range(8, 39));
          cmd.return_txn_id = TXN_ID_W'($urandom);
        end
        if (cmd.write) begin
          cmd_valid = (wr_free != '0) && !(cmd.direct && trk_live[trk]);
        end else begin
          cmd_valid = (rd_free != '0) && !trk_live[trk];
        end
        if (cmd_valid && (!cmd.write || cmd.direct)) trk_live[trk] = 1'b1;
        if (cmd_valid && cmd.write && !cmd.direct) line_held[cmd.line] = 1'b1;

        // Some writes are SLC victims whose line fills 1 to 60 cycles later
        if (cmd_valid && cmd.write && !cmd.direct && $urandom_range(
                2
            ) == 0 && !fill_wait[cmd.line]) begin
          cmd.data_pending = 1'b1;
          fill_wait[cmd.line] = 1'b1;
          fill_due.push_back(now + $urandom_range(1, 60));
          fill_line.push_back(cmd.line);
        end
      end
      mark = cmd_valid && ($urandom_range(1) == 0);

      // Memory answers one response and one data beat per cycle when due
      rsp_valid = 1'b0;
      rsp = '0;
      dat_evt_valid = 1'b0;
      dat_evt = '0;
      if (reads.size() > 0 && reads[0].due <= now && rst_n && reads[0].direct) begin
        op = reads.pop_front();
        rsp_valid = 1'b1;
        rsp.txn_id = op.txn_id;
        rsp.opcode = RSP_READ_RECEIPT;
        trk_live[op.txn_id[TRK_ID_W-1:0]] = 1'b0;
      end else if (reads.size() > 0 && reads[0].due <= now && rst_n) begin
        op = reads.pop_front();
        dat_evt_valid = 1'b1;
        dat_evt.owner = OWNER_W'(op.txn_id[TRK_ID_W-1:0]);
        dat_evt.opcode = DAT_COMP_DATA;
        dat_evt.last = (op.stage == 1);
        if (op.stage == 0) begin
          op.stage = 1;
          op.due   = now + 1;
          reads.push_front(op);
        end else begin
          trk_live[op.txn_id[TRK_ID_W-1:0]] = 1'b0;
        end
      end
      if (writes.size() > 0 && writes[0].due <= now && rst_n && !rsp_valid) begin
        op = writes.pop_front();
        rsp_valid = 1'b1;
        rsp.txn_id = op.txn_id;
        rsp.dbid = TXN_ID_W'($urandom);
        if (op.direct) begin
          rsp.opcode = RSP_COMP;
          trk_live[op.txn_id[TRK_ID_W-1:0]] = 1'b0;
        end else if (op.stage == 0 && $urandom_range(1) == 0) begin
          rsp.opcode = RSP_COMP_DBID_RESP;
        end else if (op.stage == 0) begin
          rsp.opcode = RSP_DBID_RESP;
          op.stage = 1;
          op.due = now + $urandom_range(1, 20);
          writes.push_back(op);
        end else begin
          rsp.opcode = RSP_COMP;
        end
      end

      // Write data is done some cycles after it leaves
      send_done_valid = 1'b0;
      send_done_tag   = '0;
      if (sends.size() > 0 && sends[0] <= now && rst_n) begin
        void'(sends.pop_front());
        send_done_valid = 1'b1;
        send_done_tag   = send_tags.pop_front();
      end

      // SLC victim reads finish in order
      slc_done_valid = 1'b0;
      slc_done = '0;
      if (fill_due.size() > 0 && fill_due[0] <= now && rst_n) begin
        void'(fill_due.pop_front());
        slc_done_valid = 1'b1;
        slc_done.op = SLC_DCMD_VICTIM;
        slc_done.line = fill_line.pop_front();
        fill_wait[slc_done.line] = 1'b0;
        filled++;
      end

      txreq_ready = ($urandom_range(99) < ready_percent);
      send_ready  = ($urandom_range(99) < ready_percent);
      #1;

      // Take what the design sends this cycle
      if (rst_n && txreq_valid && txreq_ready) begin
        op.due = now + $urandom_range(2, 30);
        op.txn_id = txreq.txn_id;
        op.stage = 0;
        op.write = (txreq.opcode != REQ_READ_NO_SNP);
        op.direct = (txreq.return_nid != NODE_ID_W'(7'h40));
        if (op.write) writes.push_back(op);
        else reads.push_back(op);
        sent_ops++;
      end
      if (rst_n && send_valid && send_ready) begin
        line_held[send.line] = 1'b0;
        sends.push_back(now + $urandom_range(1, 10));
        send_tags.push_back(send.tag);
      end
    end

    $display(
        "sim_memif: %0d operations sent, %0d tracked commands checked, %0d victim lines filled",
        sent_ops, tracked, filled);
    if (sent_ops == 0 || tracked == 0 || filled == 0) $fatal(1, "sim_memif: traffic missing");
    $display("sim_memif: passed");
    $finish;
  end

endmodule
