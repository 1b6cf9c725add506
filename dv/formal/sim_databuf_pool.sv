// Data-buffer line pool properties under random takes and frees

module sim_databuf_pool;

  import ehn_pkg::*;

  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [1:0] take_valid;
  owner_t [1:0] take_owner;
  logic trk_free_valid;
  db_line_t trk_free_line;
  logic vb_free_valid;
  db_line_t vb_free_line;
  logic handoff_valid;
  db_line_t handoff_line;
  logic rel_valid;
  db_line_t rel_line;
  owner_t look_owner;
  owner_t watch_owner;
  logic [DB_LINES-1:0] held;
  logic [DB_LINE_W:0] free_count;
  db_line_t [1:0] take_line;
  logic freed;
  logic look_has;
  db_line_t look_line;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ehn_databuf_pool_fv u_fv (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_take_valid    (take_valid),
      .i_take_owner    (take_owner),
      .i_trk_free_valid(trk_free_valid),
      .i_trk_free_line (trk_free_line),
      .i_vb_free_valid (vb_free_valid),
      .i_vb_free_line  (vb_free_line),
      .i_handoff_valid (handoff_valid),
      .i_handoff_line  (handoff_line),
      .i_rel_valid     (rel_valid),
      .i_rel_line      (rel_line),
      .i_look_owner    (look_owner),
      .i_watch_owner   (watch_owner),
      .o_held          (held),
      .o_free_count    (free_count),
      .o_take_line     (take_line),
      .o_freed         (freed),
      .o_look_has      (look_has),
      .o_look_line     (look_line)
  );

  // Pick a random held line that no other port frees in this cycle
  function automatic int pick_held(input logic [DB_LINES-1:0] candidates);
    int count;
    int choice;
    count = $countones(candidates);
    if (count == 0) return -1;
    choice = $urandom_range(count - 1);
    for (int l = 0; l < DB_LINES; l++) begin
      if (candidates[l]) begin
        if (choice == 0) return l;
        choice--;
      end
    end
    return -1;
  endfunction

  int takes = 0;
  int frees = 0;
  int pulses = 0;
  int looks = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      takes  <= takes + 32'(take_valid[0]) + 32'(take_valid[1]);
      frees  <= frees + 32'(trk_free_valid) + 32'(vb_free_valid) + 32'(rel_valid);
      pulses <= pulses + 32'(freed);
      looks  <= looks + 32'(look_has);
    end
  end

  initial begin
    int take_percent;
    int free_percent;
    int line;
    logic [DB_LINES-1:0] left;

    rst_n = 1'b0;
    take_valid = '0;
    take_owner = '0;
    {trk_free_valid, vb_free_valid, rel_valid, handoff_valid} = '0;
    {trk_free_line, vb_free_line, rel_line, handoff_line} = '0;
    look_owner = '0;
    watch_owner = OWNER_W'($urandom_range(OWNERS - 1));
    take_percent = 50;
    free_percent = 25;
    $display("sim_databuf_pool: %0d cycles, %0d lines, %0d owners", CYCLES, DB_LINES, OWNERS);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Move between filling the pool and draining it
      if (cycle % 400 == 0) begin
        take_percent = 10 + 20 * $urandom_range(4);
        free_percent = 5 + 10 * $urandom_range(2);
        $display("sim_databuf_pool: cycle %0d, %0d lines free, take %0d%%, free %0d%% per port",
                 cycle, free_count, take_percent, free_percent);
      end

      // Reset in mid-traffic and watch another owner
      if (cycle % 6000 == 5999) begin
        rst_n = 1'b0;
        watch_owner = OWNER_W'($urandom_range(OWNERS - 1));
      end else begin
        rst_n = 1'b1;
      end

      // Take up to two lines for two different owners
      take_valid[0] = (free_count != '0) && ($urandom_range(99) < take_percent);
      take_valid[1] = take_valid[0] && (free_count >= 2) && ($urandom_range(99) < take_percent);
      take_owner[0] = OWNER_W'($urandom_range(OWNERS - 1));
      take_owner[1] = OWNER_W'((32'(take_owner[0]) + 1 + $urandom_range(OWNERS - 2)) % OWNERS);

      // Free up to three different held lines, and hand one off now and then
      left = held;
      line = pick_held(left);
      trk_free_valid = (line >= 0) && ($urandom_range(99) < free_percent);
      trk_free_line = DB_LINE_W'((line < 0) ? 0 : line);
      if (trk_free_valid) left[trk_free_line] = 1'b0;
      line = pick_held(left);
      vb_free_valid = (line >= 0) && ($urandom_range(99) < free_percent);
      vb_free_line = DB_LINE_W'((line < 0) ? 0 : line);
      if (vb_free_valid) left[vb_free_line] = 1'b0;
      line = pick_held(left);
      rel_valid = (line >= 0) && ($urandom_range(99) < free_percent);
      rel_line = DB_LINE_W'((line < 0) ? 0 : line);
      line = pick_held(held);
      handoff_valid = (line >= 0) && ($urandom_range(99) < 10);
      handoff_line = DB_LINE_W'((line < 0) ? 0 : line);

      // Look up a random owner, and often the watched one
      look_owner = ($urandom_range(3) == 0) ? watch_owner : OWNER_W'($urandom_range(OWNERS - 1));
    end

    $display("sim_databuf_pool: %0d takes, %0d frees, %0d freed pulses, %0d owner lookups hit",
             takes, frees, pulses, looks);
    if (takes == 0 || frees == 0 || looks == 0) $fatal(1, "sim_databuf_pool: traffic missing");
    $display("sim_databuf_pool: passed");
    $finish;
  end

endmodule
