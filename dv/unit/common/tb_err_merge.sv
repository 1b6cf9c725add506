// Error-record merge against a pending-record model

module tb_err_merge #(
    parameter int N      = 2,
    parameter int CYCLES = 3000,
    parameter int HOT_CYCLES = 300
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
  // 255 reports wait per source. Waiting sources are served in turn, starting
  // after the last one served, so none waits more than N - 1 cycles.
  localparam int WAIT_MAX = 255;

  // Pick the first waiting source at or after the turn, or -1
  function automatic int pick(input int waiting[N], input int turn);
    for (int step = 0; step < N; step++) begin
      if (waiting[(turn+step)%N] != 0) return (turn + step) % N;
    end
    return -1;
  endfunction

  initial begin
    int waiting[N];
    err_rpt_t next[N];
    err_rpt_t last[N];
    int reported;
    int emitted;
    int repeats;
    int saturated;
    int percent;
    int turn;
    int held[N];
    int longest;

    o_done = 1'b0;
    rst_n = 1'b0;
    valid = '0;
    rpt = '0;
    reported = 0;
    emitted = 0;
    repeats = 0;
    saturated = 0;
    turn = 0;
    longest = 0;
    foreach (waiting[s]) waiting[s] = 0;
    foreach (held[s]) held[s] = 0;
    repeat (3) @(posedge i_clk);
    @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int first;
      bit left  [N];
      bit hot;
      int served;
      hot = (cycle >= CYCLES - HOT_CYCLES);
      percent = ((cycle / 500) % 2 == 0 || hot) ? 10 : 60;

      // The first waiting source in turn leaves. Each report names its source
      // in the top bits of its detail, so that a wait is charged to the source
      // that the merge really served.
      @(negedge i_clk);
      first = pick(waiting, turn);
      served = out_valid ? int'(out_rpt.info[31:28]) : -1;
      expect_true(out_valid == (first >= 0), $sformatf(
                  "merge of %0d: valid %0d with %0d first", N, out_valid, first));
      expect_true(served == first, $sformatf(
                  "merge of %0d: source %0d served where %0d was in turn", N, served, first));
      foreach (left[s]) left[s] = 1'b0;
      if (served >= 0 && served < N && waiting[served] != 0) begin
        expect_true(out_rpt == next[served], $sformatf(
                    "merge of %0d: record of source %0d differs", N, served));
        left[served] = 1'b1;
        turn = (served + 1) % N;
        emitted++;
      end

      // Count the cycles each source has waited without leaving
      for (int s = 0; s < N; s++) begin
        held[s] = (waiting[s] != 0 && !left[s]) ? held[s] + 1 : 0;
        if (held[s] > longest) longest = held[s];
        expect_true(held[s] < N, $sformatf(
                    "merge of %0d: source %0d waited %0d cycles", N, s, held[s]));
      end

      // Draw new reports, with source 0 reporting every cycle in the last phase
      for (int s = 0; s < N; s++) begin
        valid[s] = (hot && s == 0) ? 1'b1 : chance(percent);
        rpt[s].sev = err_sev_e'($urandom_range(2));
        rpt[s].addr = addr_t'({$urandom(), $urandom()});
        rpt[s].info = {4'(s), 28'($urandom())};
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
      first = pick(waiting, turn);
      expect_true(out_valid == (first >= 0), $sformatf(
                  "merge of %0d: valid %0d with %0d first after the reports", N, out_valid, first));
      if (first < 0) break;
      expect_true(out_rpt == next[first], $sformatf(
                  "merge of %0d: record of source %0d differs after the reports", N, first));
      turn = (first + 1) % N;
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
    $display(
        "tb_err_merge: %0d sources, %0d reports, %0d emitted, %0d repeats, %0d saturated, longest wait %0d cycles",
        N, reported, emitted, repeats, saturated, longest);
    o_done = 1'b1;
  end

endmodule
