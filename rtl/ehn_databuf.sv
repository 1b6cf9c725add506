// Shared data buffer

module ehn_databuf
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input node_id_t i_node_id,
    input logic i_dat_valid,
    input dat_flit_t i_dat,
    output logic o_evt_valid,
    output db_evt_t o_evt,
    output db_evt_t o_chk,
    input logic i_chk_legal,
    output logic [DB_LINE_W:0] o_free_count,
    output db_line_t [1:0] o_take_line,
    input logic [1:0] i_take_valid,
    input owner_t [1:0] i_take_owner,
    input logic [1:0] i_take_operand,
    input line_addr_t [1:0] i_take_addr,
    input logic i_fence_valid,
    input db_line_t i_fence_line,
    input logic i_trk_free_valid,
    input db_line_t i_trk_free_line,
    input logic i_vb_free_valid,
    input db_line_t i_vb_free_line,
    input logic i_handoff_valid,
    input db_line_t i_handoff_line,
    output logic o_freed,
    input logic i_tsend_valid,
    input db_send_t i_tsend,
    output logic o_tsend_ready,
    output logic o_tsend_done_valid,
    output owner_t o_tsend_done_tag,
    input logic i_msend_valid,
    input db_send_t i_msend,
    output logic o_msend_ready,
    output logic o_msend_done_valid,
    output owner_t o_msend_done_tag,
    output logic o_txdat_valid,
    output dat_flit_t o_txdat,
    input logic i_txdat_ready,
    input logic i_slc_rd_valid,
    input db_line_t i_slc_rd_line,
    output logic o_slc_rd_ready,
    output slc_db_rdata_t o_slc_rd_data,
    input logic [BEATS_PER_LINE-1:0] i_slc_wr_valid,
    input db_line_t i_slc_wr_line,
    input slc_db_wdata_t i_slc_wr_data,
    output logic [BEATS_PER_LINE-1:0] o_slc_wr_ready,
    output logic [1:0] o_ram_re,
    output logic [1:0][DB_LINE_W-1:0] o_ram_raddr,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,
    output logic [1:0] o_ram_we,
    output logic [1:0][DB_LINE_W-1:0] o_ram_waddr,
    output logic [1:0][DB_ROW_W-1:0] o_ram_wdata,
    input logic i_alu_cmd_valid,
    input alu_cmd_t i_alu_cmd,
    output logic o_alu_cmd_ready,
    output logic o_alu_done_valid,
    output alu_done_t o_alu_done,
    output logic o_alu_valid,
    output alu_req_t o_alu,
    input logic i_alu_valid,
    input alu_rsp_t i_alu,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic [CE_SOURCES-1:0] o_ce,
    output logic o_idle
);

  localparam int ERR_IN = 5;

  // Only the poison policy is read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg = ^i_cfg;

  // Drop the owner link of a handed-off line a cycle late, which keeps the
  // tag pipe's dispatch off the owner map. The line stays taken meanwhile.
  logic handoff_valid_r;
  db_line_t handoff_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_valid_r <= 1'b0;
    end else begin
      handoff_valid_r <= i_handoff_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    handoff_line_r <= i_handoff_line;
  end

  // Line pool
  owner_t look_owner;
  logic look_has;
  db_line_t look_line;
  logic look_operand_has;
  db_line_t look_operand_line;
  logic rel_valid;
  db_line_t rel_line;
  logic all_free;

  ehn_databuf_pool u_pool (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_take_valid       (i_take_valid),
      .i_take_owner       (i_take_owner),
      .i_take_operand     (i_take_operand),
      .o_free_count       (o_free_count),
      .o_take_line        (o_take_line),
      .i_trk_free_valid   (i_trk_free_valid),
      .i_trk_free_line    (i_trk_free_line),
      .i_vb_free_valid    (i_vb_free_valid),
      .i_vb_free_line     (i_vb_free_line),
      .i_handoff_valid    (handoff_valid_r),
      .i_handoff_line     (handoff_line_r),
      .i_rel_valid        (rel_valid),
      .i_rel_line         (rel_line),
      .o_freed            (o_freed),
      .i_look_owner       (look_owner),
      .o_look_has         (look_has),
      .o_look_line        (look_line),
      .o_look_operand_has (look_operand_has),
      .o_look_operand_line(look_operand_line),
      .o_all_free         (all_free)
  );

  // Lines let go of this cycle, freed or handed to a posted memory write. A
  // line handed off stays allocated, so its corrected rows are still owed.
  logic [DB_LINES-1:0] release_mask;
  logic [DB_LINES-1:0] free_mask;

  always_comb begin
    release_mask = '0;
    if (i_trk_free_valid) begin
      release_mask[i_trk_free_line] = 1'b1;
    end
    if (i_vb_free_valid) begin
      release_mask[i_vb_free_line] = 1'b1;
    end
    if (rel_valid) begin
      release_mask[rel_line] = 1'b1;
    end
    free_mask = release_mask;
    if (handoff_valid_r) begin
      release_mask[handoff_line_r] = 1'b1;
    end
  end

  // Inbound writes
  logic [DB_LINES-1:0][1:0] beat_any;
  logic [DB_LINES-1:0][1:0] line_err;
  logic [DB_LINES-1:0][1:0] beat_derr;
  logic [DB_LINES-1:0] line_own;
  logic merge_rd_valid;
  logic merge_rd_beat;
  db_line_t merge_rd_line;
  logic wr_valid;
  logic wr_beat;
  logic [1:0] inbound_next;
  db_line_t wr_line;
  logic [DATA_W-1:0] wr_data;
  db_meta_t wr_meta;
  owner_t wr_owner;
  logic [ERR_IN-1:0] err_in_valid;
  err_rpt_t [ERR_IN-1:0] err_in;
  logic ce_merge;
  logic [1:0] ce_send;
  logic [1:0] ce_slc;
  logic ce_alu;
  logic [1:0] slc_wr;
  logic idle_wr;
  logic idle_tx;
  logic idle_alu;
  logic alu_rd_valid;
  logic alu_rd_enable;
  logic alu_rd_beat;
  db_line_t alu_rd_line;
  logic alu_wr_valid;
  logic alu_wr_beat;
  db_line_t alu_wr_line;
  logic [DATA_W-1:0] alu_wr_data;
  db_meta_t alu_wr_meta;

  ehn_databuf_wr u_wr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dat_valid        (i_dat_valid),
      .i_dat              (i_dat),
      .o_look_owner       (look_owner),
      .i_look_has         (look_has),
      .i_look_line        (look_line),
      .i_look_operand_has (look_operand_has),
      .i_look_operand_line(look_operand_line),
      .i_take_valid       (i_take_valid),
      .i_take_line        (o_take_line),
      .i_take_owner       (i_take_owner),
      .i_release          (release_mask),
      .i_slc_wr_valid     (slc_wr),
      .i_slc_wr_line      (i_slc_wr_line),
      .i_alu_wr_valid     (alu_wr_valid),
      .i_alu_wr_beat      (alu_wr_beat),
      .i_alu_wr_line      (alu_wr_line),
      .o_beat_any         (beat_any),
      .o_line_err         (line_err),
      .o_beat_derr        (beat_derr),
      .o_line_own         (line_own),
      .o_rd_valid         (merge_rd_valid),
      .o_rd_beat          (merge_rd_beat),
      .o_rd_line          (merge_rd_line),
      .i_ram_rdata        (i_ram_rdata),
      .o_wr_valid         (wr_valid),
      .o_wr_beat          (wr_beat),
      .o_wr_next          (inbound_next),
      .o_wr_line          (wr_line),
      .o_wr_data          (wr_data),
      .o_wr_meta          (wr_meta),
      .o_wr_owner         (wr_owner),
      .o_evt_valid        (o_evt_valid),
      .o_evt              (o_evt),
      .o_chk              (o_chk),
      .i_chk_legal        (i_chk_legal),
      .o_route_err_valid  (err_in_valid[0]),
      .o_route_err        (err_in[0]),
      .o_merge_err_valid  (err_in_valid[1]),
      .o_merge_err        (err_in[1]),
      .o_ce               (ce_merge),
      .o_idle             (idle_wr)
  );

  // Lines of partial memory writes in fenced SLC sets, until the line is taken again
  logic [DB_LINES-1:0] line_fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_fence_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (i_take_valid[k]) begin
          line_fence_r[o_take_line[k]] <= 1'b0;
        end
      end
      if (i_fence_valid) begin
        line_fence_r[i_fence_line] <= 1'b1;
      end
    end
  end

  // Keep a copy of the poison policy, a mode register that changes only while
  // the slice is drained, so that no path runs from the registers through this
  // unit into the link in one cycle
  logic poison_mode_err_r;

  always_ff @(posedge i_clk) begin
    poison_mode_err_r <= i_cfg.poison_mode_err;
  end

  // Sends
  logic send_rd_valid;
  db_line_t send_rd_line;
  logic slc_rd_grant;

  ehn_databuf_tx u_tx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_poison_mode_err (poison_mode_err_r),
      .i_node_id         (i_node_id),
      .i_tsend_valid     (i_tsend_valid),
      .i_tsend           (i_tsend),
      .o_tsend_ready     (o_tsend_ready),
      .o_tsend_done_valid(o_tsend_done_valid),
      .o_tsend_done_tag  (o_tsend_done_tag),
      .i_msend_valid     (i_msend_valid),
      .i_msend           (i_msend),
      .o_msend_ready     (o_msend_ready),
      .o_msend_done_valid(o_msend_done_valid),
      .o_msend_done_tag  (o_msend_done_tag),
      .i_port_busy       (merge_rd_valid || alu_rd_valid || slc_rd_grant),
      .o_rd_valid        (send_rd_valid),
      .o_rd_line         (send_rd_line),
      .i_ram_rdata       (i_ram_rdata),
      .i_beat_any        (beat_any),
      .i_beat_derr       (beat_derr),
      .i_line_err        (line_err),
      .i_line_fence      (line_fence_r),
      .i_line_own        (line_own),
      .o_rel_valid       (rel_valid),
      .o_rel_line        (rel_line),
      .o_txdat_valid     (o_txdat_valid),
      .o_txdat           (o_txdat),
      .i_txdat_ready     (i_txdat_ready),
      .o_err_valid       (err_in_valid[2]),
      .o_err             (err_in[2]),
      .o_ce              (ce_send),
      .o_idle            (idle_tx)
  );

  // Atomic compute
  logic [1:0] inbound_wr;
  logic [1:0] alu_wr;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      inbound_wr[b] = wr_valid && (wr_beat == b[0]);
      alu_wr[b] = alu_wr_valid && (alu_wr_beat == b[0]);
    end
  end

  ehn_databuf_alu u_alu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_alu_cmd_valid),
      .i_cmd       (i_alu_cmd),
      .o_cmd_ready (o_alu_cmd_ready),
      .o_alu_valid (o_alu_valid),
      .o_alu       (o_alu),
      .i_alu_valid (i_alu_valid),
      .i_alu       (i_alu),
      .i_beat_any  (beat_any),
      .i_beat_derr (beat_derr),
      .i_rd_busy   (merge_rd_valid),
      .o_rd_valid  (alu_rd_valid),
      .o_rd_enable (alu_rd_enable),
      .o_rd_beat   (alu_rd_beat),
      .o_rd_line   (alu_rd_line),
      .i_ram_rdata (i_ram_rdata),
      .i_wr_busy   (inbound_wr | slc_wr),
      .o_wr_valid  (alu_wr_valid),
      .o_wr_beat   (alu_wr_beat),
      .o_wr_line   (alu_wr_line),
      .o_wr_data   (alu_wr_data),
      .o_wr_meta   (alu_wr_meta),
      .o_done_valid(o_alu_done_valid),
      .o_done      (o_alu_done),
      .o_err_valid (err_in_valid[4]),
      .o_err       (err_in[4]),
      .o_ce        (ce_alu),
      .o_idle      (idle_alu)
  );

  // SLC line reads and writes. A line write is granted a cycle ahead, on the
  // banks that stage C of the inbound pipeline will leave free, and the SLC
  // registers the grant. Its data-done then waits on no data-buffer logic in
  // its own cycle. The SLC writes ahead of the atomic compute, which waits.
  logic [1:0][DB_ROW_W-1:0] slc_wr_row;
  logic [1:0] slc_blocked_r;
  logic [1:0] slc_wr_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slc_blocked_r <= '1;
    end else begin
      slc_blocked_r <= inbound_next;
    end
  end

  assign o_slc_wr_ready = ~inbound_next;

  ehn_databuf_slc u_slc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (i_slc_rd_valid),
      .i_rd_line   (i_slc_rd_line),
      .o_rd_ready  (o_slc_rd_ready),
      .o_rd_data   (o_slc_rd_data),
      .i_wr_valid  (i_slc_wr_valid),
      .i_wr_line   (i_slc_wr_line),
      .i_wr_data   (i_slc_wr_data),
      .o_wr_ready  (slc_wr_taken),
      .i_merge_busy(merge_rd_valid || alu_rd_valid),
      .i_send_want (i_tsend_valid || i_msend_valid),
      .o_grant     (slc_rd_grant),
      .i_wr_busy   (slc_blocked_r),
      .o_ram_we    (slc_wr),
      .o_ram_wdata (slc_wr_row),
      .i_beat_any  (beat_any),
      .i_beat_derr (beat_derr),
      .i_ram_rdata (i_ram_rdata),
      .o_err_valid (err_in_valid[3]),
      .o_err       (err_in[3]),
      .o_ce        (ce_slc)
  );

  // Encode the row of an inbound or atomic write, one encoder per bank
  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;

  logic [1:0][DB_ROW_W-1:0] coded_row;

  for (genvar b = 0; b < 2; b++) begin : g_encode
    logic [DATA_W-1:0] data;
    db_meta_t meta;

    assign data = inbound_wr[b] ? wr_data : alu_wr_data;
    assign meta = inbound_wr[b] ? wr_meta : alu_wr_meta;

    for (genvar g = 0; g < GRANS_PER_BEAT; g++) begin : g_gran
      assign coded_row[b][g*GRAN_ECC_W+:GRAN_W] = data[g*GRAN_W+:GRAN_W];

      ehn_secded_enc #(
          .DATA_W(GRAN_W)
      ) u_enc (
          .i_data (data[g*GRAN_W+:GRAN_W]),
          .o_check(coded_row[b][g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W])
      );
    end

    assign coded_row[b][META_LSB+:DB_META_W] = meta;

    ehn_secded_enc #(
        .DATA_W(DB_META_W)
    ) u_enc_meta (
        .i_data (meta),
        .o_check(coded_row[b][META_CHK_LSB+:DB_META_CHK_W])
    );
  end

  // RAM ports. An inbound merge reads first, then the atomic compute, then an
  // SLC line read or a send, and a waiting row is re-read only in a free
  // cycle. Inbound writes go first, then the atomic compute, then the SLC, and
  // a corrected row is written back only in a free cycle. A send or SLC read
  // skips a beat that holds no data, since its row is stale.
  logic [1:0] send_beats;
  logic [1:0] slc_beats;
  logic [1:0] busy_re;
  logic [1:0][DB_LINE_W-1:0] busy_raddr;
  logic [1:0] busy_we;
  logic [1:0][DB_LINE_W-1:0] busy_waddr;
  logic [1:0][DB_ROW_W-1:0] busy_wdata;
  logic [1:0] fix_re;
  logic [1:0][DB_LINE_W-1:0] fix_raddr;
  logic [1:0] fix_we;
  logic [1:0][DB_LINE_W-1:0] fix_waddr;
  logic [1:0][DB_ROW_W-1:0] fix_wdata;

  assign send_beats = beat_any[send_rd_line];
  assign slc_beats  = beat_any[i_slc_rd_line];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      busy_re[b] = (send_rd_valid && send_beats[b]) || (slc_rd_grant && slc_beats[b]) ||
          (merge_rd_valid && (merge_rd_beat == b[0])) || (alu_rd_enable && (alu_rd_beat == b[0]));
      busy_raddr[b] = send_rd_line;
      if (merge_rd_valid) begin
        busy_raddr[b] = merge_rd_line;
      end else if (alu_rd_valid) begin
        busy_raddr[b] = alu_rd_line;
      end else if (slc_rd_grant) begin
        busy_raddr[b] = i_slc_rd_line;
      end
      o_ram_re[b] = busy_re[b] || fix_re[b];
      o_ram_raddr[b] = busy_re[b] ? busy_raddr[b] : fix_raddr[b];
      busy_we[b] = inbound_wr[b] || alu_wr[b] || slc_wr[b];
      busy_waddr[b] = i_slc_wr_line;
      if (inbound_wr[b]) begin
        busy_waddr[b] = wr_line;
      end else if (alu_wr[b]) begin
        busy_waddr[b] = alu_wr_line;
      end
      busy_wdata[b] = (inbound_wr[b] || alu_wr[b]) ? coded_row[b] : slc_wr_row[b];
      o_ram_we[b] = busy_we[b] || fix_we[b];
      o_ram_waddr[b] = busy_we[b] ? busy_waddr[b] : fix_waddr[b];
      o_ram_wdata[b] = busy_we[b] ? busy_wdata[b] : fix_wdata[b];
    end
  end

  // Corrected errors found by each reader, per beat bank. A merge or an
  // atomic compute reads one bank, the one that it then writes.
  logic [1:0] found_early;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      found_early[b] = ce_send[b] || (ce_alu && (alu_rd_beat == b[0])) ||
          (ce_merge && (wr_beat == b[0]));
    end
  end

  // Count each corrected row once, and an error that only the re-read before
  // the write-back finds once more, and write the row back while its line
  // stays held. A merge or an atomic compute rewrites the row that it reads,
  // which cancels the write-back.
  logic [1:0] ce_row;
  logic [1:0] ce_reread;

  ehn_databuf_fix u_fix (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (busy_re),
      .i_rd_line    (busy_raddr),
      .i_found_early(found_early),
      .i_found_late (ce_slc),
      .i_busy_we    (busy_we),
      .i_busy_waddr (busy_waddr),
      .i_release    (free_mask),
      .o_re         (fix_re),
      .o_raddr      (fix_raddr),
      .i_ram_rdata  (i_ram_rdata),
      .o_we         (fix_we),
      .o_waddr      (fix_waddr),
      .o_wdata      (fix_wdata),
      .o_count      (ce_row),
      .o_recount    (ce_reread)
  );

  // Keep the line address of every line from its take
  line_addr_t [DB_LINES-1:0] line_addr_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (i_take_valid[k]) begin
        line_addr_r[o_take_line[k]] <= i_take_addr[k];
      end
    end
  end

  // Log a checked line's errors with its address. The line field of a record
  // sits in info bits 29:24, and a routing error names no line.
  localparam int INFO_LINE_LSB = 24;

  err_rpt_t [ERR_IN-1:0] err_addressed;

  always_comb begin
    err_addressed = err_in;
    for (int s = 1; s < ERR_IN; s++) begin
      err_addressed[s].addr = {
        line_addr_r[err_in[s].info[INFO_LINE_LSB+:DB_LINE_W]], LINE_OFF_W'(0)
      };
    end
  end

  // Merge the error records
  ehn_err_merge #(
      .N(ERR_IN)
  ) u_err_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(err_in_valid),
      .i_rpt  (err_addressed),
      .o_valid(o_err_valid),
      .o_rpt  (o_err)
  );

  // Send the counts one per cycle, since both banks, and their re-reads, may
  // count at once
  localparam int CE_OWED_W = 4;

  logic [CE_OWED_W-1:0] ce_owed_r;
  logic [CE_OWED_W:0] ce_owed_sum;
  logic [CE_OWED_W-1:0] ce_owed_sat;
  logic ce_pulse_r;

  always_comb begin
    ce_owed_sum = (CE_OWED_W + 1)'(ce_owed_r) + (CE_OWED_W + 1)'(ce_row[0]) +
        (CE_OWED_W + 1)'(ce_row[1]) + (CE_OWED_W + 1)'(ce_reread[0]) +
        (CE_OWED_W + 1)'(ce_reread[1]);
    ce_owed_sat = ce_owed_sum[CE_OWED_W] ? '1 : ce_owed_sum[CE_OWED_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_owed_r  <= '0;
      ce_pulse_r <= 1'b0;
    end else begin
      ce_owed_r  <= ce_owed_sat - CE_OWED_W'(ce_owed_sat != '0);
      ce_pulse_r <= (ce_owed_sat != '0);
    end
  end

  always_comb begin
    o_ce = '0;
    o_ce[CE_DB] = ce_pulse_r;
  end

  assign o_idle = all_free && idle_wr && idle_tx;

  // Assertions
  a_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {send_rd_valid, merge_rd_valid, slc_rd_grant, alu_rd_valid}
  ));

  // An atomic computes on lines that its entry holds until it retires, so the
  // pool is not idle while the compute runs
  a_alu_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !idle_alu |-> !all_free);

  a_write_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (inbound_wr & slc_wr) == '0 && (inbound_wr & alu_wr) == '0 && (alu_wr & slc_wr) == '0 &&
                   (busy_we & fix_we) == '0);

  // A granted SLC write is taken in the cycle that the grant names
  a_slc_wr_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   slc_wr == (i_slc_wr_valid & ~slc_blocked_r) && slc_wr_taken == ~slc_blocked_r);

  // The lines of an atomic take no inbound data while it computes
  a_alu_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   alu_wr_valid |-> !(wr_valid && wr_line == alu_wr_line));

  // A line that the SLC writes takes no inbound data meanwhile
  a_slc_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   slc_wr != '0 |-> !(merge_rd_valid && merge_rd_line == i_slc_wr_line) &&
                   !(wr_valid && wr_line == i_slc_wr_line));

`ifndef SYNTHESIS
  // Holder of every line, kept apart from the pool for the check below
  logic [DB_LINES-1:0] held_r;
  owner_t [DB_LINES-1:0] holder_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r & ~release_mask;
      for (int k = 0; k < 2; k++) begin
        if (i_take_valid[k]) begin
          held_r[o_take_line[k]]   <= 1'b1;
          holder_r[o_take_line[k]] <= i_take_owner[k];
        end
      end
    end
  end

  // Inbound data lands only in a line that its owner holds. A write in the
  // cycle of the release still counts as held.
  a_write_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_valid |-> held_r[wr_line] && holder_r[wr_line] == wr_owner);
`endif

  a_send_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   send_rd_valid && wr_valid |-> send_rd_line != wr_line);

endmodule
