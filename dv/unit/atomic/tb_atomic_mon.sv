// Exclusive monitor unit testbench

module tb_atomic_mon;

  import ehn_pkg::*;
  import tb_atomic_ref::*;

  localparam int RANDOM_OPS = 40000;
  localparam int LINES = 4;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;
  int   issued;
  int   issue_pct;
  int   passes;
  int   failures;
  int   paired_stores;
  int   grants;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Device under test
  logic monitor_valid;
  monitor_req_t monitor_req;
  logic rsp_valid;
  monitor_rsp_t rsp;
  logic alu_valid;
  alu_req_t alu_req;
  logic alu_rsp_valid;
  alu_rsp_t alu_rsp;

  ehn_atomic u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_monitor_valid(monitor_valid),
      .i_monitor      (monitor_req),
      .o_monitor_valid(rsp_valid),
      .o_monitor      (rsp),
      .i_alu_valid    (alu_valid),
      .i_alu          (alu_req),
      .o_alu_valid    (alu_rsp_valid),
      .o_alu          (alu_rsp)
  );

  // Run the proof's properties on a second monitor, driven alike
  ehn_atomic_mon_fv #(
      .SLOTS(MONITOR_SLOTS)
  ) u_proof (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(monitor_valid),
      .i_req  (monitor_req),
      .o_valid(),
      .o_rsp  ()
  );

  // Reference model and the results it expects, in issue order
  monitor_model model;

  typedef struct {
    int due;
    monitor_req_t req;
    monitor_rsp_t rsp;
  } expect_t;

  expect_t expect_q[$];
  monitor_req_t last_req;
  int last_cycle;

  // Lines that differ in one low bit, in the top bit, and in many bits
  line_addr_t lines[LINES];
  int slots[$];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("tb_atomic_mon: ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic string describe(input monitor_req_t r);
    return $sformatf("%s%s slot %0d line %h", r.op.name(), r.grant ? " with grant" : "", r.slot,
                     r.addr);
  endfunction

  always @(posedge clk) cycle++;

  // Compare every output with the model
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
               "%s: got op %s trk %0d exok %b, want trk %0d exok %b",
               describe(
                   e.req
               ),
               rsp.op.name(),
               rsp.trk,
               rsp.exok,
               e.rsp.trk,
               e.rsp.exok
               ));
        end
      end
    end else if (rst_n && expect_q.size() != 0 && cycle > expect_q[0].due) begin
      fail($sformatf("no result for %s", describe(expect_q[0].req)));
      void'(expect_q.pop_front());
    end
  end

  // Drive one request, after idle cycles drawn from the issue rate
  task automatic issue(input monitor_op_e op, input int slot, input line_addr_t addr,
                       input bit grant = 1'b0);
    monitor_req_t r;
    monitor_rsp_t e;
    while ($urandom_range(
        99
    ) >= issue_pct) begin
      monitor_valid = 1'b0;
      @(negedge clk);
    end
    r.op = op;
    r.slot = monitor_slot_t'(slot);
    r.addr = addr;
    r.trk = trk_id_t'($urandom());
    r.grant = grant;
    e.op = op;
    e.trk = r.trk;
    e.exok = model.apply(op, slot, addr, grant);
    if (op == MONITOR_UNIQUE_GRANT || grant) grants++;
    if (op == MONITOR_EXCL_STORE) begin
      if (e.exok) passes++;
      else failures++;
      if (last_cycle == cycle - 1 && last_req.op == op && last_req.addr == addr) begin
        paired_stores++;
      end
    end
    monitor_valid = 1'b1;
    monitor_req   = r;
    expect_q.push_back('{due: cycle + MONITOR_LATENCY, req: r, rsp: e});
    last_req   = r;
    last_cycle = cycle;
    issued++;
    @(negedge clk);
    monitor_valid = 1'b0;
  endtask

  // Expect an exclusive store's outcome, as the model has it
  task automatic store_expect(input int slot, input line_addr_t addr, input bit exok,
                              input string what);
    checks++;
    if (model.holds(slot, addr) != exok) fail($sformatf("model disagrees with the case: %s", what));
    issue(MONITOR_EXCL_STORE, slot, addr);
  endtask

  task automatic drain();
    monitor_valid = 1'b0;
    while (expect_q.size() != 0) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic apply_reset();
    monitor_valid = 1'b0;
    rst_n <= 1'b0;
    @(negedge clk);
    expect_q.delete();
    model.reset();
    repeat (2) @(negedge clk);
    checks++;
    if (rsp_valid) fail("result during reset");
    rst_n <= 1'b1;
  endtask

  // Test sequence
  initial begin
    model = new();
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    issued = 0;
    issue_pct = 100;
    passes = 0;
    failures = 0;
    paired_stores = 0;
    grants = 0;
    last_cycle = -10;
    last_req = '0;
    monitor_valid = 1'b0;
    monitor_req = '0;
    alu_valid = 1'b0;
    alu_req = '0;
    lines[0] = line_addr_t'(42'h0_1234_5678);
    lines[1] = lines[0] ^ line_addr_t'(1);
    lines[2] = lines[0] ^ (line_addr_t'(1) << (LINE_ADDR_W - 1));
    lines[3] = ~lines[0];
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Every slot fails after reset, and the failure arms it
    $display("tb_atomic_mon: every slot after reset");
    for (int s = 0; s < MONITOR_SLOTS; s++)
    store_expect(s, lines[0], 1'b0, "first store after reset");
    store_expect(17, lines[0], 1'b1, "retry after a failed store");
    for (int s = 0; s < MONITOR_SLOTS; s++)
    store_expect(s, lines[0], s == 17, "store after a pass");
    drain();

    // Two exclusive stores to one line in consecutive cycles
    $display("tb_atomic_mon: exclusive stores in consecutive cycles");
    issue(MONITOR_EXCL_READ, 3, lines[1]);
    issue(MONITOR_EXCL_READ, 40, lines[1]);
    store_expect(3, lines[1], 1'b1, "first of two stores");
    store_expect(40, lines[1], 1'b0, "second of two stores");
    store_expect(40, lines[1], 1'b1, "retry of the second store");
    store_expect(3, lines[1], 1'b0, "first store again");
    drain();

    // A failed store re-arms its slot, and another store disarms it
    $display("tb_atomic_mon: failed stores re-arm their slot");
    store_expect(9, lines[2], 1'b0, "store without a read");
    issue(MONITOR_CLEAR, 9, lines[2]);
    store_expect(9, lines[2], 1'b0, "retry after a plain store");
    issue(MONITOR_EXCL_READ, 10, lines[2]);
    store_expect(9, lines[2], 1'b1, "retry after a read by another slot");
    store_expect(10, lines[2], 1'b0, "other slot after the pass");
    drain();

    // A slot moved to another line leaves the old line's holders alone
    $display("tb_atomic_mon: slot moved to another line");
    issue(MONITOR_EXCL_READ, 20, lines[0]);
    issue(MONITOR_EXCL_READ, 21, lines[0]);
    issue(MONITOR_EXCL_READ, 20, lines[3]);
    issue(MONITOR_CLEAR, 63, lines[0]);
    store_expect(20, lines[3], 1'b1, "moved slot on its new line");
    store_expect(21, lines[0], 1'b0, "slot cleared on the old line");
    issue(MONITOR_EXCL_READ, 22, lines[1]);
    issue(MONITOR_EXCL_READ, 23, lines[1]);
    issue(MONITOR_EXCL_READ, 22, lines[0]);
    store_expect(23, lines[1], 1'b1, "slot left behind on the old line");
    store_expect(22, lines[0], 1'b1, "moved slot after the old line was stored");
    drain();

    // A read that grants unique ownership empties every other slot holding the line
    $display("tb_atomic_mon: unique grants by reads");
    issue(MONITOR_EXCL_READ, 5, lines[0]);
    issue(MONITOR_EXCL_READ, 6, lines[0]);
    issue(MONITOR_EXCL_READ, 7, lines[1]);
    issue(MONITOR_UNIQUE_GRANT, 6, lines[0]);
    issue(MONITOR_UNIQUE_GRANT, 8, lines[1]);
    store_expect(5, lines[0], 1'b0, "other slot after a grant");
    store_expect(7, lines[1], 1'b0, "slot emptied by a grant to a slot without the line");
    store_expect(6, lines[0], 1'b1, "granted slot keeps its line");
    store_expect(8, lines[1], 1'b0, "grant does not set the requester's slot");
    issue(MONITOR_EXCL_READ, 10, lines[2]);
    issue(MONITOR_EXCL_READ, 11, lines[2], 1'b1);
    store_expect(10, lines[2], 1'b0, "other slot after an exclusive read with a grant");
    store_expect(11, lines[2], 1'b1, "exclusive read with a grant sets its slot");
    issue(MONITOR_EXCL_READ, 12, lines[3]);
    issue(MONITOR_EXCL_READ, 13, lines[0]);
    issue(MONITOR_UNIQUE_GRANT, 12, lines[0]);
    store_expect(12, lines[3], 1'b1, "grant leaves the requester's slot on its own line");
    store_expect(13, lines[0], 1'b0, "slot emptied by a grant to a slot on another line");
    drain();

    // Random traffic over few lines and slots, back to back and with gaps
    $display("tb_atomic_mon: %0d random requests", RANDOM_OPS);
    for (int i = 0; i < RANDOM_OPS; i++) begin
      int weight;
      monitor_op_e op;
      if (i % 1000 == 0) begin
        int count;
        issue_pct = ((i / 1000) % 3 == 0) ? 50 : 100;
        count = ((i / 1000) % 5 == 4) ? MONITOR_SLOTS : $urandom_range(2, 6);
        slots.delete();
        for (int k = 0; k < count; k++)
        slots.push_back((count == MONITOR_SLOTS) ? k : $urandom_range(63));
      end
      weight = $urandom_range(99);
      if (weight < 35) op = MONITOR_EXCL_READ;
      else if (weight < 80) op = MONITOR_EXCL_STORE;
      else if (weight < 90) op = MONITOR_CLEAR;
      else op = MONITOR_UNIQUE_GRANT;
      issue(op, slots[$urandom_range(slots.size()-1)], lines[$urandom_range(LINES-1)],
            op == MONITOR_EXCL_READ && $urandom_range(3) == 0);
    end
    drain();

    // Reset with requests in flight clears every slot
    $display("tb_atomic_mon: reset under traffic");
    issue_pct = 100;
    for (int s = 0; s < 8; s++) issue(MONITOR_EXCL_READ, s, lines[0]);
    apply_reset();
    store_expect(0, lines[0], 1'b0, "store in the first cycle after reset");
    for (int s = 1; s < 8; s++) store_expect(s, lines[0], 1'b0, "store after reset");
    drain();

    checks++;
    if (passes == 0 || failures == 0 || paired_stores == 0 || grants == 0) begin
      fail($sformatf(
           "outcomes missed: %0d passes, %0d failures, %0d paired stores, %0d grants",
           passes,
           failures,
           paired_stores,
           grants
           ));
    end
    $display("tb_atomic_mon: %0d exclusive stores passed, %0d failed, %0d in consecutive pairs",
             passes, failures, paired_stores);
    $display("tb_atomic_mon: %0d unique grants", grants);
    $display("tb_atomic_mon: %0d requests, %0d checks, %0d errors", issued, checks, errors);
    if (errors != 0) $fatal(1, "tb_atomic_mon: failed");
    $display("tb_atomic_mon: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #20ms;
    $fatal(1, "tb_atomic_mon: timed out");
  end

endmodule
