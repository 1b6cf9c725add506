// Round-robin arbiter grant and progress properties

module ehn_rr_arb_fv #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    input  logic [IDX_W-1:0] i_watch,
    output logic [IDX_W-1:0] o_wait
);

  localparam logic [IDX_W-1:0] MAX_WAIT = IDX_W'(N - 1);

  logic valid;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  // The proof reads the RTL on its own, sized by the script, so the
  // instance there takes no parameters
`ifdef FORMAL
  ehn_rr_arb u_dut (
`else
  ehn_rr_arb #(
      .N(N)
  ) u_dut (
`endif
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (i_advance),
      .o_valid    (valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // Pick the watched requester while in reset and hold it until the next one
  logic [IDX_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= i_watch;
    end
  end

  // Count grants taken by others while the watched request waits
  logic [N-1:0] watch_bit;
  logic taken;
  logic waiting;
  logic passed_over;
  logic [IDX_W-1:0] wait_r;

  assign watch_bit = N'(1) << watch_r;
  assign taken = i_advance && valid;
  assign waiting = (i_req & watch_bit) != '0;
  assign passed_over = waiting && taken && ((grant & watch_bit) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (!waiting || (taken && !passed_over)) begin
      wait_r <= '0;
    end else if (passed_over) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign o_wait = wait_r;

`ifdef FORMAL
  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Watch one of the requesters
  always_comb begin
    assume (32'(i_watch) < N);
  end

  // Properties as immediate assertions
  always_comb begin
    if (i_rst_n) begin
      f_valid : assert (valid == (i_req != '0));
      f_onehot : assert (!valid || (grant != '0 && (grant & (grant - 1'b1)) == '0));
      f_requested : assert ((grant & ~i_req) == '0);
      f_index : assert (!valid || grant == N'(1) << grant_idx);
      f_progress : assert (!passed_over || wait_r < MAX_WAIT);
    end
  end
`else
  // Properties
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (i_req != '0));

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> $onehot(grant));

  a_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);

  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> grant == N'(1) << grant_idx);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over |-> wait_r < MAX_WAIT)
  else $error("requester %0d passed over %0d times", watch_r, wait_r + 1);
`endif

endmodule
