// FIFO against a queue model

module tb_fifo #(
    parameter int DEPTH  = 4,
    parameter int CYCLES = 4000
) (
    input  logic i_clk,
    output logic o_done
);

  import tb_pkg::*;

  localparam int WIDTH = 16;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  ehn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  logic [WIDTH-1:0] model[$];

  initial begin
    int push_percent;
    int pop_percent;
    int pushes;
    int pops;
    int full_cycles;
    int empty_cycles;
    int resets;
    bit in_reset;

    o_done = 1'b0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
    resets = 0;
    push_percent = 50;
    pop_percent = 50;

    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      in_reset = !rst_n;

      // Compare the outputs with the model
      if (!in_reset) begin
        expect_true(count == COUNT_W'(model.size()), $sformatf(
                    "fifo %0d: count %0d, model %0d", DEPTH, count, model.size()));
        expect_true(push_ready == (model.size() < DEPTH), $sformatf(
                    "fifo %0d: push_ready %0b with %0d held", DEPTH, push_ready, model.size()));
        expect_true(pop_valid == (model.size() != 0), $sformatf(
                    "fifo %0d: pop_valid %0b with %0d held", DEPTH, pop_valid, model.size()));
        if (model.size() != 0) begin
          expect_true(pop_data == model[0], $sformatf(
                      "fifo %0d: pop_data %h, model %h", DEPTH, pop_data, model[0]));
        end
        if (model.size() == DEPTH) full_cycles++;
        if (model.size() == 0) empty_cycles++;
      end

      // Change the traffic mix every few hundred cycles
      if (cycle % 300 == 0) begin
        push_percent = 10 + 40 * $urandom_range(2);
        pop_percent  = 10 + 40 * $urandom_range(2);
      end

      // Reset in mid-traffic, then access in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        resets++;
        model.delete();
      end else if (cycle == CYCLES / 2 + 2) begin
        rst_n = 1'b1;
      end

      // Drive the next cycle, only pushing when ready and popping when valid
      if (!rst_n) begin
        push_valid = 1'b0;
        pop_ready  = 1'b0;
      end else if (cycle == CYCLES / 2 + 2) begin
        push_valid = 1'b1;
        pop_ready  = 1'b0;
      end else begin
        push_valid = (model.size() < DEPTH) && chance(push_percent);
        pop_ready  = (model.size() != 0) && chance(pop_percent);
      end
      push_data = WIDTH'($urandom);

      if (pop_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid) begin
        model.push_back(push_data);
        pushes++;
      end
    end

    // Stop driving, since the other units may run on after this one
    @(negedge i_clk);
    push_valid = 1'b0;
    pop_ready  = 1'b0;

    expect_true(full_cycles > 0 && empty_cycles > 0, $sformatf(
                "fifo %0d: never full or never empty", DEPTH));
    $display("fifo DEPTH=%0d: %0d pushes, %0d pops, %0d full and %0d empty cycles, %0d reset",
             DEPTH, pushes, pops, full_cycles, empty_cycles, resets);
    o_done = 1'b1;
  end

endmodule
