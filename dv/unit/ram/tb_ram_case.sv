// RAM wrapper test case

module tb_ram_case #(
    parameter int KIND = 0,
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int CYCLES = 4000,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int KIND_1RW = 0;
  localparam int KIND_1RW_2CYCLE = 1;
  localparam int KIND_1R1W = 2;
  localparam int LATENCY = KIND == KIND_1RW_2CYCLE ? 2 : 1;

  logic ce;
  logic we;
  logic [AW-1:0] addr;
  logic [AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  // Reference contents, with the rows written so far
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];

  // Expected read data by the cycle it is due
  logic [WIDTH-1:0] expect_data[LATENCY+1];
  bit expect_valid[LATENCY+1];

  int cycle;

  if (KIND == KIND_1R1W) begin : g_1r1w
    ehn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (ce),
        .i_raddr(addr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );
  end else if (KIND == KIND_1RW_2CYCLE) begin : g_1rw_2cycle
    ehn_ram_1rw_2cycle #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end else begin : g_1rw
    ehn_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end

  // Pick a random row, most often among a few hot ones to read back recent writes
  function automatic logic [AW-1:0] pick_row();
    if ($urandom_range(3) == 0) begin
      return AW'($urandom_range(DEPTH - 1));
    end
    return AW'($urandom_range(7) * (DEPTH / 8) + $urandom_range(1));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Drive one access per cycle (every other cycle on the 2-cycle RAM)
  always_ff @(negedge i_clk) begin
    automatic logic [AW-1:0] row = pick_row();

    ce <= 1'b0;
    we <= 1'b0;
    if (i_rst_n && cycle < CYCLES) begin
      if (KIND == KIND_1R1W) begin
        ce <= $urandom_range(1);
        we <= $urandom_range(1);
        addr <= row;
        waddr <= $urandom_range(3) == 0 ? row : pick_row();
      end else if (!(KIND == KIND_1RW_2CYCLE && ce)) begin
        ce   <= $urandom_range(3) != 0;
        we   <= $urandom_range(1);
        addr <= row;
      end
      wdata <= random_word();
    end
  end

  // Check the read data due in this cycle, then record this cycle's access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
      o_errors <= 0;
      for (int i = 0; i <= LATENCY; i++) begin
        expect_valid[i] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;

      if (expect_valid[1] && rdata !== expect_data[1]) begin
        $error("kind %0d %0dx%0d: cycle %0d read data %h, expected %h", KIND, DEPTH, WIDTH, cycle,
               rdata, expect_data[1]);
        o_errors <= o_errors + 1;
      end

      for (int i = 1; i < LATENCY; i++) begin
        expect_valid[i] <= expect_valid[i+1];
        expect_data[i]  <= expect_data[i+1];
      end

      // A read of a row written in the same cycle returns the old contents
      expect_valid[LATENCY] <= 1'b0;
      if (ce && (KIND == KIND_1R1W || !we) && written[addr]) begin
        expect_valid[LATENCY] <= 1'b1;
        expect_data[LATENCY]  <= model[addr];
      end

      if (KIND == KIND_1R1W && we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end else if (KIND != KIND_1R1W && ce && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end
    end
  end

  assign o_done = cycle >= CYCLES + LATENCY + 1;

endmodule
