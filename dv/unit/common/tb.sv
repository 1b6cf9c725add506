// Shared-module testbench

module tb;

  import tb_pkg::*;

  localparam int FIFOS = 5;
  localparam int ARBITERS = 5;
  localparam int CODES = 11;
  localparam int MERGES = 3;
  localparam int FIFO_DEPTHS[FIFOS] = '{1, 2, 3, 4, 16};
  localparam int ARBITER_SIZES[ARBITERS] = '{1, 3, 4, 48, 64};
  localparam int MERGE_SIZES[MERGES] = '{1, 2, 5};

  // Required code widths, then the ones the slice uses and the range ends
  localparam int CODE_WIDTHS[CODES] = '{16, 26, 32, 64, 72, 80, 15, 36, 44, 8, 128};

  logic clk;
  logic [FIFOS-1:0] fifo_done;
  logic [ARBITERS-1:0] arbiter_done;
  logic [CODES-1:0] code_done;
  logic [MERGES-1:0] merge_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < FIFOS; i++) begin : g_fifo
    tb_fifo #(
        .DEPTH(FIFO_DEPTHS[i])
    ) u_fifo (
        .i_clk (clk),
        .o_done(fifo_done[i])
    );
  end

  for (genvar i = 0; i < ARBITERS; i++) begin : g_arb
    tb_arb #(
        .N(ARBITER_SIZES[i])
    ) u_arb (
        .i_clk (clk),
        .o_done(arbiter_done[i])
    );
  end

  for (genvar i = 0; i < CODES; i++) begin : g_secded
    tb_secded #(.DATA_W(CODE_WIDTHS[i])) u_secded (.o_done(code_done[i]));
  end

  for (genvar i = 0; i < MERGES; i++) begin : g_merge
    tb_err_merge #(
        .N(MERGE_SIZES[i])
    ) u_merge (
        .i_clk (clk),
        .o_done(merge_done[i])
    );
  end

  // Finish once every unit is done
  initial begin
    $display("tb: %0d FIFOs, %0d arbiters, %0d codes and %0d error merges under test", FIFOS,
             ARBITERS, CODES, MERGES);
    wait (&{fifo_done, arbiter_done, code_done, merge_done});
    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb: failed");
    $display("tb: passed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #1_000_000;
    $fatal(1, "tb: timed out");
  end

endmodule
