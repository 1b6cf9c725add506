// RAM wrapper testbench

module tb;

  localparam int CASES = 9;

  logic clk;
  logic rst_n;
  logic [CASES-1:0] done;
  int errors[CASES];
  int total;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Flops, and each macro shape with tiling in width and depth
  tb_ram_case #(
      .KIND (0),
      .DEPTH(64),
      .WIDTH(32)
  ) u_1rw_flops (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_ram_case #(
      .KIND (0),
      .DEPTH(512),
      .WIDTH(816)
  ) u_1rw_256x256 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_ram_case #(
      .KIND (0),
      .DEPTH(64),
      .WIDTH(300)
  ) u_1rw_64x256 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_ram_case #(
      .KIND (1),
      .DEPTH(4096),
      .WIDTH(100)
  ) u_2cycle_2048x39 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  tb_ram_case #(
      .KIND (1),
      .DEPTH(1024),
      .WIDTH(576)
  ) u_2cycle_256x256 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  tb_ram_case #(
      .KIND (0),
      .DEPTH(128),
      .WIDTH(200)
  ) u_1rw_128x64 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  tb_ram_case #(
      .KIND (2),
      .DEPTH(4096),
      .WIDTH(21)
  ) u_1r1w_128x64 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  tb_ram_case #(
      .KIND (2),
      .DEPTH(64),
      .WIDTH(331)
  ) u_1r1w_64x64 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[7]),
      .o_errors(errors[7])
  );

  tb_ram_case #(
      .KIND (2),
      .DEPTH(32),
      .WIDTH(200)
  ) u_1r1w_32x46 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[8]),
      .o_errors(errors[8])
  );

  // Run every case to its end and report
  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_ram: %0d cases started", CASES);
    wait (&done);
    total = 0;
    for (int i = 0; i < CASES; i++) begin
      total += errors[i];
    end
    if (total != 0) begin
      $error("tb_ram: %0d mismatches", total);
    end else begin
      $display("tb_ram: PASS, %0d cases", CASES);
    end
    $finish;
  end

endmodule
