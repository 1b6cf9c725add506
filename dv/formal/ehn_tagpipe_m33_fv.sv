// Tag pipe SLC read against its mutant M33

`ifndef FORMAL
// Full-build tag pipe with its S1 set brought out. Inputs left open here are made
// free by the proof script.
module ehn_tagpipe_m33_probe
  import ehn_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    output logic                      o_slc_rd_valid,
    output slc_rd_t                   o_slc_rd,
    output logic    [LINE_ADDR_W-1:0] o_s1_addr
);

  ehn_tagpipe u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_slc_rd_valid(o_slc_rd_valid),
      .o_slc_rd      (o_slc_rd)
  );

  assign o_s1_addr = u_dut.s1.pass.addr;

endmodule

`else
module ehn_tagpipe_m33_fv
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  localparam int SLC_SET_W = $clog2(SLC_SETS_FULL);

  logic slc_rd_valid;
  slc_rd_t slc_rd;
  logic [LINE_ADDR_W-1:0] s1_addr;

  ehn_tagpipe_m33_probe u_probe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_slc_rd_valid(slc_rd_valid),
      .o_slc_rd      (slc_rd),
      .o_s1_addr     (s1_addr)
  );

  // Build the mutant's read command from the same S1 address
  slc_rd_t mutant_rd;

  always_comb begin
    mutant_rd = '1;
    mutant_rd.set[SLC_SET_W-1:0] = s1_addr[SLC_SET_W-1:0];
  end

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Compare the read command of both copies
  always_comb begin
    if (started_r) begin
      f_same_rd : assert (slc_rd == mutant_rd);
    end
  end

  // Reach a read whose set has its top bit set, so the compare is not trivial
  always_comb begin
    if (started_r && i_rst_n) begin
      c_read_top_set : cover (slc_rd_valid && slc_rd.set[SLC_SET_W_MAX-1]);
    end
  end

endmodule
`endif
