// Exclusive monitor and atomic ALU

module ehn_atomic
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_monitor_valid,
    input monitor_req_t i_monitor,
    output logic o_monitor_valid,
    output monitor_rsp_t o_monitor,
    input logic i_alu_valid,
    input alu_req_t i_alu,
    output logic o_alu_valid,
    output alu_rsp_t o_alu
);

  ehn_atomic_mon u_monitor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_monitor_valid),
      .i_req  (i_monitor),
      .o_valid(o_monitor_valid),
      .o_rsp  (o_monitor)
  );

  ehn_atomic_alu u_alu (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_alu_valid),
      .i_req  (i_alu),
      .o_valid(o_alu_valid),
      .o_rsp  (o_alu)
  );

  // Assertions
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_monitor_valid, o_alu_valid}
  ));

endmodule
