// Data-buffer SLC port testbench

module tb_slc_databuf;

  import ehn_pkg::*;

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int ROUNDS = 300;

  typedef logic [GRAN_W-1:0] gran_t;
  typedef logic [GRAN_CHK_W-1:0] check_t;

  `include "dv/unit/databuf/tb_databuf_dut.svh"

  int errors;
  int checks;

  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_slc_databuf: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Hsiao code from its column table
  localparam ehn_secded_pkg::columns_t COLUMNS = ehn_secded_pkg::columns(GRAN_W, GRAN_CHK_W);

  function automatic check_t code_check(input gran_t data);
    check_t check;
    check = '0;
    for (int i = 0; i < GRAN_W; i++) if (data[i]) check ^= COLUMNS[i][GRAN_CHK_W-1:0];
    return check;
  endfunction

  // Tie off the ALU answer
  assign alu_rsp_valid = 1'b0;
  assign alu_rsp = '0;

  // Monitors
  int ce_seen;
  int err_seen;
  err_rpt_t last_err;
  dat_flit_t flits[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ce[CE_DB]) ce_seen++;
      if (err_valid) begin
        err_seen++;
        last_err = err;
      end
      if (txdat_valid) flits.push_back(txdat);
    end
  end

  // Inbound write data to keep the write ports busy, to a line of owner 1
  bit inbound_on;
  int inbound_beats;
  int slc_wait;

  always @(negedge clk) begin
    dat_valid <= 1'b0;
    if (rst_n && inbound_on && $urandom_range(99) < 70) begin
      dat_flit_t f;
      f = '0;
      f.txn_id = 8'd1;
      f.opcode = DAT_NON_COPY_BACK_WR_DATA;
      f.data_id = 1'(inbound_beats);
      f.be = '1;
      f.data = {8{$urandom()}};
      dat <= f;
      dat_valid <= 1'b1;
      inbound_beats++;
    end
  end

  // Helpers
  logic [GRANS_PER_LINE-1:0][GRAN_W-1:0] line_data;
  logic [GRANS_PER_LINE-1:0] line_poison;

  task automatic take(input owner_t owner, input line_addr_t addr, output db_line_t line);
    line = take_line[0];
    take_valid = 2'b01;
    take_owner[0] = owner;
    take_addr[0] = addr;
    @(negedge clk);
    take_valid = '0;
    @(negedge clk);
  endtask

  // The data buffer grants an SLC write a cycle ahead of the write
  logic [1:0] slc_wr_grant_r;

  always @(posedge clk) begin
    slc_wr_grant_r <= rst_n ? slc_wr_ready : '0;
  end

  task automatic slc_write(input db_line_t line);
    for (int g = 0; g < GRANS_PER_LINE; g++) begin
      line_data[g] = {$urandom(), $urandom()};
      slc_wr_data.gran[g] = {code_check(line_data[g]), line_data[g]};
    end
    line_poison = 8'($urandom()) & 8'($urandom());
    slc_wr_data.poison = line_poison;
    slc_wr_line = line;
    slc_wr_valid = 2'b11;
    while (slc_wr_valid != '0) begin
      logic [1:0] accepted;
      #1;
      if (slc_wr_grant_r != 2'b11) slc_wait++;
      accepted = slc_wr_valid & slc_wr_grant_r;
      @(negedge clk);
      slc_wr_valid = slc_wr_valid & ~accepted;
    end
  endtask

  task automatic slc_read(input db_line_t line);
    slc_rd_valid = 1'b1;
    slc_rd_line  = line;
    #1;
    while (!slc_rd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    slc_rd_valid = 1'b0;

    // Wait for the data, two cycles after the grant
    @(negedge clk);
  endtask

  initial begin
    db_line_t line;
    db_line_t other;
    int flip_bit;
    errors = 0;
    checks = 0;
    cycle  = 0;
    dut_idle();
    inbound_on = 1'b0;
    inbound_beats = 0;
    slc_wait = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Keep one owner's line under inbound write traffic
    take(1, 42'h1, other);
    inbound_on = 1'b1;

    $display("tb_slc_databuf: %0d line writes and reads through the SLC port under inbound traffic",
             ROUNDS);
    for (int round = 0; round < ROUNDS; round++) begin
      line_addr_t addr;
      addr = {$urandom(), $urandom()};
      take(owner_t'(8 + round % 50), addr, line);
      slc_write(line);

      // Read it back whole
      slc_read(line);
      #1;
      expect_true(
          slc_rd_data.data == line_data && slc_rd_data.poison == line_poison &&
                  slc_rd_data.be == '1,
          $sformatf("line %0d read back wrong", line));

      // Correct one flipped bit, or report two with the line's address
      if (round % 10 == 3 || round % 10 == 7) begin
        flip_bit = $urandom_range(GRAN_ECC_W - 1);
        ram[round%2][line][flip_bit] ^= 1'b1;
        if (round % 10 == 7) ram[round%2][line][(flip_bit+5)%GRAN_ECC_W] ^= 1'b1;
        slc_read(line);
        #1;
        if (round % 10 == 3) begin
          expect_true(slc_rd_data.data == line_data && slc_rd_data.poison == line_poison,
                      "single flip not corrected");
        end else begin
          expect_true(slc_rd_data.poison[round%2*4], "double flip not poisoned");
          repeat (4) @(negedge clk);
          expect_true(last_err.addr == {addr, 6'd0}, $sformatf(
                      "double flip logged at %h, expected %h", last_err.addr, {addr, 6'd0}));
        end
        ram[round%2][line] = {
          ram[round%2][line][DB_ROW_W-1:GRAN_ECC_W],
          code_check(line_data[round%2*4]),
          line_data[round%2*4]
        };
      end

      // Send it, then free it
      if (round % 4 == 0) begin
        tsend_valid = 1'b1;
        tsend = '0;
        tsend.tag = owner_t'(8 + round % 50);
        tsend.line = line;
        tsend.opcode = DAT_COMP_DATA;
        flits.delete();
        #1;
        while (!tsend_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        tsend_valid = 1'b0;
        repeat (6) @(negedge clk);
        expect_true(flits.size() == 2, $sformatf("%0d flits sent for one line", flits.size()));
        if (flits.size() == 2) begin
          for (int b = 0; b < 2; b++) begin
            expect_true(
                flits[b].data == line_data[b*4+:4] && flits[b].poison == line_poison[b*4+:4] &&
                        (flits[b].resp_err == RESP_ERR_DERR) == (line_poison != '0),
                $sformatf("beat %0d sent as %p", b, flits[b]));
          end
        end
      end
      trk_free_valid = 1'b1;
      trk_free_line  = line;
      @(negedge clk);
      trk_free_valid = 1'b0;
      @(negedge clk);
    end
    inbound_on = 1'b0;
    repeat (10) @(negedge clk);

    $display(
        "tb_slc_databuf: %0d inbound beats, %0d cycles an SLC write waited, %0d corrections, %0d errors logged",
        inbound_beats, slc_wait, ce_seen, err_seen);
    expect_true(slc_wait > 0, "no SLC write met inbound traffic");
    expect_true(ce_seen == ROUNDS / 10 && err_seen == ROUNDS / 10,
                "corrections or errors miscounted");
    if (errors == 0) begin
      $display("tb_slc_databuf: PASS, %0d checks", checks);
    end else begin
      $error("tb_slc_databuf: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
