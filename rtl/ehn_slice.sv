// Slice with its RAMs placed

module ehn_slice
  import ehn_pkg::*;
#(
    parameter int SLC_SETS = SLC_SETS_FULL,
    parameter int SF_SETS = SF_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SF_SET_W = $clog2(SF_SETS),
    localparam int SF_BANK_AW = SF_SET_W - 2,
    localparam int SLC_TAG_BANK_AW = SLC_SET_W - 2,
    localparam int SLC_DATA_AW = SLC_SET_W - 2 + WAY_W,
    localparam int APB_AW = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Straps
    input node_id_t i_node_id,
    input logic [3:0] i_slice_idx,

    // Mesh RX
    input logic i_rxreq_flitv,
    input req_wire_t i_rxreq_flit,
    output logic o_rxreq_lcrdv,
    input logic i_rxrsp_flitv,
    input rsp_wire_t i_rxrsp_flit,
    output logic o_rxrsp_lcrdv,
    input logic i_rxdat_flitv,
    input dat_wire_t i_rxdat_flit,
    output logic o_rxdat_lcrdv,

    // Mesh TX
    output logic o_txreq_flitv,
    output req_wire_t o_txreq_flit,
    input logic i_txreq_lcrdv,
    output logic o_txrsp_flitv,
    output rsp_wire_t o_txrsp_flit,
    input logic i_txrsp_lcrdv,
    output logic o_txsnp_flitv,
    output snp_wire_t o_txsnp_flit,
    input logic i_txsnp_lcrdv,
    output logic o_txdat_flitv,
    output dat_wire_t o_txdat_flit,
    input logic i_txdat_lcrdv,

    // APB4
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_AW-1:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,

    output logic o_err_irq
);

  // SF RAM
  logic [TAG_BANKS-1:0] sf_ce;
  logic [TAG_BANKS-1:0] sf_we;
  logic [TAG_BANKS-1:0][SF_BANK_AW-1:0] sf_addr;
  logic [TAG_BANKS-1:0][SF_ROW_W-1:0] sf_wdata;
  logic [TAG_BANKS-1:0][SF_ROW_W-1:0] sf_rdata;

  // SF pLRU RAM
  logic sfp_re;
  logic [SF_SET_W-1:0] sfp_raddr;
  logic [PLRU_ROW_W-1:0] sfp_rdata;
  logic sfp_we;
  logic [SF_SET_W-1:0] sfp_waddr;
  logic [PLRU_ROW_W-1:0] sfp_wdata;

  // SLC tag RAM
  logic [TAG_BANKS-1:0] slct_ce;
  logic [TAG_BANKS-1:0] slct_we;
  logic [TAG_BANKS-1:0][SLC_TAG_BANK_AW-1:0] slct_addr;
  logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] slct_wdata;
  logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] slct_rdata;

  // SLC pLRU RAM
  logic slcp_re;
  logic [SLC_SET_W-1:0] slcp_raddr;
  logic [PLRU_ROW_W-1:0] slcp_rdata;
  logic slcp_we;
  logic [SLC_SET_W-1:0] slcp_waddr;
  logic [PLRU_ROW_W-1:0] slcp_wdata;

  // SLC data RAM
  logic [SLC_DATA_BANKS-1:0] slcd_ce;
  logic [SLC_DATA_BANKS-1:0] slcd_we;
  logic [SLC_DATA_BANKS-1:0][SLC_DATA_AW-1:0] slcd_addr;
  logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] slcd_wdata;
  logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] slcd_rdata;

  // Data-buffer RAM
  logic [1:0] db_re;
  logic [1:0][DB_LINE_W-1:0] db_raddr;
  logic [1:0][DB_ROW_W-1:0] db_rdata;
  logic [1:0] db_we;
  logic [1:0][DB_LINE_W-1:0] db_waddr;
  logic [1:0][DB_ROW_W-1:0] db_wdata;

  ehn_top #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_top (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node_id    (i_node_id),
      .i_slice_idx  (i_slice_idx),
      .i_rxreq_flitv(i_rxreq_flitv),
      .i_rxreq_flit (i_rxreq_flit),
      .o_rxreq_lcrdv(o_rxreq_lcrdv),
      .i_rxrsp_flitv(i_rxrsp_flitv),
      .i_rxrsp_flit (i_rxrsp_flit),
      .o_rxrsp_lcrdv(o_rxrsp_lcrdv),
      .i_rxdat_flitv(i_rxdat_flitv),
      .i_rxdat_flit (i_rxdat_flit),
      .o_rxdat_lcrdv(o_rxdat_lcrdv),
      .o_txreq_flitv(o_txreq_flitv),
      .o_txreq_flit (o_txreq_flit),
      .i_txreq_lcrdv(i_txreq_lcrdv),
      .o_txrsp_flitv(o_txrsp_flitv),
      .o_txrsp_flit (o_txrsp_flit),
      .i_txrsp_lcrdv(i_txrsp_lcrdv),
      .o_txsnp_flitv(o_txsnp_flitv),
      .o_txsnp_flit (o_txsnp_flit),
      .i_txsnp_lcrdv(i_txsnp_lcrdv),
      .o_txdat_flitv(o_txdat_flitv),
      .o_txdat_flit (o_txdat_flit),
      .i_txdat_lcrdv(i_txdat_lcrdv),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_err_irq    (o_err_irq),
      .o_sf_ce      (sf_ce),
      .o_sf_we      (sf_we),
      .o_sf_addr    (sf_addr),
      .o_sf_wdata   (sf_wdata),
      .i_sf_rdata   (sf_rdata),
      .o_sfp_re     (sfp_re),
      .o_sfp_raddr  (sfp_raddr),
      .i_sfp_rdata  (sfp_rdata),
      .o_sfp_we     (sfp_we),
      .o_sfp_waddr  (sfp_waddr),
      .o_sfp_wdata  (sfp_wdata),
      .o_slct_ce    (slct_ce),
      .o_slct_we    (slct_we),
      .o_slct_addr  (slct_addr),
      .o_slct_wdata (slct_wdata),
      .i_slct_rdata (slct_rdata),
      .o_slcp_re    (slcp_re),
      .o_slcp_raddr (slcp_raddr),
      .i_slcp_rdata (slcp_rdata),
      .o_slcp_we    (slcp_we),
      .o_slcp_waddr (slcp_waddr),
      .o_slcp_wdata (slcp_wdata),
      .o_slcd_ce    (slcd_ce),
      .o_slcd_we    (slcd_we),
      .o_slcd_addr  (slcd_addr),
      .o_slcd_wdata (slcd_wdata),
      .i_slcd_rdata (slcd_rdata),
      .o_db_re      (db_re),
      .o_db_raddr   (db_raddr),
      .i_db_rdata   (db_rdata),
      .o_db_we      (db_we),
      .o_db_waddr   (db_waddr),
      .o_db_wdata   (db_wdata)
  );

  // Tag banks
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_tag_bank
    ehn_ram_1rw #(
        .DEPTH(2 ** SF_BANK_AW),
        .WIDTH(SF_ROW_W)
    ) u_sf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ce   (sf_ce[bank]),
        .i_we   (sf_we[bank]),
        .i_addr (sf_addr[bank]),
        .i_wdata(sf_wdata[bank]),
        .o_rdata(sf_rdata[bank])
    );

    ehn_ram_1rw #(
        .DEPTH(2 ** SLC_TAG_BANK_AW),
        .WIDTH(SLC_TAG_ROW_W)
    ) u_slct (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ce   (slct_ce[bank]),
        .i_we   (slct_we[bank]),
        .i_addr (slct_addr[bank]),
        .i_wdata(slct_wdata[bank]),
        .o_rdata(slct_rdata[bank])
    );
  end

  // SLC data banks
  for (genvar bank = 0; bank < SLC_DATA_BANKS; bank++) begin : g_data_bank
    ehn_ram_1rw_2cycle #(
        .DEPTH(2 ** SLC_DATA_AW),
        .WIDTH(SLC_DATA_ROW_W)
    ) u_slcd (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_ce   (slcd_ce[bank]),
        .i_we   (slcd_we[bank]),
        .i_addr (slcd_addr[bank]),
        .i_wdata(slcd_wdata[bank]),
        .o_rdata(slcd_rdata[bank])
    );
  end

  // pLRU arrays
  ehn_ram_1r1w #(
      .DEPTH(SF_SETS),
      .WIDTH(PLRU_ROW_W)
  ) u_sfp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (sfp_re),
      .i_raddr(sfp_raddr),
      .o_rdata(sfp_rdata),
      .i_we   (sfp_we),
      .i_waddr(sfp_waddr),
      .i_wdata(sfp_wdata)
  );

  ehn_ram_1r1w #(
      .DEPTH(SLC_SETS),
      .WIDTH(PLRU_ROW_W)
  ) u_slcp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (slcp_re),
      .i_raddr(slcp_raddr),
      .o_rdata(slcp_rdata),
      .i_we   (slcp_we),
      .i_waddr(slcp_waddr),
      .i_wdata(slcp_wdata)
  );

  // Data-buffer beat banks
  for (genvar beat = 0; beat < 2; beat++) begin : g_db_bank
    ehn_ram_1r1w #(
        .DEPTH(DB_LINES),
        .WIDTH(DB_ROW_W)
    ) u_db (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (db_re[beat]),
        .i_raddr(db_raddr[beat]),
        .o_rdata(db_rdata[beat]),
        .i_we   (db_we[beat]),
        .i_waddr(db_waddr[beat]),
        .i_wdata(db_wdata[beat])
    );
  end

endmodule
