// Data-buffer corrected row write-back

module ehn_databuf_fix
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reads by the other sources, and the rows in which their checks found a
    // corrected error: send, merge and atomic reads two cycles after the read,
    // SLC reads three cycles after
    input logic [1:0] i_rd_valid,
    input logic [1:0][DB_LINE_W-1:0] i_rd_line,
    input logic [1:0] i_found_early,
    input logic [1:0] i_found_late,

    // Writes from every other source, which take the port first
    input logic [1:0] i_busy_we,
    input logic [1:0][DB_LINE_W-1:0] i_busy_waddr,

    // Lines freed this cycle
    input logic [DB_LINES-1:0] i_release,

    // Re-read of a waiting row
    output logic [1:0] o_re,
    output logic [1:0][DB_LINE_W-1:0] o_raddr,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    // Write-back
    output logic [1:0] o_we,
    output logic [1:0][DB_LINE_W-1:0] o_waddr,
    output logic [1:0][DB_ROW_W-1:0] o_wdata,

    // Corrected rows, each counted once
    output logic [1:0] o_count
);

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;

  // Cycles that a checked row waits for a free write port before it is given
  // up and read again, which bounds how old its data can be when written
  localparam int HOLD_LIMIT = 8;
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 1);

  typedef logic [DB_LINE_W-1:0] line_t;
  typedef logic [DB_ROW_W-1:0] row_t;


  // One watch and one engine per beat bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    // Rows whose error has been counted, and rows owed a write-back. Both
    // clear when the row is rewritten or its line let go of.
    logic [DB_LINES-1:0] counted_r;
    logic [DB_LINES-1:0] counted_nxt;
    logic [DB_LINES-1:0] due_r;
    logic [DB_LINES-1:0] due_nxt;

    // Rows rewritten or let go of this cycle, and last cycle
    logic [DB_LINES-1:0] gone;
    logic [DB_LINES-1:0] gone_r;

    // Rows whose count was cleared last cycle
    logic [DB_LINES-1:0] cleared_r;

    // Rows found with a second flip, left alone until rewritten
    logic [DB_LINES-1:0] stuck_r;
    logic [DB_LINES-1:0] stuck_nxt;

    // Engine stages: re-read, check, write
    logic c_valid_r;
    line_t c_line_r;
    logic w_valid_r;
    line_t w_line_r;
    row_t w_row_r;
    logic w_single_r;
    logic w_double_r;
    logic [HOLD_W-1:0] w_age_r;
    logic w_done;
    logic w_take;

    always_comb begin
      gone = i_release;
      if (i_busy_we[b]) begin
        gone[i_busy_waddr[b]] = 1'b1;
      end
      if (o_we[b]) begin
        gone[w_line_r] = 1'b1;
      end
    end

    // Follow every read to its report. An entry notes whether its row is
    // unchanged since the read, and whether an older read of the same
    // unchanged row has already found, or will find, the error first. The
    // counted and gone bits are looked up a cycle after the read, from the
    // registered line, to keep the 64-to-1 muxes off the read-address path.
    logic  s1_valid_r;
    logic  s2_valid_r;
    logic  s3_valid_r;
    line_t s1_line_r;
    line_t s2_line_r;
    line_t s3_line_r;
    logic  s1_same;
    logic  s2_same_r;
    logic  s3_same_r;
    logic  s1_seen;
    logic  s1_seen_r;
    logic  s2_seen_r;
    logic  s3_seen_r;
    logic  s1_after_s2_r;
    logic  s1_after_s1_r;
    logic  s2_after_s1_r;
    logic  early_r;
    logic  found;

    assign found   = s3_valid_r && (early_r || i_found_late[b]);
    assign s1_same = !gone_r[s1_line_r];
    assign s1_seen = s1_seen_r || counted_r[s1_line_r] || cleared_r[s1_line_r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_valid_r <= 1'b0;
        s2_valid_r <= 1'b0;
        s3_valid_r <= 1'b0;
        early_r <= 1'b0;
      end else begin
        s1_valid_r <= i_rd_valid[b];
        s2_valid_r <= s1_valid_r;
        s3_valid_r <= s2_valid_r;
        early_r <= i_found_early[b];
      end
    end

    always_ff @(posedge i_clk) begin
      gone_r <= gone;
      cleared_r <= counted_r & gone;

      s1_line_r <= i_rd_line[b];
      s1_seen_r <= found && s3_same_r && (s3_line_r == i_rd_line[b]);
      s1_after_s2_r <= s2_valid_r && s2_same_r && (s2_line_r == i_rd_line[b]);
      s1_after_s1_r <= s1_valid_r && s1_same && (s1_line_r == i_rd_line[b]);

      s2_line_r <= s1_line_r;
      s2_same_r <= s1_same && !gone[s1_line_r];
      s2_seen_r <= s1_seen || (s1_after_s2_r && found);
      s2_after_s1_r <= s1_after_s1_r;

      s3_line_r <= s2_line_r;
      s3_same_r <= s2_same_r && !gone[s2_line_r];
      s3_seen_r <= s2_seen_r || (s2_after_s1_r && found);
    end

    // Count a new error, and owe the row a write-back while it is unchanged
    logic report_set;

    assign report_set = found && s3_same_r && !gone[s3_line_r];
    assign o_count[b] = found && !s3_seen_r;

    // Pick the lowest waiting row that is not already on its way
    logic [DB_LINES-1:0] moving;
    logic [DB_LINES-1:0] waiting;
    logic [DB_LINES-1:0] lowest;
    logic pick_valid;
    line_t pick_line;

    always_comb begin
      moving = '0;
      if (c_valid_r) begin
        moving[c_line_r] = 1'b1;
      end
      if (w_valid_r) begin
        moving[w_line_r] = 1'b1;
      end
      waiting = due_r & ~moving;
      pick_valid = (waiting != '0);
      lowest = waiting & (~waiting + DB_LINES'(1));
      pick_line = '0;
      for (int l = 0; l < DB_LINES; l++) begin
        pick_line = pick_line | ({DB_LINE_W{lowest[l]}} & line_t'(l));
      end
    end

    // Re-read the row in a cycle with its read port free, or share the read
    // of a reader that reads the same row
    logic read_fire;

    logic read_open;

    assign read_open = pick_valid && !(c_valid_r && w_valid_r);
    assign read_fire = read_open && (!i_rd_valid[b] || (i_rd_line[b] == pick_line));
    assign o_re[b] = read_open && !i_rd_valid[b];
    assign o_raddr[b] = pick_line;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        c_valid_r <= 1'b0;
      end else begin
        c_valid_r <= read_fire && !gone[pick_line];
      end
    end

    always_ff @(posedge i_clk) begin
      c_line_r <= pick_line;
    end

    // Check the row as it leaves the RAM. A flipped check bit shows as a
    // syndrome of one bit, which is cleared by adding the syndrome back to the
    // stored check bits.
    logic [GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] syndrome;
    logic [DB_META_CHK_W-1:0] meta_syndrome;
    logic [DATA_W-1:0] data;
    logic [GRANS_PER_BEAT-1:0] single;
    logic [GRANS_PER_BEAT-1:0] double;
    db_meta_t meta;
    logic meta_single;
    logic meta_double;
    row_t fixed;

    ehn_databuf_row_dec u_dec (
        .i_row          (i_ram_rdata[b]),
        .o_syndrome     (syndrome),
        .o_meta_syndrome(meta_syndrome),
        .i_fix_row      (i_ram_rdata[b]),
        .i_syndrome     (syndrome),
        .i_meta_syndrome(meta_syndrome),
        .o_data         (data),
        .o_single       (single),
        .o_double       (double),
        .o_meta         (meta),
        .o_meta_single  (meta_single),
        .o_meta_double  (meta_double)
    );

    always_comb begin
      fixed = i_ram_rdata[b];
      for (int g = 0; g < GRANS_PER_BEAT; g++) begin
        fixed[g*GRAN_ECC_W+:GRAN_W] = data[g*GRAN_W+:GRAN_W];
        if ($onehot(syndrome[g])) begin
          fixed[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W] = i_ram_rdata[b][g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W] ^
              syndrome[g];
        end
      end
      fixed[META_LSB+:DB_META_W] = meta;
      if ($onehot(meta_syndrome)) begin
        fixed[META_CHK_LSB+:DB_META_CHK_W] = i_ram_rdata[b][META_CHK_LSB+:DB_META_CHK_W] ^
            meta_syndrome;
      end
    end

    // Move the checked row on while the write stage is free. A row that
    // meets a held one is given up and read again later.
    assign w_take = c_valid_r && !gone[c_line_r] && (!w_valid_r || w_done);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        w_valid_r <= 1'b0;
      end else begin
        w_valid_r <= w_take || (w_valid_r && !w_done);
      end
    end

    always_ff @(posedge i_clk) begin
      if (w_take) begin
        w_line_r <= c_line_r;
        w_row_r <= fixed;
        w_single_r <= (single != '0) || meta_single;
        w_double_r <= (double != '0) || meta_double;
        w_age_r <= '0;
      end else if (w_valid_r) begin
        w_age_r <= w_age_r + HOLD_W'(1);
      end
    end

    // Write the corrected row back in a cycle with the write port free, or
    // give it up after the hold limit, to be read again later. A row found with a second
    // flip keeps its counted bit and is not re-read until it is rewritten, and
    // a row found clean, whose error did not stay in the array, owes nothing.
    logic w_live;
    logic drop_due;
    logic drop_all;

    assign w_live = w_valid_r && !i_release[w_line_r] &&
        !(i_busy_we[b] && (i_busy_waddr[b] == w_line_r));
    assign o_we[b] = w_live && w_single_r && !w_double_r && !i_busy_we[b];
    assign o_waddr[b] = w_line_r;
    assign o_wdata[b] = w_row_r;

    assign drop_due = w_live && w_double_r;
    assign drop_all = w_live && !w_single_r && !w_double_r;
    assign w_done = !w_live || !w_single_r || w_double_r || !i_busy_we[b] ||
        (w_age_r == HOLD_W'(HOLD_LIMIT));

    // Update the counted and owed rows. A report sets its row after the
    // clears, since it can only name a row that is unchanged this cycle.
    always_comb begin
      counted_nxt = counted_r & ~gone;
      due_nxt = due_r & ~gone;
      stuck_nxt = stuck_r & ~gone;
      if (drop_due || drop_all) begin
        due_nxt[w_line_r] = 1'b0;
      end
      if (drop_due) begin
        stuck_nxt[w_line_r] = 1'b1;
      end
      if (drop_all) begin
        counted_nxt[w_line_r] = 1'b0;
      end
      if (report_set) begin
        counted_nxt[s3_line_r] = 1'b1;
        due_nxt[s3_line_r] = !stuck_r[s3_line_r];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counted_r <= '0;
        due_r <= '0;
        stuck_r <= '0;
      end else begin
        counted_r <= counted_nxt;
        due_r <= due_nxt;
        stuck_r <= stuck_nxt;
      end
    end

    // Assertions
    a_early_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_found_early[b] |-> s2_valid_r);

    a_late_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_found_late[b] |-> s3_valid_r);

    a_read_port_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_re[b] && i_rd_valid[b]));

    a_write_port_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_we[b] && i_busy_we[b]));

    a_due_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (due_r & ~counted_r) == '0);

    a_write_back_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_we[b] |-> due_r[w_line_r]);

    a_stuck_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (stuck_r & ~counted_r) == '0);
  end

endmodule
