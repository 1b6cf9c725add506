// Data-buffer inbound and row write-back testbench

module tb_databuf;

  import ehn_pkg::*;

  localparam int FIRST_OFFSET = -4;
  localparam int LAST_OFFSET = 8;
  localparam int FREE_AT = 6;
  localparam int CASE_CYCLES = 24;
  localparam owner_t OLD_OWNER = 3;
  localparam owner_t NEW_OWNER = 9;
  localparam owner_t BUSY_OWNER = 40;
  localparam owner_t ROW_OWNER = 20;
  localparam int STREAM_CYCLES = 40;
  localparam int RACE_OFFSETS = 14;
  localparam int CLASSES = 3;
  localparam owner_t PAIR_OWNER = 12;
  localparam owner_t LINELESS_OWNER = 13;
  localparam node_id_t LEGAL_NODE = 7'h21;
  localparam node_id_t REFUSED_NODE = 7'h2a;

  typedef logic [DATA_W-1:0] beat_data_t;

  `include "dv/unit/databuf/tb_databuf_dut.svh"

  int errors;
  int checks;

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_databuf: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Tie off the ALU answer
  assign alu_rsp_valid = 1'b0;
  assign alu_rsp = '0;

  // Keep every data event
  db_evt_t evt_log[$];

  always @(posedge clk) begin
    if (rst_n && evt_valid) evt_log.push_back(evt);
  end

  // Record the last write into the watched line and the watched beat's event
  db_line_t watch_line;
  int last_write_cycle;
  bit evt_seen;
  bit evt_sunk;
  int ce_seen;
  int err_count;

  int watch_writes[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ram_we[1] && ram_waddr[1] == watch_line) watch_writes.push_back(cycle);
      if (ram_we[0] && ram_waddr[0] == watch_line) last_write_cycle <= cycle;
      if (evt_valid && evt.owner == OLD_OWNER) begin
        evt_seen <= 1'b1;
        evt_sunk <= evt.sunk;
      end
      if (ce[CE_DB]) ce_seen++;
      if (err_valid) err_count++;
    end
  end

  // Data of the beat portion of a row
  function automatic beat_data_t row_data(input logic [DB_ROW_W-1:0] row);
    beat_data_t data;
    for (int g = 0; g < GRANS_PER_BEAT; g++) data[g*GRAN_W+:GRAN_W] = row[g*GRAN_ECC_W+:GRAN_W];
    return data;
  endfunction

  function automatic dat_flit_t beat_flit(input int msg_class, input owner_t owner,
                                          input logic beat, input beat_data_t data);
    dat_flit_t f;
    f = '0;
    f.txn_id = txn_id_t'(owner);
    f.data_id = beat;
    f.be = '1;
    f.data = data;
    case (msg_class)
      0: f.opcode = DAT_COMP_DATA;
      1: f.opcode = DAT_NON_COPY_BACK_WR_DATA;
      default: f.opcode = DAT_SNP_RESP_DATA;
    endcase
    return f;
  endfunction

  task automatic take(input owner_t owner, output db_line_t line);
    line = take_line[0];
    take_valid = 2'b01;
    take_owner[0] = owner;
    take_addr[0] = {$urandom(), $urandom()};
    @(negedge clk);
    take_valid = '0;
  endtask

  task automatic free_line(input db_line_t line);
    trk_free_valid = 1'b1;
    trk_free_line  = line;
    @(negedge clk);
    trk_free_valid = 1'b0;
  endtask

  task automatic send_beat(input dat_flit_t f);
    dat = f;
    dat_valid = 1'b1;
    @(negedge clk);
    dat_valid = 1'b0;
  endtask

  // One late beat of the old holder at an offset from the free, with the line
  // taken again by a new holder as soon as it is offered
  task automatic late_case(input int msg_class, input int offset, input bit by_vb,
                           output bit written);
    db_line_t line;
    db_line_t again;
    int free_cycle;
    bit retaken;
    beat_data_t new_data;

    take(OLD_OWNER, line);
    watch_line = line;
    last_write_cycle = -1;
    evt_seen = 1'b0;
    retaken = 1'b0;
    free_cycle = 0;
    new_data = {8{$urandom()}};

    for (int i = 0; i < CASE_CYCLES; i++) begin
      dat_valid = (i == FREE_AT + offset);
      dat = beat_flit(msg_class, OLD_OWNER, 1'b0, {8{32'h0bad_da7a}});
      trk_free_valid = !by_vb && (i == FREE_AT);
      trk_free_line = line;
      vb_free_valid = by_vb && (i == FREE_AT);
      vb_free_line = line;
      if (i == FREE_AT) free_cycle = cycle;
      take_valid = '0;
      if (i > FREE_AT && !retaken && take_line[0] == line && free_count != '0) begin
        take_valid = 2'b01;
        take_owner[0] = NEW_OWNER;
        retaken = 1'b1;
      end
      @(negedge clk);
    end
    dat_valid = 1'b0;
    trk_free_valid = 1'b0;
    vb_free_valid = 1'b0;
    take_valid = '0;
    expect_true(retaken, $sformatf("line %0d was not offered again", line));

    written = (last_write_cycle >= 0);
    expect_true(last_write_cycle <= free_cycle, $sformatf(
                "class %0d offset %0d: late beat written in cycle %0d, line freed in cycle %0d",
                msg_class,
                offset,
                last_write_cycle,
                free_cycle
                ));
    if (offset <= FIRST_OFFSET) begin
      expect_true(written, $sformatf(
                  "class %0d offset %0d: beat of the holder not written", msg_class, offset));
    end
    expect_true(evt_seen && (evt_sunk == !written), $sformatf(
                "class %0d offset %0d: event seen %0d sunk %0d, written %0d",
                msg_class,
                offset,
                evt_seen,
                evt_sunk,
                written
                ));

    // The new holder's own beat lands whole
    send_beat(beat_flit(msg_class, NEW_OWNER, 1'b0, new_data));
    repeat (5) @(negedge clk);
    expect_true(row_data(ram[0][line]) == new_data, $sformatf(
                "class %0d offset %0d: new holder's beat read back wrong", msg_class, offset));
    again = line;
    free_line(again);
    repeat (3) @(negedge clk);
  endtask

  // Send a line, kept or released, and collect its two flits
  dat_flit_t flits[$];
  int fix_written;

  always @(posedge clk) begin
    if (rst_n && txdat_valid) flits.push_back(txdat);
  end

  task automatic send_line(input owner_t owner, input db_line_t line, input bit release_line);
    tsend = '0;
    tsend.tag = owner;
    tsend.line = line;
    tsend.opcode = DAT_COMP_DATA;
    tsend.release_line = release_line;
    tsend_valid = 1'b1;
    flits.delete();
    #1;
    while (!tsend_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    tsend_valid = 1'b0;
  endtask

  // One bit flipped in a stored row of a line that is then sent. The row is
  // written back only while the line stays held.
  task automatic fix_case(input int kind, input int flip_bit);
    db_line_t line;
    beat_data_t [1:0] sent;
    logic [DB_ROW_W-1:0] good_row;
    int writes_before;
    int ce_before;
    bit rewritten;

    take(OLD_OWNER, line);
    for (int b = 0; b < 2; b++) begin
      sent[b] = {8{$urandom()}};
      send_beat(beat_flit(1, OLD_OWNER, b[0], sent[b]));
    end
    repeat (5) @(negedge clk);
    good_row = ram[1][line];
    ram[1][line][flip_bit] = !ram[1][line][flip_bit];
    writes_before = ram_writes[1][line];
    ce_before = ce_seen;

    // Send kept, send released, or send kept and free the line at once
    send_line(OLD_OWNER, line, kind == 1);
    if (kind == 2) free_line(line);
    repeat (8) @(negedge clk);
    expect_true(flits.size() == 2 && flits[0].data == sent[0] && flits[1].data == sent[1],
                $sformatf("kind %0d bit %0d: line sent wrong", kind, flip_bit));
    expect_true(ce_seen == ce_before + 1, $sformatf(
                "kind %0d bit %0d: %0d corrections counted", kind, flip_bit, ce_seen - ce_before));
    rewritten = (ram_writes[1][line] != writes_before);
    if (kind == 0) begin
      expect_true(rewritten && ram[1][line] == good_row, $sformatf(
                  "kind %0d bit %0d: corrected row not written back", kind, flip_bit));

      // The next read finds nothing to correct
      ce_before = ce_seen;
      send_line(OLD_OWNER, line, 1'b1);
      repeat (8) @(negedge clk);
      expect_true(ce_seen == ce_before, $sformatf(
                  "kind %0d bit %0d: row corrected again", kind, flip_bit));
      fix_written++;
    end else begin
      expect_true(!rewritten, $sformatf(
                  "kind %0d bit %0d: row of a released line written back", kind, flip_bit));
    end
    repeat (3) @(negedge clk);
  endtask

  // Reads of the watched row of beat bank 1
  int watch_reads;

  always @(posedge clk) begin
    if (rst_n && ram_re[1] && ram_raddr[1] == watch_line) watch_reads++;
  end

  // A second single-bit flip that only the re-read before the write-back
  // finds, in another word of a row whose first error was counted by the send,
  // is counted too. A flip at another bit of the counted granule is a double
  // error there, so the second flip goes to another granule.
  task automatic reread_new_flip_case(input int second_word);
    db_line_t line;
    beat_data_t [1:0] sent;
    logic [DB_ROW_W-1:0] good_row;
    int first_bit;
    int second_bit;
    int ce_before;

    take(OLD_OWNER, line);
    for (int b = 0; b < 2; b++) begin
      sent[b] = {8{$urandom()}};
      send_beat(beat_flit(1, OLD_OWNER, b[0], sent[b]));
    end
    repeat (5) @(negedge clk);
    good_row = ram[1][line];
    first_bit = $urandom_range(GRAN_W - 1);
    second_bit = second_word * GRAN_ECC_W + $urandom_range(GRAN_W - 1);
    ram[1][line][first_bit] = !ram[1][line][first_bit];
    ce_before = ce_seen;
    watch_line = line;
    watch_reads = 0;

    // Flip the second bit once the send has read the row, before the re-read
    send_line(OLD_OWNER, line, 1'b0);
    while (watch_reads == 0) @(negedge clk);
    ram[1][line][second_bit] = !ram[1][line][second_bit];
    repeat (12) @(negedge clk);

    expect_true(flits.size() == 2 && flits[0].data == sent[0] && flits[1].data == sent[1],
                $sformatf("second flip in word %0d: line sent wrong", second_word));
    expect_true(watch_reads >= 2, $sformatf(
                "second flip in word %0d: row not read again before its write-back", second_word));
    expect_true(ram[1][line] == good_row, $sformatf(
                "second flip in word %0d: corrected row not written back", second_word));
    expect_true(ce_seen == ce_before + 2, $sformatf(
                "second flip in word %0d: %0d corrections counted, expected 2",
                second_word,
                ce_seen - ce_before
                ));
    free_line(line);
    repeat (3) @(negedge clk);
  endtask

  // Take a line and fill both of its beats
  task automatic fill_line(input owner_t owner, output db_line_t line,
                           output beat_data_t [1:0] data);
    take(owner, line);
    for (int b = 0; b < 2; b++) begin
      data[b] = {8{$urandom()}};
      send_beat(beat_flit(1, owner, b[0], data[b]));
    end
    repeat (5) @(negedge clk);
  endtask

  // Keep one bank's write port busy with whole beats into a line of its own
  task automatic stream(input logic beat, input int cycles);
    for (int i = 0; i < cycles; i++) begin
      dat = beat_flit(1, BUSY_OWNER, beat, {8{$urandom()}});
      dat_valid = 1'b1;
      @(negedge clk);
    end
    dat_valid = 1'b0;
  endtask

  // Several corrected rows of one bank wait together while inbound writes
  // hold the write port, then every one is written back
  task automatic many_case(input int rows);
    db_line_t busy_line;
    db_line_t line[8];
    beat_data_t [1:0] data;
    logic [DB_ROW_W-1:0] good_row[8];
    int writes_before[8];
    int ce_before;
    int flip_bit;

    take(BUSY_OWNER, busy_line);
    for (int r = 0; r < rows; r++) begin
      fill_line(ROW_OWNER + owner_t'(r), line[r], data);
      good_row[r] = ram[1][line[r]];
      flip_bit = $urandom_range(DB_ROW_W - 1);
      ram[1][line[r]][flip_bit] = !ram[1][line[r]][flip_bit];
      writes_before[r] = ram_writes[1][line[r]];
    end
    ce_before = ce_seen;

    fork
      stream(1'b1, STREAM_CYCLES);
      begin
        @(negedge clk);
        for (int r = 0; r < rows; r++) send_line(ROW_OWNER + owner_t'(r), line[r], 1'b0);
      end
    join
    for (int r = 0; r < rows; r++) begin
      expect_true(ram_writes[1][line[r]] == writes_before[r], $sformatf(
                  "%0d rows: row of line %0d written while the port was busy", rows, line[r]));
    end
    expect_true(ce_seen == ce_before + rows, $sformatf(
                "%0d rows: %0d corrections counted", rows, ce_seen - ce_before));

    repeat (8 * rows + 8) @(negedge clk);
    for (int r = 0; r < rows; r++) begin
      expect_true(ram[1][line[r]] == good_row[r], $sformatf(
                  "%0d rows: row of line %0d not written back", rows, line[r]));
      expect_true(ram_writes[1][line[r]] == writes_before[r] + 1, $sformatf(
                  "%0d rows: row of line %0d written %0d times",
                  rows,
                  line[r],
                  ram_writes[1][line[r]] - writes_before[r]
                  ));
    end
    expect_true(ce_seen == ce_before + rows, $sformatf(
                "%0d rows: %0d corrections counted", rows, ce_seen - ce_before));

    for (int r = 0; r < rows; r++) free_line(line[r]);
    free_line(busy_line);
    repeat (3) @(negedge clk);
  endtask

  // A flipped row read several times before its write-back is counted once
  task automatic reread_case(input int reads, input bit hold_port);
    db_line_t busy_line;
    db_line_t line;
    beat_data_t [1:0] data;
    logic [DB_ROW_W-1:0] good_row;
    int ce_before;
    int flip_bit;

    take(BUSY_OWNER, busy_line);
    fill_line(OLD_OWNER, line, data);
    good_row = ram[0][line];
    flip_bit = $urandom_range(DB_ROW_W - 1);
    ram[0][line][flip_bit] = !ram[0][line][flip_bit];
    ce_before = ce_seen;

    fork
      if (hold_port) stream(1'b0, STREAM_CYCLES);
      for (int i = 0; i < reads; i++) send_line(OLD_OWNER, line, 1'b0);
    join
    repeat (16) @(negedge clk);
    expect_true(
        ce_seen == ce_before + 1, $sformatf(
        "%0d reads, port held %0d: %0d corrections counted", reads, hold_port, ce_seen - ce_before
        ));
    expect_true(ram[0][line] == good_row, $sformatf(
                "%0d reads, port held %0d: row not written back", reads, hold_port));

    // The next read finds nothing to correct
    ce_before = ce_seen;
    send_line(OLD_OWNER, line, 1'b1);
    repeat (8) @(negedge clk);
    expect_true(flits.size() == 2 && flits[0].data == data[0] && flits[1].data == data[1],
                $sformatf("%0d reads, port held %0d: line sent wrong", reads, hold_port));
    expect_true(ce_seen == ce_before, $sformatf(
                "%0d reads, port held %0d: row counted again", reads, hold_port));
    free_line(busy_line);
    repeat (3) @(negedge clk);
  endtask

  // A rewrite of the row, or a free of its line and a new holder's write, at
  // an offset from the read that found the error. The row ends with the new
  // data, and nothing writes it after the cycle of the free until the new
  // holder's beat. A write in the cycle of the free is allowed, as for
  // inbound data.
  task automatic race_case(input bit by_free, input int offset);
    db_line_t line;
    beat_data_t [1:0] data;
    beat_data_t new_data;
    int flip_bit;
    int ce_before;
    int free_cycle;
    bit retaken;

    fill_line(OLD_OWNER, line, data);
    watch_line = line;
    flip_bit = $urandom_range(DB_ROW_W - 1);
    ram[1][line][flip_bit] = !ram[1][line][flip_bit];
    new_data = {8{$urandom()}};
    ce_before = ce_seen;

    send_line(OLD_OWNER, line, 1'b0);
    repeat (offset) @(negedge clk);
    watch_writes.delete();
    if (!by_free) begin
      send_beat(beat_flit(1, OLD_OWNER, 1'b1, new_data));
    end else begin
      free_cycle = cycle;
      free_line(line);
      retaken = 1'b0;
      for (int i = 0; i < CASE_CYCLES && !retaken; i++) begin
        if (take_line[0] == line && free_count != '0) begin
          take(NEW_OWNER, line);
          retaken = 1'b1;
        end else begin
          @(negedge clk);
        end
      end
      expect_true(retaken, $sformatf("offset %0d: line %0d was not offered again", offset, line));
      repeat (4) @(negedge clk);
      while (watch_writes.size() != 0 && watch_writes[0] <= free_cycle)
      void'(watch_writes.pop_front());
      expect_true(watch_writes.size() == 0, $sformatf(
                  "offset %0d: row of a freed line written in cycle %0d, freed in cycle %0d",
                  offset,
                  watch_writes.size() ? watch_writes[0] : 0,
                  free_cycle
                  ));
      send_beat(beat_flit(1, NEW_OWNER, 1'b1, new_data));
    end
    repeat (20) @(negedge clk);
    expect_true(
        row_data(ram[1][line]) == new_data, $sformatf(
        "%s at offset %0d: row does not hold the new data", by_free ? "free" : "rewrite", offset));
    expect_true(ce_seen == ce_before + 1, $sformatf(
                "%s at offset %0d: %0d corrections counted",
                by_free ? "free" : "rewrite",
                offset,
                ce_seen - ce_before
                ));

    // The new data reads back clean
    ce_before = ce_seen;
    send_line(by_free ? NEW_OWNER : OLD_OWNER, line, 1'b1);
    repeat (8) @(negedge clk);
    expect_true(flits.size() == 2 && flits[1].data == new_data && flits[1].poison == '0, $sformatf(
                "%s at offset %0d: new data sent wrong", by_free ? "free" : "rewrite", offset));
    expect_true(
        ce_seen == ce_before, $sformatf(
        "%s at offset %0d: new data counted as corrected", by_free ? "free" : "rewrite", offset));
    repeat (3) @(negedge clk);
  endtask

  // A second flip in the granule of a waiting row, before the write-back
  // reads it, leaves the row uncorrectable. It is never written back, and the
  // next read poisons the granule and logs the error without counting again.
  task automatic double_case();
    db_line_t line;
    beat_data_t [1:0] data;
    logic [DB_ROW_W-1:0] bad_row;
    int granule;
    int first_bit;
    int second_bit;
    int writes_before;
    int ce_before;
    int errors_before;

    fill_line(OLD_OWNER, line, data);
    granule   = $urandom_range(GRANS_PER_BEAT - 1);
    first_bit = granule * GRAN_ECC_W + $urandom_range(GRAN_W - 1);
    do
      second_bit = granule * GRAN_ECC_W + $urandom_range(GRAN_W - 1);
    while (second_bit == first_bit);
    ram[0][line][first_bit] = !ram[0][line][first_bit];
    writes_before = ram_writes[0][line];
    ce_before = ce_seen;

    send_line(OLD_OWNER, line, 1'b0);
    ram[0][line][second_bit] = !ram[0][line][second_bit];
    bad_row = ram[0][line];
    repeat (20) @(negedge clk);
    expect_true(ram_writes[0][line] == writes_before && ram[0][line] == bad_row, $sformatf(
                "granule %0d bits %0d and %0d: uncorrectable row written back",
                granule,
                first_bit,
                second_bit
                ));
    expect_true(ce_seen == ce_before + 1, $sformatf(
                "granule %0d: %0d corrections counted", granule, ce_seen - ce_before));

    ce_before = ce_seen;
    errors_before = err_count;
    send_line(OLD_OWNER, line, 1'b1);
    repeat (10) @(negedge clk);
    expect_true(flits.size() == 2 && flits[0].poison[granule] && flits[0].resp_err == RESP_ERR_DERR,
                $sformatf("granule %0d: uncorrectable granule not poisoned", granule));
    expect_true(err_count == errors_before + 1, $sformatf(
                "granule %0d: %0d errors logged", granule, err_count - errors_before));
    expect_true(ce_seen == ce_before, $sformatf("granule %0d: row counted again", granule));
    repeat (3) @(negedge clk);
  endtask

  function automatic dat_flit_t snoop_flit(input node_id_t src, input owner_t owner,
                                           input logic beat, input beat_data_t data);
    dat_flit_t f;
    f = beat_flit(2, owner, beat, data);
    f.src_id = src;
    f.resp = RESP_I_PD;
    return f;
  endfunction

  // A refused snoop beat over a partly written beat reads the row for nothing
  // and is written nowhere, and the legal answer that follows fills the bytes
  // that the writer left
  task automatic refused_case(input logic refused_beat);
    db_line_t line;
    beat_data_t write_data;
    beat_data_t bad_data;
    beat_data_t [1:0] snoop_data;
    beat_data_t want;
    dat_flit_t f;

    take(PAIR_OWNER, line);
    write_data = {8{$urandom()}};
    bad_data = {8{32'h0bad_da7a}};
    snoop_data[0] = {8{$urandom()}};
    snoop_data[1] = {8{$urandom()}};
    evt_log.delete();

    f = beat_flit(1, PAIR_OWNER, refused_beat, write_data);
    f.be = {16'h0000, 16'hffff};
    send_beat(f);
    repeat (4) @(negedge clk);
    send_beat(snoop_flit(REFUSED_NODE, PAIR_OWNER, refused_beat, bad_data));
    send_beat(snoop_flit(LEGAL_NODE, PAIR_OWNER, 1'b1, snoop_data[1]));
    send_beat(snoop_flit(LEGAL_NODE, PAIR_OWNER, 1'b0, snoop_data[0]));
    repeat (6) @(negedge clk);

    for (int b = 0; b < 2; b++) begin
      want = snoop_data[b];
      if (b == int'(refused_beat)) want[127:0] = write_data[127:0];
      expect_true(
          row_data(ram[b][line]) == want, $sformatf(
          "refused beat %0d: beat %0d of the line holds %h", refused_beat, b, row_data(ram[b][line])
          ));
    end
    expect_true(evt_log.size() == 4, $sformatf(
                "refused beat %0d: %0d events", refused_beat, evt_log.size()));
    if (evt_log.size() == 4) begin
      expect_true(evt_log[1].sunk && !evt_log[2].sunk && !evt_log[3].sunk, $sformatf(
                  "refused beat %0d: snoop beats sunk %0d %0d %0d",
                  refused_beat,
                  evt_log[1].sunk,
                  evt_log[2].sunk,
                  evt_log[3].sunk
                  ));
      expect_true(!evt_log[1].last && !evt_log[2].last && !evt_log[3].last, $sformatf(
                  "refused beat %0d: snoop beats marked last %0d %0d %0d",
                  refused_beat,
                  evt_log[1].last,
                  evt_log[2].last,
                  evt_log[3].last
                  ));
    end
    free_line(line);
    repeat (3) @(negedge clk);
  endtask

  // Write data and memory data of one owner interleave with snoop data,
  // refused and kept, and each class is marked last on its own second beat.
  // Beats to an owner with no line are sunk and still paired.
  task automatic pairing_case();
    db_line_t line;
    dat_flit_t order[$];
    bit want_last[$];
    bit want_sunk[$];
    bit ok;

    take(PAIR_OWNER, line);
    order = '{
        beat_flit(0, PAIR_OWNER, 1'b1, {8{$urandom()}}),
        beat_flit(1, PAIR_OWNER, 1'b0, {8{$urandom()}}),
        snoop_flit(REFUSED_NODE, PAIR_OWNER, 1'b0, {8{$urandom()}}),
        beat_flit(0, PAIR_OWNER, 1'b0, {8{$urandom()}}),
        snoop_flit(LEGAL_NODE, PAIR_OWNER, 1'b1, {8{$urandom()}}),
        beat_flit(1, PAIR_OWNER, 1'b1, {8{$urandom()}}),
        beat_flit(1, LINELESS_OWNER, 1'b0, {8{$urandom()}}),
        snoop_flit(LEGAL_NODE, LINELESS_OWNER, 1'b0, {8{$urandom()}}),
        beat_flit(1, LINELESS_OWNER, 1'b1, {8{$urandom()}})
    };
    want_last = '{0, 0, 0, 1, 0, 1, 0, 0, 1};
    want_sunk = '{0, 0, 1, 0, 0, 0, 1, 1, 1};
    evt_log.delete();
    foreach (order[i]) send_beat(order[i]);
    repeat (6) @(negedge clk);

    ok = (evt_log.size() == order.size());
    foreach (evt_log[i]) begin
      if (i < want_last.size() && (evt_log[i].last != want_last[i] ||
                                   evt_log[i].sunk != want_sunk[i])) begin
        ok = 1'b0;
      end
    end
    expect_true(ok, $sformatf("pairing: %0d events, last and sunk %p", evt_log.size(), evt_log));
    free_line(line);
    repeat (3) @(negedge clk);
  endtask

  initial begin
    bit written;
    string pattern;
    errors = 0;
    checks = 0;
    cycle  = 0;
    dut_idle();
    watch_line = '0;
    ce_seen = 0;
    err_count = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display(
        "tb_databuf: late beats from %0d to %0d cycles around the free, line taken again at once",
        FIRST_OFFSET, LAST_OFFSET);
    for (int msg_class = 0; msg_class < CLASSES; msg_class++) begin
      for (int by_vb = 0; by_vb < 2; by_vb++) begin
        pattern = "";
        for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
          late_case(msg_class, offset, by_vb[0], written);
          pattern = {pattern, written ? "W" : "-"};
        end
        $display("tb_databuf: class %0d, %s free: beats written by offset %s", msg_class,
                 by_vb ? "victim" : "tracker", pattern);
      end
    end

    $display("tb_databuf: single flips in a sent line, kept, released, and freed at once");
    fix_written = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int i = 0; i < 12; i++) begin
        fix_case(kind, $urandom_range(DB_ROW_W - 1));
      end
    end
    $display("tb_databuf: %0d rows written back, %0d corrections counted", fix_written, ce_seen);

    $display("tb_databuf: corrected rows of one bank waiting together behind inbound writes");
    for (int rows = 1; rows <= 6; rows++) many_case(rows);

    $display("tb_databuf: a flipped row read several times before its write-back");
    for (int reads = 2; reads <= 4; reads++) begin
      reread_case(reads, 1'b0);
      reread_case(reads, 1'b1);
    end

    $display(
        "tb_databuf: a rewrite or a free racing the write-back, 0 to %0d cycles after the read",
        RACE_OFFSETS - 1);
    for (int by_free = 0; by_free < 2; by_free++) begin
      for (int offset = 0; offset < RACE_OFFSETS; offset++) race_case(by_free[0], offset);
    end

    $display("tb_databuf: a second flip that only the re-read before the write-back finds");
    for (int word = 1; word < GRANS_PER_BEAT; word++) begin
      for (int i = 0; i < 3; i++) reread_new_flip_case(word);
    end

    $display("tb_databuf: a second flip in a row waiting for its write-back");
    for (int i = 0; i < 8; i++) double_case();

    $display("tb_databuf: refused snoop data over a partly written beat");
    refused_node  = REFUSED_NODE;
    refuse_enable = 1'b1;
    refused_case(1'b0);
    refused_case(1'b1);

    $display("tb_databuf: write data, memory data and snoop data of one owner interleaved");
    pairing_case();

    if (errors == 0) begin
      $display("tb_databuf: PASS, %0d checks", checks);
    end else begin
      $error("tb_databuf: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
