// Two-port RAM, one read and one write port, 1-cycle read

module ehn_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_re,
    input logic [AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [AW-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);

  localparam int FLOP_BITS_MAX = 4096;

  // Macro shapes
  localparam int MACRO_128X64 = 0;
  localparam int MACRO_64X64 = 1;
  localparam int MACRO_32X46 = 2;

  // Take the deepest macro that the array fills, to leave no rows unused
  localparam int MACRO = DEPTH >= 128 ? MACRO_128X64 : DEPTH >= 64 ? MACRO_64X64 : MACRO_32X46;

  localparam int MACRO_DEPTH = MACRO == MACRO_128X64 ? 128 : MACRO == MACRO_64X64 ? 64 : 32;
  localparam int MACRO_WIDTH = MACRO == MACRO_32X46 ? 46 : 64;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);

  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH != 2 ** AW) begin : g_depth_check
    $error("ehn_ram_1r1w: DEPTH %0d is not a power of two", DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Read before write, so a read of the row being written returns the old contents
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    logic [MACRO_AW-1:0] macro_raddr;
    logic [MACRO_AW-1:0] macro_waddr;
    logic [ROW_W-1:0] rrow_sel;
    logic [ROW_W-1:0] wrow_sel;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_wide;

    // Split each address into macro row and tile row
    if (AW > MACRO_AW) begin : g_deep
      assign macro_raddr = i_raddr[MACRO_AW-1:0];
      assign macro_waddr = i_waddr[MACRO_AW-1:0];
      assign rrow_sel = i_raddr[AW-1:MACRO_AW];
      assign wrow_sel = i_waddr[AW-1:MACRO_AW];
    end else begin : g_shallow
      assign macro_raddr = MACRO_AW'(i_raddr);
      assign macro_waddr = MACRO_AW'(i_waddr);
      assign rrow_sel = '0;
      assign wrow_sel = '0;
    end

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    // Hold the tile row of the last read for the output select
    if (ROWS > 1) begin : g_select
      logic [ROW_W-1:0] rrow_sel_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rrow_sel_r <= '0;
        end else if (i_re) begin
          rrow_sel_r <= rrow_sel;
        end
      end

      assign o_rdata = rdata_wide[rrow_sel_r][WIDTH-1:0];
    end else begin : g_one_row
      assign o_rdata = rdata_wide[0][WIDTH-1:0];
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_re;
      logic tile_we;

      assign tile_re = i_re && (ROWS == 1 || rrow_sel == ROW_W'(row));
      assign tile_we = i_we && (ROWS == 1 || wrow_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (tile_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (tile_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (tile_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (tile_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

  end

  // Assertions
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_re, i_we}));

  a_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_re |-> !$isunknown(
      i_raddr
  )) and(i_we |-> !$isunknown(
      i_waddr
  )));

endmodule
