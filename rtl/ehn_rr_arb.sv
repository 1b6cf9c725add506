// Round-robin arbiter

module ehn_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  // Prefix OR in log2(N) levels: bit i is set when any bit at or below i is set
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int span = 1; span < N; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Move every bit one place up; written as a loop so that N = 1 gives zero
  function automatic logic [N-1:0] shift_up(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = '0;
    for (int i = 1; i < N; i++) begin
      result[i] = value[i-1];
    end
    return result;
  endfunction

  logic [N-1:0] above_last_r;
  logic [N-1:0] above_last_nxt;
  logic [N-1:0] req_above;
  logic [N-1:0] first_above;
  logic [N-1:0] first_any;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  // Pick the lowest request above the last grant, else the lowest request
  assign req_above = i_req & above_last_r;
  assign first_above = req_above & ~shift_up(prefix_or(req_above));
  assign first_any = i_req & ~shift_up(prefix_or(i_req));
  assign grant = (|req_above) ? first_above : first_any;

  // Encode the one-hot grant
  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      grant_idx = grant_idx | ({IDX_W{grant[i]}} & IDX_W'(i));
    end
  end

  assign o_valid = |i_req;
  assign o_grant = grant;
  assign o_grant_idx = grant_idx;

  // Move the priority past the grant that was taken
  assign above_last_nxt = (i_advance && o_valid) ? shift_up(prefix_or(grant)) : above_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_last_r <= '0;
    end else begin
      above_last_r <= above_last_nxt;
    end
  end

  // Assertions
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant[grant_idx]);

  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) above_last_r == prefix_or(above_last_r));

  a_mask_bottom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !above_last_r[0]);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_advance}));

endmodule
