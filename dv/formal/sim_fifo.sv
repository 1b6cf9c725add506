// FIFO properties under random traffic

module sim_fifo;

  localparam int WIDTH = 8;
  localparam int SIZES = 4;
  localparam int DEPTHS[SIZES] = '{1, 3, 4, 16};
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [SIZES-1:0] push_valid;
  logic [SIZES-1:0][WIDTH-1:0] push_data;
  logic [SIZES-1:0] pop_ready;
  logic [SIZES-1:0] mark;
  logic [SIZES-1:0] push_ready;
  logic [SIZES-1:0] pop_valid;
  logic [SIZES-1:0] track_done;
  int tracked[SIZES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < SIZES; i++) begin : g_fifo
    ehn_fifo_fv #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTHS[i])
    ) u_fv (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_push_valid(push_valid[i]),
        .i_push_data (push_data[i]),
        .i_pop_ready (pop_ready[i]),
        .i_mark      (mark[i]),
        .o_push_ready(push_ready[i]),
        .o_pop_valid (pop_valid[i]),
        .o_track_done(track_done[i])
    );

    int done_count = 0;

    always_ff @(posedge clk) begin
      if (track_done[i]) begin
        done_count <= done_count + 1;
      end
    end

    assign tracked[i] = done_count;
  end

  initial begin
    int push_percent;
    int pop_percent;

    rst_n = 1'b0;
    push_valid = '0;
    push_data = '0;
    pop_ready = '0;
    mark = '0;
    push_percent = 50;
    pop_percent = 50;
    $display("sim_fifo: %0d cycles, depths 1, 3, 4 and 16", CYCLES);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Swing between filling and draining
      if (cycle % 500 == 0) begin
        push_percent = 10 + 20 * $urandom_range(4);
        pop_percent  = 10 + 20 * $urandom_range(4);
        $display("sim_fifo: cycle %0d, push %0d%%, pop %0d%%", cycle, push_percent, pop_percent);
      end

      // Reset in mid-traffic now and then
      rst_n = !(cycle % 7000 == 6999);

      for (int i = 0; i < SIZES; i++) begin
        push_valid[i] = push_ready[i] && ($urandom_range(99) < push_percent);
        push_data[i]  = WIDTH'($urandom);
        pop_ready[i]  = pop_valid[i] && ($urandom_range(99) < pop_percent);
        mark[i]       = ($urandom_range(3) == 0);
      end
    end

    foreach (tracked[i]) begin
      $display("sim_fifo: depth %0d, %0d tracked items checked", DEPTHS[i], tracked[i]);
      if (tracked[i] == 0) $fatal(1, "sim_fifo: no item was tracked through depth %0d", DEPTHS[i]);
    end
    $display("sim_fifo: passed");
    $finish;
  end

endmodule
