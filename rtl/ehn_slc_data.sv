// SLC data banks and command pipeline

module ehn_slc_data
  import ehn_pkg::*;
#(
    parameter int SLC_SETS = SLC_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SLC_DATA_AW = SLC_SET_W - 2 + WAY_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commands from the tag pipe
    input logic i_dcmd_valid,
    input slc_dcmd_t i_dcmd,
    output logic o_dcmd_ready,
    output logic o_ddone_valid,
    output slc_ddone_t o_ddone,

    // Poison requests toward the maintenance port
    output logic o_poison_valid,
    output slc_maint_t o_poison,
    input logic i_poison_ready,

    // Data banks
    output logic [SLC_DATA_BANKS-1:0] o_ram_ce,
    output logic [SLC_DATA_BANKS-1:0] o_ram_we,
    output logic [SLC_DATA_BANKS-1:0][SLC_DATA_AW-1:0] o_ram_addr,
    output logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] o_ram_wdata,
    input logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] i_ram_rdata,

    // Data-buffer line read, data two cycles after the grant
    output logic o_dbrd_valid,
    output db_line_t o_dbrd_line,
    input logic i_dbrd_ready,
    input slc_db_rdata_t i_dbrd_data,

    // Data-buffer line write, one beat bank each. The ready tells a cycle
    // ahead whether a beat offered in the next cycle is taken.
    output logic [BEATS_PER_LINE-1:0] o_dbwr_valid,
    output db_line_t o_dbwr_line,
    output slc_db_wdata_t o_dbwr_data,
    input logic [BEATS_PER_LINE-1:0] i_dbwr_ready,

    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_ce,
    output logic o_idle
);

  localparam int BANK_W = $clog2(SLC_DATA_BANKS);
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_ROOM = 4;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int CHECKED_DEPTH = 5;
  localparam int BACK_DEPTH = CHECKED_DEPTH - 1;
  localparam int BACK_W = $clog2(BACK_DEPTH);
  localparam int WDATA_DEPTH = 4;
  localparam int WDATA_COUNT_W = $clog2(WDATA_DEPTH + 1);
  localparam int GRAN_BYTES = GRAN_W / 8;
  localparam logic [BACK_W-1:0] BACK_LAST = BACK_W'(BACK_DEPTH - 1);

  typedef logic [GRANS_PER_LINE-1:0] gran_mask_t;
  typedef logic [GRANS_PER_LINE-1:0][GRAN_ECC_W-1:0] line_words_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [SLC_DATA_AW-1:0] row_t;

  // Byte-enable and poison summary of a write's data-buffer line, all zero
  // for other commands
  typedef struct packed {
    gran_mask_t full;
    gran_mask_t touched;
    gran_mask_t poison;
  } write_sum_t;

  // Command in the bank access stages
  typedef struct packed {
    slc_dcmd_t cmd;
    logic cancel;
    write_sum_t summary;
  } flight_t;

  // Command with its checked line, waiting for the output stage
  typedef struct packed {
    slc_dcmd_t cmd;
    logic cancel;
    write_sum_t summary;
    logic poison_fixed;
    gran_mask_t corrected;
    gran_mask_t uncorrectable;
    line_words_t word;
  } checked_t;

  // Bytes of a write's data-buffer line
  typedef struct packed {
    logic [BEATS_PER_LINE*BE_W-1:0] be;
    logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] data;
  } write_line_t;

  // Row and bank of a command, which read only its set and way
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic bank_t bank_of(input slc_dcmd_t cmd);
    return cmd.set[BANK_W-1:0];
  endfunction

  function automatic row_t row_of(input slc_dcmd_t cmd);
    return {cmd.set[SLC_SET_W-1:BANK_W], cmd.way};
  endfunction

  function automatic logic same_row(input slc_dcmd_t first, input slc_dcmd_t second);
    return first.set[SLC_SET_W-1:0] == second.set[SLC_SET_W-1:0] && first.way == second.way;
  endfunction

  // A demand write that arrives while a scrub of its line is past its read
  // cancels the scrub's write-back
  function automatic logic cancels(input slc_dcmd_t scrub, input logic valid, input slc_dcmd_t cmd);
    return valid && i_dcmd_valid && (cmd.op == SLC_DCMD_WRITE) && (scrub.op == SLC_DCMD_SCRUB) &&
        same_row(scrub, cmd);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Command queue
  logic queue_push;
  logic queue_push_ready;
  logic head_valid;
  slc_dcmd_t head;
  logic issue;
  logic [COUNT_W-1:0] queue_count;

  assign queue_push   = i_dcmd_valid;
  assign o_dcmd_ready = i_rst_n && (queue_count <= COUNT_W'(QUEUE_DEPTH - QUEUE_ROOM));

  ehn_fifo #(
      .WIDTH($bits(slc_dcmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(queue_push),
      .o_push_ready(queue_push_ready),
      .i_push_data (i_dcmd),
      .o_pop_valid (head_valid),
      .i_pop_ready (issue),
      .o_pop_data  (head),
      .o_count     (queue_count)
  );

  // Queue the data-buffer line of every write as it is queued. Lines are
  // fetched in command order ahead of the head, because each write's pass
  // already holds its final data and the line stays owned until the done.
  logic fetch_push;
  logic fetch_push_ready;
  logic fetch_valid;
  db_line_t fetch_line;
  logic [COUNT_W-1:0] fetch_count;
  logic fetch_wait_r;
  logic fetch_data_r;
  logic [WDATA_COUNT_W-1:0] fetched_r;
  logic wdata_push;
  logic wdata_push_ready;
  logic wdata_valid;
  logic wdata_pop;
  write_line_t wdata;
  write_line_t wdata_in;
  logic [WDATA_COUNT_W-1:0] wdata_count;
  logic wdata_room;
  logic head_write;
  logic issue_write;

  assign fetch_push = i_dcmd_valid && (i_dcmd.op == SLC_DCMD_WRITE);

  ehn_fifo #(
      .WIDTH($bits(db_line_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fetch_push),
      .o_push_ready(fetch_push_ready),
      .i_push_data (i_dcmd.line),
      .o_pop_valid (fetch_valid),
      .i_pop_ready (o_dbrd_valid && i_dbrd_ready),
      .o_pop_data  (fetch_line),
      .o_count     (fetch_count)
  );

  // Keep a slot free for each line whose data is still on its way
  assign wdata_room = (WDATA_COUNT_W + 1)'(wdata_count) + (WDATA_COUNT_W + 1)'(fetch_wait_r) +
      (WDATA_COUNT_W + 1)'(fetch_data_r) < (WDATA_COUNT_W + 1)'(WDATA_DEPTH);
  assign o_dbrd_valid = fetch_valid && wdata_room;
  assign o_dbrd_line = fetch_line;
  assign wdata_push = fetch_data_r;

  assign head_write = head_valid && (head.op == SLC_DCMD_WRITE);
  assign issue_write = issue && head_write;

  // Count the fetched lines whose write has not been issued yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_wait_r <= 1'b0;
      fetch_data_r <= 1'b0;
      fetched_r <= '0;
    end else begin
      fetch_wait_r <= o_dbrd_valid && i_dbrd_ready;
      fetch_data_r <= fetch_wait_r;
      fetched_r <= fetched_r + WDATA_COUNT_W'(fetch_data_r) - WDATA_COUNT_W'(issue_write);
    end
  end

  // Keep the write's summary in a narrow queue of its own, popped as the write
  // issues. The summary then travels with the command, so that the output
  // stage never waits on the select of a queue.
  write_sum_t sum_in;
  write_sum_t wsum;
  logic sum_push_ready;
  logic sum_valid;
  logic [WDATA_COUNT_W-1:0] sum_count;
  logic head_plain;

  always_comb begin
    for (int g = 0; g < GRANS_PER_LINE; g++) begin
      sum_in.full[g] = (i_dbrd_data.be[g*GRAN_BYTES+:GRAN_BYTES] == '1);
      sum_in.touched[g] = (i_dbrd_data.be[g*GRAN_BYTES+:GRAN_BYTES] != '0);
    end
    sum_in.poison = i_dbrd_data.poison;
  end

  ehn_fifo #(
      .WIDTH($bits(write_sum_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wsum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wdata_push),
      .o_push_ready(sum_push_ready),
      .i_push_data (sum_in),
      .o_pop_valid (sum_valid),
      .i_pop_ready (issue_write),
      .o_pop_data  (wsum),
      .o_count     (sum_count)
  );

  // Granules that a write covers whole are never read for their old contents,
  // so they are not checked, and a write that covers the line reads no bank row
  assign head_plain = head_write && (wsum.full == '1);

  assign wdata_in.be = i_dbrd_data.be;
  assign wdata_in.data = i_dbrd_data.data;

  ehn_fifo #(
      .WIDTH($bits(write_line_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wdata_push),
      .o_push_ready(wdata_push_ready),
      .i_push_data (wdata_in),
      .o_pop_valid (wdata_valid),
      .i_pop_ready (wdata_pop),
      .o_pop_data  (wdata),
      .o_count     (wdata_count)
  );

  // Stage registers
  logic a1_valid_r;
  flight_t a1_r;
  logic a2_valid_r;
  flight_t a2_r;
  logic c_valid_r;
  flight_t c_r;
  logic [SLC_DATA_ROW_W-1:0] c_raw_r;

  // Checked lines: the oldest in a register of its own, the others behind it
  logic out_valid_r;
  checked_t out_r;
  checked_t out;
  logic out_valid;
  logic [BACK_DEPTH-1:0] back_valid_r;
  checked_t [BACK_DEPTH-1:0] back_r;
  logic [BACK_W-1:0] back_head_r;
  logic [BACK_W-1:0] back_tail_r;
  logic [BACK_W:0] back_count_r;
  logic back_push;
  logic back_pop;
  logic out_load;
  checked_t back_head;
  logic cf_push;
  logic cf_pop;
  checked_t cf_in;

  // Bank write-back register
  logic wb_valid_r;
  bank_t wb_bank_r;
  row_t wb_row_r;
  logic [SLC_DATA_ROW_W-1:0] wb_data_r;
  logic wb_go;
  logic wb_load;
  logic [SLC_DATA_ROW_W-1:0] wb_data_nxt;

  logic [SLC_DATA_BANKS-1:0] bank_busy_r;
  logic [SLC_DATA_BANKS-1:0] bank_access;

  // Hold the head while an older command to its row is in flight, which keeps
  // every read behind the write-back of the same line
  logic hazard;
  logic in_flight_full;
  bank_t head_bank;

  assign head_bank = bank_of(head);

  always_comb begin
    hazard = (a1_valid_r && same_row(a1_r.cmd, head)) || (a2_valid_r && same_row(a2_r.cmd, head)) ||
        (c_valid_r && same_row(c_r.cmd, head)) ||
        (wb_valid_r && wb_bank_r == head_bank && wb_row_r == row_of(head));
    if (out_valid_r && same_row(out_r.cmd, head)) begin
      hazard = 1'b1;
    end
    for (int i = 0; i < BACK_DEPTH; i++) begin
      if (back_valid_r[i] && same_row(back_r[i].cmd, head)) begin
        hazard = 1'b1;
      end
    end
  end

  assign in_flight_full = (32'(a1_valid_r) + 32'(a2_valid_r) + 32'(c_valid_r) +
                           32'(back_count_r) + 32'(out_valid_r)) >= CHECKED_DEPTH;

  // Issue the head to its bank. A pending write-back keeps its bank.
  assign issue = head_valid && (!head_write || fetched_r != '0) && !hazard && !in_flight_full &&
      !bank_busy_r[head_bank] && !(wb_valid_r && wb_bank_r == head_bank);

  assign wb_go = wb_valid_r && !bank_busy_r[wb_bank_r];

  always_comb begin
    for (int bank = 0; bank < SLC_DATA_BANKS; bank++) begin
      bank_access[bank] = 1'b0;
      o_ram_ce[bank] = 1'b0;
      o_ram_we[bank] = 1'b0;
      o_ram_addr[bank] = row_of(head);
      o_ram_wdata[bank] = wb_data_r;
      if (wb_go && wb_bank_r == BANK_W'(bank)) begin
        o_ram_ce[bank] = 1'b1;
        o_ram_we[bank] = 1'b1;
        o_ram_addr[bank] = wb_row_r;
        bank_access[bank] = 1'b1;
      end else if (issue && head_bank == BANK_W'(bank)) begin
        o_ram_ce[bank] = !head_plain;
        bank_access[bank] = !head_plain;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r <= '0;
    end else begin
      bank_busy_r <= bank_access;
    end
  end

  // Advance the access stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
      a2_valid_r <= 1'b0;
      c_valid_r  <= 1'b0;
    end else begin
      a1_valid_r <= issue;
      a2_valid_r <= a1_valid_r;
      c_valid_r  <= a2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a1_r.cmd <= head;
    a1_r.cancel <= cancels(head, 1'b1, i_dcmd);
    a1_r.summary <= head_write ? wsum : '0;
    a2_r <= a1_r;
    a2_r.cancel <= a1_r.cancel || cancels(a1_r.cmd, a1_valid_r, i_dcmd);
    c_r <= a2_r;
    c_r.cancel <= a2_r.cancel || cancels(a2_r.cmd, a2_valid_r, i_dcmd);
  end

  // Capture the row two cycles after the address
  always_ff @(posedge i_clk) begin
    if (a2_valid_r) begin
      c_raw_r <= i_ram_rdata[bank_of(a2_r.cmd)];
    end
  end

  // Check every granule
  logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] dec_data;
  gran_mask_t dec_single;
  gran_mask_t dec_double;
  gran_mask_t old_single;
  gran_mask_t old_double;
  logic [GRANS_PER_LINE-1:0][GRAN_CHK_W-1:0] dec_syndrome;
  line_words_t dec_word;

  for (genvar g = 0; g < GRANS_PER_LINE; g++) begin : g_check
    logic [GRAN_CHK_W-1:0] raw_check;

    assign raw_check = c_raw_r[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W];

    ehn_secded_dec #(
        .DATA_W(GRAN_W)
    ) u_dec (
        .i_data    (c_raw_r[g*GRAN_ECC_W+:GRAN_W]),
        .i_check   (raw_check),
        .o_data    (dec_data[g]),
        .o_single  (dec_single[g]),
        .o_double  (dec_double[g]),
        .o_syndrome(dec_syndrome[g])
    );

    // A flipped check bit shows as a one-hot syndrome
    assign dec_word[g] = {
      raw_check ^ ($onehot(dec_syndrome[g]) ? dec_syndrome[g] : GRAN_CHK_W'(0)), dec_data[g]
    };
  end

  // Count only errors in the old data that the command uses
  assign old_single = dec_single & ~c_r.summary.full;
  assign old_double = dec_double & ~c_r.summary.full;

  // Note whether a write changes the tag's poison bits whatever the check
  // finds. A granule written whole takes the written poison, and a partly
  // written one can only gain poison.
  logic poison_fixed;

  assign poison_fixed = ((c_r.summary.full & (c_r.summary.poison ^ c_r.cmd.poison)) != '0) ||
      ((~c_r.summary.full & ~c_r.cmd.poison & c_r.summary.touched & c_r.summary.poison) != '0);

  always_comb begin
    cf_in.cmd = c_r.cmd;
    cf_in.cancel = c_r.cancel || cancels(c_r.cmd, c_valid_r, i_dcmd);
    cf_in.summary = c_r.summary;
    cf_in.poison_fixed = poison_fixed;
    cf_in.corrected = old_single;
    cf_in.uncorrectable = old_double;
    cf_in.word = dec_word;
  end

  assign cf_push = c_valid_r;

  // Report errors as the line is checked
  gran_mask_t new_bad;
  logic [GRAN_CHK_W-1:0] bad_syndrome;
  logic err_valid_r;
  err_rpt_t err_r;
  logic ce_r;

  assign new_bad = old_double & ~c_r.cmd.poison;

  always_comb begin
    bad_syndrome = '0;
    for (int g = GRANS_PER_LINE - 1; g >= 0; g--) begin
      if (new_bad[g]) begin
        bad_syndrome = dec_syndrome[g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      ce_r <= 1'b0;
    end else begin
      err_valid_r <= c_valid_r && (new_bad != '0);
      ce_r <= c_valid_r && (old_single != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      err_r.sev  <= ERR_SEV_UNCORR;
      err_r.addr <= {c_r.cmd.addr, LINE_OFF_W'(0)};
      err_r.info <= {c_r.cmd.op, 6'd0, new_bad, 4'd0, c_r.cmd.way, 8'(bad_syndrome)};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_ce = ce_r;

  // Checked-line queue. A line goes straight to the output register when it
  // and the queue behind it are empty. Entries are updated in place by scrub
  // cancels.
  assign out_load = !out_valid_r || cf_pop;
  assign back_pop = out_load && (back_count_r != '0);
  assign back_push = cf_push && !(out_load && (back_count_r == '0));

  always_comb begin
    back_head = '0;
    for (int i = 0; i < BACK_DEPTH; i++) begin
      if (back_head_r == BACK_W'(i)) begin
        back_head = back_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      back_valid_r <= '0;
      back_head_r  <= '0;
      back_tail_r  <= '0;
      back_count_r <= '0;
    end else begin
      if (out_load) begin
        out_valid_r <= back_pop || cf_push;
      end
      if (back_push) begin
        back_valid_r[back_tail_r] <= 1'b1;
        back_tail_r <= (back_tail_r == BACK_LAST) ? '0 : back_tail_r + 1'b1;
      end
      if (back_pop) begin
        back_valid_r[back_head_r] <= 1'b0;
        back_head_r <= (back_head_r == BACK_LAST) ? '0 : back_head_r + 1'b1;
      end
      back_count_r <= back_count_r + (BACK_W + 1)'(back_push) - (BACK_W + 1)'(back_pop);
    end
  end

  // Select the next line by the queue count alone, so that only the load
  // enable waits on the output stage
  always_ff @(posedge i_clk) begin
    if (out_load) begin
      if (back_count_r != '0) begin
        out_r <= back_head;
        out_r.cancel <= back_head.cancel || cancels(back_head.cmd, 1'b1, i_dcmd);
      end else begin
        out_r <= cf_in;
      end
    end else if (cancels(out_r.cmd, out_valid_r, i_dcmd)) begin
      out_r.cancel <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BACK_DEPTH; i++) begin
      if (back_push && back_tail_r == BACK_W'(i)) begin
        back_r[i] <= cf_in;
      end else if (cancels(back_r[i].cmd, back_valid_r[i], i_dcmd)) begin
        back_r[i].cancel <= 1'b1;
      end
    end
  end

  // Output stage on the oldest checked line
  assign out = out_r;
  assign out_valid = out_valid_r;

  logic out_to_db;
  logic out_write;
  logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] merged;
  gran_mask_t full;
  gran_mask_t touched;
  gran_mask_t poison_after;
  gran_mask_t out_bad;
  logic need_wb;

  assign out_to_db = (out.cmd.op == SLC_DCMD_READ) || (out.cmd.op == SLC_DCMD_VICTIM);
  assign out_write = (out.cmd.op == SLC_DCMD_WRITE);

  // Merge a write by its byte enables. A granule keeps its poison unless all
  // eight bytes are written with clean data.
  always_comb begin
    for (int g = 0; g < GRANS_PER_LINE; g++) begin
      full[g] = out.summary.full[g];
      touched[g] = out.summary.touched[g];
      for (int byte_idx = 0; byte_idx < GRAN_BYTES; byte_idx++) begin
        merged[g][byte_idx*8+:8] = wdata.be[g*GRAN_BYTES+byte_idx] ?
            wdata.data[g][byte_idx*8+:8] : out.word[g][byte_idx*8+:8];
      end
      poison_after[g] = full[g] ? out.summary.poison[g] :
          (out.cmd.poison[g] || out.uncorrectable[g] || (touched[g] && out.summary.poison[g]));
    end
  end

  for (genvar g = 0; g < GRANS_PER_LINE; g++) begin : g_merge
    logic [GRAN_CHK_W-1:0] check;

    ehn_secded_enc #(
        .DATA_W(GRAN_W)
    ) u_enc (
        .i_data (merged[g]),
        .o_check(check)
    );

    // Keep an untouched granule as it was, a double-bit error included
    assign wb_data_nxt[g*GRAN_ECC_W+:GRAN_ECC_W] = (out_write && touched[g]) ?
        {check, merged[g]} : out.word[g];
  end

  assign out_bad = out_write ? (poison_after & ~out.cmd.poison) : (out.uncorrectable & ~out.cmd.poison);

  always_comb begin
    case (out.cmd.op)
      SLC_DCMD_WRITE: need_wb = 1'b1;
      SLC_DCMD_READ: need_wb = (out.corrected != '0);
      SLC_DCMD_SCRUB: need_wb = (out.corrected != '0) && !out.cancel;
      default: need_wb = 1'b0;
    endcase
  end

  // Steps of the output stage: both beats into the data buffer, the bank
  // write-back, the poison request, then the done. The done comes from this
  // unit's registers alone, so that no path runs from the data buffer or the
  // tag pipe through here into the tracker: the data buffer's grant is
  // registered, and a poison request is done a cycle after it was taken.
  logic [BEATS_PER_LINE-1:0] db_ready_r;
  logic [BEATS_PER_LINE-1:0] db_done_r;
  logic wb_done_r;
  logic maint_done_r;
  logic [BEATS_PER_LINE-1:0] db_need;
  logic [BEATS_PER_LINE-1:0] db_now;
  logic db_all;
  logic wb_all;
  logic maint_ok;

  assign db_need = (out_valid && out_to_db) ? '1 : '0;
  assign o_dbwr_valid = db_need & ~db_done_r;
  assign o_dbwr_line = out.cmd.line;
  assign db_now = o_dbwr_valid & db_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_ready_r <= '0;
    end else begin
      db_ready_r <= i_dbwr_ready;
    end
  end
  assign db_all = ((db_need & ~db_done_r & ~db_now) == '0);

  always_comb begin
    for (int g = 0; g < GRANS_PER_LINE; g++) begin
      o_dbwr_data.gran[g] = out.uncorrectable[g] ? '0 : out.word[g];
    end
    o_dbwr_data.poison = out.uncorrectable | out.cmd.poison;
  end

  assign wb_load = out_valid && need_wb && !wb_done_r && (!wb_valid_r || wb_go);
  assign wb_all  = !need_wb || wb_done_r || wb_load;

  // A write sets the tag's poison bits to those of the merged line, which may also
  // clear bits. A read or scrub only adds the granules it found bad.
  logic poison_change;

  assign poison_change = out.poison_fixed || ((out.uncorrectable & ~out.cmd.poison) != '0);
  assign o_poison_valid = out_valid && poison_change && !maint_done_r;
  assign maint_ok = !poison_change || maint_done_r;

  always_comb begin
    o_poison = '0;
    o_poison.kind = out_write ? MAINT_POISON_SET : MAINT_POISON;
    o_poison.set = out.cmd.set;
    o_poison.way = out.cmd.way;
    o_poison.addr = out.cmd.addr;
    o_poison.bad = out_write ? poison_after : out_bad;
  end

  assign cf_pop = out_valid && db_all && wb_all && maint_ok;
  assign wdata_pop = cf_pop && out_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      db_done_r <= '0;
      wb_done_r <= 1'b0;
      maint_done_r <= 1'b0;
    end else if (cf_pop) begin
      db_done_r <= '0;
      wb_done_r <= 1'b0;
      maint_done_r <= 1'b0;
    end else begin
      db_done_r <= db_done_r | db_now;
      wb_done_r <= wb_done_r || wb_load;
      maint_done_r <= maint_done_r || (o_poison_valid && i_poison_ready);
    end
  end

  // Bank write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= wb_load || (wb_valid_r && !wb_go);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_load) begin
      wb_bank_r <= bank_of(out.cmd);
      wb_row_r  <= row_of(out.cmd);
      wb_data_r <= wb_data_nxt;
    end
  end

  // Done
  assign o_ddone_valid = cf_pop;

  always_comb begin
    o_ddone = '0;
    o_ddone.op = out.cmd.op;
    o_ddone.trk = out.cmd.trk;
    o_ddone.trk_valid = out.cmd.trk_valid;
    o_ddone.set = out.cmd.set;
    o_ddone.way = out.cmd.way;
    o_ddone.addr = out.cmd.addr;
    o_ddone.line = out.cmd.line;
    o_ddone.bad = out_bad;
    o_ddone.corrected = out.corrected;
  end

  assign o_idle = !head_valid && !a1_valid_r && !a2_valid_r && !c_valid_r && !out_valid &&
      !wb_valid_r && !fetch_wait_r && !fetch_data_r && !wdata_valid;

  // Assertions
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dcmd_valid |-> queue_push_ready)
  else $error("SLC data command with the queue full");

  a_wdata_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wdata_push |-> wdata_push_ready);

  a_write_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cf_pop && out_write |-> wdata_valid);

  a_checked_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) back_push |-> 32'(back_count_r) < BACK_DEPTH ||
                   back_pop);

  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_push |-> fetch_push_ready);

  a_fetch_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_count <= queue_count);

  a_write_has_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_write |-> sum_valid);

  a_fetched_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sum_count == fetched_r && fetched_r <= wdata_count &&
                   (!wdata_push || sum_push_ready));

  a_poison_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid |-> poison_change == (out_write ? (poison_after != out.cmd.poison) :
                                                   (out_bad != '0)));

  a_bank_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_access & bank_busy_r) == '0);

  a_one_bank_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(wb_go && issue && wb_bank_r == head_bank));

  a_poison_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_poison_valid && !i_poison_ready |=> o_poison_valid && $stable(
      o_poison
  ));

  a_dbrd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dbrd_valid && !i_dbrd_ready |=> o_dbrd_valid && $stable(
      o_dbrd_line
  ));

  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : g_dbwr_hold
    a_dbwr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_dbwr_valid[beat] && !db_ready_r[beat] |=>
                     o_dbwr_valid[beat] && $stable(
        o_dbwr_line
    ) && $stable(
        o_dbwr_data
    ));
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_dcmd_valid, i_dbrd_ready, i_dbwr_ready, i_poison_ready}
  ));

  a_write_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ram_we & ~o_ram_ce) == '0)
  else $error("SLC data bank written without its enable");

  a_cancel_scrub_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid && out.cancel |-> out.cmd.op == SLC_DCMD_SCRUB)
  else $error("a demand command was cancelled");

  a_issue_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue |-> !(wb_valid_r && wb_bank_r == head_bank && wb_row_r == row_of(head)))
  else $error("row read ahead of its own write-back");

endmodule
