// Data-buffer line pool properties

module ehn_databuf_pool_fv
  import ehn_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic         [      1:0] i_take_valid,
    input  owner_t       [      1:0] i_take_owner,
    input  logic                     i_trk_free_valid,
    input  db_line_t                 i_trk_free_line,
    input  logic                     i_vb_free_valid,
    input  db_line_t                 i_vb_free_line,
    input  logic                     i_handoff_valid,
    input  db_line_t                 i_handoff_line,
    input  logic                     i_rel_valid,
    input  db_line_t                 i_rel_line,
    input  owner_t                   i_look_owner,
    input  owner_t                   i_watch_owner,
    output logic     [DB_LINES-1:0]  o_held,
    output logic     [DB_LINE_W:0]   o_free_count,
    output db_line_t [      1:0]     o_take_line,
    output logic                     o_freed,
    output logic                     o_look_has,
    output db_line_t                 o_look_line
);

  localparam int FREES = 3;
  localparam logic [DB_LINE_W:0] ALL_LINES = (DB_LINE_W + 1)'(DB_LINES);
  localparam int OWED_W = 9;
  localparam logic [OWED_W-1:0] OWED_LIMIT = OWED_W'(2 ** (DB_LINE_W + 1) - 4);

  logic [DB_LINE_W:0] free_count;
  db_line_t [1:0] take_line;
  logic freed;
  logic look_has;
  db_line_t look_line;
  logic all_free;

  ehn_databuf_pool u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_take_valid    (i_take_valid),
      .i_take_owner    (i_take_owner),
      .i_take_operand  ('0),
      .o_free_count    (free_count),
      .o_take_line     (take_line),
      .i_trk_free_valid(i_trk_free_valid),
      .i_trk_free_line (i_trk_free_line),
      .i_vb_free_valid (i_vb_free_valid),
      .i_vb_free_line  (i_vb_free_line),
      .i_handoff_valid (i_handoff_valid),
      .i_handoff_line  (i_handoff_line),
      .i_rel_valid     (i_rel_valid),
      .i_rel_line      (i_rel_line),
      .o_freed         (freed),
      .i_look_owner    (i_look_owner),
      .o_look_has      (look_has),
      .o_look_line     (look_line),
      .o_look_operand_has(),
      .o_look_operand_line(),
      .o_all_free      (all_free)
  );

  assign o_free_count = free_count;
  assign o_take_line  = take_line;
  assign o_freed      = freed;
  assign o_look_has   = look_has;
  assign o_look_line  = look_line;

  // Internal state. The proof script ties these wires to the design after
  // flattening, because the proof reads the RTL apart from this module.
`ifdef FORMAL
  wire [DB_LINES-1:0] peek_free;
  wire [DB_LINE_W:0] peek_owed;
  wire [DB_LINE_W:0] peek_count;
  wire [1:0][DB_LINES-1:0] peek_onehot;
  wire [OWNERS-1:0] peek_owner_has;
  wire db_line_t [OWNERS-1:0] peek_owner_line;
  wire owner_t [DB_LINES-1:0] peek_line_owner;
`else
  logic [DB_LINES-1:0] peek_free;
  logic [DB_LINE_W:0] peek_owed;
  logic [DB_LINE_W:0] peek_count;
  logic [1:0][DB_LINES-1:0] peek_onehot;
  logic [OWNERS-1:0] peek_owner_has;
  db_line_t [OWNERS-1:0] peek_owner_line;
  owner_t [DB_LINES-1:0] peek_line_owner;

  assign peek_free = u_dut.free_r;
  assign peek_owed = u_dut.owed_r;
  assign peek_count = u_dut.count_r;
  assign peek_onehot = u_dut.take_onehot_r;
  assign peek_owner_has = u_dut.owner_has_r;
  assign peek_owner_line = u_dut.owner_line_r;
  assign peek_line_owner = u_dut.line_owner_r;
`endif

  // Pick the watched owner while in reset
  owner_t watch_owner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_owner_r <= i_watch_owner;
    end
  end

  // Reference set of lines handed out, with the owner of each
  logic [DB_LINES-1:0] held_r;
  owner_t [DB_LINES-1:0] held_owner_r;
  logic [DB_LINES-1:0] take_mask;
  logic [DB_LINES-1:0] free_mask;
  logic [FREES-1:0] free_valid;
  db_line_t [FREES-1:0] free_line;

  assign free_valid = {i_rel_valid, i_vb_free_valid, i_trk_free_valid};
  assign free_line  = {i_rel_line, i_vb_free_line, i_trk_free_line};

  always_comb begin
    take_mask = '0;
    free_mask = '0;
    for (int k = 0; k < 2; k++) begin
      if (i_take_valid[k]) begin
        take_mask[take_line[k]] = 1'b1;
      end
    end
    for (int f = 0; f < FREES; f++) begin
      if (free_valid[f]) begin
        free_mask[free_line[f]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~free_mask) | take_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (i_take_valid[k]) begin
        held_owner_r[take_line[k]] <= i_take_owner[k];
      end
    end
  end

  assign o_held = held_r;

  // Reference count of free lines
  logic [DB_LINE_W:0] model_free_r;
  logic [DB_LINE_W:0] model_free_nxt;

  always_comb begin
    model_free_nxt = model_free_r;
    for (int f = 0; f < FREES; f++) begin
      model_free_nxt = model_free_nxt + (DB_LINE_W + 1)'(free_valid[f]);
    end
    for (int k = 0; k < 2; k++) begin
      model_free_nxt = model_free_nxt - (DB_LINE_W + 1)'(i_take_valid[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_free_r <= ALL_LINES;
    end else begin
      model_free_r <= model_free_nxt;
    end
  end

  // Count frees not yet announced on o_freed
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] frees_now;

  always_comb begin
    frees_now = '0;
    for (int f = 0; f < FREES; f++) begin
      frees_now = frees_now + OWED_W'(free_valid[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + frees_now - OWED_W'(freed);
    end
  end

  // Lines offered: those free in the previous cycle and not taken then
  logic [DB_LINES-1:0] offer_r;
  logic [DB_LINE_W:0] model_avail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= '1;
      model_avail_r <= ALL_LINES;
    end else begin
      offer_r <= ~held_r & ~take_mask;
      model_avail_r <= model_free_r - (DB_LINE_W + 1)'(i_take_valid[0]) -
          (DB_LINE_W + 1)'(i_take_valid[1]);
    end
  end

  // Lowest and second-lowest offered lines of the reference
  db_line_t first_free;
  db_line_t second_free;

  always_comb begin
    first_free  = '0;
    second_free = '0;
    for (int l = DB_LINES - 1; l >= 0; l--) begin
      if (offer_r[l]) begin
        second_free = first_free;
        first_free  = DB_LINE_W'(l);
      end
    end
  end

  // Checks
  logic take_fresh;
  logic mask_right;
  logic mask_count_right;
  logic lines_left;
  logic two_lines_left;
  logic count_right;
  logic picks_right;
  logic owed_right;
  logic onehot_right;
  logic look_right;

  assign take_fresh = (!i_take_valid[0] || !held_r[take_line[0]]) &&
      (!i_take_valid[1] || (!held_r[take_line[1]] && take_line[1] != take_line[0]));
  assign mask_right = (peek_free == ~held_r);
  assign count_right = (free_count == model_avail_r);
  assign mask_count_right = (32'(free_count) == $countones(peek_free & offer_r));
  assign lines_left = (offer_r != '0);
  assign two_lines_left = ((offer_r & (offer_r - 1'b1)) != '0);
  assign picks_right = (take_line[0] == first_free) && (take_line[1] == second_free);
  assign onehot_right = (!lines_left || (peek_onehot[0] == (DB_LINES'(1) << take_line[0]))) &&
      (!two_lines_left || (peek_onehot[1] == (DB_LINES'(1) << take_line[1])));
  assign owed_right = (owed_r == OWED_W'(peek_owed) + OWED_W'(freed));
  assign look_right = !look_has || (held_r[look_line] && held_owner_r[look_line] == i_look_owner);

  // Owner of every line handed out, and the line of the watched owner
  logic [DB_LINES-1:0] line_ok;
  db_line_t watch_line;
  logic owners_right;

  assign watch_line = peek_owner_line[watch_owner_r];

  always_comb begin
    for (int l = 0; l < DB_LINES; l++) begin
      line_ok[l] = !held_r[l] || (peek_line_owner[l] == held_owner_r[l]);
    end
  end

  assign owners_right = (&line_ok) && (!peek_owner_has[watch_owner_r] ||
                                       (held_r[watch_line] && held_owner_r[watch_line] == watch_owner_r));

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

  // Take within the free count, for two distinct known owners
  always_comb begin
    assume (!i_take_valid[0] || free_count != '0);
    assume (!i_take_valid[1] || (i_take_valid[0] && free_count >= 2));
    assume (!i_take_valid[0] || lines_left);
    assume (!i_take_valid[1] || two_lines_left);
    assume (!i_take_valid[0] || 32'(i_take_owner[0]) < OWNERS || i_take_owner[0] == OWNER_NONE);
    assume (!i_take_valid[1] || 32'(i_take_owner[1]) < OWNERS || i_take_owner[1] == OWNER_NONE);
    assume (!(&i_take_valid) || i_take_owner[0] != i_take_owner[1] || i_take_owner[0] == OWNER_NONE);
    assume (32'(i_watch_owner) < OWNERS);
    assume (i_look_owner == watch_owner_r);
  end

  // Free each line once per take, through one port, and hand off only lines taken
  always_comb begin
    assume (!i_handoff_valid || held_r[i_handoff_line]);
    assume ((free_mask & ~held_r) == '0);
    assume (!(free_valid[0] && free_valid[1] && free_line[0] == free_line[1]));
    assume (!(free_valid[0] && free_valid[2] && free_line[0] == free_line[2]));
    assume (!(free_valid[1] && free_valid[2] && free_line[1] == free_line[2]));
  end

  // Keep the announce backlog inside the design's counter
  always_comb begin
    assume (owed_r < OWED_LIMIT);
  end

  // Properties as immediate assertions
  always_comb begin
    if (i_rst_n) begin
      f_take_fresh : assert (take_fresh);
      f_mask : assert (mask_right);
      f_count : assert (count_right);
      f_count_free : assert (peek_count == model_free_r);
      f_onehot : assert (onehot_right);
      f_model_free : assert (32'(model_free_r) == $countones(~held_r));
      f_offer_held : assert ((offer_r & held_r) == '0);
      f_offer_count : assert (32'(model_avail_r) == $countones(offer_r));
      f_count_mask : assert (mask_count_right);
      f_all_free : assert (all_free == (held_r == '0));
      f_picks : assert (picks_right);
      f_freed_once : assert (freed == (owed_r != '0));
      f_owed : assert (owed_right);
      f_look : assert (look_right);
      f_watch : assert (32'(watch_owner_r) < OWNERS);
      f_owners : assert (owners_right);
    end
  end
`else
  // Properties
  a_take_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_take_valid |-> take_fresh)
  else $error("line %0d or %0d handed out twice", take_line[0], take_line[1]);

  a_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peek_free == ~held_r)
  else $error("free mask differs from the lines handed out");

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_right)
  else $error("free count %0d, expected %0d", free_count, model_avail_r);

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) onehot_right)
  else $error("offered lines kept one-hot as %h, expected lines %0d and %0d", peek_onehot,
               take_line[0], take_line[1]);

  a_count_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peek_count == model_free_r)
  else $error("free lines counted %0d, expected %0d", peek_count, model_free_r);

  a_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(model_free_r) == $countones(~held_r) && (offer_r & held_r) == '0 &&
                   32'(model_avail_r) == $countones(offer_r))
  else $error("offered lines %h disagree with the lines handed out", offer_r);

  a_count_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_count_right)
  else $error("free count %0d disagrees with the free mask", free_count);

  a_all_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) all_free == (held_r == '0));

  a_picks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) picks_right)
  else $error("next lines %0d and %0d, expected %0d and %0d", take_line[0], take_line[1],
               first_free, second_free);

  a_freed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed == (owed_r != '0))
  else $error("freed pulse %0b with %0d frees owed", freed, owed_r);

  a_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_right);

  a_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) look_has |-> look_right)
  else $error("owner %0d maps to line %0d, which it does not hold", i_look_owner, look_line);

  a_owners :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owners_right)
  else $error("owner links of owner %0d differ from the lines handed out", watch_owner_r);
`endif

endmodule
