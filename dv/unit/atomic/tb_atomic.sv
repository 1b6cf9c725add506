// Atomic ALU unit testbench

module tb_atomic;

  import ehn_pkg::*;
  import tb_atomic_ref::*;

  localparam int RANDOM_OPS = 30000;
  localparam int CORNERS = 8;

  // Clock and reset
  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int checks;
  int issued;
  int issue_pct;
  int ops_of[int];
  int derr_seen;
  int equal_seen;
  int malformed_seen;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  logic alu_valid;
  alu_req_t alu_req;
  logic rsp_valid;
  alu_rsp_t rsp;
  logic monitor_valid;
  monitor_req_t monitor_req;
  logic monitor_rsp_valid;
  monitor_rsp_t monitor_rsp;

  ehn_atomic u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_monitor_valid(monitor_valid),
      .i_monitor      (monitor_req),
      .o_monitor_valid(monitor_rsp_valid),
      .o_monitor      (monitor_rsp),
      .i_alu_valid    (alu_valid),
      .i_alu          (alu_req),
      .o_alu_valid    (rsp_valid),
      .o_alu          (rsp)
  );

  // Results expected, in issue order
  typedef struct {
    int due;
    alu_req_t req;
    alu_rsp_t rsp;
  } expect_t;

  expect_t expect_q[$];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("tb_atomic: ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic string describe(input alu_req_t r);
    return $sformatf("%s op %0d size %0d offset %0d", r.opcode.name(), r.op, r.size, r.offset);
  endfunction

  always @(posedge clk) cycle++;

  // Compare every output with the model, one cycle at a time
  always @(negedge clk) begin
    if (rst_n && rsp_valid) begin
      checks++;
      if (expect_q.size() == 0) begin
        fail("result with no request");
      end else begin
        expect_t e;
        e = expect_q.pop_front();
        if (cycle != e.due) fail($sformatf("result at cycle %0d, due %0d", cycle, e.due));
        if (rsp != e.rsp) begin
          fail($sformatf(
               "%s: got data %h poison %b written %h ret %h ret_poison %b eq %b derr %b bad %b",
               describe(
                   e.req
               ),
               rsp.data,
               rsp.poison,
               rsp.written,
               rsp.ret_data,
               rsp.ret_poison,
               rsp.compare_equal,
               rsp.derr,
               rsp.malformed
               ));
          fail($sformatf(
               "%s: want data %h poison %b written %h ret %h ret_poison %b eq %b derr %b bad %b",
               describe(
                   e.req
               ),
               e.rsp.data,
               e.rsp.poison,
               e.rsp.written,
               e.rsp.ret_data,
               e.rsp.ret_poison,
               e.rsp.compare_equal,
               e.rsp.derr,
               e.rsp.malformed
               ));
        end
        derr_seen += rsp.derr;
        equal_seen += rsp.compare_equal;
        malformed_seen += rsp.malformed;
      end
    end else if (rst_n && expect_q.size() != 0 && cycle > expect_q[0].due) begin
      fail($sformatf("no result for %s", describe(expect_q[0].req)));
      void'(expect_q.pop_front());
    end
  end

  // Drive one request, after idle cycles drawn from the issue rate
  task automatic issue(input alu_req_t r);
    while ($urandom_range(
        99
    ) >= issue_pct) begin
      alu_valid = 1'b0;
      @(negedge clk);
    end
    alu_valid = 1'b1;
    alu_req   = r;
    expect_q.push_back('{due: cycle + ALU_LATENCY, req: r, rsp: alu_model(r)});
    issued++;
    if (ops_of.exists(int'(r.opcode))) ops_of[int'(r.opcode)]++;
    else ops_of[int'(r.opcode)] = 1;
    @(negedge clk);
    alu_valid = 1'b0;
  endtask

  task automatic drain();
    alu_valid = 1'b0;
    while (expect_q.size() != 0) @(negedge clk);
    @(negedge clk);
  endtask

  // Corner and random values of an operand width
  function automatic longint unsigned corner(input int index, input int bytes);
    longint unsigned mask;
    mask = width_mask(bytes);
    case (index)
      0: return 0;
      1: return 1;
      2: return mask;
      3: return mask >> 1;
      4: return (mask >> 1) + 1;
      5: return (mask >> 1) + 2;
      6: return (bytes == 1) ? 64'hfe : (mask >> 8);
      default: return {$urandom(), $urandom()} & mask;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] beat;
    for (int w = 0; w < DATA_W / 32; w++) beat[32*w+:32] = $urandom();
    return beat;
  endfunction

  function automatic logic [DATA_W-1:0] put(input logic [DATA_W-1:0] beat, input int at,
                                            input int bytes, input longint unsigned value);
    for (int k = 0; k < bytes; k++) beat[8*(at+k)+:8] = 8'(value >> (8 * k));
    return beat;
  endfunction

  // A well-formed request with the given old value, operand and swap value
  function automatic alu_req_t make_req(input req_op_e opcode, input atomic_op_e op, input int size,
                                        input int offset, input longint unsigned old_value,
                                        input longint unsigned arg_value,
                                        input longint unsigned swap_value);
    alu_req_t r;
    shape_t   s;
    r = '0;
    r.trk = trk_id_t'($urandom());
    r.opcode = opcode;
    r.op = op;
    r.size = 3'(size);
    r.offset = 5'(offset);
    s = shape_of(opcode, size, offset);
    r.old_data = put(random_beat(), s.target, s.bytes, old_value);
    r.data = put(random_beat(), s.target, s.bytes, arg_value);
    if (opcode == REQ_ATOMIC_COMPARE) r.data = put(r.data, s.swap_at, s.bytes, swap_value);
    r.be = expected_be(s);
    return r;
  endfunction

  // Legal sizes of an opcode
  function automatic int first_size(input req_op_e opcode);
    return (opcode == REQ_ATOMIC_COMPARE) ? 1 : 0;
  endfunction

  // Sweep every opcode, operation, size and aligned offset
  task automatic sweep();
    req_op_e opcodes[4] = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    foreach (opcodes[n]) begin
      req_op_e opcode;
      int ops;
      opcode = opcodes[n];
      ops = (opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD}) ? 8 : 1;
      $display("tb_atomic: sweep %s", opcode.name());
      for (int o = 0; o < ops; o++) begin
        for (int size = first_size(opcode); size < first_size(opcode) + 4; size++) begin
          int bytes;
          bytes = 1 << (size - first_size(opcode));
          for (int offset = 0; offset < BEAT_BYTES; offset += bytes) begin
            atomic_op_e op;
            op = (ops == 8) ? atomic_op_e'(o) : atomic_op_e'($urandom());

            // Every pair of corner values
            for (int a = 0; a < CORNERS; a++) begin
              for (int b = 0; b < CORNERS; b++) begin
                issue(make_req(
                      opcode,
                      op,
                      size,
                      offset,
                      corner(
                          a, bytes
                      ),
                      corner(
                          b, bytes
                      ),
                      corner(
                          CORNERS - 1, bytes)
                      ));
              end
            end

            // Carries across every byte, equal and unequal compares
            issue(make_req(opcode, op, size, offset, width_mask(bytes) >> 8, 1, 0));
            issue(make_req(opcode, op, size, offset, width_mask(bytes), width_mask(bytes), 5));
            begin
              longint unsigned value;
              value = corner(CORNERS - 1, bytes);
              issue(make_req(opcode, op, size, offset, value, value, corner(CORNERS - 1, bytes)));
              issue(make_req(
                    opcode,
                    op,
                    size,
                    offset,
                    value,
                    value ^ (64'd1 << $urandom_range(
                        8 * bytes - 1
                    )),
                    corner(
                        CORNERS - 1, bytes)
                    ));
            end

            // Poison on each granule of the old beat, then of the request
            for (int g = 0; g < 2 * GRANS_PER_BEAT; g++) begin
              for (int same = 0; same < 2; same++) begin
                alu_req_t r;
                longint unsigned value;
                value = corner(CORNERS - 1, bytes);
                r = make_req(
                    opcode,
                    op,
                    size,
                    offset,
                    value,
                    (same != 0) ? value : corner(
                        CORNERS - 1, bytes
                    ),
                    corner(
                        CORNERS - 1, bytes)
                );
                if (g < GRANS_PER_BEAT) r.old_poison[g] = 1'b1;
                else r.poison[g-GRANS_PER_BEAT] = 1'b1;
                issue(r);
              end
            end
          end
        end
      end
    end
  endtask

  // Random requests, a tenth of them malformed
  function automatic alu_req_t random_req();
    alu_req_t r;
    req_op_e opcode;
    int size;
    int bytes;
    int offset;
    case ($urandom_range(
        3
    ))
      0: opcode = REQ_ATOMIC_STORE;
      1: opcode = REQ_ATOMIC_LOAD;
      2: opcode = REQ_ATOMIC_SWAP;
      default: opcode = REQ_ATOMIC_COMPARE;
    endcase
    size = first_size(opcode) + $urandom_range(3);
    bytes = 1 << (size - first_size(opcode));
    offset = bytes * $urandom_range(BEAT_BYTES / bytes - 1);
    r = make_req(
        opcode,
        atomic_op_e'($urandom()),
        size,
        offset,
        corner(
            $urandom_range(CORNERS - 1), bytes
        ),
        corner(
            $urandom_range(CORNERS - 1), bytes
        ),
        corner(
            CORNERS - 1, bytes)
    );
    if ($urandom_range(3) == 0) r.old_poison = 4'($urandom());
    if ($urandom_range(3) == 0) r.poison = 4'($urandom());
    if ($urandom_range(9) == 0) begin
      case ($urandom_range(
          4
      ))
        0: r.opcode = req_op_e'($urandom_range(0, int'(REQ_STASH_ONCE_SHARED)));
        1: r.size = 3'($urandom());
        2: r.offset = 5'($urandom());
        3: begin
          int flip;
          flip = $urandom_range(BE_W - 1);
          r.be[flip] = !r.be[flip];
        end
        default: r.be = 32'($urandom());
      endcase
    end
    return r;
  endfunction

  // Test sequence
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    issued = 0;
    issue_pct = 100;
    derr_seen = 0;
    equal_seen = 0;
    malformed_seen = 0;
    alu_valid = 1'b0;
    alu_req = '0;
    monitor_valid = 1'b0;
    monitor_req = '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Exhaustive shapes, back to back and with gaps
    issue_pct = 80;
    sweep();
    drain();
    $display("tb_atomic: sweep done, %0d requests, cycle %0d", issued, cycle);

    // Random requests at changing issue rates
    $display("tb_atomic: %0d random requests", RANDOM_OPS);
    for (int i = 0; i < RANDOM_OPS; i++) begin
      if (i % (RANDOM_OPS / 4) == 0) issue_pct = (i % (RANDOM_OPS / 2) == 0) ? 100 : 40;
      issue(random_req());
    end
    drain();

    // Reset with requests in flight, then a request in the first cycle after it
    $display("tb_atomic: reset under traffic");
    issue_pct = 100;
    repeat (3) issue(random_req());
    rst_n <= 1'b0;
    @(negedge clk);
    expect_q.delete();
    @(negedge clk);
    checks++;
    if (rsp_valid) fail("result during reset");
    @(negedge clk);
    rst_n <= 1'b1;
    issue(random_req());
    repeat (ALU_LATENCY + 2) @(negedge clk);
    checks++;
    if (expect_q.size() != 0) fail("no result for the request after reset");

    // Each opcode and every outcome must have been seen
    checks++;
    if (derr_seen == 0 || equal_seen == 0 || malformed_seen == 0) begin
      fail($sformatf(
           "outcomes missed: derr %0d, equal %0d, malformed %0d",
           derr_seen,
           equal_seen,
           malformed_seen
           ));
    end
    begin
      int other;
      other = issued;
      foreach (ops_of[op]) begin
        req_op_e opcode;
        opcode = req_op_e'(op);
        if (opcode >= REQ_ATOMIC_STORE) begin
          $display("tb_atomic: %s %0d requests", opcode.name(), ops_of[op]);
          other -= ops_of[op];
        end
      end
      $display("tb_atomic: other opcodes %0d requests", other);
    end

    $display("tb_atomic: %0d requests, %0d checks, %0d errors", issued, checks, errors);
    if (errors != 0) $fatal(1, "tb_atomic: failed");
    $display("tb_atomic: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $fatal(1, "tb_atomic: timed out");
  end

endmodule
