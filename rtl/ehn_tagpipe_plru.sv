// Tree pseudo-LRU under a way mask

module ehn_tagpipe_plru
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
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
  localparam int NODE_W = $clog2(NODES);
  localparam int TREE_W = $clog2(PLRU_W);

  logic [NODES-1:0] any;
  logic [NODE_W-1:0] node;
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
    node  = '0;
    right = 1'b0;
    for (int level = 0; level < LEVELS; level++) begin
      right = any[NODE_W'(2*node+2)] && (i_tree[TREE_W'(node)] || !any[NODE_W'(2*node+1)]);
      node  = NODE_W'(2 * node + 1) + NODE_W'(right);
    end
    o_victim_valid = any[0];
    o_victim = way_t'(node - NODE_W'(PLRU_W));
  end

  // Point every node on the path of the touched way away from it
  always_comb begin
    logic [NODE_W-1:0] step;
    logic side;
    o_tree = i_tree;
    step   = '0;
    for (int level = 0; level < LEVELS; level++) begin
      side = i_touch_way[LEVELS-1-level];
      if (i_touch_valid) begin
        o_tree[TREE_W'(step)] = !side;
      end
      step = NODE_W'(2 * step + 1) + NODE_W'(side);
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Node of the tree on the path of a way, at a level
  function automatic int unsigned path_node(input way_t way, input int level);
    int unsigned step;
    step = 0;
    for (int l = 0; l < level; l++) begin
      step = 2 * step + 1 + int'(way[LEVELS-1-l]);
    end
    return step;
  endfunction

  // Ways whose path the tree points along, level by level
  function automatic logic points_to(input logic [PLRU_W-1:0] tree, input way_t way);
    logic along;
    along = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      if (tree[TREE_W'(path_node(way, level))] != way[LEVELS-1-level]) along = 1'b0;
    end
    return along;
  endfunction

  a_victim_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> o_victim_valid == (i_cand != '0))
  else $error("victim found with no candidate, or missed");

  a_victim_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_victim_valid |-> i_cand[o_victim])
  else $error("victim is not a candidate");

  a_victim_follows_tree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_cand == '1 |-> points_to(
      i_tree, o_victim
  ))
  else $error("victim does not follow the tree with every way free");

  a_touch_turns_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_touch_valid |-> !points_to(
      o_tree, i_touch_way
  ) && o_tree[0] == !i_touch_way[LEVELS-1])
  else $error("touched way is still the next victim");

  a_no_touch_keeps_tree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !i_touch_valid |-> o_tree == i_tree)
  else $error("tree changed without a touch");
`endif

endmodule
