// Single-port RAM, 1-cycle read

module ehn_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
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

  localparam int FLOP_BITS_MAX = 4096;

  // Macro shapes
  localparam int MACRO_2048X39 = 0;
  localparam int MACRO_256X256 = 1;
  localparam int MACRO_128X64 = 2;
  localparam int MACRO_64X256 = 3;

  // Take the deepest macro that the array fills, to leave no rows unused
  localparam int MACRO = DEPTH >= 2048 ? MACRO_2048X39 :
                         DEPTH >= 256 ? MACRO_256X256 :
                         DEPTH >= 128 ? MACRO_128X64 : MACRO_64X256;

  localparam int MACRO_DEPTH = MACRO == MACRO_2048X39 ? 2048 :
                               MACRO == MACRO_256X256 ? 256 :
                               MACRO == MACRO_128X64 ? 128 : 64;
  localparam int MACRO_WIDTH = MACRO == MACRO_2048X39 ? 39 :
                               MACRO == MACRO_256X256 ? 256 :
                               MACRO == MACRO_128X64 ? 64 : 256;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);

  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH != 2 ** AW) begin : g_depth_check
    $error("ehn_ram_1rw: DEPTH %0d is not a power of two", DEPTH);
  end

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write, or read with the output held until the next read
    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    logic [MACRO_AW-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_wide;

    // Split the address into macro row and tile row
    if (AW > MACRO_AW) begin : g_deep
      assign macro_addr = i_addr[MACRO_AW-1:0];
      assign row_sel = i_addr[AW-1:MACRO_AW];
    end else begin : g_shallow
      assign macro_addr = MACRO_AW'(i_addr);
      assign row_sel = '0;
    end

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    // Hold the tile row of the last read for the output select
    if (ROWS > 1) begin : g_select
      logic [ROW_W-1:0] row_sel_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          row_sel_r <= '0;
        end else if (i_ce && !i_we) begin
          row_sel_r <= row_sel;
        end
      end

      assign o_rdata = rdata_wide[row_sel_r][WIDTH-1:0];
    end else begin : g_one_row
      assign o_rdata = rdata_wide[0][WIDTH-1:0];
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_ce;

      assign tile_ce = i_ce && (ROWS == 1 || row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_wide[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // Assertions
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_ce, i_we}));

  a_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ce |-> !$isunknown(i_addr));

endmodule
