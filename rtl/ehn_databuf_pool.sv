// Data-buffer line pool and owner map

module ehn_databuf_pool
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Takes from the tag pipe
    input logic [1:0] i_take_valid,
    input owner_t [1:0] i_take_owner,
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

    output logic o_all_free
);

  localparam int FREES = 3;
  localparam logic [DB_LINE_W:0] ALL_LINES = (DB_LINE_W + 1)'(DB_LINES);

  // Prefix OR, where bit i is set when any bit at or below i is set
  function automatic logic [DB_LINES-1:0] prefix_or(input logic [DB_LINES-1:0] value);
    logic [DB_LINES-1:0] result;
    result = value;
    for (int span = 1; span < DB_LINES; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic db_line_t encode(input logic [DB_LINES-1:0] onehot);
    db_line_t result;
    result = '0;
    for (int i = 0; i < DB_LINES; i++) begin
      result = result | ({DB_LINE_W{onehot[i]}} & DB_LINE_W'(i));
    end
    return result;
  endfunction

  logic [DB_LINES-1:0] free_r;
  logic [DB_LINES-1:0] free_nxt;
  logic [DB_LINE_W:0] count_r;
  logic [DB_LINE_W:0] count_nxt;
  db_line_t [1:0] take_line_r;
  db_line_t [1:0] take_line_nxt;
  logic freed_r;
  logic [DB_LINE_W:0] owed_r;
  logic [DB_LINE_W:0] owed_total;

  logic [OWNERS-1:0] owner_has_r;
  db_line_t [OWNERS-1:0] owner_line_r;
  owner_t [DB_LINES-1:0] line_owner_r;

  logic [FREES-1:0] free_valid;
  db_line_t [FREES-1:0] free_line;
  owner_t [FREES-1:0] free_owner;
  logic [DB_LINES-1:0] take_mask;
  logic [DB_LINES-1:0] free_mask;
  logic [DB_LINES-1:0] first_oh;
  logic [DB_LINES-1:0] rest;
  logic [DB_LINES-1:0] second_oh;
  logic [OWNERS-1:0] owner_clear;

  assign free_valid = {i_rel_valid, i_vb_free_valid, i_trk_free_valid};
  assign free_line  = {i_rel_line, i_vb_free_line, i_trk_free_line};

  // Pool update
  always_comb begin
    take_mask = '0;
    free_mask = '0;
    for (int k = 0; k < 2; k++) begin
      if (i_take_valid[k]) begin
        take_mask[take_line_r[k]] = 1'b1;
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

  // Pick the two lowest free lines for the next cycle
  assign first_oh = free_nxt & ~(prefix_or(free_nxt) << 1);
  assign rest = free_nxt & ~first_oh;
  assign second_oh = rest & ~(prefix_or(rest) << 1);
  assign take_line_nxt[0] = encode(first_oh);
  assign take_line_nxt[1] = encode(second_oh);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      count_r <= ALL_LINES;
      take_line_r[0] <= DB_LINE_W'(0);
      take_line_r[1] <= DB_LINE_W'(1);
      freed_r <= 1'b0;
      owed_r <= '0;
    end else begin
      free_r <= free_nxt;
      count_r <= count_nxt;
      take_line_r <= take_line_nxt;
      freed_r <= (owed_total != '0);
      owed_r <= owed_total - (DB_LINE_W + 1)'(owed_total != '0);
    end
  end

  // Pulse once per freed line, since up to three may free in one cycle
  always_comb begin
    owed_total = owed_r;
    for (int f = 0; f < FREES; f++) begin
      owed_total = owed_total + (DB_LINE_W + 1)'(free_valid[f]);
    end
  end

  assign o_free_count = count_r;
  assign o_take_line = take_line_r;
  assign o_freed = freed_r;
  assign o_all_free = (count_r == ALL_LINES);

  // Drop the owner link of a freed or handed-off line unless the owner has
  // moved on. A handed-off line stays taken until the memory write sends it,
  // and the owner may be reused before then.
  always_comb begin
    owner_clear = '0;
    if (i_handoff_valid && (32'(line_owner_r[i_handoff_line]) < OWNERS) &&
        (owner_line_r[line_owner_r[i_handoff_line]] == i_handoff_line)) begin
      owner_clear[line_owner_r[i_handoff_line]] = 1'b1;
    end
    for (int f = 0; f < FREES; f++) begin
      free_owner[f] = line_owner_r[free_line[f]];
      if (free_valid[f] && (32'(free_owner[f]) < OWNERS) &&
          (owner_line_r[free_owner[f]] == free_line[f])) begin
        owner_clear[free_owner[f]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_has_r  <= '0;
      owner_line_r <= '0;
      line_owner_r <= '0;
    end else begin
      owner_has_r <= owner_has_r & ~owner_clear;
      for (int k = 0; k < 2; k++) begin
        if (i_take_valid[k]) begin
          owner_has_r[i_take_owner[k]]  <= 1'b1;
          owner_line_r[i_take_owner[k]] <= take_line_r[k];
          line_owner_r[take_line_r[k]]  <= i_take_owner[k];
        end
      end
    end
  end

  assign o_look_has  = owner_has_r[i_look_owner];
  assign o_look_line = owner_line_r[i_look_owner];

  // Assertions
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[0] |-> free_r[take_line_r[0]] && count_r != '0);

  a_take_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[1] |-> i_take_valid[0] && free_r[take_line_r[1]] && count_r >= 2);

  a_take_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take_valid[0] |-> 32'(i_take_owner[0]) < OWNERS);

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

  a_look_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_look_owner) < OWNERS);

endmodule
