// Exclusive monitor against its rules

module ehn_atomic_mon_fv
  import ehn_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input monitor_req_t i_req,
    output logic o_valid,
    output monitor_rsp_t o_rsp
);

  logic valid;
  monitor_rsp_t rsp;

  // The proof reads the RTL on its own, sized by the script
`ifdef FORMAL
  ehn_atomic_mon u_dut (
`else
  ehn_atomic_mon #(
      .SLOTS(SLOTS)
  ) u_dut (
`endif
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_req  (i_req),
      .o_valid(valid),
      .o_rsp  (rsp)
  );

  assign o_valid = valid;
  assign o_rsp   = rsp;

  // Apply each request to the rules in the cycle it is taken
  logic [SLOTS-1:0] model_held_r;
  line_addr_t [SLOTS-1:0] model_line_r;
  logic [SLOTS-1:0] model_holds;
  logic model_exok;
  logic [MONITOR_LATENCY-1:0] expect_valid_r;
  logic [MONITOR_LATENCY-1:0] expect_exok_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      model_holds[s] = model_held_r[s] && model_line_r[s] == i_req.addr;
    end
  end

  assign model_exok = i_req.op == MONITOR_EXCL_STORE && model_holds[i_req.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_held_r <= '0;
    end else if (i_valid) begin
      // Empty the line's other slots, and the requester's own only for CLEAR
      if (i_req.op != MONITOR_EXCL_STORE || model_exok) begin
        if (i_req.op != MONITOR_EXCL_READ || i_req.grant) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (model_holds[s] && (i_req.op == MONITOR_CLEAR || s != int'(i_req.slot))) begin
              model_held_r[s] <= 1'b0;
            end
          end
        end
      end

      // Set the requester's slot
      if (i_req.op == MONITOR_EXCL_READ || (i_req.op == MONITOR_EXCL_STORE && !model_exok)) begin
        model_held_r[i_req.slot] <= 1'b1;
        model_line_r[i_req.slot] <= i_req.addr;
      end
    end
  end

  // Delay the expected results by the monitor latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= '0;
      expect_exok_r  <= '0;
    end else begin
      expect_valid_r <= {expect_valid_r[MONITOR_LATENCY-2:0], i_valid};
      expect_exok_r  <= {expect_exok_r[MONITOR_LATENCY-2:0], i_valid && model_exok};
    end
  end

`ifdef FORMAL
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

  // Legal requests on two lines that differ in the lowest bit
  always_comb begin
    if (i_valid) begin
      assume (int'(i_req.slot) < SLOTS);
      assume (i_req.addr[LINE_ADDR_W-1:1] == '0);
    end
  end

  // Properties as immediate assertions
  always_comb begin
    if (started_r && i_rst_n) begin
      f_valid : assert (valid == expect_valid_r[MONITOR_LATENCY-1]);
      f_exok : assert (!valid || rsp.exok == expect_exok_r[MONITOR_LATENCY-1]);
    end
  end
`else
  // Properties
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid == expect_valid_r[MONITOR_LATENCY-1]);

  a_exok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid |-> rsp.exok == expect_exok_r[MONITOR_LATENCY-1]);
`endif

endmodule
