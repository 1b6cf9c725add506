// Error-record merge

module ehn_err_merge
  import ehn_pkg::*;
#(
    parameter int N = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N-1:0] i_valid,
    input err_rpt_t [N-1:0] i_rpt,
    output logic o_valid,
    output err_rpt_t o_rpt
);

  // Reports waiting per source. The count saturates at 255, as the record's
  // overflow count does.
  localparam int WAIT_W = 8;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  // Count the reports that wait in each source and emit one report a cycle,
  // taking the waiting sources in turn. A source's first report leaves as it
  // came, and every report after it leaves as a pulse of its own that carries
  // the latest report, so the record's overflow count sees each one.
  logic [N-1:0][WAIT_W-1:0] wait_r;
  logic [N-1:0][WAIT_W-1:0] wait_nxt;
  logic [N-1:0] pend;
  err_rpt_t [N-1:0] next_r;
  err_rpt_t [N-1:0] last_r;
  logic [N-1:0] emit;
  logic emit_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [(N > 1 ? $clog2(N) : 1)-1:0] emit_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < N; s++) begin
      pend[s] = (wait_r[s] != '0);
    end
  end

  // Serve the waiting sources round robin. A source that reports every cycle
  // then holds back no other source for more than one report.
  ehn_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pend),
      .i_advance  (1'b1),
      .o_valid    (emit_valid),
      .o_grant    (emit),
      .o_grant_idx(emit_idx)
  );

  // Step each count, held at its maximum
  always_comb begin
    for (int s = 0; s < N; s++) begin
      wait_nxt[s] = wait_r[s];
      if (i_valid[s] && !emit[s] && wait_r[s] != WAIT_MAX) begin
        wait_nxt[s] = wait_r[s] + 1'b1;
      end else if (emit[s] && !i_valid[s]) begin
        wait_nxt[s] = wait_r[s] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_nxt;
    end
  end

  // Load the report that leaves next, and keep the latest
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N; s++) begin
      if (i_valid[s] && (!pend[s] || (emit[s] && wait_r[s] == WAIT_W'(1)))) begin
        next_r[s] <= i_rpt[s];
      end else if (emit[s] && wait_r[s] != WAIT_W'(1)) begin
        next_r[s] <= i_valid[s] ? i_rpt[s] : last_r[s];
      end
      if (i_valid[s]) begin
        last_r[s] <= i_rpt[s];
      end
    end
  end

  // Drive the emitted record
  always_comb begin
    o_rpt = '0;
    for (int s = 0; s < N; s++) begin
      if (emit[s]) begin
        o_rpt = next_r[s];
      end
    end
  end

  assign o_valid = emit_valid;

  // Assertions
  a_emit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(emit));

  a_emit_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (emit != '0));

  a_emit_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (emit & ~pend) == '0);

`ifndef SYNTHESIS
  // Count the cycles each source waits unserved, which the turn keeps below N
  int unsigned held_r[N];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N; s++) begin
      if (!i_rst_n || !pend[s] || emit[s]) begin
        held_r[s] <= 0;
      end else begin
        held_r[s] <= held_r[s] + 1;
      end
    end
  end

  for (genvar s = 0; s < N; s++) begin : g_bound
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[s] < N)
    else $error("error source %0d waited %0d cycles unserved", s, held_r[s]);
  end
`endif

endmodule
