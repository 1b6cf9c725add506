// Memory-interface per-line order properties

module ehn_memif_fv
  import ehn_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  cfg_t             i_cfg,
    input  node_id_t         i_node_id,
    input  logic             i_cmd_valid,
    input  mem_cmd_t         i_cmd,
    input  logic             i_txreq_ready,
    input  logic             i_rsp_valid,
    input  rsp_flit_t        i_rsp,
    input  logic             i_dat_evt_valid,
    input  db_evt_t          i_dat_evt,
    input  logic             i_send_ready,
    input  logic             i_send_done_valid,
    input  owner_t           i_send_done_tag,
    input  logic             i_slc_done_valid,
    input  slc_ddone_t       i_slc_done,
    input  line_addr_t       i_watch,
    input  logic             i_mark,
    output logic       [5:0] o_rd_free,
    output logic       [4:0] o_wr_free,
    output logic             o_txreq_valid,
    output req_flit_t        o_txreq,
    output logic             o_send_valid,
    output db_send_t         o_send,
    output logic             o_track_done
);

  localparam int WR_SLOT_W = MEM_WR_ID_W;
  localparam int PEND_W = 7;
  localparam logic [TXN_ID_W-WR_SLOT_W-1:0] WR_TXN_HIGH = TXN_MEMIF_BASE[TXN_ID_W-1:WR_SLOT_W];

  logic [5:0] rd_free;
  logic [4:0] wr_free;
  logic txreq_valid;
  req_flit_t txreq;
  logic send_valid;
  db_send_t send;
  logic done_valid;
  trk_id_t done_trk;

  ehn_memif u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_node_id        (i_node_id),
      .i_cmd_valid      (i_cmd_valid),
      .i_cmd            (i_cmd),
      .o_rd_free        (rd_free),
      .o_wr_free        (wr_free),
      .o_rd_freed       (),
      .o_wr_freed       (),
      .o_txreq_valid    (txreq_valid),
      .o_txreq          (txreq),
      .i_txreq_ready    (i_txreq_ready),
      .i_rsp_valid      (i_rsp_valid),
      .i_rsp            (i_rsp),
      .i_dat_evt_valid  (i_dat_evt_valid),
      .i_dat_evt        (i_dat_evt),
      .o_send_valid     (send_valid),
      .o_send           (send),
      .i_send_ready     (i_send_ready),
      .i_send_done_valid(i_send_done_valid),
      .i_send_done_tag  (i_send_done_tag),
      .i_slc_done_valid (i_slc_done_valid),
      .i_slc_done       (i_slc_done),
      .i_trk_absorbing  ('0),
      .o_done_valid     (done_valid),
      .o_done_trk       (done_trk),
      .o_err_valid      (),
      .o_err            (),
      .o_idle           ()
  );

  assign o_rd_free = rd_free;
  assign o_wr_free = wr_free;
  assign o_txreq_valid = txreq_valid;
  assign o_txreq = txreq;
  assign o_send_valid = send_valid;
  assign o_send = send;

  // Decode what crosses the ports
  logic sent;
  logic sent_read;
  logic sent_write;
  logic sent_posted;
  logic sent_direct;
  trk_id_t sent_trk;
  logic [WR_SLOT_W-1:0] sent_slot;
  line_addr_t sent_line;
  logic rd_cmd;
  logic wr_cmd;
  logic posted_cmd;
  logic direct_wr_cmd;
  logic entry_cmd;
  logic receipt;
  logic direct_comp;
  logic rd_beat;
  logic rd_last;
  trk_id_t rd_beat_trk;
  logic wr_rsp;
  logic [WR_SLOT_W-1:0] wr_rsp_slot;
  logic dbid_rsp;
  logic comp_rsp;
  logic data_go;
  logic [WR_SLOT_W-1:0] data_go_slot;
  logic [WR_SLOT_W-1:0] data_done_slot;

  assign sent = txreq_valid && i_txreq_ready;
  assign sent_read = sent && (txreq.opcode == REQ_READ_NO_SNP);
  assign sent_write = sent && (txreq.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL});
  assign sent_posted = sent_write && (txreq.txn_id[TXN_ID_W-1:WR_SLOT_W] == WR_TXN_HIGH);
  assign sent_direct = sent_write && (txreq.txn_id[TXN_ID_W-1:TRK_ID_W] == '0);
  assign sent_trk = txreq.txn_id[TRK_ID_W-1:0];
  assign sent_slot = txreq.txn_id[WR_SLOT_W-1:0];
  assign sent_line = txreq.addr[ADDR_W-1:LINE_OFF_W];

  assign rd_cmd = i_cmd_valid && !i_cmd.write;
  assign wr_cmd = i_cmd_valid && i_cmd.write;
  assign posted_cmd = wr_cmd && !i_cmd.direct;
  assign direct_wr_cmd = wr_cmd && i_cmd.direct;
  assign entry_cmd = rd_cmd || direct_wr_cmd;
  assign receipt = i_rsp_valid && (i_rsp.opcode == RSP_READ_RECEIPT) &&
      (i_rsp.txn_id[TXN_ID_W-1:TRK_ID_W] == '0);
  assign direct_comp = i_rsp_valid && (i_rsp.opcode == RSP_COMP) &&
      (i_rsp.txn_id[TXN_ID_W-1:TRK_ID_W] == '0);

  assign rd_beat = i_dat_evt_valid && (i_dat_evt.opcode == DAT_COMP_DATA) &&
      (32'(i_dat_evt.owner) < TRK_ENTRIES);
  assign rd_last = rd_beat && i_dat_evt.last;
  assign rd_beat_trk = i_dat_evt.owner[TRK_ID_W-1:0];

  assign wr_rsp = i_rsp_valid && (i_rsp.txn_id[TXN_ID_W-1:WR_SLOT_W] == WR_TXN_HIGH);
  assign wr_rsp_slot = i_rsp.txn_id[WR_SLOT_W-1:0];
  assign dbid_rsp = wr_rsp && (i_rsp.opcode inside {RSP_COMP_DBID_RESP, RSP_DBID_RESP});
  assign comp_rsp = wr_rsp && (i_rsp.opcode inside {RSP_COMP_DBID_RESP, RSP_COMP});

  assign data_go = send_valid && i_send_ready;
  assign data_go_slot = send.tag[WR_SLOT_W-1:0];
  assign data_done_slot = i_send_done_tag[WR_SLOT_W-1:0];

  // Operations by tracker entry (reads, and direct writes): accepted, then
  // sent to memory
  logic [TRK_ENTRIES-1:0] trk_live_r;
  logic [TRK_ENTRIES-1:0] trk_sent_r;
  logic [TRK_ENTRIES-1:0] trk_write_r;
  logic [TRK_ENTRIES-1:0] trk_direct_r;
  logic [TRK_ENTRIES-1:0] trk_on_line_r;
  trk_id_t rsp_trk;
  logic [1:0] event_r;
  trk_id_t [1:0] event_trk_r;

  assign rsp_trk = i_rsp.txn_id[TRK_ID_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_live_r <= '0;
      trk_sent_r <= '0;
      event_r <= '0;
    end else begin
      event_r <= {event_r[0], receipt || direct_comp};
      if (rd_last) begin
        trk_live_r[rd_beat_trk] <= 1'b0;
        trk_sent_r[rd_beat_trk] <= 1'b0;
      end
      if (receipt || direct_comp) begin
        trk_live_r[rsp_trk] <= 1'b0;
        trk_sent_r[rsp_trk] <= 1'b0;
      end
      if (sent_read || sent_direct) begin
        trk_sent_r[sent_trk] <= 1'b1;
      end
      if (entry_cmd) begin
        trk_live_r[i_cmd.trk] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    event_trk_r <= {event_trk_r[0], rsp_trk};
    if (entry_cmd) begin
      trk_write_r[i_cmd.trk]  <= i_cmd.write;
      trk_direct_r[i_cmd.trk] <= i_cmd.direct;
    end
  end

  // Writes by slot, once sent: DBID, Comp, data started and data done
  logic [MEM_WR_MAX-1:0] wr_sent_r;
  logic [MEM_WR_MAX-1:0] wr_dbid_r;
  logic [MEM_WR_MAX-1:0] wr_comp_r;
  logic [MEM_WR_MAX-1:0] wr_go_r;
  logic [MEM_WR_MAX-1:0] wr_data_r;
  logic [MEM_WR_MAX-1:0] wr_on_line_r;
  logic [MEM_WR_MAX-1:0] wr_comp_now;
  logic [MEM_WR_MAX-1:0] wr_data_now;
  logic [MEM_WR_MAX-1:0] wr_complete;

  always_comb begin
    wr_comp_now = '0;
    wr_data_now = '0;
    if (comp_rsp) begin
      wr_comp_now[wr_rsp_slot] = 1'b1;
    end
    if (i_send_done_valid) begin
      wr_data_now[data_done_slot] = 1'b1;
    end
    wr_complete = wr_sent_r & (wr_comp_r | wr_comp_now) & (wr_data_r | wr_data_now);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_sent_r <= '0;
      wr_dbid_r <= '0;
      wr_comp_r <= '0;
      wr_go_r   <= '0;
      wr_data_r <= '0;
    end else begin
      wr_comp_r <= (wr_comp_r | wr_comp_now) & ~wr_complete;
      wr_data_r <= (wr_data_r | wr_data_now) & ~wr_complete;
      wr_sent_r <= wr_sent_r & ~wr_complete;
      wr_dbid_r <= wr_dbid_r & ~wr_complete;
      wr_go_r   <= wr_go_r & ~wr_complete;
      if (dbid_rsp) begin
        wr_dbid_r[wr_rsp_slot] <= 1'b1;
      end
      if (data_go) begin
        wr_go_r[data_go_slot] <= 1'b1;
      end
      if (sent_posted) begin
        wr_sent_r[sent_slot] <= 1'b1;
      end
    end
  end

  // Data-buffer lines of SLC victim writes still being filled
  logic fill;
  logic [DB_LINES-1:0] fill_wait_r;
  logic [DB_LINES-1:0] line_held_r;

  assign fill = i_slc_done_valid && (i_slc_done.op == SLC_DCMD_VICTIM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_wait_r <= '0;
    end else begin
      if (fill) begin
        fill_wait_r[i_slc_done.line] <= 1'b0;
      end
      if (posted_cmd && i_cmd.data_pending) begin
        fill_wait_r[i_cmd.line] <= 1'b1;
      end
    end
  end

  // Data-buffer lines held by writes whose data has not left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_held_r <= '0;
    end else begin
      if (data_go) begin
        line_held_r[send.line] <= 1'b0;
      end
      if (posted_cmd) begin
        line_held_r[i_cmd.line] <= 1'b1;
      end
    end
  end

  // Watched line: set in reset, then the operations to it in flight
  line_addr_t watch_r;
  logic cmd_on_line;
  logic sent_on_line;
  logic line_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= i_watch;
    end
  end

  assign cmd_on_line = i_cmd_valid && (i_cmd.addr == watch_r);
  assign sent_on_line = (sent_read || sent_write) && (sent_line == watch_r);
  assign line_busy = ((trk_sent_r & trk_on_line_r) != '0) || ((wr_sent_r & wr_on_line_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_on_line_r <= '0;
      wr_on_line_r  <= '0;
    end else begin
      if (sent_read || sent_direct) begin
        trk_on_line_r[sent_trk] <= (sent_line == watch_r);
      end
      if (sent_posted) begin
        wr_on_line_r[sent_slot] <= (sent_line == watch_r);
      end
    end
  end

  // Operations to the watched line accepted and not yet sent
  logic [PEND_W-1:0] pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_r + PEND_W'(cmd_on_line) - PEND_W'(sent_on_line);
    end
  end

  // Track one marked command to the watched line and the ones ahead of it
  logic track_busy_r;
  logic track_write_r;
  logic track_direct_r;
  trk_id_t track_trk_r;
  node_id_t track_ret_nid_r;
  txn_id_t track_ret_txn_r;
  logic [PEND_W-1:0] track_ahead_r;
  logic track_start;
  logic track_out;
  logic track_match;

  assign track_start = i_mark && cmd_on_line && !track_busy_r;
  assign track_out = track_busy_r && sent_on_line && (track_ahead_r == '0);
  assign track_match = (track_write_r && !track_direct_r) ? sent_posted :
      ((track_write_r ? sent_direct : sent_read) && sent_trk == track_trk_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_busy_r  <= 1'b0;
      track_ahead_r <= '0;
    end else if (track_start) begin
      track_busy_r  <= 1'b1;
      track_ahead_r <= pend_r - PEND_W'(sent_on_line);
    end else if (track_out) begin
      track_busy_r <= 1'b0;
    end else if (track_busy_r && sent_on_line) begin
      track_ahead_r <= track_ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) begin
      track_write_r  <= i_cmd.write;
      track_direct_r <= i_cmd.direct;
      track_ret_nid_r <= i_cmd.return_nid;
      track_ret_txn_r <= i_cmd.return_txn_id;
      track_trk_r    <= i_cmd.trk;
    end
  end

  assign o_track_done = track_out && i_rst_n;

  // Derived checks
  logic read_sent_once;
  logic direct_sent_once;
  logic returns_right;
  logic event_right;
  logic data_sent_once;
  logic early_read;
  logic data_unfilled;

  assign read_sent_once = !sent_read || (trk_live_r[sent_trk] && !trk_sent_r[sent_trk] &&
                                         !trk_write_r[sent_trk] &&
                                         txreq.txn_id[TXN_ID_W-1:TRK_ID_W] == '0);
  assign direct_sent_once = !sent_direct || (trk_live_r[sent_trk] && !trk_sent_r[sent_trk] &&
                                             trk_write_r[sent_trk] && trk_direct_r[sent_trk]);
  assign returns_right = !track_out ||
      (track_direct_r ? (txreq.return_nid == track_ret_nid_r && txreq.return_txn_id == track_ret_txn_r) :
                        (txreq.return_nid == i_node_id && txreq.return_txn_id == txreq.txn_id));
  assign event_right = (done_valid == event_r[1]) && (!event_r[1] || done_trk == event_trk_r[1]);
  assign data_sent_once = !data_go ||
      (wr_dbid_r[data_go_slot] && !wr_go_r[data_go_slot] && send.tag[OWNER_W-1:WR_SLOT_W] == '0);
  assign data_unfilled = data_go && fill_wait_r[send.line];
  assign early_read = track_busy_r && !track_write_r && (track_ahead_r != '0) && sent_read &&
      (sent_trk == track_trk_r);

`ifdef FORMAL
  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Commands to the watched line and its neighbour only, which keeps the
  // bounded search small and still lets a second line pass the first
  always_comb begin
    assume (!i_cmd_valid || i_cmd.addr[LINE_ADDR_W-1:1] == watch_r[LINE_ADDR_W-1:1]);
  end

  // The node ID is a strap, steady while the clock runs
  node_id_t node_id_r;

  always_ff @(posedge i_clk) begin
    node_id_r <= i_node_id;
  end

  always_comb begin
    if (started_r) begin
      assume (i_node_id == node_id_r);
    end
  end

  // Commands only into free slots, one read per tracker entry
  always_comb begin
    assume (!rd_cmd || rd_free != '0);
    assume (!wr_cmd || wr_free != '0);
    assume (!entry_cmd || !trk_live_r[i_cmd.trk]);
    assume (!i_cmd_valid || !i_cmd.direct || i_cmd.return_nid != i_node_id);
    assume (!direct_wr_cmd || !i_cmd.data_pending);
  end

  // Memory answers only what was sent to it, each answer once
  always_comb begin
    assume (!rd_beat || (trk_sent_r[rd_beat_trk] && !trk_write_r[rd_beat_trk] &&
                         !trk_direct_r[rd_beat_trk]));
    assume (!receipt || (trk_sent_r[rsp_trk] && !trk_write_r[rsp_trk] && trk_direct_r[rsp_trk]));
    assume (!direct_comp || (trk_sent_r[rsp_trk] && trk_write_r[rsp_trk]));
    assume (!dbid_rsp || (wr_sent_r[wr_rsp_slot] && !wr_dbid_r[wr_rsp_slot]));
    assume (!comp_rsp || (wr_sent_r[wr_rsp_slot] && !wr_comp_r[wr_rsp_slot]));
    assume (!i_send_done_valid || (wr_go_r[data_done_slot] && !wr_data_r[data_done_slot]));
    assume (!i_send_done_valid || 32'(i_send_done_tag) < MEM_WR_MAX);
  end

  // The SLC fills only lines that wait, and a held line takes no new write
  always_comb begin
    assume (!fill || fill_wait_r[i_slc_done.line]);
    assume (!posted_cmd || !line_held_r[i_cmd.line]);
    assume (!(posted_cmd && i_cmd.data_pending && fill) || i_slc_done.line != i_cmd.line);
  end

  // Reach a second operation to the watched line, after the first completed
  logic line_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_used_r <= 1'b0;
    end else if (sent_on_line) begin
      line_used_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_line_again : cover (sent_on_line && line_used_r);
      c_filled_data : cover (data_go && fill_wait_r == '0 && wr_dbid_r != '0 && line_used_r);
      c_direct_done : cover (done_valid && line_used_r);
    end
  end

  // Properties as immediate assertions
  always_comb begin
    if (i_rst_n) begin
      f_line_alone : assert (!sent_on_line || !line_busy);
      f_line_order : assert (!track_out || track_match);
      f_no_early_read : assert (!early_read);
      f_read_once : assert (read_sent_once);
      f_direct_once : assert (direct_sent_once);
      f_returns : assert (returns_right);
      f_event : assert (event_right);
      f_data_once : assert (data_sent_once);
      f_data_filled : assert (!data_unfilled);
    end
  end
`else
  // Properties
  a_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_on_line |-> !line_busy)
  else $error("second operation sent to line %h", watch_r);

  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_out |-> track_match)
  else $error("operation to line %h sent out of order", watch_r);

  a_no_early_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !early_read)
  else $error("read for entry %0d passed an older operation to its line", track_trk_r);

  a_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_read |-> read_sent_once)
  else $error("read for entry %0d sent twice or unasked", sent_trk);

  a_direct_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_direct |-> direct_sent_once)
  else $error("direct write for entry %0d sent twice or unasked", sent_trk);

  a_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) returns_right)
  else $error("marked operation to line %h returns to the wrong node", watch_r);

  a_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_right)
  else $error("memory event missing, unasked or for the wrong entry");

  a_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_go |-> data_sent_once)
  else $error("write data for slot %0d sent twice or before its DBID", data_go_slot);

  a_data_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !data_unfilled)
  else $error("write data from line %0d sent before the SLC filled it", send.line);
`endif

endmodule
