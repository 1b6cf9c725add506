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

    // Lines freed or handed off this cycle
    input logic [DB_LINES-1:0] i_release,

    // Re-read of a waiting row
    output logic [1:0] o_re,
    output logic [DB_LINE_W-1:0] o_raddr,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    // Write-back
    output logic [1:0] o_we,
    output logic [DB_LINE_W-1:0] o_waddr,
    output logic [DB_ROW_W-1:0] o_wdata,

    // Corrected rows, each counted once
    output logic [1:0] o_count
);

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;

  typedef logic [DB_LINE_W-1:0] line_t;
  typedef logic [DB_ROW_W-1:0] row_t;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_READ    = 3'd1,
    ST_CAPTURE = 3'd2,
    ST_FIX     = 3'd3,
    ST_WRITE   = 3'd4
  } state_e;

  // Rows whose error has been counted, and rows owed a write-back. Both
  // clear when the row is rewritten or its line let go of.
  logic [1:0][DB_LINES-1:0] counted_r;
  logic [1:0][DB_LINES-1:0] counted_nxt;
  logic [1:0][DB_LINES-1:0] due_r;
  logic [1:0][DB_LINES-1:0] due_nxt;

  // Rows rewritten or let go of this cycle
  logic [1:0][DB_LINES-1:0] gone;

  // Watched reads reaching their report
  logic [1:0] report_set;
  line_t [1:0] report_line;

  // Engine
  state_e state_r;
  state_e state_nxt;
  logic bank_r;
  line_t line_r;
  logic same_r;
  row_t raw_row_r;
  row_t wb_row_r;
  logic wb_single_r;
  logic wb_double_r;
  logic turn_r;
  logic drop_due;
  logic drop_all;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      gone[b] = i_release;
      if (i_busy_we[b]) begin
        gone[b][i_busy_waddr[b]] = 1'b1;
      end
      if (o_we[b]) begin
        gone[b][o_waddr] = 1'b1;
      end
    end
  end

  // Follow every read to its report. An entry notes whether its row is
  // unchanged since the read, and whether an older read of the same unchanged
  // row has already found, or will find, the error first.
  for (genvar b = 0; b < 2; b++) begin : g_watch
    logic  s1_valid_r;
    logic  s2_valid_r;
    logic  s3_valid_r;
    line_t s1_line_r;
    line_t s2_line_r;
    line_t s3_line_r;
    logic  s1_same_r;
    logic  s2_same_r;
    logic  s3_same_r;
    logic  s1_seen_r;
    logic  s2_seen_r;
    logic  s3_seen_r;
    logic  s1_after_s2_r;
    logic  s1_after_s1_r;
    logic  s2_after_s1_r;
    logic  early_r;
    logic  found;

    // Check the error against the row's counted bit and older reads
    logic  read_seen;

    assign found = s3_valid_r && (early_r || i_found_late[b]);
    assign read_seen = counted_r[b][i_rd_line[b]] ||
        (found && s3_same_r && (s3_line_r == i_rd_line[b]));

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
      s1_line_r <= i_rd_line[b];
      s1_same_r <= !gone[b][i_rd_line[b]];
      s1_seen_r <= read_seen;
      s1_after_s2_r <= s2_valid_r && s2_same_r && (s2_line_r == i_rd_line[b]);
      s1_after_s1_r <= s1_valid_r && s1_same_r && (s1_line_r == i_rd_line[b]);

      s2_line_r <= s1_line_r;
      s2_same_r <= s1_same_r && !gone[b][s1_line_r];
      s2_seen_r <= s1_seen_r || (s1_after_s2_r && found);
      s2_after_s1_r <= s1_after_s1_r;

      s3_line_r <= s2_line_r;
      s3_same_r <= s2_same_r && !gone[b][s2_line_r];
      s3_seen_r <= s2_seen_r || (s2_after_s1_r && found);
    end

    // Count a new error, and owe the row a write-back while it is unchanged
    assign report_set[b] = found && s3_same_r && !gone[b][s3_line_r];
    assign report_line[b] = s3_line_r;
    assign o_count[b] = found && !s3_seen_r;

    // Assertions
    a_early_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_found_early[b] |-> s2_valid_r);

    a_late_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_found_late[b] |-> s3_valid_r);
  end

  // Pick a waiting row, the banks in turn
  logic  pick_valid;
  logic  pick_bank;
  line_t pick_line;

  always_comb begin
    pick_valid = (due_r != '0);
    pick_bank  = (due_r[turn_r] != '0) ? turn_r : !turn_r;
    pick_line  = '0;
    for (int l = DB_LINES - 1; l >= 0; l--) begin
      if (due_r[pick_bank][l]) begin
        pick_line = line_t'(l);
      end
    end
  end

  // Re-read the row in a cycle with its read port free. A row that is no
  // longer owed by then is left alone.
  logic still_due;
  logic read_fire;

  assign still_due = due_r[bank_r][line_r];
  assign read_fire = (state_r == ST_READ) && still_due && !i_rd_valid[bank_r];
  assign o_raddr   = line_r;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_re[b] = read_fire && (bank_r == b[0]);
    end
  end

  // Check the row. A flipped check bit shows as a syndrome of one bit, which
  // is cleared by adding the syndrome back to the stored check bits.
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
      .i_row          (raw_row_r),
      .o_syndrome     (syndrome),
      .o_meta_syndrome(meta_syndrome),
      .i_fix_row      (raw_row_r),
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
    fixed = raw_row_r;
    for (int g = 0; g < GRANS_PER_BEAT; g++) begin
      fixed[g*GRAN_ECC_W+:GRAN_W] = data[g*GRAN_W+:GRAN_W];
      if ($onehot(syndrome[g])) begin
        fixed[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W] = raw_row_r[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W] ^ syndrome[g];
      end
    end
    fixed[META_LSB+:DB_META_W] = meta;
    if ($onehot(meta_syndrome)) begin
      fixed[META_CHK_LSB+:DB_META_CHK_W] = raw_row_r[META_CHK_LSB+:DB_META_CHK_W] ^ meta_syndrome;
    end
  end

  // Write the corrected row back in a cycle with the write port free. A row
  // found with a second flip keeps its counted bit and is never written, and a
  // row found clean, whose error did not stay in the array, owes nothing.
  logic wb_ok;

  assign wb_ok   = same_r && wb_single_r && !wb_double_r;
  assign o_waddr = line_r;
  assign o_wdata = wb_row_r;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_we[b] = (state_r == ST_WRITE) && wb_ok && (bank_r == b[0]) && !i_busy_we[b];
    end
  end

  assign drop_due = (state_r == ST_WRITE) && same_r && wb_double_r;
  assign drop_all = (state_r == ST_WRITE) && same_r && !wb_single_r && !wb_double_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (pick_valid) begin
          state_nxt = ST_READ;
        end
      end
      ST_READ: begin
        if (!still_due) begin
          state_nxt = ST_IDLE;
        end else if (read_fire) begin
          state_nxt = ST_CAPTURE;
        end
      end
      ST_CAPTURE: state_nxt = ST_FIX;
      ST_FIX: state_nxt = ST_WRITE;
      ST_WRITE: begin
        if (!wb_ok || (o_we != '0)) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      turn_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if ((state_r == ST_IDLE) && pick_valid) begin
        turn_r <= !pick_bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      bank_r <= pick_bank;
      line_r <= pick_line;
    end
    if (read_fire) begin
      same_r <= !gone[bank_r][line_r];
    end else begin
      same_r <= same_r && !gone[bank_r][line_r];
    end
    if (state_r == ST_CAPTURE) begin
      raw_row_r <= i_ram_rdata[bank_r];
    end
    if (state_r == ST_FIX) begin
      wb_row_r <= fixed;
      wb_single_r <= (single != '0) || meta_single;
      wb_double_r <= (double != '0) || meta_double;
    end
  end

  // Update the counted and owed rows. A report sets its row after the clears,
  // since it can only name a row that is unchanged this cycle.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      counted_nxt[b] = counted_r[b] & ~gone[b];
      due_nxt[b] = due_r[b] & ~gone[b];
      if ((drop_due || drop_all) && (bank_r == b[0])) begin
        due_nxt[b][line_r] = 1'b0;
      end
      if (drop_all && (bank_r == b[0])) begin
        counted_nxt[b][line_r] = 1'b0;
      end
      if (report_set[b]) begin
        counted_nxt[b][report_line[b]] = 1'b1;
        due_nxt[b][report_line[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r <= '0;
      due_r <= '0;
    end else begin
      counted_r <= counted_nxt;
      due_r <= due_nxt;
    end
  end

  // Assertions
  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_re & i_rd_valid) == '0);

  a_write_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_we & i_busy_we) == '0);

  a_due_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (due_r & ~counted_r) == '0);

  a_write_back_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_we != '0 |-> still_due);

endmodule
