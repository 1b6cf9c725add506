// Error-record merge against a pending-record model

module tb_err_merge #(
    parameter int N      = 2,
    parameter int CYCLES = 3000
) (
    input  logic i_clk,
    output logic o_done
);

  import tb_pkg::*;
  import ehn_pkg::*;

  logic rst_n;
  logic [N-1:0] valid;
  err_rpt_t [N-1:0] rpt;
  logic out_valid;
  err_rpt_t out_rpt;

  ehn_err_merge #(
      .N(N)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_rpt  (rpt),
      .o_valid(out_valid),
      .o_rpt  (out_rpt)
  );

  // Every report leaves once. A source's first waiting report leaves as it
  // came and each later one carries the latest report of its source. At most
  // 255 reports wait per source.
  localparam int WAIT_MAX = 255;

  initial begin
    int waiting[N];
    err_rpt_t next[N];
    err_rpt_t last[N];
    int reported;
    int emitted;
    int repeats;
    int saturated;
    int percent;

    o_done = 1'b0;
    rst_n = 1'b0;
    valid = '0;
    rpt = '0;
    reported = 0;
    emitted = 0;
    repeats = 0;
    saturated = 0;
    foreach (waiting[s]) waiting[s] = 0;
    repeat (3) @(posedge i_clk);
    @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int first;
      bit left  [N];
      percent = (cycle / 500) % 2 == 0 ? 10 : 60;

      // The lowest source with a waiting report leaves first
      @(negedge i_clk);
      first = -1;
      for (int s = N - 1; s >= 0; s--) if (waiting[s] != 0) first = s;
      expect_true(out_valid == (first >= 0), $sformatf(
                  "merge of %0d: valid %0d with %0d first", N, out_valid, first));
      foreach (left[s]) left[s] = 1'b0;
      if (first >= 0) begin
        expect_true(out_rpt == next[first], $sformatf(
                    "merge of %0d: record of source %0d differs", N, first));
        left[first] = 1'b1;
        emitted++;
      end

      // New reports
      for (int s = 0; s < N; s++) begin
        valid[s] = chance(percent);
        rpt[s].sev = err_sev_e'($urandom_range(2));
        rpt[s].addr = addr_t'({$urandom(), $urandom()});
        rpt[s].info = $urandom();
        if (valid[s]) reported++;
        if (valid[s] && waiting[s] != 0 && !left[s]) repeats++;

        // The next report to leave: a new first, or the latest after a departure
        if (valid[s] && (waiting[s] == 0 || (left[s] && waiting[s] == 1))) begin
          next[s] = rpt[s];
        end else if (left[s] && waiting[s] > 1) begin
          next[s] = valid[s] ? rpt[s] : last[s];
        end
        if (valid[s]) last[s] = rpt[s];
        waiting[s] = waiting[s] - int'(left[s]) + int'(valid[s]);
        if (waiting[s] > WAIT_MAX) begin
          waiting[s] = WAIT_MAX;
          saturated++;
        end
      end
    end

    // Let every waiting report leave
    @(negedge i_clk);
    valid = '0;
    for (int drain = 0; drain < N * (WAIT_MAX + 1); drain++) begin
      int first;
      first = -1;
      for (int s = N - 1; s >= 0; s--) if (waiting[s] != 0) first = s;
      expect_true(out_valid == (first >= 0), $sformatf(
                  "merge of %0d: valid %0d with %0d first after the reports", N, out_valid, first));
      if (first < 0) break;
      expect_true(out_rpt == next[first], $sformatf(
                  "merge of %0d: record of source %0d differs after the reports", N, first));
      if (waiting[first] > 1) next[first] = last[first];
      waiting[first]--;
      emitted++;
      @(negedge i_clk);
    end
    expect_true(!out_valid, $sformatf("merge of %0d: reports still waiting", N));
    expect_true(emitted + saturated == reported && (N == 1 || repeats > 0), $sformatf(
                "merge of %0d: %0d reports, %0d emitted, %0d lost to saturation",
                N,
                reported,
                emitted,
                saturated
                ));
    $display("tb_err_merge: %0d sources, %0d reports, %0d emitted, %0d repeats, %0d saturated", N,
             reported, emitted, repeats, saturated);
    o_done = 1'b1;
  end

endmodule
