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

    // Corrected rows counted by the reads of the other sources, and further
    // single-bit errors that only the re-read found
    output logic [1:0] o_count,
    output logic [1:0] o_recount
);

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;

  // Cycles that a checked row waits for a free write port before it is given
  // up and read again, which bounds how old its data can be when written
  localparam int HOLD_LIMIT = 8;
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 1);

  // Checked rows held per bank. A checked row loads into a slot that was
  // free last cycle, to keep the write port's late busy off the row enables,
  // and the second slot takes the next row while the first still waits.
  localparam int SLOTS = 2;
  localparam int FLIGHT_W = $clog2(SLOTS + 2);

  typedef logic [DB_LINE_W-1:0] line_t;
  typedef logic [DB_ROW_W-1:0] row_t;

  // Lowest set row in groups of eight, to keep the search shallow
  localparam int ROW_GROUP = 8;
  localparam int ROW_GROUPS = DB_LINES / ROW_GROUP;
  localparam int ROW_GROUP_W = $clog2(ROW_GROUP);

  function automatic line_t first_row(input logic [DB_LINES-1:0] rows);
    logic [ROW_GROUPS-1:0] any;
    logic [ROW_GROUPS-1:0][ROW_GROUP_W-1:0] low;
    line_t row;
    for (int g = 0; g < ROW_GROUPS; g++) begin
      any[g] = (rows[g*ROW_GROUP+:ROW_GROUP] != '0);
      low[g] = '0;
      for (int i = ROW_GROUP - 1; i >= 0; i--) begin
        if (rows[g*ROW_GROUP+i]) begin
          low[g] = ROW_GROUP_W'(i);
        end
      end
    end
    row = '0;
    for (int g = ROW_GROUPS - 1; g >= 0; g--) begin
      if (any[g]) begin
        row = {(DB_LINE_W - ROW_GROUP_W)'(g), low[g]};
      end
    end
    return row;
  endfunction

  function automatic logic [DB_LINES-1:0] row_mask(input line_t row);
    logic [DB_LINES-1:0] mask;
    mask = '0;
    mask[row] = 1'b1;
    return mask;
  endfunction

  function automatic logic [DB_LINES-1:0] reverse_rows(input logic [DB_LINES-1:0] rows);
    logic [DB_LINES-1:0] reversed;
    for (int l = 0; l < DB_LINES; l++) begin
      reversed[l] = rows[DB_LINES-1-l];
    end
    return reversed;
  endfunction



  // One watch and one engine per beat bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    // Rows whose error has been counted, and rows owed a write-back. Both
    // clear when the row is rewritten or its line let go of.
    logic [DB_LINES-1:0] counted_r;
    logic [DB_LINES-1:0] counted_nxt;
    logic [DB_LINES-1:0] due_r;
    logic [DB_LINES-1:0] due_nxt;

    // Rows rewritten or let go of this cycle, and last cycle. The row state
    // clears from the registered copy a cycle late, to keep the write port's
    // late busy and address off the 64-row update. A row cleared late is
    // treated as gone wherever it is read.
    logic [DB_LINES-1:0] gone;
    logic [DB_LINES-1:0] gone_r;

    // Rows found with a second flip, left alone until rewritten
    logic [DB_LINES-1:0] stuck_r;
    logic [DB_LINES-1:0] stuck_nxt;

    // Engine stages: re-read, check, write
    logic c_valid_r;
    line_t c_line_r;
    logic [SLOTS-1:0] w_valid_r;
    line_t [SLOTS-1:0] w_line_r;
    row_t [SLOTS-1:0] w_row_r;
    logic [SLOTS-1:0] w_single_r;
    logic [SLOTS-1:0] w_double_r;
    logic [SLOTS-1:0][HOLD_W-1:0] w_age_r;
    logic [SLOTS-1:0] w_done;
    logic [SLOTS-1:0] w_go;
    logic [SLOTS-1:0] w_gone_r;
    logic [SLOTS-1:0][DB_LINES-1:0] w_mask_r;
    logic [DB_LINES-1:0] c_mask;
    line_t w_sel_line;


    always_comb begin
      gone = i_release;
      if (i_busy_we[b]) begin
        gone[i_busy_waddr[b]] = 1'b1;
      end
      if (o_we[b]) begin
        gone[w_sel_line] = 1'b1;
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

    logic  s1_gone;
    logic  s2_gone;

    assign found = s3_valid_r && (early_r || i_found_late[b]);
    assign s1_gone = i_release[s1_line_r] || (i_busy_we[b] && (i_busy_waddr[b] == s1_line_r)) ||
        (o_we[b] && (w_sel_line == s1_line_r));
    assign s2_gone = i_release[s2_line_r] || (i_busy_we[b] && (i_busy_waddr[b] == s2_line_r)) ||
        (o_we[b] && (w_sel_line == s2_line_r));
    assign s1_same = !gone_r[s1_line_r];
    assign s1_seen = s1_seen_r || counted_r[s1_line_r];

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

      s1_line_r <= i_rd_line[b];
      s1_seen_r <= found && s3_same_r && (s3_line_r == i_rd_line[b]);
      s1_after_s2_r <= s2_valid_r && s2_same_r && (s2_line_r == i_rd_line[b]);
      s1_after_s1_r <= s1_valid_r && s1_same && (s1_line_r == i_rd_line[b]);

      s2_line_r <= s1_line_r;
      s2_same_r <= s1_same && !s1_gone;
      s2_seen_r <= s1_seen || (s1_after_s2_r && found);
      s2_after_s1_r <= s1_after_s1_r;

      s3_line_r <= s2_line_r;
      s3_same_r <= s2_same_r && !s2_gone;
      s3_seen_r <= s2_seen_r || (s2_after_s1_r && found);
    end

    // Count a new error, and owe the row a write-back while it is unchanged.
    // A rewrite in this cycle clears the row next cycle, after the set.
    logic report_set;

    assign report_set = found && s3_same_r;
    assign o_count[b] = found && !s3_seen_r;

    // Pick waiting rows that are not already on their way a cycle ahead of the
    // read, to keep the row search off the RAM address. The candidates are the
    // lowest row, the lowest row past the last lowest (which has likely just
    // been read), the highest row, and the row reported last cycle, so that a
    // new row can be read at once. Each candidate is checked again when the
    // read goes, since the read that went with the last pick may have taken
    // it, or it may since have been rewritten or freed.
    localparam int CANDS = 4;

    logic [DB_LINES-1:0] moving;
    logic [DB_LINES-1:0] waiting;
    logic [DB_LINES-1:0] next_waiting;
    logic [DB_LINES-1:0] lowest;

    logic [DB_LINES-1:0] low_mask_r;
    line_t low_line;
    line_t next_line;
    line_t high_line;
    logic [CANDS-1:0] cand_valid_r;
    line_t [CANDS-1:0] cand_line_r;
    logic [CANDS-1:0] cand_ok;
    logic pick_valid;
    line_t pick_line;

    always_comb begin
      moving = c_valid_r ? c_mask : '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (w_valid_r[s]) begin
          moving = moving | w_mask_r[s];
        end
      end
      waiting = due_r & ~gone_r & ~moving;
      next_waiting = waiting & ~low_mask_r;
      low_line = first_row(waiting);
      next_line = first_row(next_waiting);
      high_line = ~first_row(reverse_rows(waiting));
      lowest = '0;
      lowest[low_line] = (waiting != '0);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cand_valid_r <= '0;
        low_mask_r   <= '0;
      end else begin
        cand_valid_r <= {(waiting != '0), report_set, (next_waiting != '0), (waiting != '0)};
        low_mask_r   <= lowest;
      end
    end

    always_ff @(posedge i_clk) begin
      cand_line_r <= {high_line, s3_line_r, next_line, low_line};
    end

    always_comb begin
      for (int k = 0; k < CANDS; k++) begin
        cand_ok[k] = cand_valid_r[k] && due_r[cand_line_r[k]] && !gone_r[cand_line_r[k]] &&
            !(c_valid_r && (c_line_r == cand_line_r[k]));
        for (int s = 0; s < SLOTS; s++) begin
          if (w_valid_r[s] && (w_line_r[s] == cand_line_r[k])) begin
            cand_ok[k] = 1'b0;
          end
        end
      end
      pick_valid = (cand_ok != '0);
      pick_line  = cand_line_r[CANDS-1];
      for (int k = CANDS - 2; k >= 0; k--) begin
        if (cand_ok[k]) begin
          pick_line = cand_line_r[k];
        end
      end
    end

    // Re-read a picked row in a cycle with its read port free, or share the
    // read of a reader that reads any of the candidates. A read goes only when a slot is
    // sure to be free for its checked row. A slot that writes nothing or has
    // reached the hold limit empties this cycle.
    logic read_fire;
    logic read_open;
    logic [FLIGHT_W-1:0] in_flight;

    always_comb begin
      in_flight = FLIGHT_W'(c_valid_r);
      for (int s = 0; s < SLOTS; s++) begin
        in_flight = in_flight + FLIGHT_W'(w_go[s] && (w_age_r[s] != HOLD_W'(HOLD_LIMIT)));
      end
    end

    logic  share;
    line_t read_line;

    assign read_open = in_flight < FLIGHT_W'(SLOTS);
    always_comb begin
      share = 1'b0;
      for (int k = 0; k < CANDS; k++) begin
        if (cand_ok[k] && (i_rd_line[b] == cand_line_r[k])) begin
          share = 1'b1;
        end
      end
    end
    assign read_fire = read_open && (i_rd_valid[b] ? share : pick_valid);
    assign read_line = i_rd_valid[b] ? i_rd_line[b] : pick_line;
    assign o_re[b] = read_open && pick_valid && !i_rd_valid[b];
    assign o_raddr[b] = pick_line;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        c_valid_r <= 1'b0;
      end else begin
        c_valid_r <= read_fire;
      end
    end

    // Decode the row in the check stage from its registered line. The reader's valid and
    // the candidate checks come late, and the row's readers there have time to spare. The
    // decode reads a copy of the line of its own, since it loads every bit.
    (* keep *) line_t c_mask_line_r;

    always_ff @(posedge i_clk) begin
      c_line_r <= read_line;
      c_mask_line_r <= read_line;
    end

    assign c_mask = row_mask(c_mask_line_r);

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

    // Load the checked row into the lowest free slot unless it was rewritten
    // in the cycle of its read. A slot notes a rewrite or free of its row from
    // this cycle on, for use from the next. The write-back of the other slot
    // never touches its row, since the lines in flight differ.
    logic c_stale;
    logic c_gone;
    logic [SLOTS-1:0] w_gone;
    logic [SLOTS-1:0] load;

    assign c_stale = gone_r[c_line_r];
    assign c_gone  = i_release[c_line_r] || (i_busy_we[b] && (i_busy_waddr[b] == c_line_r));

    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        w_gone[s] = i_release[w_line_r[s]] || (i_busy_we[b] && (i_busy_waddr[b] == w_line_r[s]));
      end
    end


    always_comb begin
      load = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (!w_valid_r[s]) begin
          load = '0;
          load[s] = c_valid_r;
        end
      end
    end

    // Write a corrected row back in a cycle with the write port free, or give
    // it up after the hold limit, to be read again later. A row found with a
    // second flip keeps its counted bit and is not re-read until it is
    // rewritten, and a row found clean, whose error did not stay in the array,
    // owes nothing. A held row is dropped on a rewrite or free noted in an
    // earlier cycle, and the write checks this cycle's free itself. A rewrite
    // in this cycle needs no check, since it keeps the port busy.
    logic [SLOTS-1:0] w_live;
    logic [SLOTS-1:0] w_sel;
    logic [SLOTS-1:0] drop_due;
    logic [SLOTS-1:0] drop_all;
    row_t w_sel_row;
    logic [SLOTS-1:0] w_freed;


    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        w_live[s] = w_valid_r[s] && !w_gone_r[s];
        w_freed[s] = i_release[w_line_r[s]];
        w_go[s] = w_live[s] && w_single_r[s] && !w_double_r[s];
        drop_due[s] = w_live[s] && w_double_r[s];
        drop_all[s] = w_live[s] && !w_single_r[s] && !w_double_r[s];
      end
      w_sel = w_go & (~w_go + SLOTS'(1));
      w_sel_line = '0;
      w_sel_row = '0;
      for (int s = 0; s < SLOTS; s++) begin
        w_sel_line = w_sel_line | ({DB_LINE_W{w_sel[s]}} & w_line_r[s]);
        w_sel_row  = w_sel_row | ({DB_ROW_W{w_sel[s]}} & w_row_r[s]);
      end
      for (int s = 0; s < SLOTS; s++) begin
        w_done[s] = !w_go[s] || (w_sel[s] && !i_busy_we[b]) || (w_age_r[s] == HOLD_W'(HOLD_LIMIT));
      end
    end

    assign o_we[b] = ((w_sel & ~w_freed) != '0) && !i_busy_we[b];
    assign o_waddr[b] = w_sel_line;
    assign o_wdata[b] = w_sel_row;

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          w_valid_r[s] <= 1'b0;
        end else if (load[s]) begin
          w_valid_r[s] <= !c_stale;
        end else if (w_done[s]) begin
          w_valid_r[s] <= 1'b0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (load[s]) begin
          w_gone_r[s] <= c_gone;
        end else begin
          w_gone_r[s] <= w_gone_r[s] || w_gone[s];
        end
      end

      always_ff @(posedge i_clk) begin
        if (load[s]) begin
          w_mask_r[s] <= c_mask;
          w_line_r[s] <= c_line_r;
          w_row_r[s] <= fixed;
          w_single_r[s] <= (single != '0) || meta_single;
          w_double_r[s] <= (double != '0) || meta_double;
          w_age_r[s] <= '0;
        end else if (w_valid_r[s]) begin
          w_age_r[s] <= w_age_r[s] + HOLD_W'(1);
        end
      end
    end

    // Note the first word in error (granules before the metadata word) and its
    // syndrome in every row as it leaves the RAM, and keep it for the row whose
    // count the read makes
    localparam int WORDS = GRANS_PER_BEAT + 1;
    localparam int WORD_W = $clog2(WORDS);
    localparam int WORD_SPAN = 1 << WORD_W;
    localparam int SYN_W = (GRAN_CHK_W > DB_META_CHK_W) ? GRAN_CHK_W : DB_META_CHK_W;

    typedef struct packed {
      logic [WORD_W-1:0] word;
      logic [SYN_W-1:0]  syndrome;
    } spot_t;

    logic [WORD_SPAN-1:0] word_single;
    logic [WORD_SPAN-1:0][SYN_W-1:0] word_syndrome;
    spot_t read_spot;
    spot_t s2_spot_r;
    spot_t s3_spot_r;
    spot_t [DB_LINES-1:0] spot_r;

    always_comb begin
      word_single   = '0;
      word_syndrome = '0;
      for (int g = 0; g < GRANS_PER_BEAT; g++) begin
        word_single[g]   = single[g];
        word_syndrome[g] = SYN_W'(syndrome[g]);
      end
      word_single[GRANS_PER_BEAT] = meta_single;
      word_syndrome[GRANS_PER_BEAT] = SYN_W'(meta_syndrome);
      read_spot = '0;
      for (int w = WORDS - 1; w >= 0; w--) begin
        if (word_single[w]) begin
          read_spot.word = WORD_W'(w);
          read_spot.syndrome = word_syndrome[w];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      s2_spot_r <= read_spot;
      s3_spot_r <= s2_spot_r;
      if (report_set && !s3_seen_r) begin
        spot_r[s3_line_r] <= s3_spot_r;
      end
    end

    // Count a single-bit error that the re-read finds in another word, or at
    // another bit of the counted word, since no other read reported it. A row
    // that still holds its counted error finds that one again. Such a count is
    // made once per row until the row is rewritten or let go of.
    logic [DB_LINES-1:0] recounted_r;
    logic [DB_LINES-1:0] recounted_nxt;
    spot_t c_spot;
    logic c_other;

    assign c_spot = spot_r[c_line_r];
    assign c_other = ((word_single & ~(WORD_SPAN'(1) << c_spot.word)) != '0) ||
        (word_single[c_spot.word] && (word_syndrome[c_spot.word] != c_spot.syndrome));
    logic recount;
    logic recount_r;

    assign recount = c_valid_r && !c_stale && !recounted_r[c_line_r] && c_other &&
        (double == '0) && !meta_double;

    // Report the count a cycle late, to keep the check off the count adder
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        recount_r <= 1'b0;
      end else begin
        recount_r <= recount;
      end
    end

    assign o_recount[b] = recount_r;

    // Update the counted and owed rows. A report sets its row after the
    // clears, since it can only name a row that was unchanged last cycle.
    always_comb begin
      counted_nxt = counted_r & ~gone_r;
      due_nxt = due_r & ~gone_r;
      stuck_nxt = stuck_r & ~gone_r;
      for (int s = 0; s < SLOTS; s++) begin
        if (drop_due[s] || drop_all[s]) begin
          due_nxt[w_line_r[s]] = 1'b0;
        end
        if (drop_due[s]) begin
          stuck_nxt[w_line_r[s]] = 1'b1;
        end
        if (drop_all[s]) begin
          counted_nxt[w_line_r[s]] = 1'b0;
        end
      end
      if (report_set) begin
        counted_nxt[s3_line_r] = 1'b1;
        due_nxt[s3_line_r] = !stuck_r[s3_line_r];
      end
      recounted_nxt = recounted_r & ~gone_r;
      if (recount) begin
        recounted_nxt[c_line_r] = 1'b1;
      end
      recounted_nxt = recounted_nxt & counted_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counted_r <= '0;
        due_r <= '0;
        stuck_r <= '0;
        recounted_r <= '0;
      end else begin
        counted_r <= counted_nxt;
        due_r <= due_nxt;
        stuck_r <= stuck_nxt;
        recounted_r <= recounted_nxt;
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_we[b] |-> due_r[w_sel_line] &&
                     !gone_r[w_sel_line]);

    a_read_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_fire |-> due_r[read_line] &&
                     !gone_r[read_line] && !moving[read_line]);

    a_mask_line_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> c_mask_line_r == c_line_r);

    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> !(&w_valid_r));

    a_slot_lines_differ :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &w_valid_r |->
                     w_line_r[0] != w_line_r[SLOTS-1]);

    a_report_unchanged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) report_set |-> !gone_r[s3_line_r]);

    a_recount_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) recount |-> counted_r[c_line_r])
    else $error("re-read counted an error in a row that was never counted");

    a_stuck_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (stuck_r & ~counted_r) == '0);
  end

endmodule
