// Atomic compute in the data buffer

module tb_atomic_databuf;

  import ehn_pkg::*;
  import tb_atomic_ref::*;

  localparam int RANDOM_OPS = 3000;
  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int TIMEOUT = 200;

  typedef logic [GRAN_W-1:0] gran_t;
  typedef logic [DATA_W-1:0] beat_data_t;
  typedef logic [GRANS_PER_BEAT-1:0] gran_mask_t;

  `include "dv/unit/databuf/tb_databuf_dut.svh"

  int errors;
  int checks;

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("tb_atomic_databuf: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // The atomic unit's ALU answers the data buffer
  ehn_atomic u_atomic (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_monitor_valid(1'b0),
      .i_monitor      ('0),
      .o_monitor_valid(),
      .o_monitor      (),
      .i_alu_valid    (alu_req_valid),
      .i_alu          (alu_req),
      .o_alu_valid    (alu_rsp_valid),
      .o_alu          (alu_rsp)
  );

  // Monitors
  int ce_seen;
  int err_seen;
  int done_seen;
  int evt_last_seen;
  alu_done_t last_done;
  dat_flit_t flits[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ce[CE_DB]) ce_seen++;
      if (err_valid) err_seen++;
      if (alu_done_valid) begin
        done_seen++;
        last_done = alu_done;
      end
      if (evt_valid && evt.last) evt_last_seen++;
      if (txdat_valid) flits.push_back(txdat);
    end
  end

  // Stimulus helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic take_pair(input owner_t owner, output db_line_t line, output db_line_t operand);
    while (free_count < 2) @(negedge clk);
    line = take_line[0];
    operand = take_line[1];
    take_valid = 2'b11;
    take_owner = {owner, owner};
    take_operand = 2'b10;
    take_addr = {42'(cycle), 42'(cycle)};
    @(negedge clk);
    take_valid   = '0;
    take_operand = '0;
    @(negedge clk);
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

  // Send a line to the link, to a requester or to memory, and collect its two flits
  task automatic send_line_to(input bit to_memory, input owner_t owner, input db_line_t line,
                              output dat_flit_t beats[2]);
    int waited;
    db_send_t s;
    flits.delete();
    s = '0;
    s.tag = owner;
    s.line = line;
    s.opcode = to_memory ? DAT_NON_COPY_BACK_WR_DATA : DAT_COMP_DATA;
    tsend = s;
    msend = s;
    tsend_valid = !to_memory;
    msend_valid = to_memory;
    #1;
    while (!(to_memory ? msend_ready : tsend_ready)) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    tsend_valid = 1'b0;
    msend_valid = 1'b0;
    waited = 0;
    while (flits.size() < 2 && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    expect_true(flits.size() == 2, $sformatf("line %0d sent %0d flits", line, flits.size()));
    for (int b = 0; b < 2; b++) beats[b] = (flits.size() > b) ? flits[b] : '0;
  endtask

  task automatic send_line(input owner_t owner, input db_line_t line, output dat_flit_t beats[2]);
    send_line_to(1'b0, owner, line, beats);
  endtask

  task automatic slc_read(input db_line_t line);
    slc_rd_valid = 1'b1;
    slc_rd_line  = line;
    #1;
    while (!slc_rd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    slc_rd_valid = 1'b0;
    // The read data follows two cycles after the grant
    @(negedge clk);
    #1;
  endtask

  // Granules with at least one byte enabled
  function automatic gran_mask_t touched(input logic [BE_W-1:0] be);
    gran_mask_t m;
    for (int g = 0; g < GRANS_PER_BEAT; g++) m[g] = (be[8*g+:8] != '0);
    return m;
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t beat;
    for (int w = 0; w < DATA_W / 32; w++) beat[32*w+:32] = $urandom();
    return beat;
  endfunction

  function automatic beat_data_t put_value(input beat_data_t beat, input int at, input int bytes,
                                           input longint unsigned value);
    for (int k = 0; k < bytes; k++) beat[8*(at+k)+:8] = 8'(value >> (8 * k));
    return beat;
  endfunction

  function automatic beat_data_t masked(input beat_data_t beat, input logic [BE_W-1:0] be);
    for (int k = 0; k < BE_W; k++) if (!be[k]) beat[8*k+:8] = 8'h00;
    return beat;
  endfunction

  // Expected data, with the poisoned granules taken from what was seen
  function automatic beat_data_t same_good(input beat_data_t seen, input beat_data_t want,
                                           input gran_mask_t poison);
    for (int g = 0; g < GRANS_PER_BEAT; g++)
    if (poison[g]) want[GRAN_W*g+:GRAN_W] = seen[GRAN_W*g+:GRAN_W];
    return want;
  endfunction

  // One atomic request as the tag pipe and the requester would present it
  typedef struct {
    req_op_e opcode;
    atomic_op_e op;
    int size;
    int offset;
    logic [BE_W-1:0] be;
    beat_data_t operand;
    gran_mask_t operand_poison;
    beat_data_t old_beats[2];
    gran_mask_t old_poison[2];
    bit old_derr;
    bit fenced;
  } case_t;

  function automatic case_t random_case(input bit allow_malformed);
    case_t c;
    shape_t s;
    int bytes;
    case ($urandom_range(
        3
    ))
      0: c.opcode = REQ_ATOMIC_STORE;
      1: c.opcode = REQ_ATOMIC_LOAD;
      2: c.opcode = REQ_ATOMIC_SWAP;
      default: c.opcode = REQ_ATOMIC_COMPARE;
    endcase
    c.op = atomic_op_e'($urandom());
    c.size = (c.opcode == REQ_ATOMIC_COMPARE) ? 1 + $urandom_range(3) : $urandom_range(3);
    bytes = (c.opcode == REQ_ATOMIC_COMPARE) ? (1 << (c.size - 1)) : (1 << c.size);
    c.offset = bytes * $urandom_range(64 / bytes - 1);
    s = shape_of(c.opcode, c.size, c.offset % 32);
    c.be = expected_be(s);
    c.operand = random_beat();
    for (int b = 0; b < 2; b++) begin
      c.old_beats[b]  = random_beat();
      c.old_poison[b] = '0;
    end

    // Make equal compares and small values common
    if ($urandom_range(2) == 0) begin
      longint unsigned v;
      v = read_value(c.old_beats[c.offset/32], s.target, s.bytes);
      c.operand = put_value(c.operand, s.target, s.bytes, v);
    end
    if ($urandom_range(3) == 0) c.operand_poison = gran_mask_t'($urandom());
    else c.operand_poison = '0;
    if ($urandom_range(3) == 0) c.old_poison[c.offset/32] = gran_mask_t'($urandom());
    c.old_derr = ($urandom_range(15) == 0);
    c.fenced   = ($urandom_range(15) == 0);

    if (allow_malformed && $urandom_range(9) == 0) begin
      case ($urandom_range(
          2
      ))
        0: c.size = 7;
        1: c.offset = c.offset | 1;
        default: c.be[$urandom_range(BE_W-1)] ^= 1'b1;
      endcase
    end
    return c;
  endfunction

  // The ALU request that the data buffer must form, for the reference model
  function automatic alu_req_t model_req(input case_t c, input trk_id_t trk);
    alu_req_t r;
    int beat;
    beat = c.offset / 32;
    r = '0;
    r.trk = trk;
    r.opcode = c.opcode;
    r.op = c.op;
    r.size = 3'(c.size);
    r.offset = 5'(c.offset % 32);
    r.old_data = c.old_beats[beat];
    r.old_poison = (c.old_derr && c.old_poison[0] == '0 && c.old_poison[1] == '0) ? '1 :
        c.old_poison[beat];

    // Memory data read in a fenced SLC set is taken as poisoned whole
    if (c.fenced) r.old_poison = '1;
    r.data = masked(c.operand, c.be);
    r.be = c.be;
    r.poison = c.operand_poison & touched(c.be);
    return r;
  endfunction

  // Run one atomic through the data buffer and check every row it leaves
  int ops_done;
  int derr_seen;
  int malformed_seen;

  task automatic run_case(input case_t c, input trk_id_t trk, input int flip_old);
    db_line_t line;
    db_line_t operand;
    alu_req_t req;
    alu_rsp_t want;
    dat_flit_t f;
    dat_flit_t got[2];
    int beat;
    int waited;
    int last_before;
    int ce_before;
    int err_before;
    int flip_bit;

    beat = c.offset / 32;
    req  = model_req(c, trk);
    want = alu_model(req);
    take_pair(owner_t'(trk), line, operand);

    // Old line from memory, both beats
    last_before = evt_last_seen;
    for (int b = 0; b < 2; b++) begin
      f = '0;
      f.txn_id = 8'(trk);
      f.opcode = DAT_COMP_DATA;
      f.resp_err = c.old_derr ? RESP_ERR_DERR : RESP_ERR_OK;
      f.data_id = 1'(b);
      f.be = '1;
      f.poison = c.old_poison[b];
      f.data = c.old_beats[b];
      send_beat(f);
    end

    // One operand beat
    f = '0;
    f.txn_id = 8'(trk);
    f.opcode = DAT_NON_COPY_BACK_WR_DATA;
    f.data_id = 1'(beat);
    f.be = c.be;
    f.poison = c.operand_poison;
    f.data = c.operand;
    send_beat(f);
    wait_cycles(4);
    expect_true(
        evt_last_seen == last_before + 2, $sformatf(
        "%0d last beats for a two-beat fill and a one-beat operand", evt_last_seen - last_before));
    expect_true(c.be == '0 || ram[beat][operand][META_LSB+:BE_W] == c.be,
                "operand not in its own line");

    // Correct one flipped bit, or poison a granule with two
    ce_before  = ce_seen;
    err_before = err_seen;
    if (flip_old != 0) begin
      int granule;
      granule  = $urandom_range(GRANS_PER_BEAT - 1);
      flip_bit = $urandom_range(GRAN_W - 1);
      ram[beat][line][granule*GRAN_ECC_W+flip_bit] ^= 1'b1;
      if (flip_old == 2) begin
        ram[beat][line][granule*GRAN_ECC_W+(flip_bit+7)%GRAN_W] ^= 1'b1;
        req.old_poison[granule] = 1'b1;
        want = alu_model(req);
      end
    end

    // Compute
    alu_cmd = '0;
    alu_cmd.trk = trk;
    alu_cmd.opcode = c.opcode;
    alu_cmd.op = c.op;
    alu_cmd.size = 3'(c.size);
    alu_cmd.offset = 6'(c.offset);
    alu_cmd.line = line;
    alu_cmd.operand_line = operand;
    alu_cmd.old_poisoned = c.fenced;
    alu_cmd_valid = 1'b1;
    #1;
    while (!alu_cmd_ready) begin
      @(negedge clk);
      #1;
    end
    done_seen = 0;
    @(negedge clk);
    alu_cmd_valid = 1'b0;
    waited = 0;
    while (done_seen == 0 && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    expect_true(done_seen == 1, "no compute done");
    expect_true(
        last_done.trk == trk && last_done.derr == want.derr &&
                    last_done.malformed == want.malformed,
        $sformatf(
        "%s size %0d offset %0d: done derr %0b malformed %0b, want %0b %0b",
        c.opcode.name(),
        c.size,
        c.offset,
        last_done.derr,
        last_done.malformed,
        want.derr,
        want.malformed
        ));
    derr_seen += want.derr;
    malformed_seen += want.malformed;
    wait_cycles(3);
    if (flip_old == 1)
      expect_true(ce_seen == ce_before + 1, "single flip in the old beat not counted");
    if (flip_old == 2)
      expect_true(err_seen == err_before + 1, "double flip in the old beat not logged");

    // The line carries the new beat, the other beat unchanged. Poisoned
    // granules may hold any data.
    send_line(owner_t'(trk), line, got);
    for (int b = 0; b < 2; b++) begin
      beat_data_t want_data;
      gran_mask_t want_poison;
      want_data   = (b == beat) ? want.data : c.old_beats[b];
      want_poison = (b == beat) ? want.poison : c.old_poison[b];
      want_data   = same_good(got[b].data, want_data, want_poison);
      expect_true(
          got[b].data_id == 1'(b) && got[b].data == want_data && got[b].poison == want_poison,
          $sformatf(
          "%s size %0d offset %0d: line beat %0d poison %b, want %b, data %s",
          c.opcode.name(),
          c.size,
          c.offset,
          b,
          got[b].poison,
          want_poison,
          (got[b].data == want_data) ? "right" : "wrong"
          ));
    end

    // The operand line carries the old value in place and zero elsewhere
    send_line(owner_t'(trk), operand, got);
    for (int b = 0; b < 2; b++) begin
      beat_data_t want_data;
      gran_mask_t want_poison;
      want_data   = (b == beat) ? want.ret_data : '0;
      want_poison = (b == beat) ? want.ret_poison : '0;
      want_data   = same_good(got[b].data, want_data, want_poison);
      expect_true(
          got[b].data == want_data && got[b].poison == want_poison && got[b].be == '1 &&
                      (got[b].resp_err == RESP_ERR_DERR) == (want.ret_poison != '0),
          $sformatf(
          "%s size %0d offset %0d: operand beat %0d poison %b, want %b, data %s",
          c.opcode.name(),
          c.size,
          c.offset,
          b,
          got[b].poison,
          want_poison,
          (got[b].data == want_data) ? "right" : "wrong"
          ));
    end

    free_line(line);
    free_line(operand);
    ops_done++;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    dut_idle();
    ops_done = 0;
    derr_seen = 0;
    malformed_seen = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Data with DERR and no poison bits goes to a requester as it came, and to
    // the SLC and memory poisoned
    begin
      db_line_t line;
      db_line_t operand;
      dat_flit_t f;
      dat_flit_t got[2];
      $display("tb_atomic_databuf: DERR data without poison bits");
      take_pair(owner_t'(3), line, operand);
      for (int b = 0; b < 2; b++) begin
        f = '0;
        f.txn_id = 8'd3;
        f.opcode = (b == 0) ? DAT_COMP_DATA : DAT_SNP_RESP_DATA;
        f.resp_err = RESP_ERR_DERR;
        f.data_id = 1'(b);
        f.be = '1;
        f.data = random_beat();
        send_beat(f);
      end
      wait_cycles(4);
      send_line(owner_t'(3), line, got);
      expect_true(
          got[0].poison == '0 && got[1].poison == '0 && got[0].resp_err == RESP_ERR_DERR &&
                      got[1].resp_err == RESP_ERR_DERR,
          $sformatf("DERR line sent to a requester with poison %b %b", got[0].poison, got[1].poison
          ));
      slc_read(line);
      expect_true(slc_rd_data.poison == '1, $sformatf(
                  "DERR line read by the SLC with poison %b", slc_rd_data.poison));
      send_line_to(1'b1, owner_t'(3), line, got);
      expect_true(got[0].poison == '1 && got[1].poison == '1, $sformatf(
                  "DERR line sent to memory with poison %b %b", got[0].poison, got[1].poison));
      free_line(line);
      free_line(operand);

      // A DERR line whose sender marked its bad granules keeps that marking
      take_pair(owner_t'(4), line, operand);
      for (int b = 0; b < 2; b++) begin
        f = '0;
        f.txn_id = 8'd4;
        f.opcode = DAT_COMP_DATA;
        f.resp_err = RESP_ERR_DERR;
        f.data_id = 1'(b);
        f.be = '1;
        f.poison = (b == 1) ? 4'b0010 : 4'b0000;
        f.data = random_beat();
        send_beat(f);
      end
      wait_cycles(4);
      slc_read(line);
      expect_true(slc_rd_data.poison == 8'h20, $sformatf(
                  "marked DERR line read by the SLC with poison %b", slc_rd_data.poison));
      send_line_to(1'b1, owner_t'(4), line, got);
      expect_true(got[0].poison == '0 && got[1].poison == 4'b0010, $sformatf(
                  "marked DERR line sent to memory with poison %b %b", got[0].poison, got[1].poison
                  ));
      free_line(line);
      free_line(operand);
    end

    // Every opcode at every aligned offset, then random cases with bit flips
    $display("tb_atomic_databuf: 200 well-formed cases");
    for (int n = 0; n < 200; n++) begin
      run_case(random_case(1'b0), trk_id_t'(n % TRK_ENTRIES), 0);
    end
    $display(
        "tb_atomic_databuf: %0d random cases, a tenth malformed, some with bit flips or fenced",
        RANDOM_OPS);
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int flip;
      flip = ($urandom_range(19) == 0) ? 1 : (($urandom_range(29) == 0) ? 2 : 0);
      run_case(random_case(1'b1), trk_id_t'($urandom_range(TRK_ENTRIES - 1)), flip);
    end

    // Reset in the middle of a compute, then a compute in the first cycle after it
    $display("tb_atomic_databuf: reset during a compute");
    begin
      db_line_t line;
      db_line_t operand;
      take_pair(owner_t'(9), line, operand);
      alu_cmd = '0;
      alu_cmd.trk = 6'd9;
      alu_cmd.opcode = REQ_ATOMIC_STORE;
      alu_cmd.line = line;
      alu_cmd.operand_line = operand;
      alu_cmd_valid = 1'b1;
      @(negedge clk);
      alu_cmd_valid = 1'b0;
      wait_cycles(4);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      done_seen = 0;
      wait_cycles(30);
      expect_true(done_seen == 0, "compute finished across a reset");
      expect_true(idle, "data buffer not idle after reset");
    end
    run_case(random_case(1'b0), 6'd12, 0);

    $display(
        "tb_atomic_databuf: %0d computes, %0d with DERR, %0d malformed, %0d corrections, %0d errors logged",
        ops_done, derr_seen, malformed_seen, ce_seen, err_seen);
    expect_true(derr_seen > 0 && malformed_seen > 0, "DERR or malformed outcome never seen");
    if (errors == 0) begin
      $display("tb_atomic_databuf: PASS, %0d checks", checks);
    end else begin
      $fatal(1, "tb_atomic_databuf: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #100ms;
    $fatal(1, "tb_atomic_databuf: timed out");
  end

endmodule
