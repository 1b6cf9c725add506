// Data-buffer send path

module ehn_databuf_tx
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_poison_mode_err,
    input node_id_t i_node_id,

    // Send ports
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

    // Read port, taken by an inbound merge first
    input logic i_port_busy,
    output logic o_rd_valid,
    output db_line_t o_rd_line,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    // Line state
    input logic [DB_LINES-1:0][1:0] i_beat_any,
    input logic [DB_LINES-1:0][1:0] i_beat_derr,
    input logic [DB_LINES-1:0][1:0] i_line_err,
    input logic [DB_LINES-1:0] i_line_fence,
    input logic [DB_LINES-1:0] i_line_own,

    // Line released after its read
    output logic o_rel_valid,
    output db_line_t o_rel_line,

    // Outbound DAT
    output logic o_txdat_valid,
    output dat_flit_t o_txdat,
    input logic i_txdat_ready,

    // Errors
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic [1:0] o_ce,

    output logic o_idle
);

  localparam int SLOTS = 3;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOTS - 1);
  localparam logic [1:0] KIND_SEND = 2'd1;
  localparam logic PORT_TRK = 1'b0;
  localparam logic PORT_MEM = 1'b1;

  typedef struct packed {
    logic [GRANS_PER_BEAT-1:0] poison;
    logic be_all;
    logic [BE_W-1:0] be;
    logic [DATA_W-1:0] data;
  } beat_t;

  // Decoded line waiting for link TX
  typedef struct packed {
    logic port;
    owner_t tag;
    node_id_t tgt_id;
    txn_id_t txn_id;
    dat_op_e opcode;
    resp_t resp;
    logic [1:0] base_err;
    logic own;
    logic [1:0] present;
    logic [1:0] meta_double;
    logic [1:0][GRANS_PER_BEAT-1:0] uncorrectable;
    txn_id_t dbid;
    beat_t [1:0] beat;
  } slot_t;

  // Send being read
  logic rd_valid_r;
  logic rd_port_r;
  db_send_t rd_send_r;
  logic [1:0] rd_any_r;
  logic [1:0] rd_derr_r;
  logic [1:0] rd_line_err_r;
  logic rd_line_fence_r;
  logic rd_line_own_r;

  // Output slots
  slot_t [SLOTS-1:0] slot_r;
  logic [SLOT_W-1:0] head_r;
  logic [SLOT_W-1:0] count_r;
  logic beat_r;
  logic mem_first_r;
  logic done_valid_r;
  logic done_port_r;
  owner_t done_tag_r;

  // Accept one send when a slot is sure to be free for its data
  logic can_accept;
  logic accept_t;
  logic accept_m;
  logic accept;
  db_send_t send;

  assign can_accept = i_rst_n && ({1'b0, count_r} + (SLOT_W + 1)'(rd_valid_r)) < (SLOT_W + 1)'(SLOTS) &&
      !i_port_busy;
  assign o_tsend_ready = can_accept && (!mem_first_r || !i_msend_valid);
  assign o_msend_ready = can_accept && (mem_first_r || !i_tsend_valid);
  assign accept_t = i_tsend_valid && o_tsend_ready;
  assign accept_m = i_msend_valid && o_msend_ready;
  assign accept = accept_t || accept_m;
  assign send = accept_t ? i_tsend : i_msend;

  // Read both beat banks together
  assign o_rd_valid = accept && !send.zero;
  assign o_rd_line = send.line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      mem_first_r <= 1'b0;
    end else begin
      rd_valid_r <= accept;
      if (accept) begin
        mem_first_r <= accept_t;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      rd_port_r <= accept_m;
      rd_send_r <= send;
      rd_any_r <= i_beat_any[send.line];
      rd_derr_r <= i_beat_derr[send.line];
      rd_line_err_r <= i_line_err[send.line];
      rd_line_fence_r <= i_line_fence[send.line];
      rd_line_own_r <= i_line_own[send.line];
    end
  end

  // Release the line once its data is held here
  assign o_rel_valid = rd_valid_r && rd_send_r.release_line && !rd_send_r.zero;
  assign o_rel_line  = rd_send_r.line;

  // Check both beats
  logic [1:0][DATA_W-1:0] dec_data;
  logic [1:0][GRANS_PER_BEAT-1:0] dec_single;
  logic [1:0][GRANS_PER_BEAT-1:0] dec_double;
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] dec_syndrome;
  db_meta_t [1:0] dec_meta;
  logic [1:0] dec_meta_single;
  logic [1:0] dec_meta_double;
  logic [1:0][DB_META_CHK_W-1:0] dec_meta_syndrome;

  for (genvar b = 0; b < 2; b++) begin : g_beat
    ehn_databuf_row_dec u_dec (
        .i_row          (i_ram_rdata[b]),
        .o_syndrome     (dec_syndrome[b]),
        .o_meta_syndrome(dec_meta_syndrome[b]),
        .i_fix_row      (i_ram_rdata[b]),
        .i_syndrome     (dec_syndrome[b]),
        .i_meta_syndrome(dec_meta_syndrome[b]),
        .o_data         (dec_data[b]),
        .o_single       (dec_single[b]),
        .o_double       (dec_double[b]),
        .o_meta         (dec_meta[b]),
        .o_meta_single  (dec_meta_single[b]),
        .o_meta_double  (dec_meta_double[b])
    );
  end

  // Correct both beats. Bad granules are poisoned, and the poison policy and
  // the response code applied, on the way out, which keeps the wide OR of the
  // check off the RAM read path.
  logic [1:0] present;
  logic [1:0] meta_bad;
  logic [1:0] beat_single;
  logic [1:0] base_err;
  slot_t fill;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      present[b]  = rd_any_r[b] && !rd_send_r.zero;
      meta_bad[b] = present[b] && dec_meta_double[b];
    end
    for (int b = 0; b < 2; b++) begin
      beat_single[b] = present[b] && ((dec_single[b] != '0) || dec_meta_single[b]);
    end

    fill.port = rd_port_r;
    fill.tag = rd_send_r.tag;
    fill.tgt_id = rd_send_r.tgt_id;
    fill.txn_id = rd_send_r.txn_id;
    fill.opcode = rd_send_r.opcode;
    fill.resp = rd_send_r.resp;
    fill.dbid = rd_send_r.dbid;
    for (int b = 0; b < 2; b++) begin
      fill.beat[b].data   = present[b] ? dec_data[b] : '0;
      fill.beat[b].poison = present[b] ? (meta_bad[b] ? '1 : dec_meta[b].poison) : '0;

      // Poison every granule of data that the send itself marks DERR, such as memory data
      // read in a fenced SLC set, which may be stale
      if (present[b] && (rd_send_r.resp_err == RESP_ERR_DERR)) begin
        fill.beat[b].poison = '1;
      end

      // Poison a beat that arrived with DERR and no poison bits on its way to
      // memory, which keeps no response code. A requester gets the beat as it came.
      if (present[b] && rd_derr_r[b] && (rd_port_r == PORT_MEM)) begin
        fill.beat[b].poison = '1;
      end

      // A bad meta word sets every byte enable on the way out, which keeps
      // its wide fan-out off the RAM read path
      fill.beat[b].be_all = meta_bad[b];
      if (!rd_send_r.use_line_be || rd_send_r.zero) begin
        fill.beat[b].be = '1;
      end else if (!present[b]) begin
        fill.beat[b].be = '0;
      end else begin
        fill.beat[b].be = dec_meta[b].be;
      end

      // Write a granule that a partial write in a fenced set leaves stale as poisoned
      if (rd_line_fence_r && !rd_send_r.zero) begin
        for (int g = 0; g < GRANS_PER_BEAT; g++) begin
          if (fill.beat[b].be[g*8+:8] != '1) begin
            fill.beat[b].poison[g]  = 1'b1;
            fill.beat[b].be[g*8+:8] = '1;
          end
        end
      end
    end

    // Worst of the send and the line's inbound record
    base_err = rd_send_r.resp_err;
    if (!rd_send_r.zero && (rd_line_err_r > base_err)) begin
      base_err = rd_line_err_r;
    end
    fill.base_err = base_err;

    // Apply the poison policy to a requester's line that holds SLC or snoop
    // data, or that the slice marks DERR. Memory data passes as it came.
    fill.own = (rd_port_r == PORT_TRK) && !rd_send_r.zero &&
        (rd_line_own_r || (rd_send_r.resp_err == RESP_ERR_DERR));
    fill.present = present;
    fill.meta_double = dec_meta_double;
    fill.uncorrectable = dec_double;
  end

  // Register the check results and report errors from them a cycle after the
  // read, which keeps the error record off the RAM read path
  logic check_valid_r;
  logic [1:0] check_ce_r;
  logic [1:0][GRANS_PER_BEAT-1:0] check_double_r;
  logic [1:0] check_meta_bad_r;
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] check_syndrome_r;
  logic [1:0][DB_META_CHK_W-1:0] check_meta_syndrome_r;
  db_line_t check_line_r;
  owner_t check_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      check_ce_r <= '0;
    end else begin
      check_valid_r <= rd_valid_r;
      check_ce_r <= rd_valid_r ? beat_single : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      for (int b = 0; b < 2; b++) begin
        check_double_r[b] <= present[b] ? dec_double[b] : '0;
      end
      check_meta_bad_r <= meta_bad;
      check_syndrome_r <= dec_syndrome;
      check_meta_syndrome_r <= dec_meta_syndrome;
      check_line_r <= rd_send_r.line;
      check_tag_r <= rd_send_r.tag;
    end
  end

  // Report an uncorrectable error in either beat
  logic [1:0][GRANS_PER_BEAT-1:0] check_bad;
  logic [7:0] send_syndrome;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      check_bad[b] = check_double_r[b] | {GRANS_PER_BEAT{check_meta_bad_r[b]}};
    end
  end

  always_comb begin
    send_syndrome = '0;
    for (int b = 1; b >= 0; b--) begin
      if (check_meta_bad_r[b]) begin
        send_syndrome = 8'(check_meta_syndrome_r[b]);
      end
      for (int g = GRANS_PER_BEAT - 1; g >= 0; g--) begin
        if (check_double_r[b][g]) begin
          send_syndrome = 8'(check_syndrome_r[b][g]);
        end
      end
    end
  end

  assign o_err_valid = check_valid_r && (check_bad != '0);

  always_comb begin
    o_err = '0;
    o_err.sev = ERR_SEV_UNCORR;
    o_err.info[31:30] = KIND_SEND;
    o_err.info[29:24] = check_line_r;
    o_err.info[23:16] = {check_bad[1], check_bad[0]};
    o_err.info[15:8] = 8'(check_tag_r);
    o_err.info[7:0] = send_syndrome;
  end

  assign o_ce = check_ce_r;

  // Slot queue and beat sequencing
  logic [SLOT_W-1:0] head_slot;
  logic [SLOT_W-1:0] tail_slot;
  logic [SLOT_W:0] tail_sum;
  logic push;
  logic pop;
  logic present_beat;
  slot_t head_stored;
  slot_t head;

  assign head_slot = head_r;

  // Select the head as an AND-OR mux, so the unused slot code reads nothing
  always_comb begin
    head_stored = '0;
    for (int i = 0; i < SLOTS; i++) begin
      head_stored = head_stored | ({$bits(slot_t) {head_slot == SLOT_W'(i)}} & slot_r[i]);
    end
  end
  assign tail_sum = {1'b0, head_r} + {1'b0, count_r};
  assign tail_slot = (tail_sum > (SLOT_W + 1)'(SLOT_LAST)) ? SLOT_W'(tail_sum - (SLOT_W + 1)'(SLOTS)) :
      SLOT_W'(tail_sum);
  assign push = rd_valid_r;
  assign present_beat = o_txdat_valid && i_txdat_ready;
  assign pop = present_beat && beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      count_r <= '0;
      beat_r <= 1'b0;
      done_valid_r <= 1'b0;
      done_port_r <= PORT_TRK;
      done_tag_r <= '0;
    end else begin
      count_r <= count_r + SLOT_W'(push) - SLOT_W'(pop);
      if (pop) begin
        head_r <= (head_r == SLOT_LAST) ? '0 : head_r + 1'b1;
      end
      if (present_beat) begin
        beat_r <= !beat_r;
      end
      done_valid_r <= pop;
      if (pop) begin
        done_port_r <= head.port;
        done_tag_r  <= head.tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (push && tail_slot == SLOT_W'(i)) begin
        slot_r[i] <= fill;
      end
    end
  end

  assign o_tsend_done_valid = done_valid_r && (done_port_r == PORT_TRK);
  assign o_tsend_done_tag = done_tag_r;
  assign o_msend_done_valid = done_valid_r && (done_port_r == PORT_MEM);
  assign o_msend_done_tag = done_tag_r;

  // Outbound flit
  assign o_txdat_valid = (count_r != '0);

  logic error_mode;
  logic any_poison;
  logic [1:0] out_err;

  logic [1:0][GRANS_PER_BEAT-1:0] head_bad;

  // Poison the bad granules of the line at the head
  always_comb begin
    head = head_stored;
    for (int b = 0; b < 2; b++) begin
      head_bad[b] = head.present[b] ?
          (head.uncorrectable[b] | {GRANS_PER_BEAT{head.meta_double[b]}}) : '0;
      head.beat[b].poison = head.beat[b].poison | head_bad[b];
    end
  end

  always_comb begin
    any_poison = (head.beat[0].poison != '0) || (head.beat[1].poison != '0);
    error_mode = i_poison_mode_err && ((head_bad != '0) || (head.own && any_poison));
    out_err = head.base_err;
    if ((any_poison || error_mode) && !out_err[1]) begin
      out_err = RESP_ERR_DERR;
    end
    o_txdat = '0;
    o_txdat.tgt_id = head.tgt_id;
    o_txdat.src_id = i_node_id;
    o_txdat.txn_id = head.txn_id;
    o_txdat.home_nid = i_node_id;
    o_txdat.opcode = head.opcode;
    o_txdat.resp_err = resp_err_e'(out_err);
    o_txdat.resp = head.resp;
    o_txdat.dbid = head.dbid;
    o_txdat.data_id = beat_r;
    o_txdat.poison = error_mode ? '1 : head.beat[beat_r].poison;
    o_txdat.be = head.beat[beat_r].be | {BE_W{head.beat[beat_r].be_all}};
    o_txdat.data = error_mode ? '0 : head.beat[beat_r].data;
  end

  assign o_idle = !rd_valid_r && (count_r == '0);

  // Assertions
  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept_t && accept_m));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < SLOT_W'(SLOTS) || pop);

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r <= SLOT_LAST);

  a_tsend_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tsend_valid && !o_tsend_ready |=> i_tsend_valid && $stable(
      i_tsend
  ));

  a_msend_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_msend_valid && !o_msend_ready |=> i_msend_valid && $stable(
      i_msend
  ));

  a_txdat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txdat_valid && !i_txdat_ready |=> o_txdat_valid && $stable(
      o_txdat
  ));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && count_r == '0 |=> ##1 o_txdat_valid);

  a_no_error_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_txdat_valid && (o_txdat.poison != '0) |-> o_txdat.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR});

endmodule
