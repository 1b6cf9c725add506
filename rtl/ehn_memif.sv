// Memory interface

module ehn_memif
  import ehn_pkg::*;
#(
    localparam int RD_COUNT_W = $clog2(MEM_RD_MAX + 1),
    localparam int WR_COUNT_W = $clog2(MEM_WR_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input node_id_t i_node_id,
    input logic i_cmd_valid,
    input mem_cmd_t i_cmd,
    output logic [RD_COUNT_W-1:0] o_rd_free,
    output logic [WR_COUNT_W-1:0] o_wr_free,
    output logic o_rd_freed,
    output logic o_wr_freed,
    output logic o_txreq_valid,
    output req_flit_t o_txreq,
    input logic i_txreq_ready,
    input logic i_rsp_valid,
    input rsp_flit_t i_rsp,
    input logic i_dat_evt_valid,
    input db_evt_t i_dat_evt,
    output logic o_send_valid,
    output db_send_t o_send,
    input logic i_send_ready,
    input logic i_send_done_valid,
    input owner_t i_send_done_tag,
    input logic i_slc_done_valid,
    input slc_ddone_t i_slc_done,
    input logic [TRK_ENTRIES-1:0] i_trk_absorbing,
    output logic o_done_valid,
    output trk_id_t o_done_trk,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_idle
);

  localparam int RD_SLOTS = MEM_RD_MAX;
  localparam int WR_SLOTS = MEM_WR_MAX;
  localparam int SLOTS = RD_SLOTS + WR_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int ERR_IN = 3;

  // Slots that can complete in one cycle. A read completes on its last beat,
  // on a ReadReceipt or on its release. A write completes on a posted Comp, on
  // its data sent, on a direct Comp or on its release.
  localparam int RD_DONE_MAX = 3;
  localparam int WR_DONE_MAX = 4;
  localparam int DONE_COUNT_W = $clog2(WR_DONE_MAX + 1);

  localparam logic [2:0] SIZE_LINE = 3'd6;
  localparam logic [TXN_ID_W-MEM_WR_ID_W-1:0] WR_TXN_HIGH = TXN_MEMIF_BASE[TXN_ID_W-1:MEM_WR_ID_W];

  typedef logic [RD_SLOT_W-1:0] rd_slot_t;
  typedef logic [MEM_WR_ID_W-1:0] wr_slot_t;
  typedef logic [SLOTS-1:0] slot_vec_t;

  // Lowest set bit of a vector, as an index, through a prefix OR
  function automatic int unsigned lowest(input slot_vec_t value);
    slot_vec_t   below;
    slot_vec_t   first;
    int unsigned result;
    below = value;
    for (int span = 1; span < SLOTS; span = span * 2) begin
      below = below | (below << span);
    end
    first  = value & ~(below << 1);
    result = 0;
    for (int i = 0; i < SLOTS; i++) begin
      result = result | (first[i] ? i : 0);
    end
    return result;
  endfunction

  // Lowest set bit of a vector, kept one-hot
  function automatic slot_vec_t lowest_onehot(input slot_vec_t value);
    slot_vec_t below;
    below = value;
    for (int span = 1; span < SLOTS; span = span * 2) begin
      below = below | (below << span);
    end
    return value & ~(below << 1);
  endfunction

  // Slots that may be sent: taken, not yet sent, and behind no older operation
  // that is still in a slot. A dependency on a slot that has since freed is
  // void, and is cleared when that slot is taken again.
  function automatic slot_vec_t ready_of(input slot_vec_t busy, input slot_vec_t issued,
                                         input slot_vec_t [SLOTS-1:0] dep);
    slot_vec_t ready;
    for (int s = 0; s < SLOTS; s++) begin
      ready[s] = busy[s] && !issued[s] && ((dep[s] & busy) == '0);
    end
    return ready;
  endfunction

  // Slot state (reads in 0 to 31, writes in 32 to 47)
  slot_vec_t busy_r;
  slot_vec_t issued_r;
  line_addr_t [SLOTS-1:0] addr_r;
  node_id_t [SLOTS-1:0] tgt_r;
  slot_vec_t [SLOTS-1:0] dep_r;
  slot_vec_t direct_r;
  trk_id_t [SLOTS-1:0] trk_r;
  node_id_t [SLOTS-1:0] ret_nid_r;
  txn_id_t [SLOTS-1:0] ret_txn_r;
  logic [RD_SLOTS-1:0][1:0] rd_err_r;
  logic [WR_SLOTS-1:0] wr_full_r;
  db_line_t [WR_SLOTS-1:0] wr_line_r;
  logic [WR_SLOTS-1:0] wr_dbid_got_r;
  txn_id_t [WR_SLOTS-1:0] wr_dbid_r;
  logic [WR_SLOTS-1:0] wr_comp_got_r;
  logic [WR_SLOTS-1:0] wr_send_started_r;
  logic [WR_SLOTS-1:0] wr_send_done_r;
  logic [WR_SLOTS-1:0] wr_fill_wait_r;

  rd_slot_t rd_next_r;
  wr_slot_t wr_next_r;
  logic done_valid_r;
  trk_id_t done_trk_r;
  logic [RD_COUNT_W-1:0] rd_free_r;
  logic [WR_COUNT_W-1:0] wr_free_r;
  logic rd_freed_r;
  logic wr_freed_r;
  logic [WR_COUNT_W-1:0] wr_owed_r;
  logic [WR_COUNT_W-1:0] wr_owed_total;
  logic [DONE_COUNT_W-1:0] rd_done_count_r;
  logic [DONE_COUNT_W-1:0] wr_done_count_r;

  // Memory node of a new command
  node_id_t cmd_tgt;
  logic cmd_mapped;

  always_comb begin
    cmd_mapped = map_hit(i_cfg, {i_cmd.addr, LINE_OFF_W'(0)}, cmd_tgt);
  end

  // Register ReadReceipt and Comp under an entry's TxnID before they are
  // matched to a direct read or write, so the compare against every slot
  // starts from flops. A direct operation therefore completes a cycle later.
  logic entry_rsp;
  logic entry_rsp_r;
  logic entry_receipt_r;
  trk_id_t entry_trk_r;
  resp_err_e entry_err_r;

  assign entry_rsp = i_rsp_valid && (i_rsp.txn_id < TXN_ID_W'(TRK_ENTRIES)) &&
      (i_rsp.opcode inside {RSP_READ_RECEIPT, RSP_COMP});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_rsp_r <= 1'b0;
    end else begin
      entry_rsp_r <= entry_rsp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_rsp) begin
      entry_receipt_r <= (i_rsp.opcode == RSP_READ_RECEIPT);
      entry_trk_r <= i_rsp.txn_id[TRK_ID_W-1:0];
      entry_err_r <= i_rsp.resp_err;
    end
  end

  // Release one slot a cycle whose tracker entry has become absorbing: a read, or
  // a direct write. Its response may never come, and the drain must not wait for
  // it. A late response then finds no slot and is dropped. The choice takes three
  // registered steps, which keep the entry lookup and the pick off the slot
  // update. The pick is made from registers alone: a slot that completes in the
  // meantime is not busy when the pick applies, and it cannot be taken again
  // before then, so neither completions nor commands of this cycle enter it.
  logic [TRK_ENTRIES-1:0] absorbing_r;
  slot_vec_t drop_want_r;
  slot_vec_t drop_pick_r;
  logic [RD_SLOTS-1:0] rd_drop;
  logic [WR_SLOTS-1:0] wr_drop;

  assign rd_drop = drop_pick_r[RD_SLOTS-1:0] & busy_r[RD_SLOTS-1:0];
  assign wr_drop = drop_pick_r[SLOTS-1:RD_SLOTS] & busy_r[SLOTS-1:RD_SLOTS];

  // Complete a read on the second CompData beat for its entry, or a direct
  // read on its ReadReceipt
  logic [RD_SLOTS-1:0] rd_match;
  logic [RD_SLOTS-1:0] rd_receipt;
  logic [RD_SLOTS-1:0] rd_done;
  logic rd_evt;
  logic [1:0] rd_worst;
  line_addr_t rd_addr;

  assign rd_evt = i_dat_evt_valid && (i_dat_evt.opcode == DAT_COMP_DATA) &&
      (i_dat_evt.owner < OWNER_W'(TRK_ENTRIES));

  always_comb begin
    for (int r = 0; r < RD_SLOTS; r++) begin
      rd_match[r] = rd_evt && busy_r[r] && issued_r[r] && !direct_r[r] &&
          (trk_r[r] == i_dat_evt.owner[TRK_ID_W-1:0]);
      rd_receipt[r] = entry_rsp_r && entry_receipt_r && busy_r[r] && issued_r[r] && direct_r[r] &&
          (trk_r[r] == entry_trk_r);
    end
    rd_done  = (i_dat_evt.last ? rd_match : '0) | rd_receipt | rd_drop;

    // Select the matching slot's fields with the one-hot match
    rd_worst = '0;
    rd_addr  = '0;
    for (int r = 0; r < RD_SLOTS; r++) begin
      rd_worst = rd_worst | (rd_err_r[r] & {2{rd_match[r]}});
      rd_addr  = rd_addr | (addr_r[r] & {LINE_ADDR_W{rd_match[r]}});
    end
    if (i_dat_evt.resp_err > rd_worst) begin
      rd_worst = i_dat_evt.resp_err;
    end
  end

  // Write responses from memory. A posted write is answered under its slot's
  // TxnID, a direct write only with Comp under its entry's.
  logic [WR_SLOTS-1:0] direct_comp;
  line_addr_t direct_comp_addr;
  logic wr_rsp;
  wr_slot_t wr_rsp_slot;
  logic wr_rsp_dbid;
  logic wr_rsp_comp;
  logic [WR_SLOTS-1:0] wr_comp_now;
  logic [WR_SLOTS-1:0] wr_sent_now;
  logic [WR_SLOTS-1:0] wr_done;

  assign wr_rsp = i_rsp_valid && (i_rsp.txn_id[TXN_ID_W-1:MEM_WR_ID_W] == WR_TXN_HIGH) &&
      (i_rsp.opcode inside {RSP_COMP_DBID_RESP, RSP_DBID_RESP, RSP_COMP});
  assign wr_rsp_slot = i_rsp.txn_id[MEM_WR_ID_W-1:0];

  always_comb begin
    direct_comp_addr = '0;
    for (int w = 0; w < WR_SLOTS; w++) begin
      direct_comp[w] = entry_rsp_r && !entry_receipt_r && busy_r[RD_SLOTS+w] && issued_r[RD_SLOTS+w] &&
          direct_r[RD_SLOTS+w] && (trk_r[RD_SLOTS+w] == entry_trk_r);
      direct_comp_addr = direct_comp_addr | (addr_r[RD_SLOTS+w] & {LINE_ADDR_W{direct_comp[w]}});
    end
  end
  assign wr_rsp_dbid = wr_rsp && (i_rsp.opcode inside {RSP_COMP_DBID_RESP, RSP_DBID_RESP});
  assign wr_rsp_comp = wr_rsp && (i_rsp.opcode inside {RSP_COMP_DBID_RESP, RSP_COMP});

  always_comb begin
    wr_comp_now = '0;
    wr_sent_now = '0;
    if (wr_rsp_comp) begin
      wr_comp_now[wr_rsp_slot] = 1'b1;
    end
    if (i_send_done_valid) begin
      wr_sent_now[i_send_done_tag[MEM_WR_ID_W-1:0]] = 1'b1;
    end
    for (int w = 0; w < WR_SLOTS; w++) begin
      wr_done[w] = direct_comp[w] || wr_drop[w] ||
          (busy_r[RD_SLOTS+w] && (wr_comp_got_r[w] || wr_comp_now[w]) &&
          (wr_send_done_r[w] || wr_sent_now[w]) && (wr_comp_now[w] || wr_sent_now[w]));
    end
  end

  // Take a slot and note every older operation to the line
  logic rd_alloc;
  logic wr_alloc;
  logic [SLOT_W-1:0] new_slot;
  slot_vec_t done_now;
  slot_vec_t line_match;

  assign rd_alloc = i_cmd_valid && !i_cmd.write;
  assign wr_alloc = i_cmd_valid && i_cmd.write;
  assign new_slot = i_cmd.write ? SLOT_W'(RD_SLOTS + 32'(wr_next_r)) : SLOT_W'(rd_next_r);
  assign done_now = {wr_done, rd_done};

  // Choose the slot to release
  slot_vec_t drop_want;
  slot_vec_t drop_live;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      drop_want[s] = busy_r[s] && ((s < RD_SLOTS) || direct_r[s]) && absorbing_r[trk_r[s]];
    end
    drop_live = drop_want_r & busy_r & ~drop_pick_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      absorbing_r <= '0;
      drop_want_r <= '0;
      drop_pick_r <= '0;
    end else begin
      absorbing_r <= i_trk_absorbing;
      drop_want_r <= drop_want & ~done_now & ~drop_pick_r;
      drop_pick_r <= lowest_onehot(drop_live);
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      line_match[s] = busy_r[s] && (addr_r[s] == i_cmd.addr);
    end
  end

  // Pick the next operation to issue on REQ. The ready vector is registered from
  // the present slot state, less the slot that issues now, so neither the
  // dependency check nor a completion or command of this cycle is on the
  // arbiter path. An operation therefore issues two cycles after its command
  // or after the completion that it waits for.
  slot_vec_t issue_ready_r;
  logic issue_any;
  slot_vec_t issue_grant;
  logic [SLOT_W-1:0] issue_idx;
  logic req_valid_r;
  req_flit_t req_r;
  logic req_load;
  req_flit_t req_nxt;
  logic issue_write;
  wr_slot_t issue_wr_slot;
  line_addr_t issue_addr;
  node_id_t issue_tgt;
  trk_id_t issue_trk;
  logic issue_direct;
  node_id_t issue_ret_nid;
  txn_id_t issue_ret_txn;

  assign req_load = issue_any && (!req_valid_r || i_txreq_ready);

  ehn_memif_issue #(
      .SLOTS(SLOTS)
  ) u_issue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_ready  (issue_ready_r),
      .i_advance(req_load),
      .o_valid  (issue_any),
      .o_grant  (issue_grant),
      .o_idx    (issue_idx),
      .i_addr   (addr_r),
      .i_tgt    (tgt_r),
      .i_trk    (trk_r),
      .i_ret_nid(ret_nid_r),
      .i_ret_txn(ret_txn_r),
      .i_direct (direct_r),
      .o_addr   (issue_addr),
      .o_tgt    (issue_tgt),
      .o_trk    (issue_trk),
      .o_ret_nid(issue_ret_nid),
      .o_ret_txn(issue_ret_txn),
      .o_direct (issue_direct)
  );

  always_comb begin
    issue_write = (32'(issue_idx) >= RD_SLOTS);
    issue_wr_slot = wr_slot_t'(32'(issue_idx) - RD_SLOTS);
    req_nxt = '0;
    req_nxt.tgt_id = issue_tgt;
    req_nxt.src_id = i_node_id;
    req_nxt.txn_id = (issue_write && !issue_direct) ? {WR_TXN_HIGH, issue_wr_slot} : TXN_ID_W'(issue_trk);
    req_nxt.return_nid = issue_direct ? issue_ret_nid : i_node_id;
    req_nxt.return_txn_id = issue_direct ? issue_ret_txn : req_nxt.txn_id;
    req_nxt.opcode = !issue_write ? REQ_READ_NO_SNP :
        wr_full_r[issue_wr_slot] ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
    req_nxt.size = SIZE_LINE;
    req_nxt.addr = {issue_addr, LINE_OFF_W'(0)};
    req_nxt.allow_retry = 1'b1;
    req_nxt.exp_comp_ack = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_load) begin
      req_valid_r <= 1'b1;
    end else if (i_txreq_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r <= req_nxt;
    end
  end

  assign o_txreq_valid = req_valid_r;
  assign o_txreq = req_r;

  // Find the SLC victim reads that finish, by data-buffer line
  logic fill_evt;
  logic [WR_SLOTS-1:0] fill_now;
  logic cmd_fill_now;

  assign fill_evt = i_slc_done_valid && (i_slc_done.op == SLC_DCMD_VICTIM);
  assign cmd_fill_now = fill_evt && (i_slc_done.line == i_cmd.line);

  always_comb begin
    for (int w = 0; w < WR_SLOTS; w++) begin
      fill_now[w] = fill_evt && wr_fill_wait_r[w] && (wr_line_r[w] == i_slc_done.line);
    end
  end

  // Pick the next write whose data may go. An SLC victim write waits for its line to fill.
  logic [WR_SLOTS-1:0] send_ready;
  logic send_load;
  wr_slot_t send_idx;

  always_comb begin
    for (int w = 0; w < WR_SLOTS; w++) begin
      send_ready[w] = busy_r[RD_SLOTS+w] && wr_dbid_got_r[w] && !wr_send_started_r[w] &&
          !wr_fill_wait_r[w] && !direct_r[RD_SLOTS+w];
    end
  end

  ehn_memif_send #(
      .WR_SLOTS(WR_SLOTS)
  ) u_send (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ready     (send_ready),
      .i_line      (wr_line_r),
      .i_tgt       (tgt_r[SLOTS-1:RD_SLOTS]),
      .i_dbid      (wr_dbid_r),
      .i_full      (wr_full_r),
      .o_load      (send_load),
      .o_idx       (send_idx),
      .o_send_valid(o_send_valid),
      .o_send      (o_send),
      .i_send_ready(i_send_ready)
  );

  // Slot state update
  slot_vec_t busy_kept;
  slot_vec_t busy_nxt;
  slot_vec_t issued_nxt;
  slot_vec_t [SLOTS-1:0] dep_nxt;
  rd_slot_t rd_next_stay;
  rd_slot_t rd_next_move;
  wr_slot_t wr_next_stay;
  wr_slot_t wr_next_move;

  // Find the next free slots both with and without the command of this cycle,
  // so the command only selects between them. A slot that frees now is taken
  // from the next cycle on, and the free counts follow a cycle later still.
  always_comb begin
    logic [RD_SLOTS-1:0] rd_open;
    logic [RD_SLOTS-1:0] rd_open_after;
    logic [WR_SLOTS-1:0] wr_open;
    logic [WR_SLOTS-1:0] wr_open_after;
    busy_kept = busy_r & ~done_now;
    rd_open = ~busy_r[RD_SLOTS-1:0];
    rd_open_after = rd_open & ~(RD_SLOTS'(1) << rd_next_r);
    wr_open = ~busy_r[SLOTS-1:RD_SLOTS];
    wr_open_after = wr_open & ~(WR_SLOTS'(1) << wr_next_r);
    rd_next_stay = rd_slot_t'(lowest(SLOTS'(rd_open)));
    rd_next_move = rd_slot_t'(lowest(SLOTS'(rd_open_after)));
    wr_next_stay = wr_slot_t'(lowest(SLOTS'(wr_open)));
    wr_next_move = wr_slot_t'(lowest(SLOTS'(wr_open_after)));
  end

  always_comb begin
    busy_nxt   = busy_kept;
    issued_nxt = issued_r & ~done_now;
    if (req_load) begin
      issued_nxt = issued_nxt | issue_grant;
    end
    for (int s = 0; s < SLOTS; s++) begin
      dep_nxt[s] = dep_r[s];
      if (i_cmd_valid) begin
        dep_nxt[s][new_slot] = 1'b0;
      end
    end
    if (i_cmd_valid) begin
      busy_nxt[new_slot] = 1'b1;
      issued_nxt[new_slot] = 1'b0;
      dep_nxt[new_slot] = line_match;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      issued_r <= '0;
      dep_r <= '0;
      issue_ready_r <= '0;
      direct_r <= '0;
      done_valid_r <= 1'b0;
      rd_err_r <= '0;
      wr_dbid_got_r <= '0;
      wr_comp_got_r <= '0;
      wr_send_started_r <= '0;
      wr_send_done_r <= '0;
      wr_fill_wait_r <= '0;
      rd_next_r <= '0;
      wr_next_r <= '0;
      rd_free_r <= RD_COUNT_W'(RD_SLOTS);
      wr_free_r <= WR_COUNT_W'(WR_SLOTS);
      rd_freed_r <= 1'b0;
      wr_freed_r <= 1'b0;
      wr_owed_r <= '0;
      rd_done_count_r <= '0;
      wr_done_count_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      issued_r <= issued_nxt;
      dep_r <= dep_nxt;
      issue_ready_r <= ready_of(busy_r, issued_r, dep_r) & ~(req_load ? issue_grant : '0);
      if (i_cmd_valid) begin
        direct_r[new_slot] <= i_cmd.direct;
      end
      done_valid_r <= (rd_receipt != '0) || (direct_comp != '0);
      for (int r = 0; r < RD_SLOTS; r++) begin
        if (rd_match[r]) begin
          rd_err_r[r] <= rd_done[r] ? 2'b00 : rd_worst;
        end
      end
      if (wr_rsp_dbid && busy_r[RD_SLOTS+32'(wr_rsp_slot)]) begin
        wr_dbid_got_r[wr_rsp_slot] <= 1'b1;
      end
      if (wr_rsp_comp && busy_r[RD_SLOTS+32'(wr_rsp_slot)]) begin
        wr_comp_got_r[wr_rsp_slot] <= 1'b1;
      end
      if (send_load) begin
        wr_send_started_r[send_idx] <= 1'b1;
      end
      wr_send_done_r <= wr_send_done_r | wr_sent_now;
      wr_fill_wait_r <= wr_fill_wait_r & ~fill_now;
      if (wr_alloc) begin
        wr_fill_wait_r[wr_next_r] <= i_cmd.data_pending && !cmd_fill_now;
      end
      for (int w = 0; w < WR_SLOTS; w++) begin
        if (wr_done[w]) begin
          wr_dbid_got_r[w] <= 1'b0;
          wr_comp_got_r[w] <= 1'b0;
          wr_send_started_r[w] <= 1'b0;
          wr_send_done_r[w] <= 1'b0;
        end
      end
      rd_next_r <= rd_alloc ? rd_next_move : rd_next_stay;
      wr_next_r <= wr_alloc ? wr_next_move : wr_next_stay;
      rd_done_count_r <= DONE_COUNT_W'($countones(rd_done));
      wr_done_count_r <= DONE_COUNT_W'($countones(wr_done));
      rd_free_r <= rd_free_r - RD_COUNT_W'(rd_alloc) + RD_COUNT_W'(rd_done_count_r);
      wr_free_r <= wr_free_r - WR_COUNT_W'(wr_alloc) + WR_COUNT_W'(wr_done_count_r);
      rd_freed_r <= (rd_done_count_r != '0);
      wr_freed_r <= (wr_owed_total != '0);
      wr_owed_r <= wr_owed_total - WR_COUNT_W'(wr_owed_total != '0);
    end
  end

  // Command payload, which needs no reset
  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      addr_r[new_slot] <= i_cmd.addr;
      tgt_r[new_slot] <= cmd_tgt;
      trk_r[new_slot] <= i_cmd.trk;
      ret_nid_r[new_slot] <= i_cmd.return_nid;
      ret_txn_r[new_slot] <= i_cmd.return_txn_id;
    end
    done_trk_r <= entry_trk_r;
    if (wr_alloc) begin
      wr_full_r[wr_next_r] <= i_cmd.full;
      wr_line_r[wr_next_r] <= i_cmd.line;
    end
    if (wr_rsp_dbid) begin
      wr_dbid_r[wr_rsp_slot] <= i_rsp.dbid;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done_trk = done_trk_r;

  // Pulse once per freed write slot, since two may free in one cycle
  assign wr_owed_total = wr_owed_r + WR_COUNT_W'(wr_done_count_r);

  assign o_rd_free = rd_free_r;
  assign o_wr_free = wr_free_r;
  assign o_rd_freed = rd_freed_r;
  assign o_wr_freed = wr_freed_r;

  // Log memory error responses, one record per cycle
  logic [ERR_IN-1:0] err_in_valid;
  err_rpt_t [ERR_IN-1:0] err_in;

  always_comb begin
    err_in_valid[0] = (rd_done != '0) && rd_worst[1];
    err_in[0] = '0;
    err_in[0].sev = ERR_SEV_UNCORR;
    err_in[0].addr = {rd_addr, LINE_OFF_W'(0)};
    err_in[0].info = 32'(rd_worst);
    err_in_valid[1] = wr_rsp && busy_r[RD_SLOTS+32'(wr_rsp_slot)] && i_rsp.resp_err[1];
    err_in[1] = '0;
    err_in[1].sev = ERR_SEV_UNCORR;
    err_in[1].addr = {addr_r[RD_SLOTS+32'(wr_rsp_slot)], LINE_OFF_W'(0)};
    err_in[1].info = 32'(i_rsp.resp_err);
    err_in_valid[2] = (direct_comp != '0) && entry_err_r[1];
    err_in[2] = '0;
    err_in[2].sev = ERR_SEV_UNCORR;
    err_in[2].addr = {direct_comp_addr, LINE_OFF_W'(0)};
    err_in[2].info = 32'(entry_err_r);
  end

  ehn_err_merge #(
      .N(ERR_IN)
  ) u_err_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(err_in_valid),
      .i_rpt  (err_in),
      .o_valid(o_err_valid),
      .o_rpt  (o_err)
  );

  assign o_idle = (busy_r == '0) && !req_valid_r && !o_send_valid;

  // Fields not used by this unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_inputs = ^{cmd_mapped, i_rsp, i_dat_evt, i_send_done_tag, i_slc_done};

  // Assertions
  a_rd_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_alloc |-> rd_free_r != '0 && !busy_r[32'(rd_next_r)]);

  a_wr_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_alloc |-> wr_free_r != '0 && !busy_r[RD_SLOTS+32'(wr_next_r)]);

  a_cmd_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_mapped);

  a_rd_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rd_match
  ) && $onehot0(
      rd_receipt
  ));

  a_direct_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(direct_comp));

  a_direct_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_load |-> !direct_r[RD_SLOTS+32'(send_idx)])
  else $error("write data sent for a direct write");

  a_direct_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cmd_valid && i_cmd.direct |-> i_cmd.return_nid != i_node_id)
  else $error("direct command returns to the slice");

  a_wr_rsp_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_rsp |-> busy_r[RD_SLOTS+32'(wr_rsp_slot)]);

  a_send_done_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_send_done_valid |-> wr_send_started_r[i_send_done_tag[MEM_WR_ID_W-1:0]]);

  a_txreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txreq_valid && !i_txreq_ready |=> o_txreq_valid && $stable(
      o_txreq
  ));

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_free_r) + 32'(rd_done_count_r) ==
                   RD_SLOTS - $countones(
      busy_r[RD_SLOTS-1:0]
  ) && 32'(wr_free_r) + 32'(wr_done_count_r) == WR_SLOTS - $countones(
      busy_r[SLOTS-1:RD_SLOTS]
  ));

  a_done_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      rd_done
  ) <= RD_DONE_MAX && $countones(
      wr_done
  ) <= WR_DONE_MAX)
  else $error("more slots completed in one cycle than the counts take");

  a_fill_wait_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (wr_fill_wait_r & ~busy_r[SLOTS-1:RD_SLOTS]) == '0);

  a_fill_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_load |-> !wr_fill_wait_r[send_idx])
  else $error("victim write data sent before the SLC filled its line");

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issued_r & ~busy_r) == '0);

  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue_ready_r & ~ready_of(
      busy_r, issued_r, dep_r
  )) == '0)
  else $error("registered issue-ready vector names a slot that may not be sent");

endmodule
