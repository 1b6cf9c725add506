// Owed credits in order of RetryAck

module ehn_ingress_owed
  import ehn_pkg::*;
#(
    parameter  int CLASSES = QOS_CLASSES,
    parameter  int DEPTH   = TRK_ENTRIES,
    localparam int CLASS_W = (CLASSES > 1) ? $clog2(CLASSES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // RetryAck sent this cycle
    input logic i_retry,
    input rn_idx_t i_retry_rn,
    input logic [CLASS_W-1:0] i_retry_class,

    // Oldest queued credit of a class that may take an entry, and its grant.
    // A class is ahead when it has a credit that a grant may reach.
    input logic [CLASSES-1:0] i_may_take,
    output logic [CLASSES-1:0] o_queued,
    output logic [CLASSES-1:0] o_ahead,
    output rn_idx_t o_grant_rn,
    output logic [CLASS_W-1:0] o_grant_class,
    input logic i_grant
);

  localparam int PAIRS = NUM_RN * CLASSES;
  localparam int PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int PICK_GROUP = 16;
  localparam int PICK_GROUPS = (PAIRS + PICK_GROUP - 1) / PICK_GROUP;
  localparam int INDEXES = 1 << CLASS_W;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SPILL_W = TXN_ID_W + 1;
  localparam int TOTAL_W = SPILL_W + $clog2(PAIRS);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] SHARED = COUNT_W'(DEPTH - CLASSES);
  localparam logic [SPILL_W-1:0] SPILL_MAX = '1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SPILL_W-1:0] spill_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [PAIRS-1:0] pairs_t;
  typedef logic [PAIR_W-1:0] pair_idx_t;
  typedef logic [PICK_GROUPS*PICK_GROUP-1:0] padded_t;
  typedef logic [PICK_GROUPS-1:0] groups_t;

  typedef struct packed {
    rn_idx_t rn;
    logic [CLASS_W-1:0] qos_class;
  } credit_t;

  // Queue rows, oldest in row 0
  logic [DEPTH-1:0] row_valid_r;
  logic [DEPTH-1:0] row_valid_nxt;
  credit_t [DEPTH-1:0] row_r;
  credit_t [DEPTH-1:0] row_nxt;
  count_t count_r;
  count_t [CLASSES-1:0] class_count_r;

  // Credits past the queue, counted per (requester, class) pair
  spill_t [PAIRS-1:0] spill_r;
  total_t spill_total_r;
  logic push_spill_r;
  logic commit_r;
  pairs_t spill_any_r;
  logic [CLASSES-1:0] class_spilled;

  // Class flags widened to every value of a class field
  logic [INDEXES-1:0] may_take_at;
  logic [INDEXES-1:0] empty_at;
  logic [INDEXES-1:0] spilled_at;
  logic [CLASSES-1:0] class_empty_r;
  logic push_first;

  // Refill pick: the lowest pairs of each group, then a candidate, then its commit
  pairs_t first_of_class;
  pairs_t first_above_r;
  pairs_t shared_above_r;
  pairs_t first_pick;
  pairs_t shared_pick;
  logic pick_first;
  logic pick_valid;
  pair_idx_t first_idx;
  pair_idx_t shared_idx;
  credit_t first_credit;
  credit_t shared_credit;
  logic pick_valid_r;
  logic pick_first_r;
  padded_t first_above_lowest_r;
  padded_t first_all_lowest_r;
  groups_t first_above_any_r;
  groups_t first_all_any_r;
  padded_t shared_above_lowest_r;
  padded_t shared_all_lowest_r;
  groups_t shared_above_any_r;
  groups_t shared_all_any_r;
  logic cand_valid_r;
  logic cand_first_r;
  pair_idx_t cand_idx_r;
  credit_t cand_r;
  count_t used;
  logic commit;

  // Pushes, each a cycle behind its source
  logic push_valid_r;
  credit_t push_r;
  logic refill_valid_r;
  credit_t refill_r;
  logic push_queue;
  logic push_spill;
  logic write;
  credit_t write_data;
  logic [DEPTH-1:0] at_count;
  logic [DEPTH-1:0] below_count;
  logic [DEPTH-1:0] write_row;

  // Grant pick
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] at_or_after;
  logic [DEPTH-1:0] first;
  logic [DEPTH-1:0] shift;
  logic [DEPTH-1:0] reach;

  // Pair index of a requester and class
  function automatic int pair_of(input int rn, input int class_idx);
    return rn * CLASSES + class_idx;
  endfunction

  // Keep the lowest set bit of each group of 16 pairs
  function automatic padded_t lowest_each(input pairs_t value);
    padded_t padded;
    logic [PICK_GROUP-1:0] below;
    padded_t result;
    padded = padded_t'(value);
    for (int g = 0; g < PICK_GROUPS; g++) begin
      below = padded[g*PICK_GROUP+:PICK_GROUP];
      for (int span = 1; span < PICK_GROUP; span = span * 2) begin
        below = below | (below << span);
      end
      result[g*PICK_GROUP+:PICK_GROUP] = padded[g*PICK_GROUP+:PICK_GROUP] & ~(below << 1);
    end
    return result;
  endfunction

  // Flag the groups of 16 pairs that hold a set bit
  function automatic groups_t any_each(input pairs_t value);
    padded_t padded;
    groups_t result;
    padded = padded_t'(value);
    for (int g = 0; g < PICK_GROUPS; g++) begin
      result[g] = (padded[g*PICK_GROUP+:PICK_GROUP] != '0);
    end
    return result;
  endfunction

  // Keep the pair of the lowest flagged group, from the lowest pairs of each
  // group above the turn when any is flagged, else from those of all groups
  function automatic pairs_t take_group(input padded_t above_lowest, input padded_t all_lowest,
                                        input groups_t above_any, input groups_t all_any);
    groups_t any;
    groups_t below;
    padded_t lowest;
    padded_t result;
    any = (above_any != '0) ? above_any : all_any;
    lowest = (above_any != '0) ? above_lowest : all_lowest;
    below = any;
    for (int span = 1; span < PICK_GROUPS; span = span * 2) begin
      below = below | (below << span);
    end
    below = below << 1;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      result[g*PICK_GROUP+:PICK_GROUP] = lowest[g*PICK_GROUP+:PICK_GROUP] &
          {PICK_GROUP{any[g] && !below[g]}};
    end
    return result[PAIRS-1:0];
  endfunction

  // Register the RetryAck, so that the late response decision drives only this register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else begin
      push_valid_r <= i_retry;
    end
  end

  always_ff @(posedge i_clk) begin
    push_r.rn <= i_retry_rn;
    push_r.qos_class <= i_retry_class;
  end

  // Find the classes with credits past the queue, and the pairs of a class with
  // no row. With one class the queue is then empty, so the shared rows serve.
  always_comb begin
    class_spilled = '0;
    for (int r = 0; r < NUM_RN; r++) begin
      for (int c = 0; c < CLASSES; c++) begin
        class_spilled[c] = class_spilled[c] || spill_any_r[pair_of(r, c)];
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      for (int r = 0; r < NUM_RN; r++) begin
        first_of_class[pair_of(r, c)] = (CLASSES > 1) && class_empty_r[c] &&
            spill_any_r[pair_of(r, c)];
      end
    end
  end

  // Queue a credit while a shared row is free and no credit waits past the
  // queue, else count it for its pair. The last row of each class is kept for
  // a class that has none, so every class with owed credits soon has a row and
  // a free entry never waits for a credit stuck past the queue. A refill in
  // flight is older than the push. The total counts a spilled push a cycle
  // late, so a push spilled in the last cycle also sends this one past the
  // queue, and a refill a cycle late, which can only spill a push needlessly.
  assign may_take_at = INDEXES'(i_may_take);
  assign empty_at = INDEXES'(class_empty_r);
  assign spilled_at = INDEXES'(class_spilled);
  assign push_first = empty_at[push_r.qos_class] && !spilled_at[push_r.qos_class] &&
      (count_r != FULL);
  assign push_queue = push_valid_r && !refill_valid_r &&
      (((spill_total_r == '0) && !push_spill_r && (count_r < SHARED)) || push_first);
  assign push_spill = push_valid_r && !push_queue;

  // Move spilled credits into the queue as rows free, taking the pairs in turn
  // so that none is passed over for good. Pairs of a class with no row go
  // first, into the kept rows, with a turn of their own so that they do not
  // move the turn of the shared rows. Each group's lowest pair is found from
  // registers, the group and its pair are picked the cycle after into a
  // candidate, and that is committed the cycle after when its rows have room.
  assign pick_first = (CLASSES > 1) && !refill_valid_r && ((class_empty_r & class_spilled) != '0);
  assign pick_valid = (spill_any_r != '0);

  // Register the lowest pairs of each group for both picks. A commit changes
  // the spill counts and the turns, so a pick made in its cycle is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_first_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid && !commit;
      pick_first_r <= pick_first;
    end
  end

  always_ff @(posedge i_clk) begin
    first_above_lowest_r <= lowest_each(first_of_class & first_above_r);
    first_all_lowest_r <= lowest_each(first_of_class);
    first_above_any_r <= any_each(first_of_class & first_above_r);
    first_all_any_r <= any_each(first_of_class);
    shared_above_lowest_r <= lowest_each(spill_any_r & shared_above_r);
    shared_all_lowest_r <= lowest_each(spill_any_r);
    shared_above_any_r <= any_each(spill_any_r & shared_above_r);
    shared_all_any_r <= any_each(spill_any_r);
  end

  // Pick the pair of the lowest group, taking the pairs above the turn first
  assign first_pick = take_group(
      first_above_lowest_r, first_all_lowest_r, first_above_any_r, first_all_any_r
  );
  assign shared_pick = take_group(
      shared_above_lowest_r, shared_all_lowest_r, shared_above_any_r, shared_all_any_r
  );

  // Encode both one-hot picks, and choose between them after, which keeps
  // the choice off the wide vectors
  always_comb begin
    first_idx = '0;
    shared_idx = '0;
    first_credit = '0;
    shared_credit = '0;
    for (int r = 0; r < NUM_RN; r++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (first_pick[pair_of(r, c)]) begin
          first_idx = first_idx | PAIR_W'(pair_of(r, c));
          first_credit.rn = first_credit.rn | rn_idx_t'(r);
          first_credit.qos_class = first_credit.qos_class | CLASS_W'(c);
        end
        if (shared_pick[pair_of(r, c)]) begin
          shared_idx = shared_idx | PAIR_W'(pair_of(r, c));
          shared_credit.rn = shared_credit.rn | rn_idx_t'(r);
          shared_credit.qos_class = shared_credit.qos_class | CLASS_W'(c);
        end
      end
    end
  end

  // Take a candidate from each pick made after the last commit, so a refill
  // takes at most every third cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_first_r <= 1'b0;
    end else begin
      cand_valid_r <= pick_valid_r && !commit;
      cand_first_r <= pick_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_idx_r <= pick_first_r ? first_idx : shared_idx;
    cand_r <= pick_first_r ? first_credit : shared_credit;
  end

  // Commit the candidate while its rows have room. A candidate for the shared
  // rows gives way to a class that has just run out of rows.
  assign used = count_r + count_t'(refill_valid_r) + count_t'(push_valid_r);
  assign commit = cand_valid_r && (cand_first_r ? (used < FULL) : ((used < SHARED) && !pick_first));

  // Move the turn past the committed pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_above_r  <= '0;
      shared_above_r <= '0;
    end else if (commit) begin
      for (int p = 0; p < PAIRS; p++) begin
        if (cand_first_r) begin
          first_above_r[p] <= (PAIR_W'(p) > cand_idx_r);
        end else begin
          shared_above_r[p] <= (PAIR_W'(p) > cand_idx_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_valid_r <= 1'b0;
    end else begin
      refill_valid_r <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    refill_r <= cand_r;
  end

  // Count spilled pushes and refills in the total a cycle late, as both are
  // decided late and the total would put a carry chain behind them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_spill_r <= 1'b0;
      commit_r <= 1'b0;
    end else begin
      push_spill_r <= push_spill;
      commit_r <= commit;
    end
  end

  // Count spilled credits per pair and in all, with a flag per pair that keeps
  // the count compare off the refill pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_r <= '0;
      spill_any_r <= '0;
      spill_total_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RN; r++) begin
        for (int c = 0; c < CLASSES; c++) begin
          logic up;
          logic down;
          up = push_spill && (push_r.rn == rn_idx_t'(r)) && (push_r.qos_class == CLASS_W'(c)) &&
              (spill_r[pair_of(r, c)] != SPILL_MAX);
          down = commit && (cand_idx_r == PAIR_W'(pair_of(r, c)));
          if (up && !down) begin
            spill_r[pair_of(r, c)] <= spill_r[pair_of(r, c)] + 1'b1;
            spill_any_r[pair_of(r, c)] <= 1'b1;
          end else if (down && !up) begin
            spill_r[pair_of(r, c)] <= spill_r[pair_of(r, c)] - 1'b1;
            spill_any_r[pair_of(r, c)] <= (spill_r[pair_of(r, c)] != spill_t'(1));
          end
        end
      end
      if (push_spill_r && !commit_r) begin
        spill_total_r <= spill_total_r + 1'b1;
      end else if (commit_r && !push_spill_r) begin
        spill_total_r <= spill_total_r - 1'b1;
      end
    end
  end

  // Pick the oldest row whose class may take an entry. The prefix OR is built
  // in log2(DEPTH) levels, as a loop over the rows would ripple. A grant goes
  // to that row only when the row is in reach, which is decided apart from
  // the class flags and joined at the valid, so the row select stays short.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      eligible[i] = row_valid_r[i] && may_take_at[row_r[i].qos_class];
    end
    at_or_after = eligible;
    for (int span = 1; span < DEPTH; span = span * 2) begin
      for (int i = DEPTH - 1; i >= span; i--) begin
        at_or_after[i] = at_or_after[i] || at_or_after[i-span];
      end
    end
    first[0] = eligible[0];
    for (int i = 1; i < DEPTH; i++) begin
      first[i] = eligible[i] && !at_or_after[i-1];
    end

    // Take the head row alone when there is one class, as the rows are packed
    if (CLASSES == 1) begin
      first = '0;
      first[0] = eligible[0];
      at_or_after = {DEPTH{eligible[0]}};
    end
  end

  always_comb begin
    o_grant_rn = '0;
    o_grant_class = '0;
    for (int i = 0; i < DEPTH; i++) begin
      o_grant_rn = o_grant_rn | (row_r[i].rn & {RN_IDX_W{first[i]}});
      o_grant_class = o_grant_class | (row_r[i].qos_class & {CLASS_W{first[i]}});
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      o_queued[c] = (class_count_r[c] != '0);
    end
  end

  // Close the gap of a granted row and write a push behind the last row. The
  // row compares come from the count register, so the grant only selects.
  assign write = push_queue || refill_valid_r;
  assign write_data = refill_valid_r ? refill_r : push_r;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      at_count[i] = (count_r == count_t'(i));
      below_count[i] = (count_r == count_t'(i + 1));
      write_row[i] = write && (i_grant ? below_count[i] : at_count[i]);
      shift[i] = i_grant && at_or_after[i];
    end
  end

  if (CLASSES > 1) begin : g_budget
    localparam int PASS_LIMIT = NUM_RN - 1;
    localparam int BUDGET_W = $clog2(PASS_LIMIT + 1);

    typedef logic [BUDGET_W-1:0] budget_t;

    // Grants that may still pass each row, and a flag for none left
    budget_t [DEPTH-1:0] budget_r;
    budget_t [DEPTH-1:0] budget_nxt;
    logic [DEPTH-1:0] spent_r;
    logic [DEPTH-1:0] spent_nxt;
    logic [DEPTH-1:0] spent_ahead;
    logic [1:0][CLASSES-1:0] ahead_if;
    logic [DEPTH-1:0] passed;
    logic [CLASSES-1:0] ahead_rows;
    logic [CLASSES-1:0] ahead_nxt;
    logic [CLASSES-1:0] ahead_r;
    budget_t write_budget;

    // Give a new credit the passes left before the requester would wait past
    // the fairness bound, counted from the rows queued ahead of it
    assign write_budget = (count_r >= count_t'(PASS_LIMIT)) ? '0 :
        budget_t'(count_t'(PASS_LIMIT) - count_r);

    // Find the rows at or ahead of the first row with no passes left. Rows
    // past the count are spent, and never ahead of a queued row.
    always_comb begin
      spent_ahead = spent_r << 1;
      for (int span = 1; span < DEPTH; span = span * 2) begin
        spent_ahead = spent_ahead | (spent_ahead << span);
      end
      reach = ~spent_ahead;
    end

    // Note the classes with a row in reach
    always_comb begin
      for (int c = 0; c < CLASSES; c++) begin
        ahead_rows[c] = 1'b0;
        for (int i = 0; i < DEPTH; i++) begin
          ahead_rows[c] = ahead_rows[c] ||
              (row_valid_r[i] && reach[i] && (row_r[i].qos_class == CLASS_W'(c)));
        end
      end
    end

    // Move the budgets with their rows, and take one from each row a grant passes
    assign passed = {DEPTH{i_grant}} & row_valid_r & ~at_or_after;

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        budget_nxt[i] = budget_r[i];
        spent_nxt[i]  = spent_r[i];
        if (write_row[i]) begin
          budget_nxt[i] = write_budget;
          spent_nxt[i]  = (write_budget == '0);
        end else if (shift[i]) begin
          budget_nxt[i] = (i + 1 < DEPTH) ? budget_r[(i+1)%DEPTH] : '0;
          spent_nxt[i]  = (i + 1 < DEPTH) ? spent_r[(i+1)%DEPTH] : 1'b1;
        end else if (passed[i]) begin
          budget_nxt[i] = budget_r[i] - 1'b1;
          spent_nxt[i]  = (budget_r[i] == budget_t'(1));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        budget_r <= '0;
        spent_r  <= '1;
      end else begin
        budget_r <= budget_nxt;
        spent_r  <= spent_nxt;
      end
    end

    // Register the classes in reach from the next rows and budgets, found both
    // with and without a grant and picked by the grant last. The grant is late
    // and reaches every row, so it must not drive the prefix over the budgets.
    always_comb begin
      for (int g = 0; g < 2; g++) begin
        logic [DEPTH-1:0] hyp_valid;
        logic [DEPTH-1:0] hyp_spent;
        logic [DEPTH-1:0] hyp_ahead;
        logic [DEPTH-1:0][CLASS_W-1:0] hyp_class;
        for (int i = 0; i < DEPTH; i++) begin
          hyp_valid[i] = row_valid_r[i];
          hyp_spent[i] = spent_r[i];
          hyp_class[i] = row_r[i].qos_class;
          if (write && ((g == 1) ? below_count[i] : at_count[i])) begin
            hyp_valid[i] = 1'b1;
            hyp_spent[i] = (write_budget == '0);
            hyp_class[i] = write_data.qos_class;
          end else if ((g == 1) && at_or_after[i]) begin
            hyp_valid[i] = (i + 1 < DEPTH) ? row_valid_r[(i+1)%DEPTH] : 1'b0;
            hyp_spent[i] = (i + 1 < DEPTH) ? spent_r[(i+1)%DEPTH] : 1'b1;
            if (i + 1 < DEPTH) begin
              hyp_class[i] = row_r[(i+1)%DEPTH].qos_class;
            end
          end else if ((g == 1) && row_valid_r[i]) begin
            hyp_spent[i] = (budget_r[i] == budget_t'(1));
          end
        end

        // Find the rows at or ahead of the first spent row
        hyp_ahead = hyp_spent << 1;
        for (int span = 1; span < DEPTH; span = span * 2) begin
          hyp_ahead = hyp_ahead | (hyp_ahead << span);
        end
        for (int c = 0; c < CLASSES; c++) begin
          ahead_if[g][c] = 1'b0;
          for (int i = 0; i < DEPTH; i++) begin
            ahead_if[g][c] = ahead_if[g][c] ||
                (hyp_valid[i] && !hyp_ahead[i] && (hyp_class[i] == CLASS_W'(c)));
          end
        end
      end
    end

    assign ahead_nxt = i_grant ? ahead_if[1] : ahead_if[0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ahead_r <= '0;
      end else begin
        ahead_r <= ahead_nxt;
      end
    end

    assign o_ahead = ahead_r;

    a_ahead_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r == ahead_rows)
    else $error("registered classes in reach differ from the rows");

    // Assertions
    for (genvar i = 0; i < DEPTH; i++) begin : g_row
      a_spent_flag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) spent_r[i] == (budget_r[i] == '0));

      a_pass_budget :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) passed[i] |-> !spent_r[i])
      else $error("owed credit in row %0d passed with no passes left", i);

      a_budget_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       row_valid_r[i] && !spent_r[i] |-> 32'(budget_r[i]) + i <= PASS_LIMIT);
    end
  end else begin : g_head
    assign reach   = '1;
    assign o_ahead = o_queued;
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      row_valid_nxt[i] = row_valid_r[i];
      row_nxt[i] = row_r[i];
      if (write_row[i]) begin
        row_valid_nxt[i] = 1'b1;
        row_nxt[i] = write_data;
      end else if (shift[i]) begin
        row_valid_nxt[i] = (i + 1 < DEPTH) ? row_valid_r[(i+1)%DEPTH] : 1'b0;
        if (i + 1 < DEPTH) begin
          row_nxt[i] = row_r[(i+1)%DEPTH];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else begin
      row_valid_r <= row_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= row_nxt;
  end

  // Count queued rows in all and per class
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      class_count_r <= '0;
      class_empty_r <= '1;
    end else begin
      if (write && !i_grant) begin
        count_r <= count_r + 1'b1;
      end else if (i_grant && !write) begin
        count_r <= count_r - 1'b1;
      end
      for (int c = 0; c < CLASSES; c++) begin
        logic up;
        logic down;
        up   = write && (write_data.qos_class == CLASS_W'(c));
        down = i_grant && (o_grant_class == CLASS_W'(c));
        if (up && !down) begin
          class_count_r[c] <= class_count_r[c] + 1'b1;
        end else if (down && !up) begin
          class_count_r[c] <= class_count_r[c] - 1'b1;
        end
        class_empty_r[c] <= !up && ((class_count_r[c] == '0) ||
                                    (down && (class_count_r[c] == count_t'(1))));
      end
    end
  end

  // Assertions
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> |(first & reach))
  else $error("grant without an eligible owed credit in reach");

  a_ahead_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (|(first & reach)) == (|(o_ahead & i_may_take)));

  a_queued_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (|eligible) == (|(o_queued & i_may_take)));

  a_rows_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   row_valid_r == DEPTH'((DEPTH + 1)'((DEPTH + 1)'(1) << count_r) - 1'b1));

  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> count_r != FULL);

  a_empty_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) class_empty_r == ~o_queued);

  a_room_for_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == FULL |-> &o_queued)
  else $error("owed-credit queue full while a class has no row");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push_queue && refill_valid_r));

  a_commit_spilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> spill_any_r[cand_idx_r])
  else $error("refill of a pair with no spilled credit");

  a_pick_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pick_first == (!refill_valid_r && (first_of_class != '0)));

  a_commit_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit && cand_first_r |-> empty_at[cand_r.qos_class] && !refill_valid_r);

  a_spill_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (spill_total_r + total_t'(push_spill_r) - total_t'(commit_r) == '0) ==
                   (spill_any_r == '0));

  for (genvar p = 0; p < PAIRS; p++) begin : g_spill_any
    a_spill_any :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spill_any_r[p] == (spill_r[p] != '0));
  end

  a_spill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_spill |-> spill_r[pair_of(
      int'(push_r.rn), int'(push_r.qos_class)
  )] != SPILL_MAX)
  else $error("spilled-credit count full, a retried request would get no credit");

endmodule
