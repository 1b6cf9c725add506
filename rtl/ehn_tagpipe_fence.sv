// Fenced SLC sets

module ehn_tagpipe_fence
  import ehn_pkg::*;
#(
    parameter  int SLC_SETS  = SLC_SETS_FULL,
    parameter  int FENCES    = 8,
    localparam int SLC_SET_W = $clog2(SLC_SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_add_valid,
    input logic [SLC_SET_W-1:0] i_add_set,
    input logic [SLC_SET_W-1:0] i_look_set,
    output logic o_fenced,
    output logic o_any,
    output logic o_all
);

  localparam int FENCE_IDX_W = $clog2(FENCES);

  logic [FENCES-1:0] fence_valid_r;
  logic [FENCES-1:0][SLC_SET_W-1:0] fence_set_r;
  logic fence_all_r;
  logic [FENCES-1:0] fence_hit;
  logic [FENCES-1:0] fence_free;
  logic [FENCE_IDX_W-1:0] fence_slot;
  logic fence_add;

  // Fence the set of a pass that found a double-bit error in a tag, once. When the
  // table is full the whole SLC is fenced.
  always_comb begin
    fence_hit  = '0;
    fence_free = '0;
    for (int f = 0; f < FENCES; f++) begin
      fence_hit[f]  = fence_valid_r[f] && (fence_set_r[f] == i_add_set);
      fence_free[f] = !fence_valid_r[f];
    end
    fence_slot = '0;
    for (int f = FENCES - 1; f >= 0; f--) begin
      if (fence_free[f]) fence_slot = FENCE_IDX_W'(f);
    end
  end

  assign fence_add = i_add_valid && (fence_hit == '0) && !fence_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_valid_r <= '0;
      fence_all_r   <= 1'b0;
    end else if (i_clear) begin
      fence_valid_r <= '0;
      fence_all_r   <= 1'b0;
    end else if (fence_add) begin
      if (fence_free == '0) begin
        fence_all_r <= 1'b1;
      end else begin
        fence_valid_r[fence_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_add && (fence_free != '0)) begin
      fence_set_r[fence_slot] <= i_add_set;
    end
  end

  // Look the pass's set up
  always_comb begin
    o_fenced = fence_all_r;
    for (int f = 0; f < FENCES; f++) begin
      if (fence_valid_r[f] && fence_set_r[f] == i_look_set) o_fenced = 1'b1;
    end
  end

  assign o_any = (fence_valid_r != '0) || fence_all_r;
  assign o_all = fence_all_r;

  // Assertions

`ifndef SYNTHESIS
  a_fence_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fence_hit))
  else $error("SLC set fenced twice");
`endif

endmodule
