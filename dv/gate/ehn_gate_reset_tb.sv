// Gate-level reset check of the slice

`timescale 1ns / 1ps

module ehn_gate_reset_tb #(
    parameter int RESET_CYCLES = 4
);

  localparam int SF_SETS = 512;
  localparam int RUN_CYCLES = SF_SETS + 100;
  localparam int CREDITS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic rxreq_lcrdv;
  logic rxrsp_lcrdv;
  logic rxdat_lcrdv;
  logic txreq_flitv;
  logic txrsp_flitv;
  logic txsnp_flitv;
  logic txdat_flitv;
  logic pready;
  logic pslverr;
  logic err_irq;

  always #0.87 clk = ~clk;

  // Inputs idle and known, outputs left open but for the control outputs
  ehn_slice dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_node_id    ('0),
      .i_slice_idx  ('0),
      .i_rxreq_flitv(1'b0),
      .i_rxreq_flit ('0),
      .o_rxreq_lcrdv(rxreq_lcrdv),
      .i_rxrsp_flitv(1'b0),
      .i_rxrsp_flit ('0),
      .o_rxrsp_lcrdv(rxrsp_lcrdv),
      .i_rxdat_flitv(1'b0),
      .i_rxdat_flit ('0),
      .o_rxdat_lcrdv(rxdat_lcrdv),
      .o_txreq_flitv(txreq_flitv),
      .o_txreq_flit (),
      .i_txreq_lcrdv(1'b0),
      .o_txrsp_flitv(txrsp_flitv),
      .o_txrsp_flit (),
      .i_txrsp_lcrdv(1'b0),
      .o_txsnp_flitv(txsnp_flitv),
      .o_txsnp_flit (),
      .i_txsnp_lcrdv(1'b0),
      .o_txdat_flitv(txdat_flitv),
      .o_txdat_flit (),
      .i_txdat_lcrdv(1'b0),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      ('0),
      .i_pwdata     ('0),
      .i_pstrb      ('0),
      .i_pprot      ('0),
      .o_prdata     (),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_err_irq    (err_irq)
  );

  // Gather the control outputs, and the RAM enables at the RAM wrappers, which the netlist keeps
  wire [9:0] port_controls = {
    rxreq_lcrdv,
    rxrsp_lcrdv,
    rxdat_lcrdv,
    txreq_flitv,
    txrsp_flitv,
    txsnp_flitv,
    txdat_flitv,
    pready,
    pslverr,
    err_irq
  };
  wire [3:0] sf_ce = {
    dut.\g_tag_bank[3].u_sf .i_ce,
    dut.\g_tag_bank[2].u_sf .i_ce,
    dut.\g_tag_bank[1].u_sf .i_ce,
    dut.\g_tag_bank[0].u_sf .i_ce
  };
  wire [3:0] sf_we = {
    dut.\g_tag_bank[3].u_sf .i_we,
    dut.\g_tag_bank[2].u_sf .i_we,
    dut.\g_tag_bank[1].u_sf .i_we,
    dut.\g_tag_bank[0].u_sf .i_we
  };
  wire [3:0] slct_ce = {
    dut.\g_tag_bank[3].u_slct .i_ce,
    dut.\g_tag_bank[2].u_slct .i_ce,
    dut.\g_tag_bank[1].u_slct .i_ce,
    dut.\g_tag_bank[0].u_slct .i_ce
  };
  wire [3:0] slct_we = {
    dut.\g_tag_bank[3].u_slct .i_we,
    dut.\g_tag_bank[2].u_slct .i_we,
    dut.\g_tag_bank[1].u_slct .i_we,
    dut.\g_tag_bank[0].u_slct .i_we
  };
  wire [3:0] slcd_ce = {
    dut.\g_data_bank[3].u_slcd .i_ce,
    dut.\g_data_bank[2].u_slcd .i_ce,
    dut.\g_data_bank[1].u_slcd .i_ce,
    dut.\g_data_bank[0].u_slcd .i_ce
  };
  wire [3:0] slcd_we = {
    dut.\g_data_bank[3].u_slcd .i_we,
    dut.\g_data_bank[2].u_slcd .i_we,
    dut.\g_data_bank[1].u_slcd .i_we,
    dut.\g_data_bank[0].u_slcd .i_we
  };
  wire [1:0] db_re = {dut.\g_db_bank[1].u_db .i_re, dut.\g_db_bank[0].u_db .i_re};
  wire [1:0] db_we = {dut.\g_db_bank[1].u_db .i_we, dut.\g_db_bank[0].u_db .i_we};
  wire [3:0] plru_enables = {dut.u_sfp.i_re, dut.u_sfp.i_we, dut.u_slcp.i_re, dut.u_slcp.i_we};
  wire [31:0] ram_enables = {
    sf_ce, sf_we, slct_ce, slct_we, slcd_ce, slcd_we, db_re, db_we, plru_enables
  };

  int unknown_cycles = 0;
  int req_credits = 0;
  int rsp_credits = 0;
  int dat_credits = 0;

  // Hold reset from an unknown start, then watch every cycle after it ends
  initial begin
    $display("gate-reset: reset held for %0d cycles from an unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $display("gate-reset: reset released, checking %0d cycles", RUN_CYCLES);
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown({port_controls, ram_enables})) begin
        if (unknown_cycles < 10) begin
          $display(
              "gate-reset: cycle %0d after reset: unknown control output, ports %b, RAM enables %b",
              cycle, port_controls, ram_enables);
        end
        unknown_cycles++;
      end
      req_credits += int'(rxreq_lcrdv === 1'b1);
      rsp_credits += int'(rxrsp_lcrdv === 1'b1);
      dat_credits += int'(rxdat_lcrdv === 1'b1);
      if (cycle % 128 == 0) begin
        $display("gate-reset: cycle %0d, credits REQ %0d RSP %0d DAT %0d", cycle, req_credits,
                 rsp_credits, dat_credits);
      end
    end

    $display(
        "gate-reset: %0d cycles with an unknown control output, credits REQ %0d RSP %0d DAT %0d",
        unknown_cycles, req_credits, rsp_credits, dat_credits);

    // Check the outputs and the credits that the walk releases
    if (unknown_cycles > 0) begin
      $error("gate-reset: control outputs unknown in %0d cycles after reset", unknown_cycles);
    end
    if (req_credits != CREDITS || rsp_credits != CREDITS || dat_credits != CREDITS) begin
      $error("gate-reset: credits REQ %0d RSP %0d DAT %0d, expected %0d each", req_credits,
             rsp_credits, dat_credits, CREDITS);
    end
    if (unknown_cycles == 0 && req_credits == CREDITS && rsp_credits == CREDITS &&
        dat_credits == CREDITS) begin
      $display("gate-reset: PASS");
    end
    $finish;
  end

endmodule
