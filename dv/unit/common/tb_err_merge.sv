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

  initial begin
    bit pending[N];
    err_rpt_t held[N];
    int emitted;
    int dropped;
    int percent;

    o_done = 1'b0;
    rst_n = 1'b0;
    valid = '0;
    rpt = '0;
    emitted = 0;
    dropped = 0;
    foreach (pending[s]) pending[s] = 1'b0;
    repeat (3) @(posedge i_clk);
    @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int first;
      percent = (cycle / 500) % 2 == 0 ? 10 : 60;

      // The lowest pending source leaves first
      @(negedge i_clk);
      first = -1;
      for (int s = N - 1; s >= 0; s--) if (pending[s]) first = s;
      expect_true(out_valid == (first >= 0), $sformatf(
                  "merge of %0d: valid %0d with %0d first", N, out_valid, first));
      if (first >= 0) begin
        expect_true(out_rpt == held[first], $sformatf(
                    "merge of %0d: record of source %0d differs", N, first));
        pending[first] = 1'b0;
        emitted++;
      end

      // New reports; a source whose record still waits keeps the first one
      for (int s = 0; s < N; s++) begin
        valid[s] = chance(percent);
        rpt[s].sev = err_sev_e'($urandom_range(2));
        rpt[s].addr = addr_t'({$urandom(), $urandom()});
        rpt[s].info = $urandom();
        if (valid[s] && pending[s]) dropped++;
        if (valid[s] && !pending[s]) begin
          pending[s] = 1'b1;
          held[s] = rpt[s];
        end
      end
    end
    @(negedge i_clk);
    valid = '0;
    expect_true(emitted > CYCLES / 10 && (N == 1 || dropped > 0), $sformatf(
                "merge of %0d: %0d records emitted, %0d kept back", N, emitted, dropped));
    $display("tb_err_merge: %0d sources, %0d records emitted, %0d repeats dropped", N, emitted,
             dropped);
    o_done = 1'b1;
  end

endmodule
