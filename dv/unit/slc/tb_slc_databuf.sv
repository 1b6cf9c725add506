// Data-buffer SLC port testbench

module tb_slc_databuf;

  import ehn_pkg::*;

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int ROUNDS = 300;

  typedef logic [GRAN_W-1:0] gran_t;
  typedef logic [GRAN_CHK_W-1:0] check_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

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

  // Device under test
  cfg_t cfg;
  logic dat_valid;
  dat_flit_t dat;
  logic evt_valid;
  db_evt_t evt;
  logic [DB_LINE_W:0] free_count;
  db_line_t [1:0] take_line;
  logic [1:0] take_valid;
  owner_t [1:0] take_owner;
  line_addr_t [1:0] take_addr;
  logic trk_free_valid;
  db_line_t trk_free_line;
  logic freed;
  logic tsend_valid;
  db_send_t tsend;
  logic tsend_ready;
  logic tsend_done_valid;
  owner_t tsend_done_tag;
  logic msend_ready;
  logic msend_done_valid;
  owner_t msend_done_tag;
  logic txdat_valid;
  dat_flit_t txdat;
  logic slc_rd_valid;
  db_line_t slc_rd_line;
  logic slc_rd_ready;
  slc_db_rdata_t slc_rd_data;
  logic [1:0] slc_wr_valid;
  db_line_t slc_wr_line;
  slc_db_wdata_t slc_wr_data;
  logic [1:0] slc_wr_ready;
  logic [1:0] ram_re;
  logic [1:0][DB_LINE_W-1:0] ram_raddr;
  logic [1:0][DB_ROW_W-1:0] ram_rdata;
  logic [1:0] ram_we;
  logic [1:0][DB_LINE_W-1:0] ram_waddr;
  logic [1:0][DB_ROW_W-1:0] ram_wdata;
  logic err_valid;
  err_rpt_t err;
  logic [CE_SOURCES-1:0] ce;
  logic idle;

  ehn_databuf u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_node_id         (7'h05),
      .i_dat_valid       (dat_valid),
      .i_dat             (dat),
      .o_evt_valid       (evt_valid),
      .o_evt             (evt),
      .o_chk             (),
      .i_chk_legal       (1'b1),
      .o_free_count      (free_count),
      .o_take_line       (take_line),
      .i_take_valid      (take_valid),
      .i_take_owner      (take_owner),
      .i_take_operand    ('0),
      .i_take_addr       (take_addr),
      .i_trk_free_valid  (trk_free_valid),
      .i_trk_free_line   (trk_free_line),
      .i_vb_free_valid   (1'b0),
      .i_vb_free_line    ('0),
      .i_handoff_valid   (1'b0),
      .i_handoff_line    ('0),
      .o_freed           (freed),
      .i_tsend_valid     (tsend_valid),
      .i_tsend           (tsend),
      .o_tsend_ready     (tsend_ready),
      .o_tsend_done_valid(tsend_done_valid),
      .o_tsend_done_tag  (tsend_done_tag),
      .i_msend_valid     (1'b0),
      .i_msend           ('0),
      .o_msend_ready     (msend_ready),
      .o_msend_done_valid(msend_done_valid),
      .o_msend_done_tag  (msend_done_tag),
      .o_txdat_valid     (txdat_valid),
      .o_txdat           (txdat),
      .i_txdat_ready     (1'b1),
      .i_slc_rd_valid    (slc_rd_valid),
      .i_slc_rd_line     (slc_rd_line),
      .o_slc_rd_ready    (slc_rd_ready),
      .o_slc_rd_data     (slc_rd_data),
      .i_slc_wr_valid    (slc_wr_valid),
      .i_slc_wr_line     (slc_wr_line),
      .i_slc_wr_data     (slc_wr_data),
      .o_slc_wr_ready    (slc_wr_ready),
      .o_ram_re          (ram_re),
      .o_ram_raddr       (ram_raddr),
      .i_ram_rdata       (ram_rdata),
      .o_ram_we          (ram_we),
      .o_ram_waddr       (ram_waddr),
      .o_ram_wdata       (ram_wdata),
      .i_alu_cmd_valid   (1'b0),
      .i_alu_cmd         ('0),
      .o_alu_cmd_ready   (),
      .o_alu_done_valid  (),
      .o_alu_done        (),
      .o_alu_valid       (),
      .o_alu             (),
      .i_alu_valid       (1'b0),
      .i_alu             ('0),
      .o_err_valid       (err_valid),
      .o_err             (err),
      .o_ce              (ce),
      .o_idle            (idle)
  );

  // Beat banks, one read and one write port, read data one cycle later
  logic [DB_ROW_W-1:0] ram[2][DB_LINES];

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (ram_re[b]) ram_rdata[b] <= ram[b][ram_raddr[b]];
      if (ram_we[b]) ram[b][ram_waddr[b]] <= ram_wdata[b];
    end
  end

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
      if (slc_wr_ready != 2'b11) slc_wait++;
      accepted = slc_wr_valid & slc_wr_ready;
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
    cycle = 0;
    cfg = '0;
    take_valid = '0;
    take_owner = '0;
    take_addr = '0;
    trk_free_valid = 1'b0;
    trk_free_line = '0;
    tsend_valid = 1'b0;
    tsend = '0;
    slc_rd_valid = 1'b0;
    slc_rd_line = '0;
    slc_wr_valid = '0;
    slc_wr_line = '0;
    slc_wr_data = '0;
    inbound_on = 1'b0;
    inbound_beats = 0;
    slc_wait = 0;
    dat = '0;
    dat_valid = 1'b0;
    rst_n = 1'b0;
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
