// Victim buffer and snoop engine testbench

module tb_vb;

  import ehn_pkg::*;

  localparam node_id_t RNF_BASE = 7'h20;
  localparam node_id_t NODE_ID = 7'h05;
  localparam int EXPIRY_LIMIT = 2000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Victim buffer
  cfg_t cfg;
  logic [11:0] wdog_limit;
  logic avail;
  vb_id_t alloc_idx;
  owner_t alloc_owner;
  logic alloc_valid;
  vb_alloc_t alloc;
  logic [VB_ENTRIES-1:0] vb_valid;
  line_addr_t [VB_ENTRIES-1:0] vb_addr;
  logic [VB_ENTRIES-1:0] vb_freed;
  logic vb_snp_valid;
  snp_cmd_t vb_snp;
  logic vb_snp_ready;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic vpass_valid;
  vb_pass_t vpass;
  logic vpass_ready;
  logic pass_done_valid;
  vb_id_t pass_done_idx;
  logic free_valid;
  db_line_t free_line;
  logic abort_valid;
  owner_t abort_owner;
  logic absorb_clear;
  logic [VB_TXN_IDS-1:0] absorbed;
  line_addr_t [VB_TXN_IDS-1:0] absorb_addr;
  logic vb_err_valid;
  err_rpt_t vb_err;
  logic vb_idle;

  ehn_sf_vb u_vb (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_wdog_limit    (wdog_limit),
      .o_avail         (avail),
      .o_alloc_idx     (alloc_idx),
      .o_alloc_owner   (alloc_owner),
      .i_alloc_valid   (alloc_valid),
      .i_alloc         (alloc),
      .o_valid         (vb_valid),
      .o_addr          (vb_addr),
      .o_freed         (vb_freed),
      .o_snp_valid     (vb_snp_valid),
      .o_snp           (vb_snp),
      .i_snp_ready     (vb_snp_ready),
      .i_snp_done_valid(snp_done_valid),
      .i_snp_done      (snp_done),
      .o_vpass_valid   (vpass_valid),
      .o_vpass         (vpass),
      .i_vpass_ready   (vpass_ready),
      .i_done_valid    (pass_done_valid),
      .i_done_idx      (pass_done_idx),
      .i_done_slc      (pass_done_slc),
      .i_slc_done_valid(slc_done_valid),
      .i_slc_done      (slc_done),
      .o_free_valid    (free_valid),
      .o_free_line     (free_line),
      .o_abort_valid   (abort_valid),
      .o_abort_owner   (abort_owner),
      .i_absorb_clear  (absorb_clear),
      .o_absorbed      (absorbed),
      .o_absorb_addr   (absorb_addr),
      .o_err_valid     (vb_err_valid),
      .o_err           (vb_err),
      .o_idle          (vb_idle)
  );

  // Snoop engine, fed by the victim buffer only
  logic pipe_ready;
  logic txsnp_valid;
  snp_flit_t txsnp;
  logic txsnp_ready;
  logic rsp_valid;
  rsp_flit_t rsp;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  logic snp_err_valid;
  err_rpt_t snp_err;
  logic snp_idle;

  ehn_snoop u_snoop (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_node_id      (NODE_ID),
      .i_pipe_valid   (1'b0),
      .i_pipe         ('0),
      .o_pipe_ready   (pipe_ready),
      .i_vb_valid     (vb_snp_valid),
      .i_vb           (vb_snp),
      .o_vb_ready     (vb_snp_ready),
      .o_txsnp_valid  (txsnp_valid),
      .o_txsnp        (txsnp),
      .i_txsnp_ready  (txsnp_ready),
      .i_rsp_valid    (rsp_valid),
      .i_rsp          (rsp),
      .i_dat_evt_valid(dat_evt_valid),
      .i_dat_evt      (dat_evt),
      .i_dat_chk      (dat_evt),
      .o_dat_chk_legal(),
      .i_abort_valid  (abort_valid),
      .i_abort_owner  (abort_owner),
      .i_close_valid  (1'b0),
      .i_close_owner  ('0),
      .o_done_valid   (snp_done_valid),
      .o_done         (snp_done),
      .o_err_valid    (snp_err_valid),
      .o_err          (snp_err),
      .o_idle         (snp_idle)
  );

  // Observed traffic
  snp_flit_t flits[$];
  db_line_t freed_lines[$];
  err_rpt_t vb_errs[$];
  int proto_errs;
  int passes;

  always @(posedge clk) begin
    if (rst_n) begin
      if (txsnp_valid && txsnp_ready) flits.push_back(txsnp);
      if (free_valid) freed_lines.push_back(free_line);
      if (vb_err_valid) vb_errs.push_back(vb_err);
      if (snp_err_valid) proto_errs++;
    end
  end

  // Every entry that leaves is reported as freed in the cycle its valid bit falls,
  // because the tracker wakes the replays that lacked an entry on that pulse. A free
  // entry that the absorb clear opens is reported in the cycle after the clear.
  logic [VB_ENTRIES-1:0] valid_q;
  logic [VB_ENTRIES-1:0] opened;
  logic clear_q;
  int freed_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      opened  <= '0;
      clear_q <= 1'b0;
    end else begin
      for (int i = 0; i < VB_ENTRIES; i++) begin
        if (clear_q && vb_freed[i] && !valid_q[i] && !vb_valid[i]) begin
          opened[i] <= 1'b1;
        end else if (vb_freed[i] != (valid_q[i] && !vb_valid[i])) begin
          fail($sformatf(
               "entry %0d: freed %0d with valid %0d after %0d",
               i,
               vb_freed[i],
               vb_valid[i],
               valid_q[i]
               ));
        end
        freed_seen += vb_freed[i];
      end
      valid_q <= vb_valid;
      clear_q <= absorb_clear;
    end
  end

  // Take every victim pass and finish it a few cycles later, writing the line
  // into the SLC while pass_to_slc is set
  int pass_due[$];
  vb_id_t pass_index[$];
  logic pass_done_slc;
  logic pass_to_slc;
  logic slc_done_valid;
  slc_ddone_t slc_done;

  always @(posedge clk) begin
    pass_done_valid <= 1'b0;
    pass_done_slc   <= 1'b0;
    if (rst_n && pass_due.size() > 0 && pass_due[0] <= cycle) begin
      void'(pass_due.pop_front());
      pass_done_valid <= 1'b1;
      pass_done_slc   <= pass_to_slc;
      pass_done_idx   <= pass_index.pop_front();
    end
    if (rst_n && vpass_valid && vpass_ready) begin
      passes++;
      pass_due.push_back(cycle + 5);
      pass_index.push_back(vpass.vb);
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("tb_vb: ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Move one victim into the buffer and return its entry
  task automatic put_victim(input line_addr_t addr, input rnf_vec_t presence, input db_line_t line,
                            output int index);
    wait (avail);
    @(negedge clk);
    index = int'(alloc_idx);
    alloc_valid = 1'b1;
    alloc = '0;
    alloc.addr = addr;
    alloc.presence = presence;
    alloc.owner = '0;
    alloc.state = SF_SHARED;
    alloc.line = line;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // Wait for the snoop flit to one node and return its TxnID
  task automatic wait_flit(input int rn, output txn_id_t txn_id);
    int start;
    int found;
    start = cycle;
    found = -1;
    while (found < 0 && cycle - start < 200) begin
      for (int i = 0; i < flits.size() && found < 0; i++) begin
        if (flits[i].tgt_id == RNF_BASE + node_id_t'(rn)) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    check(found >= 0, $sformatf("no snoop flit to node %0d", rn));
    txn_id = '0;
    if (found >= 0) begin
      txn_id = flits[found].txn_id;
      flits.delete(found);
    end
  endtask

  // Answer a snoop without data
  task automatic answer(input txn_id_t txn_id, input int rn);
    @(negedge clk);
    rsp_valid = 1'b1;
    rsp = '0;
    rsp.tgt_id = NODE_ID;
    rsp.src_id = RNF_BASE + node_id_t'(rn);
    rsp.txn_id = txn_id;
    rsp.opcode = RSP_SNP_RESP;
    rsp.resp = RESP_I;
    @(negedge clk);
    rsp_valid = 1'b0;
  endtask

  // Answer a snoop with dirty data, as the data buffer reports its two beats
  task automatic answer_dirty(input txn_id_t txn_id, input int rn);
    for (int beat = 0; beat < 2; beat++) begin
      @(negedge clk);
      dat_evt_valid = 1'b1;
      dat_evt = '0;
      dat_evt.owner = owner_t'(txn_id);
      dat_evt.opcode = DAT_SNP_RESP_DATA;
      dat_evt.resp = RESP_I_PD;
      dat_evt.data_id = 1'(beat);
      dat_evt.last = (beat == 1);
      dat_evt.src_id = RNF_BASE + node_id_t'(rn);
    end
    @(negedge clk);
    dat_evt_valid = 1'b0;
  endtask

  task automatic wait_free(input int index, input int limit);
    int start;
    start = cycle;
    while (vb_valid[index] && cycle - start < limit) @(posedge clk);
    check(!vb_valid[index], $sformatf("entry %0d still live after %0d cycles", index, limit));
    repeat (2) @(posedge clk);
  endtask

  function automatic bit line_freed(input db_line_t line);
    foreach (freed_lines[i]) begin
      if (freed_lines[i] == line) begin
        freed_lines.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    int e0;
    int e1;
    int e2;
    txn_id_t id_a;
    txn_id_t id_b;
    txn_id_t id_c;
    int prior;

    cfg = '0;
    cfg.rnf_base = RNF_BASE;
    cycle = 0;
    errors = 0;
    checks = 0;
    proto_errs = 0;
    passes = 0;
    rst_n = 1'b0;
    wdog_limit = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    vpass_ready = 1'b1;
    pass_done_valid = 1'b0;
    pass_done_idx = '0;
    pass_to_slc = 1'b0;
    slc_done_valid = 1'b0;
    slc_done = '0;
    absorb_clear = 1'b0;
    txsnp_ready = 1'b1;
    rsp_valid = 1'b0;
    rsp = '0;
    dat_evt_valid = 1'b0;
    dat_evt = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Clean and dirty back-invalidations complete and free their entries
    $display("tb_vb: back-invalidations answered in time");
    put_victim(42'h100, 32'h0000_0006, 6'd10, e0);
    put_victim(42'h101, 32'h0000_0010, 6'd11, e1);
    check(e0 == 0 && e1 == 1, $sformatf("entries %0d and %0d taken, want 0 and 1", e0, e1));
    wait_flit(1, id_a);
    wait_flit(2, id_b);
    wait_flit(4, id_c);
    check(id_a == 8'h40 && id_b == 8'h40 && id_c == 8'h41, $sformatf(
          "snoop TxnIDs %h %h %h, want 40 40 41", id_a, id_b, id_c));
    answer(id_a, 1);
    answer(id_b, 2);
    answer_dirty(id_c, 4);
    wait_free(e0, 100);
    wait_free(e1, 100);
    check(line_freed(6'd10), "line of the clean victim not freed");
    check(passes == 1, $sformatf("%0d victim passes, want 1", passes));
    check(vb_errs.size() == 0 && proto_errs == 0, "error logged for answered snoops");

    // An unanswered snoop expires: logged, entry and line freed, TxnID held
    $display("tb_vb: unanswered back-invalidation expires");
    wdog_limit = 12'd2;
    put_victim(42'h200, 32'h0000_0008, 6'd20, e0);
    wait_flit(3, id_a);
    check(id_a == 8'h40, $sformatf("snoop TxnID %h, want 40", id_a));
    wait_free(e0, EXPIRY_LIMIT);
    repeat (4) @(posedge clk);
    check(vb_errs.size() == 1, $sformatf("%0d watchdog records, want 1", vb_errs.size()));
    if (vb_errs.size() > 0) begin
      check(vb_errs[0].addr == {42'h200, 6'd0} && vb_errs[0].info[7:0] == 8'h40, $sformatf(
            "watchdog record addr %h info %h", vb_errs[0].addr, vb_errs[0].info));
      void'(vb_errs.pop_front());
    end
    check(line_freed(6'd20), "line of the expired victim not freed");
    check(absorbed == 16'h0001, $sformatf("records %h, want 0001", absorbed));
    check(absorb_addr[0] == 42'h200, "record holds the wrong line");
    check(vb_idle && snp_idle, "victim buffer or snoop engine busy after the expiry");

    // The next occupant of the entry snoops under the other TxnID, and the late
    // answer to the old one is logged and dropped
    $display("tb_vb: late answer to an absorbed TxnID");
    wdog_limit = '0;
    check(avail && alloc_idx == 0 && alloc_owner == owner_t'(8'h48), $sformatf(
          "next entry %0d owner %h, want 0 and 48", alloc_idx, alloc_owner));
    put_victim(42'h300, 32'h0000_0008, 6'd30, e0);
    wait_flit(3, id_b);
    check(id_b == 8'h48, $sformatf("snoop TxnID %h, want 48", id_b));
    prior = proto_errs;
    answer(8'h40, 3);
    repeat (6) @(posedge clk);
    check(proto_errs == prior + 1, "late answer not logged as a protocol error");
    check(vb_valid[e0], "late answer to an absorbed TxnID reached the new entry");
    answer_dirty(8'h40, 3);
    repeat (6) @(posedge clk);
    check(proto_errs > prior + 1, "late data not logged as a protocol error");
    check(vb_valid[e0] && passes == 1, "late data to an absorbed TxnID reached the new entry");
    answer(id_b, 3);
    wait_free(e0, 100);
    check(line_freed(6'd30), "line of the new occupant not freed");

    // Both TxnIDs of an entry held: the entry is skipped until software clears
    $display("tb_vb: entry with both TxnIDs held");
    wdog_limit = 12'd2;
    put_victim(42'h400, 32'h0000_0001, 6'd40, e0);
    check(e0 == 0, $sformatf("entry %0d taken, want 0", e0));
    wait_flit(0, id_a);
    check(id_a == 8'h48, $sformatf("snoop TxnID %h, want 48", id_a));
    wait_free(e0, EXPIRY_LIMIT);
    repeat (4) @(posedge clk);
    check(absorbed == 16'h0101, $sformatf("records %h, want 0101", absorbed));
    check(absorb_addr[8] == 42'h400, "second record holds the wrong line");
    check(avail && alloc_idx == 1, $sformatf("next entry %0d, want 1", alloc_idx));
    wdog_limit = '0;
    for (int i = 1; i < VB_ENTRIES; i++) begin
      put_victim(42'h500 + 42'(i), 32'h0000_0001, db_line_t'(50 + i), e1);
      check(e1 == i, $sformatf("entry %0d taken, want %0d", e1, i));
    end
    @(posedge clk);
    check(!avail, "victim buffer offers an entry whose TxnIDs are both held");
    @(negedge clk);
    absorb_clear = 1'b1;
    @(negedge clk);
    absorb_clear = 1'b0;
    @(posedge clk);
    check(absorbed == '0, "records not cleared");
    check(avail && alloc_idx == 0 && alloc_owner == owner_t'(8'h40),
          "entry 0 not offered under TxnID 40 after the clear");
    @(posedge clk);
    check(opened == 8'h01, $sformatf("entries %b reported freed by the clear, want 00000001", opened));
    for (int i = 1; i < VB_ENTRIES; i++) begin
      wait_flit(0, id_a);
      answer(id_a, 0);
    end
    for (int i = 1; i < VB_ENTRIES; i++) wait_free(i, 200);
    vb_errs.delete();

    // Dirty data written into the SLC keeps the entry and its line until the
    // SLC reports the write
    $display("tb_vb: dirty back-invalidation written into the SLC");
    pass_to_slc = 1'b1;
    prior = passes;
    put_victim(42'h600, 32'h0000_0004, 6'd60, e0);
    wait_flit(2, id_a);
    answer_dirty(id_a, 2);
    repeat (20) @(posedge clk);
    check(passes == prior + 1, "no victim pass for the dirty data");
    check(vb_valid[e0], "entry freed before the SLC wrote its line");
    check(!line_freed(6'd60), "line freed before the SLC wrote it");
    @(negedge clk);
    slc_done_valid = 1'b1;
    slc_done = '0;
    slc_done.op = SLC_DCMD_READ;
    slc_done.line = 6'd60;
    @(negedge clk);
    slc_done.op = SLC_DCMD_WRITE;
    slc_done.trk_valid = 1'b1;
    @(negedge clk);
    slc_done_valid = 1'b0;
    repeat (4) @(posedge clk);
    check(vb_valid[e0], "entry freed by another SLC access to its line number");
    @(negedge clk);
    slc_done_valid = 1'b1;
    slc_done.trk_valid = 1'b0;
    @(negedge clk);
    slc_done_valid = 1'b0;
    wait_free(e0, 20);
    check(line_freed(6'd60), "line not freed after the SLC wrote it");
    pass_to_slc = 1'b0;

    repeat (10) @(posedge clk);
    check(vb_idle && snp_idle, "not idle at the end");
    check(flits.size() == 0, $sformatf("%0d snoop flits not answered", flits.size()));
    $display("tb_vb: %0d entries freed, %0d checks, %0d errors", freed_seen, checks, errors);
    if (errors != 0) $fatal(1, "tb_vb: failed");
    $display("tb_vb: passed");
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "tb_vb: timed out");
  end

endmodule
