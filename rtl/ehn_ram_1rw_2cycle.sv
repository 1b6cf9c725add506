// Single-port RAM, 2-cycle access

module ehn_ram_1rw_2cycle #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 576,
    localparam int AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ce,
    input logic i_we,
    input logic [AW-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  logic read_r;
  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] rdata_r;

  ehn_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ce   (i_ce),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(array_rdata)
  );

  // Register the read data one cycle after the array returns it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_ce && !i_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      rdata_r <= array_rdata;
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
  a_one_access_per_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ce |=> !i_ce)
  else $error("2-cycle RAM accessed in consecutive cycles");

endmodule
