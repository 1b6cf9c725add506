// Tree pseudo-LRU under a way mask

module ehn_tagpipe_plru
  import ehn_pkg::*;
(
    input logic [PLRU_W-1:0] i_tree,
    input way_mask_t i_cand,
    output logic o_victim_valid,
    output way_t o_victim,
    input logic i_touch_valid,
    input way_t i_touch_way,
    output logic [PLRU_W-1:0] o_tree
);

  localparam int NODES = 2 * WAYS - 1;
  localparam int LEVELS = WAY_W;

  logic [NODES-1:0] any;
  int unsigned node;
  logic right;

  // Mark every subtree that holds a candidate
  always_comb begin
    any = '0;
    for (int w = 0; w < WAYS; w++) begin
      any[PLRU_W+w] = i_cand[w];
    end
    for (int n = PLRU_W - 1; n >= 0; n--) begin
      any[n] = any[2*n+1] | any[2*n+2];
    end
  end

  // Walk towards the older half, leaving it only when it holds no candidate
  always_comb begin
    node  = 0;
    right = 1'b0;
    for (int level = 0; level < LEVELS; level++) begin
      right = any[2*node+2] && (i_tree[node] || !any[2*node+1]);
      node  = 2 * node + 1 + int'(right);
    end
    o_victim_valid = any[0];
    o_victim = way_t'(node - PLRU_W);
  end

  // Point every node on the path of the touched way away from it
  always_comb begin
    int unsigned step;
    logic side;
    o_tree = i_tree;
    step   = 0;
    for (int level = 0; level < LEVELS; level++) begin
      side = i_touch_way[LEVELS-1-level];
      if (i_touch_valid) begin
        o_tree[step] = !side;
      end
      step = 2 * step + 1 + int'(side);
    end
  end

endmodule
