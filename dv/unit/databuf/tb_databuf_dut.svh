// Data-buffer testbench harness

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test. The ALU answer is left undriven here, for the
  // testbench to tie off or to connect to an ALU.
  cfg_t cfg;
  logic dat_valid;
  dat_flit_t dat;
  logic evt_valid;
  db_evt_t evt;
  db_evt_t chk;
  logic chk_legal;
  bit refuse_enable;
  bit [NODE_ID_W-1:0] refused_node;
  logic [DB_LINE_W:0] free_count;
  db_line_t [1:0] take_line;
  logic [1:0] take_valid;
  owner_t [1:0] take_owner;
  logic [1:0] take_operand;
  line_addr_t [1:0] take_addr;
  logic trk_free_valid;
  db_line_t trk_free_line;
  logic vb_free_valid;
  db_line_t vb_free_line;
  logic freed;
  logic tsend_valid;
  db_send_t tsend;
  logic tsend_ready;
  logic tsend_done_valid;
  owner_t tsend_done_tag;
  logic msend_valid;
  db_send_t msend;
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
  logic alu_cmd_valid;
  alu_cmd_t alu_cmd;
  logic alu_cmd_ready;
  logic alu_done_valid;
  alu_done_t alu_done;
  logic alu_req_valid;
  alu_req_t alu_req;
  logic alu_rsp_valid;
  alu_rsp_t alu_rsp;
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
      .o_chk             (chk),
      .i_chk_legal       (chk_legal),
      .o_free_count      (free_count),
      .o_take_line       (take_line),
      .i_take_valid      (take_valid),
      .i_take_owner      (take_owner),
      .i_take_operand    (take_operand),
      .i_take_addr       (take_addr),
      .i_fence_valid     (1'b0),
      .i_fence_line      ('0),
      .i_trk_free_valid  (trk_free_valid),
      .i_trk_free_line   (trk_free_line),
      .i_vb_free_valid   (vb_free_valid),
      .i_vb_free_line    (vb_free_line),
      .i_handoff_valid   (1'b0),
      .i_handoff_line    ('0),
      .o_freed           (freed),
      .i_tsend_valid     (tsend_valid),
      .i_tsend           (tsend),
      .o_tsend_ready     (tsend_ready),
      .o_tsend_done_valid(tsend_done_valid),
      .o_tsend_done_tag  (tsend_done_tag),
      .i_msend_valid     (msend_valid),
      .i_msend           (msend),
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
      .i_alu_cmd_valid   (alu_cmd_valid),
      .i_alu_cmd         (alu_cmd),
      .o_alu_cmd_ready   (alu_cmd_ready),
      .o_alu_done_valid  (alu_done_valid),
      .o_alu_done        (alu_done),
      .o_alu_valid       (alu_req_valid),
      .o_alu             (alu_req),
      .i_alu_valid       (alu_rsp_valid),
      .i_alu             (alu_rsp),
      .o_err_valid       (err_valid),
      .o_err             (err),
      .o_ce              (ce),
      .o_idle            (idle)
  );

  // Refuse snoop data from one node once enabled, as the snoop engine's check would
  assign chk_legal = !(refuse_enable && chk.src_id == refused_node);

  // Beat banks, one read and one write port, read data one cycle later
  logic [DB_ROW_W-1:0] ram[2][DB_LINES];
  int ram_writes[2][DB_LINES];

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (ram_re[b]) ram_rdata[b] <= ram[b][ram_raddr[b]];
      if (ram_we[b]) begin
        ram[b][ram_waddr[b]] <= ram_wdata[b];
        ram_writes[b][ram_waddr[b]]++;
      end
    end
  end

  // Drive every input of the device idle, and hold it in reset
  task automatic dut_idle();
    cfg = '0;
    dat = '0;
    dat_valid = 1'b0;
    take_valid = '0;
    take_owner = '0;
    take_operand = '0;
    take_addr = '0;
    trk_free_valid = 1'b0;
    trk_free_line = '0;
    vb_free_valid = 1'b0;
    vb_free_line = '0;
    tsend_valid = 1'b0;
    tsend = '0;
    msend_valid = 1'b0;
    msend = '0;
    slc_rd_valid = 1'b0;
    slc_rd_line = '0;
    slc_wr_valid = '0;
    slc_wr_line = '0;
    slc_wr_data = '0;
    alu_cmd_valid = 1'b0;
    alu_cmd = '0;
    rst_n = 1'b0;
  endtask
