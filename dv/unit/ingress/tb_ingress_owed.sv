// Owed-credit queue testbench: grant budgets and the refill of spilled credits

module tb_ingress_owed;

  import ehn_pkg::*;

  localparam int CLASSES = QOS_CLASSES;
  localparam int DEPTH = 2 * NUM_RN;
  localparam int SHARED = DEPTH - CLASSES;
  localparam int PASS_LIMIT = NUM_RN - 1;
  localparam int HOLD_CYCLES = 40;

  logic clk;
  logic rst_n;
  logic retry;
  rn_idx_t retry_rn;
  qos_class_t retry_class;
  logic [CLASSES-1:0] may_take;
  logic [CLASSES-1:0] may_take_next;
  logic [CLASSES-1:0] queued;
  logic [CLASSES-1:0] ahead;
  rn_idx_t grant_rn;
  qos_class_t grant_class;
  logic grant;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_ingress_owed #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_retry      (retry),
      .i_retry_rn   (retry_rn),
      .i_retry_class(retry_class),
      .i_may_take   (may_take),
      .o_queued     (queued),
      .o_ahead      (ahead),
      .o_grant_rn   (grant_rn),
      .o_grant_class(grant_class),
      .i_grant      (grant)
  );

  // Reference queue of the budget rule: one row per credit, oldest first,
  // with the grants that may still pass it
  typedef struct {
    int rn;
    int qos_class;
    int budget;
  } row_t;

  row_t model[$];
  logic model_on;
  logic pend_valid;
  row_t pend_row;

  // Credits granted, in order, and credits owed per (requester, class) pair
  row_t granted[$];
  int owed[NUM_RN][CLASSES];

  int checks;
  int errors;
  int cycle;
  logic grant_on;

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_ingress_owed: cycle %0d: %s", cycle, what);
    end
  endfunction

  // Oldest row at or ahead of the first row with no passes left whose class
  // may take an entry, or -1
  function automatic int model_pick();
    for (int i = 0; i < model.size(); i++) begin
      if (may_take[model[i].qos_class]) return i;
      if (model[i].budget == 0) return -1;
    end
    return -1;
  endfunction

  // Run one cycle: send a RetryAck if asked, grant when the queue offers one,
  // and check the offer against the reference queue while it is followed
  task automatic step(input logic send, input int rn, input int qos_class);
    int   pick;
    int   count;
    logic offered;
    @(negedge clk);
    cycle++;
    may_take = may_take_next;
    retry = send;
    retry_rn = rn_idx_t'(rn);
    retry_class = qos_class_t'(qos_class);
    #1;
    offered = |(ahead & may_take);
    grant   = grant_on && offered;
    if (model_on) begin
      pick = model_pick();
      expect_true((pick >= 0) == offered, $sformatf(
                  "grant offered %0b, the reference offers row %0d", offered, pick));
      if (pick >= 0 && grant) begin
        expect_true(int'(grant_rn) == model[pick].rn && int'(grant_class) == model[pick].qos_class,
                    $sformatf(
                    "grant to %0d class %0d, expected %0d class %0d",
                    grant_rn,
                    grant_class,
                    model[pick].rn,
                    model[pick].qos_class
                    ));
      end
    end
    if (send) owed[rn][qos_class]++;
    if (grant) begin
      row_t taken;
      taken.rn = int'(grant_rn);
      taken.qos_class = int'(grant_class);
      taken.budget = 0;
      granted.push_back(taken);
      expect_true(owed[taken.rn][taken.qos_class] > 0, $sformatf(
                  "grant to %0d class %0d, which is owed none", taken.rn, taken.qos_class));
      owed[taken.rn][taken.qos_class]--;
    end

    // Step the reference: the grant passes the rows ahead of it, and a credit
    // sent in the cycle before is written with the budget of the rows queued
    if (model_on) begin
      count = model.size();
      if (pick >= 0 && grant) begin
        for (int i = 0; i < pick; i++) model[i].budget--;
        model.delete(pick);
      end
      if (pend_valid) begin
        pend_row.budget = (count >= PASS_LIMIT) ? 0 : PASS_LIMIT - count;
        model.push_back(pend_row);
      end
      pend_valid = send;
      pend_row.rn = rn;
      pend_row.qos_class = qos_class;
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(1'b0, 0, 0);
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    retry = 1'b0;
    grant = 1'b0;
    may_take = '0;
    may_take_next = '0;
    model.delete();
    granted.delete();
    foreach (owed[r, c]) owed[r][c] = 0;
    pend_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A class-1 credit ahead of 60 class-0 credits, while only class 0 may take
  // an entry. The class-0 credits pass it 47 times, then no grant is offered
  // until class 1 may take, and the class-1 credit goes first.
  task automatic run_barrier();
    int passes;
    $display("tb_ingress_owed: barrier, one class-1 credit ahead of 60 class-0 credits");
    restart();
    model_on = 1'b1;
    grant_on = 1'b1;
    may_take_next = 4'b0001;
    step(1'b1, 40, 1);
    for (int k = 0; k < 60; k++) step(1'b1, k % NUM_RN, 0);
    idle(HOLD_CYCLES);
    passes = granted.size();
    expect_true(passes == PASS_LIMIT, $sformatf(
                "%0d grants passed the class-1 credit, expected %0d", passes, PASS_LIMIT));
    expect_true(queued == 4'b0011 && ahead == 4'b0010, $sformatf(
                "queued %b and ahead %b while the class-1 credit holds the grants", queued, ahead));
    may_take_next = 4'b0011;
    idle(1);
    expect_true(
        granted.size() == passes + 1 && granted[passes].rn == 40 && granted[passes].qos_class == 1,
        "class-1 credit not granted next once it may take");
    may_take_next = 4'b0001;
    idle(HOLD_CYCLES);
    expect_true(model.size() == 0 && queued == '0 && granted.size() == 61, $sformatf(
                "%0d credits granted, %0d left in the reference", granted.size(), model.size()));
    model_on = 1'b0;
  endtask

  // Fill the shared rows behind one class-1 credit and spill class-0 and
  // class-1 credits past them. Once the class-1 credit is granted, the spilled
  // class-1 credit goes ahead into a kept row, and the class-0 pairs then
  // refill in turns.
  task automatic run_refill();
    int first_turn;
    int turns[NUM_RN][CLASSES];
    int left[NUM_RN][CLASSES];
    $display("tb_ingress_owed: refill, %0d shared rows and 7 spilled credits", SHARED);
    restart();
    model_on = 1'b0;
    grant_on = 1'b1;
    step(1'b1, 4, 1);
    for (int k = 0; k < SHARED - 1; k++) step(1'b1, k % NUM_RN, 0);
    step(1'b1, 2, 0);
    step(1'b1, 5, 0);
    step(1'b1, 2, 0);
    step(1'b1, 6, 1);
    step(1'b1, 5, 0);
    step(1'b1, 9, 0);
    step(1'b1, 5, 0);
    idle(4);
    expect_true(queued == 4'b0011 && granted.size() == 0, $sformatf(
                "queued %b and %0d grants before any class may take", queued, granted.size()));

    // Grant the class-1 credit. Its spilled successor lands behind the rows
    // with no passes left, so no grant follows while only class 1 may take.
    may_take_next = 4'b0010;
    idle(1);
    expect_true(granted.size() == 1 && granted[0].rn == 4 && granted[0].qos_class == 1,
                "class-1 credit of requester 4 not granted");
    idle(HOLD_CYCLES);
    expect_true(
        granted.size() == 1 && queued == 4'b0011 && ahead == 4'b0001, $sformatf(
        "%0d grants, queued %b and ahead %b after the class-1 refill", granted.size(), queued, ahead
        ));

    // Grant the rest in queue order
    may_take_next = 4'b1111;
    idle(3 * DEPTH);
    expect_true(granted.size() == SHARED + 7 && queued == '0, $sformatf(
                "%0d credits granted, expected %0d", granted.size(), SHARED + 7));
    foreach (owed[r, c]) begin
      expect_true(owed[r][c] == 0, $sformatf(
                  "requester %0d class %0d still owed %0d", r, c, owed[r][c]));
    end
    if (granted.size() != SHARED + 7) return;

    // The queued class-0 credits first, then the spilled class-1 credit
    for (int k = 0; k < SHARED - 1; k++) begin
      expect_true(granted[1+k].rn == k % NUM_RN && granted[1+k].qos_class == 0, $sformatf(
                  "grant %0d to %0d class %0d, expected the queued credit of %0d",
                  1 + k,
                  granted[1+k].rn,
                  granted[1+k].qos_class,
                  k % NUM_RN
                  ));
    end
    first_turn = SHARED;
    expect_true(granted[first_turn].rn == 6 && granted[first_turn].qos_class == 1, $sformatf(
                "grant %0d to %0d class %0d, expected the spilled class-1 credit of 6",
                first_turn,
                granted[first_turn].rn,
                granted[first_turn].qos_class
                ));

    // The spilled class-0 pairs take turns: a pair gets its next credit only
    // once every other pair still owed one has had as many
    foreach (turns[r, c]) begin
      turns[r][c] = 0;
      left[r][c]  = 0;
    end
    left[2][0] = 2;
    left[5][0] = 3;
    left[9][0] = 1;
    for (int k = first_turn + 1; k < granted.size(); k++) begin
      int r;
      r = granted[k].rn;
      expect_true(granted[k].qos_class == 0 && left[r][0] > 0, $sformatf(
                  "refill %0d to %0d class %0d, which spilled no more", k, r, granted[k].qos_class
                  ));
      for (int other = 0; other < NUM_RN; other++) begin
        if (other != r && left[other][0] > 0) begin
          expect_true(turns[other][0] >= turns[r][0], $sformatf(
                      "requester %0d refilled a turn ahead of requester %0d", r, other));
        end
      end
      turns[r][0]++;
      if (left[r][0] > 0) left[r][0]--;
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    model_on = 1'b0;
    grant_on = 1'b0;
    rst_n = 1'b0;
    retry = 1'b0;
    retry_rn = '0;
    retry_class = '0;
    may_take = '0;
    grant = 1'b0;

    run_barrier();
    run_refill();

    $display("tb_ingress_owed: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_ingress_owed: failed");
    $display("tb_ingress_owed: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #1_000_000;
    $fatal(1, "tb_ingress_owed: timed out");
  end

endmodule
