// Register block testbench

module tb_csr;

  import ehn_pkg::*;

  localparam int MODE_REGS = 43;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  logic drain_req;
  logic degrade_clear;
  logic fence_clear;
  logic fence_any;
  logic fence_all;
  logic absorb_clear;
  logic vb_absorb_clear;
  logic [VB_TXN_IDS-1:0] vb_absorbed;
  line_addr_t [VB_TXN_IDS-1:0] vb_absorb_addr;
  logic [8:0] idle;
  logic [ERR_SOURCES-1:0] err_valid;
  err_rpt_t [ERR_SOURCES-1:0] err;
  logic [CE_SOURCES-1:0] ce;
  logic err_irq;

  ehn_ras_csr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (3'b000),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_cfg            (cfg),
      .o_drain_req      (drain_req),
      .o_degrade_clear  (degrade_clear),
      .o_fence_clear    (fence_clear),
      .i_fence_any      (fence_any),
      .i_fence_all      (fence_all),
      .o_absorb_clear   (absorb_clear),
      .o_vb_absorb_clear(vb_absorb_clear),
      .i_vb_absorbed    (vb_absorbed),
      .i_vb_absorb_addr (vb_absorb_addr),
      .i_init_done      (1'b1),
      .i_idle           (idle),
      .i_err_valid      (err_valid),
      .i_err            (err),
      .i_ce             (ce),
      .o_err_irq        (err_irq)
  );

  // Mode registers with the bits that software may set, from the register map
  logic [11:0] mode_addr[MODE_REGS];
  logic [31:0] mode_bits[MODE_REGS];

  // Pulses seen since the last look
  int fence_pulses;
  int absorb_pulses;
  int vb_absorb_pulses;

  // Count pulses out of reset only, since a random start state can leave a pulse
  // register high while reset is asserted
  always @(posedge clk) begin
    if (rst_n && fence_clear) fence_pulses++;
    if (rst_n && absorb_clear) absorb_pulses++;
    if (rst_n && vb_absorb_clear) vb_absorb_pulses++;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_csr: ERROR %s", what);
    end
  endtask

  // One APB transfer, counting its wait states
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      waits++;
      #1;
    end
    rdata = prdata;
    error = pslverr;
    check(waits == (write ? 0 : 1), $sformatf(
          "%s of %h took %0d wait states", write ? "write" : "read", addr, waits));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read of %h raised PSLVERR", addr));
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused, error);
  endtask

  initial begin
    int n;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] value;
    logic error;
    cfg_t cfg_before;

    n = 0;
    foreach (mode_addr[i]) begin
      mode_addr[i] = '0;
      mode_bits[i] = '0;
    end
    mode_addr[n]   = 12'h010;
    mode_bits[n++] = 32'h0000_007f;
    mode_addr[n]   = 12'h014;
    mode_bits[n++] = 32'h0000_007f;
    mode_addr[n]   = 12'h018;
    mode_bits[n++] = 32'h0000_0001;
    mode_addr[n]   = 12'h01c;
    mode_bits[n++] = 32'h0000_0007;
    mode_addr[n]   = 12'h020;
    mode_bits[n++] = 32'hffff_ffff;
    mode_addr[n]   = 12'h024;
    mode_bits[n++] = 32'h0000_0fff;
    mode_addr[n]   = 12'h028;
    mode_bits[n++] = 32'h0000_ffff;
    mode_addr[n]   = 12'h030;
    mode_bits[n++] = 32'h7f7f_7f7f;
    mode_addr[n]   = 12'h034;
    mode_bits[n++] = 32'h0000_0055;
    for (int g = 0; g < 4; g++) begin
      mode_addr[n]   = 12'h040 + 12'(4 * g);
      mode_bits[n++] = 32'h0000_ffff;
    end
    for (int w = 0; w < 3; w++) begin
      mode_addr[n]   = 12'h050 + 12'(4 * w);
      mode_bits[n++] = 32'hffff_ffff;
    end
    mode_addr[n]   = 12'h060;
    mode_bits[n++] = 32'h0000_0001;
    mode_addr[n]   = 12'h064;
    mode_bits[n++] = 32'hffff_ffff;
    mode_addr[n]   = 12'h068;
    mode_bits[n++] = 32'h0000_ffff;
    for (int r = 0; r < MAP_REGIONS; r++) begin
      mode_addr[n]   = 12'h100 + 12'(16 * r);
      mode_bits[n++] = 32'hffff_f000;
      mode_addr[n]   = 12'h104 + 12'(16 * r);
      mode_bits[n++] = 32'h0000_ffff;
      mode_addr[n]   = 12'h108 + 12'(16 * r);
      mode_bits[n++] = 32'h8000_7f00;
    end
    check(n == MODE_REGS, $sformatf("%0d mode registers listed", n));

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    fence_any = 1'b0;
    fence_all = 1'b0;
    vb_absorbed = '0;
    vb_absorb_addr = '0;
    idle = '1;
    err_valid = '0;
    err = '0;
    ce = '0;
    fence_pulses = 0;
    absorb_pulses = 0;
    vb_absorb_pulses = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Every mode register refuses a write while not drained, and while the drain
    // request waits for an idle unit
    for (int phase = 0; phase < 2; phase++) begin
      $display("tb_csr: mode writes %s",
               phase == 0 ? "without a drain request" : "with the drain request and a busy unit");
      if (phase == 1) begin
        idle = 9'h1fe;
        wr(12'h004, 32'h1, error);
        check(!error, "drain request refused");
      end
      foreach (mode_addr[i]) begin
        rd(mode_addr[i], old_value);
        cfg_before = cfg;
        wr(mode_addr[i], ~old_value, error);
        rd(mode_addr[i], new_value);
        check(error, $sformatf("write to %h outside the drained state was accepted", mode_addr[i]));
        check(new_value == old_value && cfg == cfg_before, $sformatf(
              "refused write to %h changed it", mode_addr[i]));
      end
      for (int b = 1; b < 4; b++) begin
        rd(12'h004, old_value);
        cfg_before = cfg;
        wr(12'h004, old_value ^ (32'h1 << b), error);
        rd(12'h004, new_value);
        check(error && new_value == old_value && cfg == cfg_before, $sformatf(
              "CTRL bit %0d changed outside the drained state", b));
      end
    end

    // Drained: every mode register takes its bits
    $display("tb_csr: mode writes in the drained state");
    idle = '1;
    rd(12'h008, value);
    check(value[0], "not drained with the request set and every unit idle");
    foreach (mode_addr[i]) begin
      value = $urandom() & mode_bits[i];
      if (mode_addr[i][11:8] == 4'h1 && mode_addr[i][3:2] == 2'd2) value[5:0] = 6'd20;
      wr(mode_addr[i], value, error);
      rd(mode_addr[i], new_value);
      check(!error, $sformatf("drained write to %h refused", mode_addr[i]));
      check((new_value & mode_bits[i]) == (value & mode_bits[i]), $sformatf(
            "drained write to %h: read %h, wrote %h", mode_addr[i], new_value, value));
    end
    wr(12'h004, 32'hf, error);
    rd(12'h004, new_value);
    check(!error && new_value == 32'hf, "CTRL mode bits not taken in the drained state");
    wr(12'h004, 32'h1, error);
    check(!error, "CTRL mode bits not cleared in the drained state");
    wr(12'h004, 32'h0, error);
    rd(12'h004, new_value);
    check(!error && new_value == 32'h0, "drain request not cleared");

    // Clear commands act in any state
    $display("tb_csr: clear commands and status");
    wr(12'h02c, 32'h1, error);
    check(!error, "FENCE_CLEAR refused");
    wr(12'h038, 32'h1, error);
    check(!error, "ABSORB_CLEAR refused");
    wr(12'h038, 32'h2, error);
    wr(12'h038, 32'h0, error);
    repeat (2) @(posedge clk);
    check(fence_pulses == 1 && absorb_pulses == 1 && vb_absorb_pulses == 1, $sformatf(
          "clear pulses %0d %0d %0d, want 1 1 1", fence_pulses, absorb_pulses, vb_absorb_pulses));
    fence_any = 1'b1;
    fence_all = 1'b1;
    rd(12'h008, value);
    check(value[3:2] == 2'b11, "fence status bits not shown");
    fence_all = 1'b0;
    rd(12'h008, value);
    check(value[3:2] == 2'b01, "whole-SLC fence bit shown while only a set is fenced");

    // Victim-buffer records
    vb_absorbed = 16'h8101;
    for (int i = 0; i < VB_TXN_IDS; i++) begin
      vb_absorb_addr[i] = line_addr_t'({$urandom(), $urandom()});
    end
    rd(12'h03c, value);
    check(value == 32'h8101, $sformatf("VB_ABSORBED reads %h", value));
    for (int i = 0; i < VB_TXN_IDS; i++) begin
      logic [47:0] addr;
      rd(12'h080 + 12'(8 * i), value);
      addr[31:0] = value;
      rd(12'h084 + 12'(8 * i), value);
      addr[47:32] = value[15:0];
      check(addr == {vb_absorb_addr[i], 6'd0} && value[31:16] == '0, $sformatf(
            "record %0d address reads %h", i, addr));
    end

    // Unused record and counter slots read as zero
    err_valid = '1;
    foreach (err[s]) begin
      err[s].sev  = ERR_SEV_UNCORR;
      err[s].addr = addr_t'({$urandom(), $urandom()});
      err[s].info = $urandom();
    end
    ce = '1;
    @(negedge clk);
    err_valid = '0;
    ce = '0;
    for (int s = 0; s < 16; s++) begin
      rd(12'h200 + 12'(16 * s), value);
      check(value[0] == (s < ERR_SOURCES), $sformatf("record %0d status reads %h", s, value));
      rd(12'h20c + 12'(16 * s), value);
      check(s < ERR_SOURCES ? value == err[s].info : value == '0, $sformatf(
            "record %0d info reads %h", s, value));
    end
    for (int c = 0; c < 16; c++) begin
      rd(12'h300 + 12'(4 * c), value);
      check(value == 32'(c < CE_SOURCES), $sformatf("counter %0d reads %h", c, value));
    end

    $display("tb_csr: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_csr: failed");
    $display("tb_csr: passed");
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "tb_csr: timed out");
  end

endmodule
