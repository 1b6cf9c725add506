// Two-level arbiter against an order model

module tb_tracker_arb;

  localparam int N = 64;
  localparam int GROUPS = 8;
  localparam int MEMBERS = N / GROUPS;
  localparam int IDX_W = $clog2(N);
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic valid;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  int checks;
  int errors;

  ehn_tracker_arb #(
      .N     (N),
      .GROUPS(GROUPS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_advance  (advance),
      .o_valid    (valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_tracker_arb: %s", what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Order model: the first requesting group after the last granted group, and in
  // it the first requesting member after the last member granted in that group
  int last_group;
  int last_member[GROUPS];

  function automatic int model_pick(input logic [N-1:0] request);
    int group;
    int member;
    group = -1;
    for (int step = 1; step <= GROUPS && group < 0; step++) begin
      int g;
      g = (last_group + step) % GROUPS;
      for (int m = 0; m < MEMBERS; m++) begin
        if (request[g*MEMBERS+m]) group = g;
      end
    end
    if (group < 0) return -1;
    member = -1;
    for (int step = 1; step <= MEMBERS && member < 0; step++) begin
      int m;
      m = (last_member[group] + step) % MEMBERS;
      if (request[group*MEMBERS+m]) member = m;
    end
    return group * MEMBERS + member;
  endfunction

  function automatic void model_reset();
    last_group = GROUPS - 1;
    foreach (last_member[g]) last_member[g] = MEMBERS - 1;
  endfunction

  initial begin
    int expected;
    int waited[N];
    int worst_wait;
    int taken;
    int granted;
    int req_percent;
    int advance_percent;
    bit full_phase;

    $display("tb_tracker_arb: start, %0d requesters in %0d groups", N, GROUPS);
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    worst_wait = 0;
    taken = 0;
    granted = -1;
    req_percent = 30;
    advance_percent = 50;
    full_phase = 1'b0;
    foreach (waited[i]) waited[i] = 0;
    model_reset();

    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Drop the request granted in the last cycle, except while every requester is held on
      if (granted >= 0 && !full_phase) req[granted] = 1'b0;
      granted = -1;

      // Change the load every few hundred cycles, with one phase of every requester held on
      if (cycle % 500 == 0) begin
        full_phase = (cycle % 5000 == 2500);
        req_percent = (cycle % 2000 == 0) ? 100 : 2 + 10 * $urandom_range(4);
        advance_percent = full_phase ? 100 : 30 + 30 * $urandom_range(2);
        if (full_phase) begin
          $display("tb_tracker_arb: cycle %0d, every requester held on", cycle);
        end else if (cycle % 2500 == 0) begin
          $display("tb_tracker_arb: cycle %0d, %0d grants, longest wait %0d", cycle, taken,
                   worst_wait);
        end
      end

      // Reset in mid-traffic
      if (cycle == CYCLES / 2 + 7) begin
        rst_n = 1'b0;
        model_reset();
        foreach (waited[i]) waited[i] = 0;
      end else if (cycle == CYCLES / 2 + 9) begin
        rst_n = 1'b1;
      end

      // Raise new requests, which are held until granted
      for (int i = 0; i < N; i++) begin
        if (full_phase || (!req[i] && chance(req_percent))) req[i] = 1'b1;
      end
      advance = chance(advance_percent);
      #1;

      expected = model_pick(req);
      if (rst_n) begin
        expect_true(valid == (expected >= 0), $sformatf("valid %0b for requests %h", valid, req));
        expect_true(grant == ((expected < 0) ? '0 : (N'(1) << expected)), $sformatf(
                    "grant %h, expected requester %0d for requests %h", grant, expected, req));
        if (expected >= 0) begin
          expect_true(grant_idx == IDX_W'(expected), $sformatf(
                      "grant index %0d, expected %0d", grant_idx, expected));
        end
      end

      // Take the grant and charge every other waiting requester
      if (rst_n && advance && expected >= 0) begin
        for (int i = 0; i < N; i++) begin
          if (i != expected && req[i]) begin
            waited[i]++;
            if (waited[i] > worst_wait) worst_wait = waited[i];
            expect_true(waited[i] <= N - 1, $sformatf(
                        "requester %0d passed over %0d times", i, waited[i]));
          end
        end
        waited[expected] = 0;
        last_group = expected / MEMBERS;
        last_member[last_group] = expected % MEMBERS;
        granted = expected;
        taken++;
      end
    end

    $display("tb_tracker_arb: %0d grants taken, longest wait %0d grants (bound %0d)", taken,
             worst_wait, N - 1);
    expect_true(worst_wait >= N / 2, "the load reached long waits");
    $display("tb_tracker_arb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_tracker_arb: FAIL");
    $display("tb_tracker_arb: PASS");
    $finish;
  end

endmodule
