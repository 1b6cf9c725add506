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

  // Hold one pending record per source and emit the lowest source first.
  // A source that reports again while its record waits keeps the first one.
  logic [N-1:0] pend_valid_r;
  err_rpt_t [N-1:0] pend_r;
  logic [N-1:0] emit;

  always_comb begin
    emit = '0;
    for (int s = N - 1; s >= 0; s--) begin
      if (pend_valid_r[s]) begin
        emit = '0;
        emit[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        pend_valid_r[s] <= (pend_valid_r[s] && !emit[s]) || i_valid[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N; s++) begin
      if (i_valid[s] && !(pend_valid_r[s] && !emit[s])) begin
        pend_r[s] <= i_rpt[s];
      end
    end
  end

  // Drive the emitted record
  always_comb begin
    o_rpt = '0;
    for (int s = 0; s < N; s++) begin
      if (emit[s]) begin
        o_rpt = pend_r[s];
      end
    end
  end

  assign o_valid = (pend_valid_r != '0);

  // Assertions
  a_emit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(emit));

  a_emit_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (emit != '0));

endmodule
