// Round-robin arbiter against an order model

module tb_arb #(
    parameter int N      = 4,
    parameter int CYCLES = 4000
) (
    input  logic i_clk,
    output logic o_done
);

  import tb_pkg::*;

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic             valid;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  ehn_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_advance  (advance),
      .o_valid    (valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  initial begin
    int last;
    int expected;
    int waited[N];
    int worst_wait;
    int taken;
    int granted;
    int req_percent;
    int advance_percent;
    logic [N-1:0] expected_grant;

    o_done = 1'b0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    last = N - 1;
    worst_wait = 0;
    taken = 0;
    granted = -1;
    req_percent = 30;
    advance_percent = 50;
    foreach (waited[i]) waited[i] = 0;

    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // Drop the request granted in the last cycle
      if (granted >= 0) req[granted] = 1'b0;
      granted = -1;

      // Change the load every few hundred cycles
      if (cycle % 250 == 0) begin
        req_percent = (cycle % 1000 == 0) ? 100 : 5 + 25 * $urandom_range(3);
        advance_percent = 30 + 30 * $urandom_range(2);
      end

      // Reset in mid-traffic, which restarts the search at requester 0
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        last  = N - 1;
        foreach (waited[i]) waited[i] = 0;
      end else if (cycle == CYCLES / 2 + 2) begin
        rst_n = 1'b1;
      end

      // Raise new requests, which are held until granted
      for (int i = 0; i < N; i++) begin
        if (!req[i] && chance(req_percent)) req[i] = 1'b1;
      end
      advance = chance(advance_percent);
      #1;

      // Expect the first request after the last grant taken
      expected = -1;
      for (int step = 1; step <= N; step++) begin
        if (expected < 0 && req[(last+step)%N]) expected = (last + step) % N;
      end
      expected_grant = (expected < 0) ? '0 : N'(1) << expected;

      if (rst_n) begin
        expect_true(valid == (expected >= 0), $sformatf(
                    "arb %0d: valid %0b, requests %b", N, valid, req));
        expect_true(grant == expected_grant, $sformatf(
                    "arb %0d: grant %b, expected %b for requests %b", N, grant, expected_grant, req
                    ));
        if (expected >= 0) begin
          expect_true(grant_idx == IDX_W'(expected), $sformatf(
                      "arb %0d: grant_idx %0d, expected %0d", N, grant_idx, expected));
        end
      end

      // Take the grant and charge every other waiting requester
      if (rst_n && advance && expected >= 0) begin
        for (int i = 0; i < N; i++) begin
          if (i != expected && req[i]) begin
            waited[i]++;
            if (waited[i] > worst_wait) worst_wait = waited[i];
            expect_true(waited[i] <= N - 1, $sformatf(
                        "arb %0d: requester %0d passed over %0d times", N, i, waited[i]));
          end
        end
        waited[expected] = 0;
        last = expected;
        granted = expected;
        taken++;
      end
    end

    $display("arb N=%0d: %0d grants taken, longest wait %0d grants", N, taken, worst_wait);
    o_done = 1'b1;
  end

endmodule
