// Data-buffer line pool and owner map

module ehn_databuf_pool
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Takes from the tag pipe
    input logic [1:0] i_take_valid,
    input owner_t [1:0] i_take_owner,
    input logic [1:0] i_take_operand,
    output logic [DB_LINE_W:0] o_free_count,
    output db_line_t [1:0] o_take_line,

    // Frees
    input logic i_trk_free_valid,
    input db_line_t i_trk_free_line,
    input logic i_vb_free_valid,
    input db_line_t i_vb_free_line,

    // Line handed to a posted memory write: its owner lets go of it
    input logic i_handoff_valid,
    input db_line_t i_handoff_line,
    input logic i_rel_valid,
    input db_line_t i_rel_line,
    output logic o_freed,

    // Owner lookup for inbound data
    input owner_t i_look_owner,
    output logic o_look_has,
    output db_line_t o_look_line,
    output logic o_look_operand_has,
    output db_line_t o_look_operand_line,

    output logic o_all_free
);

  localparam int FREES = 3;
  localparam logic [DB_LINE_W:0] ALL_LINES = (DB_LINE_W + 1)'(DB_LINES);

  // A line that may be offered next
  typedef struct packed {
    logic valid;
    logic [DB_LINES-1:0] onehot;
    db_line_t line;
  } cand_t;

  localparam int SEARCH_GROUPS = 8;
  localparam int GROUP_LINES = DB_LINES / SEARCH_GROUPS;
  localparam int GROUP_W = $clog2(GROUP_LINES);

  typedef logic [GROUP_LINES-1:0] group_mask_t;

  // Prefix OR, where bit i is set when any bit at or below i is set
  function automatic group_mask_t prefix_or(input group_mask_t value);
    group_mask_t result;
    result = value;
    for (int span = 1; span < GROUP_LINES; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic logic [GROUP_W-1:0] encode(input group_mask_t onehot);
    logic [GROUP_W-1:0] result;
    result = '0;
    for (int i = 0; i < GROUP_LINES; i++) begin
      result = result | ({GROUP_W{onehot[i]}} & GROUP_W'(i));
    end
    return result;
  endfunction

  // The two lower of two candidate pairs, the first pair from lower lines
  function automatic cand_t [1:0] merge_two(input cand_t [1:0] low, input cand_t [1:0] high);
    cand_t [1:0] result;
    result[0] = low[0].valid ? low[0] : high[0];
    result[1] = low[1].valid ? low[1] : (low[0].valid ? high[0] : high[1]);
    return result;
  endfunction

  // The two lowest set bits, as candidate lines. Each group of lines is
  // searched apart and the groups are merged as a tree, which keeps the two
  // chained searches short.
  function automatic cand_t [1:0] lowest_two(input logic [DB_LINES-1:0] lines);
    group_mask_t part;
    group_mask_t first;
    group_mask_t rest;
    group_mask_t second;
    cand_t [SEARCH_GROUPS-1:0][1:0] group_pick;
    cand_t [3:0][1:0] quarter;
    cand_t [1:0][1:0] half;
    for (int g = 0; g < SEARCH_GROUPS; g++) begin
      part = lines[g*GROUP_LINES+:GROUP_LINES];
      first = part & ~(prefix_or(part) << 1);
      rest = part & ~first;
      second = rest & ~(prefix_or(rest) << 1);
      group_pick[g][0] = '{
          valid: (part != '0),
          onehot: DB_LINES'(first) << (g * GROUP_LINES),
          line: DB_LINE_W'(g * GROUP_LINES) | DB_LINE_W'(encode(first))
      };
      group_pick[g][1] = '{
          valid: (rest != '0),
          onehot: DB_LINES'(second) << (g * GROUP_LINES),
          line: DB_LINE_W'(g * GROUP_LINES) | DB_LINE_W'(encode(second))
      };
    end
    for (int pair = 0; pair < 4; pair++) begin
      quarter[pair] = merge_two(group_pick[2*pair], group_pick[2*pair+1]);
    end
    for (int pair = 0; pair < 2; pair++) begin
      half[pair] = merge_two(quarter[2*pair], quarter[2*pair+1]);
    end
    return merge_two(half[0], half[1]);
  endfunction

  logic [DB_LINES-1:0] free_r;
  logic [DB_LINES-1:0] free_nxt;
  logic [DB_LINE_W:0] count_r;
  logic [DB_LINE_W:0] count_nxt;
  logic [DB_LINE_W:0] avail_r;
  logic [DB_LINE_W:0] avail_nxt;
  db_line_t [1:0] take_line_r;
  db_line_t [1:0] take_line_nxt;
  logic [1:0][DB_LINES-1:0] take_onehot_r;
  logic [1:0][DB_LINES-1:0] take_onehot_nxt;
  logic freed_r;
  logic [DB_LINE_W:0] owed_r;
  logic [DB_LINE_W+1:0] owed_total;
  logic [DB_LINE_W:0] owed_sat;

  logic [OWNERS-1:0] owner_has_r;
  db_line_t [OWNERS-1:0] owner_line_r;
  owner_t [DB_LINES-1:0] line_owner_r;
  logic [TRK_ENTRIES-1:0] operand_has_r;
  db_line_t [TRK_ENTRIES-1:0] operand_line_r;
  logic [TRK_ENTRIES-1:0] operand_clear;

  logic [FREES-1:0] free_valid;
  db_line_t [FREES-1:0] free_line;
  owner_t [FREES-1:0] free_owner;
  logic [DB_LINES-1:0] take_mask;
  logic [DB_LINES-1:0] free_mask;
  logic [DB_LINES-1:0] beyond_mask;
  cand_t [2:0][1:0] pick;
  logic [OWNERS-1:0] owner_clear;

  assign free_valid = {i_rel_valid, i_vb_free_valid, i_trk_free_valid};
  assign free_line  = {i_rel_line, i_vb_free_line, i_trk_free_line};

  // Pool update
  always_comb begin
    take_mask = '0;
    free_mask = '0;
    for (int k = 0; k < 2; k++) begin
      if (i_take_valid[k]) begin
        take_mask = take_mask | take_onehot_r[k];
      end
    end
    for (int f = 0; f < FREES; f++) begin
      if (free_valid[f]) begin
        free_mask[free_line[f]] = 1'b1;
      end
    end
  end

  assign free_nxt = (free_r & ~take_mask) | free_mask;

  always_comb begin
    count_nxt = count_r;
    for (int f = 0; f < FREES; f++) begin
      count_nxt = count_nxt + (DB_LINE_W + 1)'(free_valid[f]);
    end
    for (int k = 0; k < 2; k++) begin
      count_nxt = count_nxt - (DB_LINE_W + 1)'(i_take_valid[k]);
    end
  end

  // Offer the two lowest lines that were free before this cycle's frees.
  // The search runs on registers only, once for each number of lines taken
  // now, so the takes only select the result. A line freed now is offered from
  // the cycle after next, and the count offered to the tag pipe leaves it out
  // until then. The offered lines are also kept one-hot, so that no decoder
  // sits in front of the search.
  always_comb begin
    beyond_mask = free_r & ~take_onehot_r[0];
    pick[0] = lowest_two(free_r);
    pick[1] = lowest_two(beyond_mask);
    pick[2] = lowest_two(beyond_mask & ~take_onehot_r[1]);
    for (int k = 0; k < 2; k++) begin
      take_line_nxt[k]   = pick[0][k].valid ? pick[0][k].line : '0;
      take_onehot_nxt[k] = pick[0][k].onehot;
      if (i_take_valid[1]) begin
        take_line_nxt[k]   = pick[2][k].valid ? pick[2][k].line : '0;
        take_onehot_nxt[k] = pick[2][k].onehot;
      end else if (i_take_valid[0]) begin
        take_line_nxt[k]   = pick[1][k].valid ? pick[1][k].line : '0;
        take_onehot_nxt[k] = pick[1][k].onehot;
      end
    end
  end

  always_comb begin
    avail_nxt = count_r;
    for (int k = 0; k < 2; k++) begin
      avail_nxt = avail_nxt - (DB_LINE_W + 1)'(i_take_valid[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      count_r <= ALL_LINES;
      avail_r <= ALL_LINES;
      take_line_r[0] <= DB_LINE_W'(0);
      take_line_r[1] <= DB_LINE_W'(1);
      take_onehot_r[0] <= DB_LINES'(1);
      take_onehot_r[1] <= DB_LINES'(2);
      freed_r <= 1'b0;
      owed_r <= '0;
    end else begin
      free_r <= free_nxt;
      count_r <= count_nxt;
      avail_r <= avail_nxt;
      take_line_r <= take_line_nxt;
      take_onehot_r <= take_onehot_nxt;
      freed_r <= (owed_sat != '0);
      owed_r <= owed_sat - (DB_LINE_W + 1)'(owed_sat != '0);
    end
  end

  // Pulse once per freed line, since up to three may free in one cycle. The
  // backlog saturates rather than wraps, so pulses never stop while it is owed.
  always_comb begin
    owed_total = (DB_LINE_W + 2)'(owed_r);
    for (int f = 0; f < FREES; f++) begin
      owed_total = owed_total + (DB_LINE_W + 2)'(free_valid[f]);
    end
    owed_sat = owed_total[DB_LINE_W+1] ? '1 : owed_total[DB_LINE_W:0];
  end

  assign o_free_count = avail_r;
  assign o_take_line = take_line_r;
  assign o_freed = freed_r;
  assign o_all_free = (count_r == ALL_LINES);

  // Drop the owner link of a freed or handed-off line unless the owner has
  // moved on. A handed-off line stays taken until the memory write sends it,
  // and the owner may be reused before then. Every owner compares its own
  // line with the freed one, in parallel with the lookup of the line's
  // owner, rather than after it.
  always_comb begin
    owner_clear   = '0;
    operand_clear = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (i_handoff_valid && (32'(line_owner_r[i_handoff_line]) < OWNERS) &&
          (line_owner_r[i_handoff_line] == OWNER_W'(o)) &&
          (owner_line_r[o] == i_handoff_line)) begin
        owner_clear[o] = 1'b1;
      end
    end
    for (int o = 0; o < TRK_ENTRIES; o++) begin
      if (i_handoff_valid && (line_owner_r[i_handoff_line] == OWNER_W'(o)) &&
          (operand_line_r[o] == i_handoff_line)) begin
        operand_clear[o] = 1'b1;
      end
    end
    for (int f = 0; f < FREES; f++) begin
      free_owner[f] = line_owner_r[free_line[f]];
      for (int o = 0; o < OWNERS; o++) begin
        if (free_valid[f] && (free_owner[f] == OWNER_W'(o)) && (owner_line_r[o] == free_line[f])) begin
          owner_clear[o] = 1'b1;
        end
      end
      for (int o = 0; o < TRK_ENTRIES; o++) begin
        if (free_valid[f] && (free_owner[f] == OWNER_W'(o)) && (operand_line_r[o] == free_line[f])) begin
          operand_clear[o] = 1'b1;
        end
      end
    end
  end

  // Link each taken line to its owner, as the owner's line or its operand line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_has_r <= '0;
      owner_line_r <= '0;
      line_owner_r <= '0;
      operand_has_r <= '0;
      operand_line_r <= '0;
    end else begin
      owner_has_r   <= owner_has_r & ~owner_clear;
      operand_has_r <= operand_has_r & ~operand_clear;
      for (int k = 0; k < 2; k++) begin
        for (int o = 0; o < OWNERS; o++) begin
          if (i_take_valid[k] && !i_take_operand[k] && i_take_owner[k] == OWNER_W'(o)) begin
            owner_has_r[o]  <= 1'b1;
            owner_line_r[o] <= take_line_r[k];
          end
        end
        for (int o = 0; o < TRK_ENTRIES; o++) begin
          if (i_take_valid[k] && i_take_operand[k] && i_take_owner[k] == OWNER_W'(o)) begin
            operand_has_r[o]  <= 1'b1;
            operand_line_r[o] <= take_line_r[k];
          end
        end
        if (i_take_valid[k]) begin
          line_owner_r[take_line_r[k]] <= i_take_owner[k];
        end
      end
    end
  end

  // Look an owner up by compare, so that no owner code past the last entry
  // indexes the arrays
  always_comb begin
    o_look_has = 1'b0;
    o_look_line = '0;
    o_look_operand_has = 1'b0;
    o_look_operand_line = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (i_look_owner == OWNER_W'(o)) begin
        o_look_has  = owner_has_r[o];
        o_look_line = owner_line_r[o];
      end
    end
    for (int o = 0; o < TRK_ENTRIES; o++) begin
      if (i_look_owner == OWNER_W'(o)) begin
        o_look_operand_has  = operand_has_r[o];
        o_look_operand_line = operand_line_r[o];
      end
    end
  end

  // Assertions
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[0] |-> free_r[take_line_r[0]] && avail_r != '0);

  a_take_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[1] |-> i_take_valid[0] && free_r[take_line_r[1]] && avail_r >= 2);

  a_take_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[0] |-> 32'(i_take_owner[0]) < OWNERS || i_take_owner[0] == OWNER_NONE);

  a_free_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_mask & free_r) == '0);

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(free_valid[0] && free_valid[1] && free_line[0] == free_line[1]) &&
                   !(free_valid[0] && free_valid[2] && free_line[0] == free_line[2]) &&
                   !(free_valid[1] && free_valid[2] && free_line[1] == free_line[2]));

  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == (DB_LINE_W + 1)'($countones(
      free_r
  )));

  a_onehot_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (avail_r == '0 || take_onehot_r[0] == (DB_LINES'(1) << take_line_r[0])) &&
                   (avail_r < 2 || take_onehot_r[1] == (DB_LINES'(1) << take_line_r[1])));

  a_operand_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[0] && i_take_operand[0] |-> 32'(i_take_owner[0]) < TRK_ENTRIES);

  a_operand_owner_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[1] && i_take_operand[1] |-> 32'(i_take_owner[1]) < TRK_ENTRIES);

  a_look_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_look_owner) < OWNERS);

endmodule
