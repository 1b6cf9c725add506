// SLC unit testbench

module tb_slc;

  import ehn_pkg::*;

  localparam int SETS = 256;
  localparam int SET_W = $clog2(SETS);
  localparam int TAG_AW = SET_W - 2;
  localparam int DATA_AW = SET_W - 2 + WAY_W;
  localparam int DATA_ROWS = 2 ** DATA_AW;
  localparam int RANDOM_COMMANDS = 3000;
  localparam int POOL_SETS = 12;
  localparam int POOL_WAYS = 3;
  localparam int READ_LATENCY = 5;
  localparam int TIMEOUT = 200000;

  typedef logic [GRAN_ECC_W-1:0] word_t;
  typedef logic [GRAN_W-1:0] gran_t;
  typedef logic [GRAN_CHK_W-1:0] check_t;
  typedef logic [GRANS_PER_LINE-1:0] gmask_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $display("tb_slc: ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_slc: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Hsiao code from its column table, apart from the design's encoder
  localparam ehn_secded_pkg::columns_t COLUMNS = ehn_secded_pkg::columns(GRAN_W, GRAN_CHK_W);

  function automatic check_t code_check(input gran_t data);
    check_t check;
    check = '0;
    for (int i = 0; i < GRAN_W; i++) if (data[i]) check ^= COLUMNS[i][GRAN_CHK_W-1:0];
    return check;
  endfunction

  function automatic word_t encode(input gran_t data);
    return {code_check(data), data};
  endfunction

  // Class of a stored word: 0 clean, 1 one bit wrong, 2 uncorrectable
  function automatic int word_class(input word_t word, output gran_t data);
    check_t syndrome;
    syndrome = code_check(word[GRAN_W-1:0]) ^ word[GRAN_ECC_W-1:GRAN_W];
    data = word[GRAN_W-1:0];
    if (syndrome == '0) return 0;
    if ($onehot(syndrome)) return 1;
    for (int i = 0; i < GRAN_W; i++) begin
      if (syndrome == COLUMNS[i][GRAN_CHK_W-1:0]) begin
        data[i] = !data[i];
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic gran_t random_gran();
    return {$urandom(), $urandom()};
  endfunction

  // Device under test
  cfg_t cfg;
  logic drain_req;
  logic rd_valid;
  slc_rd_t rd;
  slc_tag_entry_t [WAYS-1:0] row;
  way_mask_t single;
  way_mask_t double_mask;
  logic wr_valid;
  slc_wr_t wr;
  logic init_valid;
  logic [TAG_AW-1:0] init_idx;
  logic dcmd_valid;
  slc_dcmd_t dcmd;
  logic dcmd_ready;
  logic ddone_valid;
  slc_ddone_t ddone;
  logic maint_valid;
  slc_maint_t maint;
  logic maint_ready;
  logic dbrd_valid;
  db_line_t dbrd_line;
  logic dbrd_ready;
  slc_db_rdata_t dbrd_data;
  logic [1:0] dbwr_valid;
  db_line_t dbwr_line;
  slc_db_wdata_t dbwr_data;
  logic [1:0] dbwr_ready;
  logic [TAG_BANKS-1:0] tag_ce;
  logic [TAG_BANKS-1:0] tag_we;
  logic [TAG_BANKS-1:0][TAG_AW-1:0] tag_addr;
  logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] tag_wdata;
  logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] tag_rdata;
  logic [SLC_DATA_BANKS-1:0] data_ce;
  logic [SLC_DATA_BANKS-1:0] data_we;
  logic [SLC_DATA_BANKS-1:0][DATA_AW-1:0] data_addr;
  logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] data_wdata;
  logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] data_rdata;
  logic tag_err_valid;
  err_rpt_t tag_err;
  logic data_err_valid;
  err_rpt_t data_err;
  logic [CE_SOURCES-1:0] ce;
  logic idle;

  ehn_slc #(
      .SLC_SETS(SETS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_drain_req     (drain_req),
      .i_rd_valid      (rd_valid),
      .i_rd            (rd),
      .o_row           (row),
      .o_single        (single),
      .o_double        (double_mask),
      .i_wr_valid      (wr_valid),
      .i_wr            (wr),
      .i_init_valid    (init_valid),
      .i_init_idx      (init_idx),
      .i_dcmd_valid    (dcmd_valid),
      .i_dcmd          (dcmd),
      .o_dcmd_ready    (dcmd_ready),
      .o_ddone_valid   (ddone_valid),
      .o_ddone         (ddone),
      .o_maint_valid   (maint_valid),
      .o_maint         (maint),
      .i_maint_ready   (maint_ready),
      .o_dbrd_valid    (dbrd_valid),
      .o_dbrd_line     (dbrd_line),
      .i_dbrd_ready    (dbrd_ready),
      .i_dbrd_data     (dbrd_data),
      .o_dbwr_valid    (dbwr_valid),
      .o_dbwr_line     (dbwr_line),
      .o_dbwr_data     (dbwr_data),
      .i_dbwr_ready    (dbwr_ready),
      .o_tag_ce        (tag_ce),
      .o_tag_we        (tag_we),
      .o_tag_addr      (tag_addr),
      .o_tag_wdata     (tag_wdata),
      .i_tag_rdata     (tag_rdata),
      .o_data_ce       (data_ce),
      .o_data_we       (data_we),
      .o_data_addr     (data_addr),
      .o_data_wdata    (data_wdata),
      .i_data_rdata    (data_rdata),
      .o_tag_err_valid (tag_err_valid),
      .o_tag_err       (tag_err),
      .o_data_err_valid(data_err_valid),
      .o_data_err      (data_err),
      .o_ce            (ce),
      .o_idle          (idle)
  );

  // Tag RAM model, one-cycle read
  logic [SLC_TAG_ROW_W-1:0] tag_mem[TAG_BANKS][SETS/TAG_BANKS];

  always @(posedge clk) begin
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (tag_ce[b] && tag_we[b]) tag_mem[b][tag_addr[b]] <= tag_wdata[b];
      else if (tag_ce[b]) tag_rdata[b] <= tag_mem[b][tag_addr[b]];
    end
  end

  // Data RAM model, read data two cycles after the address and one access
  // every two cycles per bank
  logic [SLC_DATA_ROW_W-1:0] data_mem[SLC_DATA_BANKS][DATA_ROWS];
  logic [SLC_DATA_BANKS-1:0] stage_valid;
  logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] stage_data;
  int last_access[SLC_DATA_BANKS];
  int row_writes[SLC_DATA_BANKS][DATA_ROWS];
  int bank_reads[SLC_DATA_BANKS];
  int busy_banks_max;

  // Commands in the order they reach the banks, and the dones expected
  typedef struct {
    slc_dcmd_t cmd;
    int sent;
  } sent_t;

  typedef struct {
    slc_ddone_t done;
    gmask_t uncorrectable;
    logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] data;
    gmask_t garbage;
    gmask_t db_poison;
    logic [2*BE_W-1:0] be;
    int sent;
    bit poison_req;
    maint_kind_e maint_kind;
    gmask_t maint_bad;
  } expect_t;

  sent_t to_read_q[$];
  expect_t expect_q[$];

  // Reference line contents, per set and way
  logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] ref_data[SETS][WAYS];
  gmask_t ref_garbage[SETS][WAYS];
  gmask_t tag_poison[SETS][WAYS];
  int busy_line[SETS][WAYS];
  int write_busy[SETS][WAYS];

  // Data-buffer model
  logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] db_data[DB_LINES];
  logic [2*BE_W-1:0] db_be[DB_LINES];
  gmask_t db_poison[DB_LINES];
  logic [1:0] db_written[DB_LINES];
  bit db_busy[DB_LINES];
  int dbrd_ready_pct;
  int dbwr_ready_pct;
  int maint_ready_pct;

  // A write whose data covers the whole line reads no bank row
  function automatic bit plain_write(input sent_t sent);
    return sent.cmd.op == SLC_DCMD_WRITE && db_be[sent.cmd.line] == '1;
  endfunction

  function automatic void classify(input sent_t sent, input logic [SLC_DATA_ROW_W-1:0] raw,
                                   input bit plain);
    expect_t e;
    int set;
    int way;
    gran_t data;
    int cls;
    gmask_t corrected;
    gmask_t uncorrectable;
    gmask_t full;
    gmask_t touched;
    gmask_t after;
    logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] merged;
    set = int'(sent.cmd.set);
    way = int'(sent.cmd.way);
    corrected = '0;
    uncorrectable = '0;
    for (int g = 0; g < GRANS_PER_LINE; g++) begin
      if (plain) continue;
      cls = word_class(raw[g*GRAN_ECC_W+:GRAN_ECC_W], data);
      if (cls == 1) corrected[g] = 1'b1;
      if (cls == 2) uncorrectable[g] = 1'b1;
      if (cls < 2 && !ref_garbage[set][way][g]) begin
        expect_true(data == ref_data[set][way][g], $sformatf(
                    "set %0d way %0d granule %0d: RAM holds %h, reference %h",
                    set,
                    way,
                    g,
                    data,
                    ref_data[set][way][g]
                    ));
      end
    end
    // Errors in granules that a write covers whole are not looked at
    if (sent.cmd.op == SLC_DCMD_WRITE) begin
      for (int g = 0; g < GRANS_PER_LINE; g++) begin
        if (db_be[sent.cmd.line][g*8+:8] == '1) begin
          corrected[g] = 1'b0;
          uncorrectable[g] = 1'b0;
        end
      end
    end
    e.done = '0;
    e.done.op = sent.cmd.op;
    e.done.trk = sent.cmd.trk;
    e.done.trk_valid = sent.cmd.trk_valid;
    e.done.set = sent.cmd.set;
    e.done.way = sent.cmd.way;
    e.done.addr = sent.cmd.addr;
    e.done.line = sent.cmd.line;
    e.done.corrected = corrected;
    e.done.bad = uncorrectable & ~sent.cmd.poison;
    e.uncorrectable = uncorrectable;
    e.data = ref_data[set][way];
    e.garbage = ref_garbage[set][way] | uncorrectable;
    e.db_poison = uncorrectable | sent.cmd.poison;
    e.be = '1;
    e.sent = sent.sent;
    e.poison_req = (e.done.bad != '0);
    e.maint_kind = MAINT_POISON;
    e.maint_bad = e.done.bad;

    // Apply a write to the reference by the merge and poison rules
    if (sent.cmd.op == SLC_DCMD_WRITE) begin
      for (int g = 0; g < GRANS_PER_LINE; g++) begin
        full[g] = (db_be[sent.cmd.line][g*8+:8] == '1);
        touched[g] = (db_be[sent.cmd.line][g*8+:8] != '0);
        after[g] = full[g] ? db_poison[sent.cmd.line][g] : (sent.cmd.poison[g] || uncorrectable[g] ||
            (touched[g] && db_poison[sent.cmd.line][g]));
        for (int k = 0; k < 8; k++) begin
          merged[g][k*8+:8] = db_be[sent.cmd.line][g*8+k] ? db_data[sent.cmd.line][g][k*8+:8] :
              ref_data[set][way][g][k*8+:8];
        end
        if (full[g]) ref_garbage[set][way][g] = 1'b0;
        else if (uncorrectable[g]) ref_garbage[set][way][g] = 1'b1;
      end
      ref_data[set][way] = merged;
      e.done.bad = after & ~sent.cmd.poison;
      e.poison_req = (after != sent.cmd.poison);
      e.maint_kind = MAINT_POISON_SET;
      e.maint_bad = after;
      tag_poison[set][way] = after;
    end
    expect_q.push_back(e);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int busy_now;
      for (int b = 0; b < SLC_DATA_BANKS; b++) begin
        if (data_ce[b]) begin
          if (cycle - last_access[b] < 2)
            fail($sformatf("data bank %0d accessed in consecutive cycles", b));
          last_access[b] = cycle;
          if (data_we[b]) begin
            data_mem[b][data_addr[b]] <= data_wdata[b];
            row_writes[b][data_addr[b]]++;
          end else begin
            sent_t sent;
            bank_reads[b]++;
            while (to_read_q.size() != 0 && plain_write(
                to_read_q[0]
            )) begin
              classify(to_read_q.pop_front(), '0, 1'b1);
            end
            if (to_read_q.size() == 0) begin
              fail($sformatf("bank %0d read with no command outstanding", b));
            end else begin
              sent = to_read_q.pop_front();
              if (int'(sent.cmd.set[1:0]) != b ||
                  data_addr[b] != DATA_AW'({sent.cmd.set[SET_W-1:2], sent.cmd.way})) begin
                fail($sformatf(
                     "bank %0d row %0d read for a command to set %0d way %0d",
                     b,
                     data_addr[b],
                     sent.cmd.set,
                     sent.cmd.way
                     ));
              end
              classify(sent, data_mem[b][data_addr[b]], 1'b0);
            end
          end
        end
        stage_valid[b] <= data_ce[b] && !data_we[b];
        if (data_ce[b] && !data_we[b]) stage_data[b] <= data_mem[b][data_addr[b]];
        if (stage_valid[b]) data_rdata[b] <= stage_data[b];
      end
      busy_now = 0;
      for (int b = 0; b < SLC_DATA_BANKS; b++) begin
        if (cycle - last_access[b] < 2) busy_now++;
      end
      if (busy_now > busy_banks_max) busy_banks_max = busy_now;
    end
  end

  // Data-buffer read port, data two cycles after the grant
  logic [1:0] dbrd_take_r;
  db_line_t [1:0] dbrd_line_r;

  always @(posedge clk) begin
    dbrd_take_r <= {dbrd_take_r[0], rst_n && dbrd_valid && dbrd_ready};
    dbrd_line_r <= {dbrd_line_r[0], dbrd_line};
  end

  always_comb begin
    dbrd_data = 'x;
    if (dbrd_take_r[1]) begin
      dbrd_data.data = db_data[dbrd_line_r[1]];
      dbrd_data.be = db_be[dbrd_line_r[1]];
      dbrd_data.poison = db_poison[dbrd_line_r[1]];
    end
  end

  // Data-buffer write port: every granule must arrive as a clean code word. The
  // ready grants the write of the next cycle, as the data buffer's does.
  logic [1:0] dbwr_grant_r;

  always @(posedge clk) begin
    dbwr_grant_r <= rst_n ? dbwr_ready : '0;
  end

  // Take the write at the falling edge ahead of the rising edge that performs it.
  // The valid comes from SLC registers that change on that rising edge, so a
  // monitor sampling there races them.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (dbwr_valid[b] && dbwr_grant_r[b]) begin
          for (int g = b * 4; g < b * 4 + 4; g++) begin
            gran_t data;
            int cls;
            cls = word_class(dbwr_data.gran[g], data);
            expect_true(
                cls == 0, $sformatf(
                "data-buffer line %0d granule %0d written with a bad code word", dbwr_line, g));
            db_data[dbwr_line][g]   = data;
            db_poison[dbwr_line][g] = dbwr_data.poison[g];
          end
          db_written[dbwr_line][b] = 1'b1;
        end
      end
    end
  end

  // Done and maintenance monitor
  int dones;
  int poison_taken;
  int scrub_taken;
  bit poison_for_head;
  int last_scrub_set;
  int last_scrub_way;
  int scrub_seen;
  int latency_seen[$];
  slc_maint_t scrub_q[$];
  int errs_logged;
  int ce_data;
  int ce_tag;

  always @(posedge clk) begin
    if (rst_n) begin
      if (data_err_valid) errs_logged++;
      if (ce[CE_SLC_DATA]) ce_data++;
      if (ce[CE_SLC_TAG]) ce_tag++;

      if (ddone_valid) begin
        expect_t e;
        dones++;
        if (expect_q.size() == 0 && to_read_q.size() != 0 && plain_write(to_read_q[0])) begin
          classify(to_read_q.pop_front(), '0, 1'b1);
        end
        if (expect_q.size() == 0) begin
          fail("done with no command read");
        end else begin
          e = expect_q.pop_front();
          expect_true(ddone == e.done, $sformatf("done %p, expected %p", ddone, e.done));
          if (e.poison_req)
            expect_true(poison_for_head, "done sent before its poison request was taken");
          if (ddone.op inside {SLC_DCMD_READ, SLC_DCMD_VICTIM}) begin
            expect_true(db_written[ddone.line] == 2'b11, $sformatf(
                        "done for line %0d before both beats were written", ddone.line));
            for (int g = 0; g < GRANS_PER_LINE; g++) begin
              expect_true(db_poison[ddone.line][g] == e.db_poison[g], $sformatf(
                          "line %0d granule %0d poison %0b, expected %0b",
                          ddone.line,
                          g,
                          db_poison[ddone.line][g],
                          e.db_poison[g]
                          ));
              if (!e.garbage[g] && !e.db_poison[g]) begin
                expect_true(db_data[ddone.line][g] == e.data[g], $sformatf(
                            "line %0d granule %0d data %h, expected %h",
                            ddone.line,
                            g,
                            db_data[ddone.line][g],
                            e.data[g]
                            ));
              end
            end
          end
          latency_seen.push_back(cycle - e.sent);
          busy_line[ddone.set[SET_W-1:0]][ddone.way]--;
          if (ddone.op == SLC_DCMD_WRITE) write_busy[ddone.set[SET_W-1:0]][ddone.way]--;
          db_busy[ddone.line] = 1'b0;
        end
        poison_for_head = 1'b0;
      end

      if (maint_valid && maint_ready) begin
        if (maint.kind inside {MAINT_POISON, MAINT_POISON_SET}) begin
          poison_taken++;
          if (expect_q.size() == 0 && to_read_q.size() != 0 && plain_write(to_read_q[0])) begin
            classify(to_read_q.pop_front(), '0, 1'b1);
          end
          if (expect_q.size() == 0) begin
            fail("poison request with no command outstanding");
          end else begin
            expect_true(
                maint.set == expect_q[0].done.set && maint.way == expect_q[0].done.way &&
                        maint.addr == expect_q[0].done.addr && maint.kind == expect_q[0].maint_kind &&
                        maint.bad == expect_q[0].maint_bad && expect_q[0].poison_req,
                $sformatf("poison request %p for done %p", maint, expect_q[0].done));
            if (maint.kind == MAINT_POISON)
              tag_poison[maint.set[SET_W-1:0]][maint.way] |= maint.bad;
          end
          poison_for_head = 1'b1;
        end else if (maint.kind == MAINT_SCRUB) begin
          scrub_taken++;
          scrub_q.push_back(maint);
          if (scrub_seen > 0) begin
            int next_way;
            int next_set;
            next_way = (last_scrub_way + 1) % WAYS;
            next_set = (last_scrub_way == WAYS - 1) ? (last_scrub_set + 1) % SETS : last_scrub_set;
            expect_true(int'(maint.set) == next_set && int'(maint.way) == next_way, $sformatf(
                        "scrub step at set %0d way %0d, expected set %0d way %0d",
                        maint.set,
                        maint.way,
                        next_set,
                        next_way
                        ));
          end else begin
            expect_true(maint.set == 0 && maint.way == 0, "first scrub step is not set 0 way 0");
          end
          scrub_seen++;
          last_scrub_set = int'(maint.set);
          last_scrub_way = int'(maint.way);
        end else begin
          fail($sformatf("maintenance kind %0d", maint.kind));
        end
      end
    end
  end

  // Drive the ready inputs at random
  always @(negedge clk) begin
    dbrd_ready  <= ($urandom_range(99) < dbrd_ready_pct);
    dbwr_ready  <= {($urandom_range(99) < dbwr_ready_pct), ($urandom_range(99) < dbwr_ready_pct)};
    maint_ready <= ($urandom_range(99) < maint_ready_pct);
  end

  // Stimulus helpers
  int next_trk;

  function automatic int free_db_line();
    int start;
    start = $urandom_range(DB_LINES - 1);
    for (int i = 0; i < DB_LINES; i++) begin
      if (!db_busy[(start+i)%DB_LINES]) return (start + i) % DB_LINES;
    end
    return -1;
  endfunction

  task automatic send(input slc_dcmd_op_e op, input int set, input int way, input int line);
    slc_dcmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.trk_valid = (op inside {SLC_DCMD_READ, SLC_DCMD_WRITE});
    cmd.trk = cmd.trk_valid ? trk_id_t'(next_trk) : '0;
    next_trk++;
    cmd.set = SLC_SET_W_MAX'(set);
    cmd.way = way_t'(way);
    cmd.addr = line_addr_t'({$urandom_range(1023), SET_W'(set)});
    cmd.line = db_line_t'(line);
    cmd.poison = tag_poison[set][way];
    db_busy[line] = 1'b1;
    if (op inside {SLC_DCMD_READ, SLC_DCMD_VICTIM}) db_written[line] = '0;
    busy_line[set][way]++;
    if (op == SLC_DCMD_WRITE) write_busy[set][way]++;
    while (!dcmd_ready) @(negedge clk);
    dcmd_valid = 1'b1;
    dcmd = cmd;
    to_read_q.push_back('{cmd: cmd, sent: cycle});
    @(negedge clk);
    dcmd_valid = 1'b0;
  endtask

  // Fill a data-buffer line with random bytes, byte enables and poison
  task automatic fill_db(input int line, input int full_pct, input int poison_pct);
    for (int g = 0; g < GRANS_PER_LINE; g++) db_data[line][g] = random_gran();
    if ($urandom_range(99) < full_pct) begin
      db_be[line] = '1;
    end else begin
      for (int g = 0; g < GRANS_PER_LINE; g++) begin
        case ($urandom_range(
            3
        ))
          0: db_be[line][g*8+:8] = '0;
          1: db_be[line][g*8+:8] = '1;
          default: db_be[line][g*8+:8] = 8'($urandom());
        endcase
      end
    end
    for (int g = 0; g < GRANS_PER_LINE; g++) db_poison[line][g] = ($urandom_range(99) < poison_pct);
  endtask

  task automatic wait_idle();
    int limit;
    limit = 0;
    while ((expect_q.size() != 0 || to_read_q.size() != 0 || !idle) && limit < 5000) begin
      @(negedge clk);
      limit++;
    end
    expect_true(limit < 5000, "the unit did not go idle");
  endtask

  // Flip bits of a stored line that no command is using
  task automatic upset(input int set, input int way, input int granule, input int bits);
    int b;
    int r;
    int first;
    gran_t data;
    b = set % 4;
    r = (set / 4) * WAYS + way;

    // Flip only a clean word, so that no word collects three flips
    if (word_class(data_mem[b][r][granule*GRAN_ECC_W+:GRAN_ECC_W], data) != 0) return;
    first = $urandom_range(GRAN_ECC_W - 1);
    data_mem[b][r][granule*GRAN_ECC_W+first] = !data_mem[b][r][granule*GRAN_ECC_W+first];
    if (bits == 2) begin
      int second;
      second = (first + 1 + $urandom_range(GRAN_ECC_W - 2)) % GRAN_ECC_W;
      data_mem[b][r][granule*GRAN_ECC_W+second] = !data_mem[b][r][granule*GRAN_ECC_W+second];
    end
  endtask

  // Preload a line in the RAM and the reference
  task automatic preload(input int set, input int way);
    logic [SLC_DATA_ROW_W-1:0] words;
    for (int g = 0; g < GRANS_PER_LINE; g++) begin
      ref_data[set][way][g] = random_gran();
      words[g*GRAN_ECC_W+:GRAN_ECC_W] = encode(ref_data[set][way][g]);
    end
    ref_garbage[set][way] = '0;
    tag_poison[set][way] = '0;
    data_mem[set%4][(set/4)*WAYS+way] = words;
  endtask

  function automatic int row_write_count(input int set, input int way);
    return row_writes[set%4][(set/4)*WAYS+way];
  endfunction

  // Tests
  int pool_set[POOL_SETS];

  task automatic test_tags();
    slc_tag_entry_t [WAYS-1:0] entries;
    int set;
    int ce_before;
    $display("tb_slc: tag rows, init walk, corrections and tag errors");

    // Walk every row invalid
    for (int i = 0; i < SETS / 4; i++) begin
      init_valid = 1'b1;
      init_idx   = TAG_AW'(i);
      @(negedge clk);
    end
    init_valid = 1'b0;

    for (int s = 0; s < SETS; s += 37) begin
      rd_valid = 1'b1;
      rd.set   = SLC_SET_W_MAX'(s);
      @(negedge clk);
      rd_valid = 1'b0;
      @(negedge clk);
      expect_true(row == '0 && single == '0 && double_mask == '0, $sformatf(
                  "set %0d after init: row %p single %h double %h", s, row, single, double_mask));
    end

    // Write and read back a row, then flip one and two bits of two ways
    set = 77;
    for (int w = 0; w < WAYS; w++) begin
      entries[w].valid = 1'($urandom_range(1));
      entries[w].dirty = 1'($urandom_range(1));
      entries[w].poison = 8'($urandom());
      entries[w].tag = SLC_TAG_W'({$urandom(), $urandom()});
    end
    wr_valid = 1'b1;
    wr.set   = SLC_SET_W_MAX'(set);
    wr.row   = entries;
    @(negedge clk);
    wr_valid = 1'b0;
    rd_valid = 1'b1;
    rd.set   = SLC_SET_W_MAX'(set);
    @(negedge clk);
    rd_valid = 1'b0;
    @(negedge clk);
    expect_true(row == entries && single == '0 && double_mask == '0, "tag row read back wrong");

    ce_before = ce_tag;
    tag_mem[set%4][set/4][3*SLC_TAG_WAY_W+5] ^= 1'b1;
    tag_mem[set%4][set/4][9*SLC_TAG_WAY_W+2] ^= 1'b1;
    tag_mem[set%4][set/4][9*SLC_TAG_WAY_W+40] ^= 1'b1;
    rd_valid = 1'b1;
    @(negedge clk);
    rd_valid = 1'b0;
    @(negedge clk);
    expect_true(single == 16'h0008 && double_mask == 16'h0200, $sformatf(
                "single %h double %h after flips in ways 3 and 9", single, double_mask));
    expect_true(row[3] == entries[3], "way 3 not corrected");
    @(negedge clk);
    expect_true(
        tag_err_valid && tag_err.info[3:0] == 4'd9 && tag_err.info[15:4] == 12'(set) &&
                tag_err.addr[LINE_OFF_W+:SET_W] == SET_W'(set),
        $sformatf("tag error report %p", tag_err));

    // The report carries the tag bits as read, with the flip in tag bit 2
    expect_true(tag_err.addr[LINE_OFF_W+SET_W+:SLC_TAG_W] == (entries[9].tag ^ SLC_TAG_W'(4)),
                $sformatf("tag error address %h for tag %h", tag_err.addr, entries[9].tag));
    @(negedge clk);
    expect_true(ce_tag == ce_before + 1, "tag correction not counted once");
  endtask

  task automatic test_latency();
    int line;
    int set;
    int start;
    int ce_cycle;
    int done_cycle;
    $display("tb_slc: read latency on an idle unit");
    dbwr_ready_pct = 100;
    set = pool_set[0];
    preload(set, 5);
    line  = free_db_line();
    start = cycle;
    fork
      send(SLC_DCMD_READ, set, 5, line);
      begin
        ce_cycle   = -1;
        done_cycle = -1;
        while (done_cycle < 0) begin
          @(posedge clk);
          if (data_ce[set%4] && ce_cycle < 0) ce_cycle = cycle;
          if (ddone_valid) done_cycle = cycle;
        end
      end
    join
    wait_idle();
    $display("tb_slc: READ at cycle %0d, bank request %0d, data-buffer write and done %0d", start,
             ce_cycle, done_cycle);
    expect_true(ce_cycle - start == 1, $sformatf(
                "bank request %0d cycles after the command", ce_cycle - start));
    expect_true(done_cycle - start == READ_LATENCY, $sformatf(
                "done %0d cycles after the command, expected %0d", done_cycle - start, READ_LATENCY
                ));
  endtask

  task automatic test_scrub_cancel();
    int set;
    int line;
    int writes_before;
    $display("tb_slc: scrub write-back, and its cancel by a demand write");
    dbwr_ready_pct = 100;
    maint_ready_pct = 100;
    set = pool_set[1];

    // A corrected bit is written back
    preload(set, 2);
    upset(set, 2, 4, 1);
    writes_before = row_write_count(set, 2);
    send(SLC_DCMD_SCRUB, set, 2, free_db_line());
    wait_idle();
    expect_true(row_write_count(set, 2) == writes_before + 1,
                "scrub did not write back a corrected line");

    // A clean line is not
    writes_before = row_write_count(set, 2);
    send(SLC_DCMD_SCRUB, set, 2, free_db_line());
    wait_idle();
    expect_true(row_write_count(set, 2) == writes_before, "scrub wrote back a clean line");

    // A demand write after the scrub read cancels the write-back
    upset(set, 2, 6, 1);
    line = free_db_line();
    fill_db(line, 0, 0);
    writes_before = row_write_count(set, 2);
    send(SLC_DCMD_SCRUB, set, 2, free_db_line());
    send(SLC_DCMD_WRITE, set, 2, line);
    wait_idle();
    expect_true(row_write_count(set, 2) == writes_before + 1, $sformatf(
                "scrub then write gave %0d row writes, expected the write alone",
                row_write_count(
                    set, 2
                ) - writes_before
                ));

    // A double-bit error is reported, poisoned, and not written back
    upset(set, 2, 1, 2);
    writes_before = row_write_count(set, 2);
    send(SLC_DCMD_SCRUB, set, 2, free_db_line());
    wait_idle();
    expect_true(row_write_count(set, 2) == writes_before,
                "scrub wrote back a line with a double-bit error");
    expect_true(tag_poison[set][2][1], "scrub double-bit error not poisoned");
  endtask

  task automatic test_random(input int commands);
    int sent_count;
    int start;
    int first_done;
    $display("tb_slc: %0d random commands over %0d sets", commands, POOL_SETS);
    dbrd_ready_pct = 70;
    dbwr_ready_pct = 70;
    maint_ready_pct = 60;
    sent_count = 0;
    start = cycle;
    first_done = dones;
    while (sent_count < commands) begin
      int set;
      int way;
      int line;
      int pick;
      slc_dcmd_op_e op;
      set  = pool_set[$urandom_range(POOL_SETS-1)];
      way  = $urandom_range(POOL_WAYS - 1);
      line = free_db_line();
      if (line < 0 || write_busy[set][way] > 0) begin
        @(negedge clk);
        continue;
      end
      pick = $urandom_range(99);
      op = (pick < 40) ? SLC_DCMD_READ : (pick < 75) ? SLC_DCMD_WRITE : (pick < 90) ? SLC_DCMD_SCRUB :
          SLC_DCMD_VICTIM;

      // Upset lines at rest now and then
      if (busy_line[set][way] == 0 && $urandom_range(99) < 8) upset(set, way, $urandom_range(7), 1);
      if (busy_line[set][way] == 0 && $urandom_range(99) < 2) upset(set, way, $urandom_range(7), 2);

      if (op == SLC_DCMD_WRITE) fill_db(line, 30, 5);
      send(op, set, way, line);
      sent_count++;
      if (sent_count % 500 == 0) $display("tb_slc: %0d commands sent, %0d done", sent_count, dones);
      if ($urandom_range(99) < 20) @(negedge clk);
    end
    wait_idle();
    $display("tb_slc: %0d commands done in %0d cycles", dones - first_done, cycle - start);
  endtask

  task automatic test_scrubber();
    int steps;
    $display("tb_slc: scrubber steps, pause on drain");
    maint_ready_pct = 100;
    cfg.scrub_interval = 16'd6;
    cfg.scrub_en = 1'b1;
    steps = scrub_taken;
    repeat (200) @(negedge clk);
    expect_true(scrub_taken - steps >= 32 && scrub_taken - steps <= 34, $sformatf(
                "%0d scrub steps in 200 cycles at interval 6", scrub_taken - steps));
    drain_req = 1'b1;
    repeat (3) @(negedge clk);
    steps = scrub_taken;
    repeat (100) @(negedge clk);
    expect_true(scrub_taken == steps, "scrub steps taken while a drain is requested");
    expect_true(idle, "not idle while drained");
    drain_req = 1'b0;
    repeat (50) @(negedge clk);
    expect_true(scrub_taken > steps, "scrubber did not resume after the drain");
    cfg.scrub_en = 1'b0;
    repeat (10) @(negedge clk);
  endtask

  // Final check of every pool line against the reference
  task automatic check_rows();
    gran_t data;
    int cls;
    $display("tb_slc: checking the stored lines");
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int g = 0; g < GRANS_PER_LINE; g++) begin
          if (ref_garbage[pool_set[s]][w][g]) continue;
          cls = word_class(
              data_mem[pool_set[s]%4][(pool_set[s]/4)*WAYS+w][g*GRAN_ECC_W+:GRAN_ECC_W], data);
          if (cls < 2) begin
            expect_true(data == ref_data[pool_set[s]][w][g], $sformatf(
                        "set %0d way %0d granule %0d holds %h, expected %h",
                        pool_set[s],
                        w,
                        g,
                        data,
                        ref_data[pool_set[s]][w][g]
                        ));
          end
        end
      end
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    drain_req = 1'b0;
    rd_valid = 1'b0;
    rd = '0;
    wr_valid = 1'b0;
    wr = '0;
    init_valid = 1'b0;
    init_idx = '0;
    dcmd_valid = 1'b0;
    dcmd = '0;
    dbrd_ready_pct = 100;
    dbwr_ready_pct = 100;
    maint_ready_pct = 100;
    for (int b = 0; b < SLC_DATA_BANKS; b++) begin
      last_access[b] = -10;
      bank_reads[b]  = 0;
      for (int r = 0; r < DATA_ROWS; r++) begin
        row_writes[b][r] = 0;
        data_mem[b][r]   = '0;
      end
    end
    for (int l = 0; l < DB_LINES; l++) db_busy[l] = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        busy_line[s][w] = 0;
        write_busy[s][w] = 0;
        ref_data[s][w] = '0;
        ref_garbage[s][w] = '0;
        tag_poison[s][w] = '0;
      end
    end
    for (int s = 0; s < POOL_SETS; s++) begin
      pool_set[s] = (s * 53 + 7) % SETS;
      for (int w = 0; w < WAYS; w++) preload(pool_set[s], w);
    end

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_tags();
    test_latency();
    test_scrub_cancel();
    test_random(RANDOM_COMMANDS);
    test_scrubber();
    check_rows();

    $display(
        "tb_slc: %0d dones, %0d poison and %0d scrub requests, %0d data errors logged, %0d corrections",
        dones, poison_taken, scrub_taken, errs_logged, ce_data);
    $display("tb_slc: bank reads %0d %0d %0d %0d, up to %0d banks in an access at once",
             bank_reads[0], bank_reads[1], bank_reads[2], bank_reads[3], busy_banks_max);
    expect_true(busy_banks_max >= 3, "commands never kept three banks busy at once");
    expect_true(poison_taken > 0 && errs_logged > 0 && ce_data > 0, "no error path was exercised");
    if (errors == 0) begin
      $display("tb_slc: PASS, %0d checks", checks);
    end else begin
      $error("tb_slc: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(TIMEOUT * 10);
    $error("tb_slc: FAIL, timeout");
    $finish;
  end

endmodule
