// Home-node slice top level

module ehn_top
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

    output logic o_err_irq,

    // SF RAM, 4 banks, 1RW, 1-cycle read
    output logic [TAG_BANKS-1:0] o_sf_ce,
    output logic [TAG_BANKS-1:0] o_sf_we,
    output logic [TAG_BANKS-1:0][SF_BANK_AW-1:0] o_sf_addr,
    output logic [TAG_BANKS-1:0][SF_ROW_W-1:0] o_sf_wdata,
    input logic [TAG_BANKS-1:0][SF_ROW_W-1:0] i_sf_rdata,

    // SF pLRU RAM, 1R1W, 1-cycle read
    output logic o_sfp_re,
    output logic [SF_SET_W-1:0] o_sfp_raddr,
    input logic [PLRU_ROW_W-1:0] i_sfp_rdata,
    output logic o_sfp_we,
    output logic [SF_SET_W-1:0] o_sfp_waddr,
    output logic [PLRU_ROW_W-1:0] o_sfp_wdata,

    // SLC tag RAM, 4 banks, 1RW, 1-cycle read
    output logic [TAG_BANKS-1:0] o_slct_ce,
    output logic [TAG_BANKS-1:0] o_slct_we,
    output logic [TAG_BANKS-1:0][SLC_TAG_BANK_AW-1:0] o_slct_addr,
    output logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] o_slct_wdata,
    input logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] i_slct_rdata,

    // SLC pLRU RAM, 1R1W, 1-cycle read
    output logic o_slcp_re,
    output logic [SLC_SET_W-1:0] o_slcp_raddr,
    input logic [PLRU_ROW_W-1:0] i_slcp_rdata,
    output logic o_slcp_we,
    output logic [SLC_SET_W-1:0] o_slcp_waddr,
    output logic [PLRU_ROW_W-1:0] o_slcp_wdata,

    // SLC data RAM, 4 banks, 1RW, 2-cycle access
    output logic [SLC_DATA_BANKS-1:0] o_slcd_ce,
    output logic [SLC_DATA_BANKS-1:0] o_slcd_we,
    output logic [SLC_DATA_BANKS-1:0][SLC_DATA_AW-1:0] o_slcd_addr,
    output logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] o_slcd_wdata,
    input logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] i_slcd_rdata,

    // Data-buffer RAM, 2 beat banks, 1R1W, 1-cycle read
    output logic [1:0] o_db_re,
    output logic [1:0][DB_LINE_W-1:0] o_db_raddr,
    input logic [1:0][DB_ROW_W-1:0] i_db_rdata,
    output logic [1:0] o_db_we,
    output logic [1:0][DB_LINE_W-1:0] o_db_waddr,
    output logic [1:0][DB_ROW_W-1:0] o_db_wdata
);

  // Configuration and status
  cfg_t cfg;
  logic drain_req;
  logic degrade_clear;
  logic init_done;

  // Link RX to units
  logic rx_req_valid;
  req_flit_t rx_req;
  logic rx_req_ready;
  logic rx_rsp_valid;
  logic rx_dvm_rsp_valid;
  rsp_flit_t rx_rsp;
  logic rx_dat_valid;
  logic rx_dvm_dat_valid;
  dat_flit_t rx_dat;

  // Units to link TX
  logic tx_req_valid;
  req_flit_t tx_req;
  logic tx_req_ready;
  logic tx_rsp_valid;
  rsp_flit_t tx_rsp;
  logic tx_rsp_ready;
  logic tx_snp_valid;
  snp_flit_t tx_snp;
  logic tx_snp_ready;
  logic tx_dat_valid;
  dat_flit_t tx_dat;
  logic tx_dat_ready;

  // Ingress and tracker
  logic alloc_valid;
  trk_alloc_t alloc;
  logic retire_valid;
  qos_class_t retire_class;
  logic irsp_valid;
  ingress_rsp_t irsp;
  logic irsp_ready;

  // Ingress and DVM slots
  logic dvm_alloc_valid;
  dvm_alloc_t dvm_alloc;
  logic dvm_slot_freed;
  logic dvm_rsp_valid;
  ingress_rsp_t dvm_rsp;
  logic dvm_rsp_ready;

  // Tracker and tag pipe
  logic pres_valid;
  pass_req_t pres;
  logic pres_ready;
  logic preq_valid;
  pass_req_t preq;
  logic preq_ready;
  logic out_valid;
  pass_out_t out;
  logic [SF_SET_W-1:0] lock_sf_set;
  way_mask_t lock_sf_mask;
  logic [SLC_SET_W-1:0] lock_slc_set;
  way_mask_t lock_slc_mask;
  logic [3:0] resv;

  // Victim buffer
  logic [VB_ENTRIES-1:0] vb_valid;
  line_addr_t [VB_ENTRIES-1:0] vb_addr;
  logic [VB_ENTRIES-1:0] vb_freed;
  logic vb_avail;
  vb_id_t vb_alloc_idx;
  owner_t vb_alloc_owner;
  logic snp_abort_valid;
  owner_t snp_abort_owner;
  logic trk_close_valid;
  owner_t trk_close_owner;
  logic pipe_snp_taken;
  logic vb_absorb_clear;
  logic [VB_TXN_IDS-1:0] vb_absorbed;
  line_addr_t [VB_TXN_IDS-1:0] vb_absorb_addr;
  logic absorb_clear;
  logic vb_alloc_valid;
  vb_alloc_t vb_alloc;
  logic vpass_valid;
  vb_pass_t vpass;
  logic vpass_ready;
  logic vb_done_valid;
  vb_id_t vb_done_idx;
  logic vb_done_slc;

  // Tag pipe and snoop filter arrays
  logic sf_rd_valid;
  logic [SF_SET_W-1:0] sf_rd_set;
  sf_entry_t [WAYS-1:0] sf_row;
  way_mask_t sf_single;
  way_mask_t sf_double;
  logic sf_degraded;
  logic sf_wr_valid;
  logic [SF_SET_W-1:0] sf_wr_set;
  sf_entry_t [WAYS-1:0] sf_wr_row;
  logic sf_init_valid;
  logic [SF_BANK_AW-1:0] sf_init_idx;
  logic sf_degrade_valid;
  logic [SF_SET_W-1:0] sf_degrade_set;

  // Tag pipe and SLC
  logic slc_rd_valid;
  slc_rd_t slc_rd;
  slc_tag_entry_t [WAYS-1:0] slc_row;
  way_mask_t slc_single;
  way_mask_t slc_double;
  logic slc_wr_valid;
  slc_wr_t slc_wr;
  logic slc_init_valid;
  logic [SLC_TAG_BANK_AW-1:0] slc_init_idx;
  logic slc_dcmd_valid;
  slc_dcmd_t slc_dcmd;
  logic slc_dcmd_ready;
  logic slc_ddone_valid;
  slc_ddone_t slc_ddone;
  logic slc_maint_valid;
  slc_maint_t slc_maint;
  logic slc_maint_ready;
  logic contain_valid;
  line_addr_t contain_addr;
  logic contain_ready;
  logic slc_dbrd_valid;
  db_line_t slc_dbrd_line;
  logic slc_dbrd_ready;
  slc_db_rdata_t slc_dbrd_data;
  logic [BEATS_PER_LINE-1:0] slc_dbwr_valid;
  db_line_t slc_dbwr_line;
  slc_db_wdata_t slc_dbwr_data;
  logic [BEATS_PER_LINE-1:0] slc_dbwr_ready;
  logic fence_clear;
  logic fence_any;
  logic fence_all;

  // Snoop commands and results
  logic pipe_snp_valid;
  snp_cmd_t pipe_snp;
  logic pipe_snp_ready;
  logic snoop_tx_valid;
  snp_flit_t snoop_tx;
  logic snoop_tx_ready;
  logic vb_snp_valid;
  snp_cmd_t vb_snp;
  logic vb_snp_ready;
  logic snp_done_valid;
  snp_done_t snp_done;

  // Memory commands
  logic mem_valid;
  mem_cmd_t mem;
  logic [5:0] memrd_free;
  logic [4:0] memwr_free;
  logic memrd_freed;
  logic memwr_freed;
  logic mem_handoff;
  logic [TRK_ENTRIES-1:0] trk_absorbing;
  logic mem_done_valid;
  trk_id_t mem_done_trk;

  // Data buffer
  logic [DB_LINE_W:0] db_free_count;
  db_line_t [1:0] db_take_line;
  logic [1:0] db_take_valid;
  owner_t [1:0] db_take_owner;
  line_addr_t [1:0] db_take_addr;
  logic pipe_take_operand;
  logic db_fence_valid;
  db_line_t db_fence_line;
  logic db_freed;
  logic trk_free_valid;
  db_line_t trk_free_line;
  logic vb_free_valid;
  db_line_t vb_free_line;
  logic dat_evt_valid;
  db_evt_t dat_evt;
  db_evt_t dat_chk;
  logic dat_chk_legal;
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
  logic [1:0] db_take_operand;

  // Atomic unit
  logic alu_cmd_valid;
  alu_cmd_t alu_cmd;
  logic alu_cmd_ready;
  logic alu_done_valid;
  alu_done_t alu_done;
  logic alu_req_valid;
  alu_req_t alu_req;
  logic alu_rsp_valid;
  alu_rsp_t alu_rsp;
  logic monitor_valid;
  monitor_req_t monitor_req;
  logic monitor_rsp_valid;
  monitor_rsp_t monitor_rsp;

  // Errors and idle
  logic [ERR_SOURCES-1:0] err_valid;
  logic snp_proto_err_valid;
  err_rpt_t snp_proto_err;
  logic trk_proto_err_valid;
  err_rpt_t trk_proto_err;
  err_rpt_t [ERR_SOURCES-1:0] err;
  logic [CE_SOURCES-1:0] ce;
  logic [CE_SOURCES-1:0] ce_tagpipe;
  logic [CE_SOURCES-1:0] ce_sf;
  logic [CE_SOURCES-1:0] ce_slc;
  logic [CE_SOURCES-1:0] ce_db;
  logic idle_ingress;
  logic idle_tracker;
  logic idle_tagpipe;
  logic idle_sf;
  logic idle_snoop;
  logic idle_db;
  logic idle_memif;
  logic idle_slc;
  logic idle_dvm;

  // Link layer
  ehn_link u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_credit_en(init_done),
      .i_rxreq_flitv  (i_rxreq_flitv),
      .i_rxreq_flit   (i_rxreq_flit),
      .o_rxreq_lcrdv  (o_rxreq_lcrdv),
      .i_rxrsp_flitv  (i_rxrsp_flitv),
      .i_rxrsp_flit   (i_rxrsp_flit),
      .o_rxrsp_lcrdv  (o_rxrsp_lcrdv),
      .i_rxdat_flitv  (i_rxdat_flitv),
      .i_rxdat_flit   (i_rxdat_flit),
      .o_rxdat_lcrdv  (o_rxdat_lcrdv),
      .o_txreq_flitv  (o_txreq_flitv),
      .o_txreq_flit   (o_txreq_flit),
      .i_txreq_lcrdv  (i_txreq_lcrdv),
      .o_txrsp_flitv  (o_txrsp_flitv),
      .o_txrsp_flit   (o_txrsp_flit),
      .i_txrsp_lcrdv  (i_txrsp_lcrdv),
      .o_txsnp_flitv  (o_txsnp_flitv),
      .o_txsnp_flit   (o_txsnp_flit),
      .i_txsnp_lcrdv  (i_txsnp_lcrdv),
      .o_txdat_flitv  (o_txdat_flitv),
      .o_txdat_flit   (o_txdat_flit),
      .i_txdat_lcrdv  (i_txdat_lcrdv),
      .o_req_valid    (rx_req_valid),
      .o_req          (rx_req),
      .i_req_ready    (rx_req_ready),
      .o_rsp_valid    (rx_rsp_valid),
      .o_dvm_rsp_valid(rx_dvm_rsp_valid),
      .o_rsp          (rx_rsp),
      .o_dat_valid    (rx_dat_valid),
      .o_dvm_dat_valid(rx_dvm_dat_valid),
      .o_dat          (rx_dat),
      .i_req_valid    (tx_req_valid),
      .i_req          (tx_req),
      .o_req_ready    (tx_req_ready),
      .i_rsp_valid    (tx_rsp_valid),
      .i_rsp          (tx_rsp),
      .o_rsp_ready    (tx_rsp_ready),
      .i_snp_valid    (tx_snp_valid),
      .i_snp          (tx_snp),
      .o_snp_ready    (tx_snp_ready),
      .i_dat_valid    (tx_dat_valid),
      .i_dat          (tx_dat),
      .o_dat_ready    (tx_dat_ready),
      .o_err_valid    (err_valid[ERR_SRC_LINK]),
      .o_err          (err[ERR_SRC_LINK])
  );

  // Request decode, retry and credit grants
  ehn_ingress u_ingress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_node_id        (i_node_id),
      .i_slice_idx      (i_slice_idx),
      .i_drain_req      (drain_req),
      .i_req_valid      (rx_req_valid),
      .i_req            (rx_req),
      .o_req_ready      (rx_req_ready),
      .o_alloc_valid    (alloc_valid),
      .o_alloc          (alloc),
      .i_retire_valid   (retire_valid),
      .i_retire_class   (retire_class),
      .o_dvm_alloc_valid(dvm_alloc_valid),
      .o_dvm_alloc      (dvm_alloc),
      .i_dvm_slot_freed (dvm_slot_freed),
      .i_dvm_rsp_valid  (dvm_rsp_valid),
      .i_dvm_rsp        (dvm_rsp),
      .o_dvm_rsp_ready  (dvm_rsp_ready),
      .o_rsp_valid      (irsp_valid),
      .o_rsp            (irsp),
      .i_rsp_ready      (irsp_ready),
      .o_err_valid      (err_valid[ERR_SRC_REQ]),
      .o_err            (err[ERR_SRC_REQ]),
      .o_idle           (idle_ingress)
  );

  // DVM slots, between the snoop engine and link TX on SNP
  ehn_dvm u_dvm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node_id    (i_node_id),
      .i_cfg        (cfg),
      .i_alloc_valid(dvm_alloc_valid),
      .i_alloc      (dvm_alloc),
      .o_slot_freed (dvm_slot_freed),
      .o_rsp_valid  (dvm_rsp_valid),
      .o_rsp        (dvm_rsp),
      .i_rsp_ready  (dvm_rsp_ready),
      .i_rsp_valid  (rx_dvm_rsp_valid),
      .i_rsp        (rx_rsp),
      .i_dat_valid  (rx_dvm_dat_valid),
      .i_dat        (rx_dat),
      .i_snp_valid  (snoop_tx_valid),
      .i_snp        (snoop_tx),
      .o_snp_ready  (snoop_tx_ready),
      .o_txsnp_valid(tx_snp_valid),
      .o_txsnp      (tx_snp),
      .i_txsnp_ready(tx_snp_ready),
      .o_err_valid  (err_valid[ERR_SRC_DVM]),
      .o_err        (err[ERR_SRC_DVM]),
      .o_idle       (idle_dvm)
  );

  // Transaction tracker
  ehn_tracker #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_tracker (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_node_id        (i_node_id),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .o_retire_valid   (retire_valid),
      .o_retire_class   (retire_class),
      .i_irsp_valid     (irsp_valid),
      .i_irsp           (irsp),
      .o_irsp_ready     (irsp_ready),
      .i_vb_valid       (vb_valid),
      .i_vb_addr        (vb_addr),
      .i_vb_freed       (vb_freed),
      .o_pres_valid     (pres_valid),
      .o_pres           (pres),
      .i_pres_ready     (pres_ready),
      .o_preq_valid     (preq_valid),
      .o_preq           (preq),
      .i_preq_ready     (preq_ready),
      .i_out_valid      (out_valid),
      .i_out            (out),
      .i_lock_sf_set    (lock_sf_set),
      .o_lock_sf_mask   (lock_sf_mask),
      .i_lock_slc_set   (lock_slc_set),
      .o_lock_slc_mask  (lock_slc_mask),
      .o_resv           (resv),
      .i_db_freed       (db_freed),
      .i_memrd_freed    (memrd_freed),
      .i_memwr_freed    (memwr_freed),
      .i_snp_cmd_valid  (pipe_snp_taken),
      .i_snp_cmd_owner  (pipe_snp.owner),
      .i_snp_done_valid (snp_done_valid),
      .i_snp_done       (snp_done),
      .i_rsp_valid      (rx_rsp_valid),
      .i_rsp            (rx_rsp),
      .i_dat_evt_valid  (dat_evt_valid),
      .i_dat_evt        (dat_evt),
      .i_mem_done_valid (mem_done_valid),
      .i_mem_done_trk   (mem_done_trk),
      .i_slc_done_valid (slc_ddone_valid),
      .i_slc_done       (slc_ddone),
      .i_monitor_valid  (monitor_rsp_valid),
      .i_monitor        (monitor_rsp),
      .i_alu_done_valid (alu_done_valid),
      .i_alu_done       (alu_done),
      .o_txrsp_valid    (tx_rsp_valid),
      .o_txrsp          (tx_rsp),
      .i_txrsp_ready    (tx_rsp_ready),
      .o_send_valid     (tsend_valid),
      .o_send           (tsend),
      .i_send_ready     (tsend_ready),
      .i_send_done_valid(tsend_done_valid),
      .i_send_done_tag  (tsend_done_tag),
      .o_free_valid     (trk_free_valid),
      .o_free_line      (trk_free_line),
      .o_close_valid    (trk_close_valid),
      .o_close_owner    (trk_close_owner),
      .o_err_valid      (err_valid[ERR_SRC_WDOG]),
      .o_err            (err[ERR_SRC_WDOG]),
      .o_proto_err_valid(trk_proto_err_valid),
      .o_proto_err      (trk_proto_err),
      .i_absorb_clear   (absorb_clear),
      .o_absorbing      (trk_absorbing),
      .o_contain_valid  (contain_valid),
      .o_contain_addr   (contain_addr),
      .i_contain_ready  (contain_ready),
      .o_idle           (idle_tracker)
  );

  // Six-stage tag pipe
  ehn_tagpipe #(
      .SLC_SETS(SLC_SETS),
      .SF_SETS (SF_SETS)
  ) u_tagpipe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .o_init_done       (init_done),
      .i_pres_valid      (pres_valid),
      .i_pres            (pres),
      .o_pres_ready      (pres_ready),
      .i_preq_valid      (preq_valid),
      .i_preq            (preq),
      .o_preq_ready      (preq_ready),
      .o_out_valid       (out_valid),
      .o_out             (out),
      .o_lock_sf_set     (lock_sf_set),
      .i_lock_sf_mask    (lock_sf_mask),
      .o_lock_slc_set    (lock_slc_set),
      .i_lock_slc_mask   (lock_slc_mask),
      .i_resv            (resv),
      .i_vpass_valid     (vpass_valid),
      .i_vpass           (vpass),
      .o_vpass_ready     (vpass_ready),
      .o_vb_done_valid   (vb_done_valid),
      .o_vb_done_idx     (vb_done_idx),
      .o_vb_done_slc     (vb_done_slc),
      .i_vb_valid        (vb_valid),
      .i_vb_addr         (vb_addr),
      .i_vb_avail        (vb_avail),
      .i_vb_absorbed     (vb_absorbed),
      .i_vb_alloc_idx    (vb_alloc_idx),
      .i_vb_alloc_owner  (vb_alloc_owner),
      .o_vb_alloc_valid  (vb_alloc_valid),
      .o_vb_alloc        (vb_alloc),
      .o_sf_rd_valid     (sf_rd_valid),
      .o_sf_rd_set       (sf_rd_set),
      .i_sf_row          (sf_row),
      .i_sf_single       (sf_single),
      .i_sf_double       (sf_double),
      .i_sf_degraded     (sf_degraded),
      .o_sf_wr_valid     (sf_wr_valid),
      .o_sf_wr_set       (sf_wr_set),
      .o_sf_wr_row       (sf_wr_row),
      .o_sf_init_valid   (sf_init_valid),
      .o_sf_init_idx     (sf_init_idx),
      .o_sf_degrade_valid(sf_degrade_valid),
      .o_sf_degrade_set  (sf_degrade_set),
      .o_sfp_re          (o_sfp_re),
      .o_sfp_raddr       (o_sfp_raddr),
      .i_sfp_rdata       (i_sfp_rdata),
      .o_sfp_we          (o_sfp_we),
      .o_sfp_waddr       (o_sfp_waddr),
      .o_sfp_wdata       (o_sfp_wdata),
      .o_slc_rd_valid    (slc_rd_valid),
      .o_slc_rd          (slc_rd),
      .i_slc_row         (slc_row),
      .i_slc_single      (slc_single),
      .i_slc_double      (slc_double),
      .o_slc_wr_valid    (slc_wr_valid),
      .o_slc_wr          (slc_wr),
      .o_slc_init_valid  (slc_init_valid),
      .o_slc_init_idx    (slc_init_idx),
      .o_slc_dcmd_valid  (slc_dcmd_valid),
      .o_slc_dcmd        (slc_dcmd),
      .i_slc_dcmd_ready  (slc_dcmd_ready),
      .i_slc_ddone_valid (slc_ddone_valid),
      .i_slc_ddone       (slc_ddone),
      .i_maint_valid     (slc_maint_valid),
      .i_maint           (slc_maint),
      .o_maint_ready     (slc_maint_ready),
      .i_contain_valid   (contain_valid),
      .i_contain_addr    (contain_addr),
      .o_contain_ready   (contain_ready),
      .i_fence_clear     (fence_clear),
      .o_fence_any       (fence_any),
      .o_fence_all       (fence_all),
      .o_slcp_re         (o_slcp_re),
      .o_slcp_raddr      (o_slcp_raddr),
      .i_slcp_rdata      (i_slcp_rdata),
      .o_slcp_we         (o_slcp_we),
      .o_slcp_waddr      (o_slcp_waddr),
      .o_slcp_wdata      (o_slcp_wdata),
      .o_snp_valid       (pipe_snp_valid),
      .o_snp             (pipe_snp),
      .i_snp_ready       (pipe_snp_ready),
      .o_mem_valid       (mem_valid),
      .o_mem             (mem),
      .i_memrd_free      (memrd_free),
      .i_memwr_free      (memwr_free),
      .i_db_free_count   (db_free_count),
      .i_db_take_line    (db_take_line),
      .o_db_take_valid   (db_take_valid),
      .o_db_take_owner   (db_take_owner),
      .o_db_take_addr    (db_take_addr),
      .o_db_take_operand (pipe_take_operand),
      .o_db_fence_valid  (db_fence_valid),
      .o_db_fence_line   (db_fence_line),
      .o_err_valid       (err_valid[ERR_SRC_PLRU]),
      .o_err             (err[ERR_SRC_PLRU]),
      .o_monitor_valid   (monitor_valid),
      .o_monitor         (monitor_req),
      .o_alu_cmd_valid   (alu_cmd_valid),
      .o_alu_cmd         (alu_cmd),
      .i_alu_cmd_ready   (alu_cmd_ready),
      .o_ce              (ce_tagpipe),
      .o_idle            (idle_tagpipe)
  );

  // The tag pipe's operand line is always the second line taken
  assign db_take_operand = {pipe_take_operand, 1'b0};

  // Snoop filter arrays and victim buffer
  ehn_sf #(
      .SF_SETS(SF_SETS)
  ) u_sf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_rd_valid      (sf_rd_valid),
      .i_rd_set        (sf_rd_set),
      .o_row           (sf_row),
      .o_single        (sf_single),
      .o_double        (sf_double),
      .o_degraded      (sf_degraded),
      .i_wr_valid      (sf_wr_valid),
      .i_wr_set        (sf_wr_set),
      .i_wr_row        (sf_wr_row),
      .i_init_valid    (sf_init_valid),
      .i_init_idx      (sf_init_idx),
      .i_degrade_valid (sf_degrade_valid),
      .i_degrade_set   (sf_degrade_set),
      .i_degrade_clear (degrade_clear),
      .o_ram_ce        (o_sf_ce),
      .o_ram_we        (o_sf_we),
      .o_ram_addr      (o_sf_addr),
      .o_ram_wdata     (o_sf_wdata),
      .i_ram_rdata     (i_sf_rdata),
      .o_vb_avail      (vb_avail),
      .o_vb_alloc_idx  (vb_alloc_idx),
      .o_vb_alloc_owner(vb_alloc_owner),
      .i_vb_alloc_valid(vb_alloc_valid),
      .i_vb_alloc      (vb_alloc),
      .o_vb_valid      (vb_valid),
      .o_vb_addr       (vb_addr),
      .o_vb_freed      (vb_freed),
      .o_snp_valid     (vb_snp_valid),
      .o_snp           (vb_snp),
      .i_snp_ready     (vb_snp_ready),
      .i_snp_done_valid(snp_done_valid),
      .i_snp_done      (snp_done),
      .o_vpass_valid   (vpass_valid),
      .o_vpass         (vpass),
      .i_vpass_ready   (vpass_ready),
      .i_vb_done_valid (vb_done_valid),
      .i_vb_done_idx   (vb_done_idx),
      .i_vb_done_slc   (vb_done_slc),
      .i_slc_done_valid(slc_ddone_valid),
      .i_slc_done      (slc_ddone),
      .o_free_valid    (vb_free_valid),
      .o_free_line     (vb_free_line),
      .o_abort_valid   (snp_abort_valid),
      .o_abort_owner   (snp_abort_owner),
      .i_absorb_clear  (vb_absorb_clear),
      .o_absorbed      (vb_absorbed),
      .o_absorb_addr   (vb_absorb_addr),
      .o_err_valid     (err_valid[ERR_SRC_SF]),
      .o_err           (err[ERR_SRC_SF]),
      .o_vb_err_valid  (err_valid[ERR_SRC_VB_WDOG]),
      .o_vb_err        (err[ERR_SRC_VB_WDOG]),
      .o_ce            (ce_sf),
      .o_idle          (idle_sf)
  );

  // System-level cache
  ehn_slc #(
      .SLC_SETS(SLC_SETS)
  ) u_slc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_drain_req     (drain_req),
      .i_rd_valid      (slc_rd_valid),
      .i_rd            (slc_rd),
      .o_row           (slc_row),
      .o_single        (slc_single),
      .o_double        (slc_double),
      .i_wr_valid      (slc_wr_valid),
      .i_wr            (slc_wr),
      .i_init_valid    (slc_init_valid),
      .i_init_idx      (slc_init_idx),
      .i_dcmd_valid    (slc_dcmd_valid),
      .i_dcmd          (slc_dcmd),
      .o_dcmd_ready    (slc_dcmd_ready),
      .o_ddone_valid   (slc_ddone_valid),
      .o_ddone         (slc_ddone),
      .o_maint_valid   (slc_maint_valid),
      .o_maint         (slc_maint),
      .i_maint_ready   (slc_maint_ready),
      .o_dbrd_valid    (slc_dbrd_valid),
      .o_dbrd_line     (slc_dbrd_line),
      .i_dbrd_ready    (slc_dbrd_ready),
      .i_dbrd_data     (slc_dbrd_data),
      .o_dbwr_valid    (slc_dbwr_valid),
      .o_dbwr_line     (slc_dbwr_line),
      .o_dbwr_data     (slc_dbwr_data),
      .i_dbwr_ready    (slc_dbwr_ready),
      .o_tag_ce        (o_slct_ce),
      .o_tag_we        (o_slct_we),
      .o_tag_addr      (o_slct_addr),
      .o_tag_wdata     (o_slct_wdata),
      .i_tag_rdata     (i_slct_rdata),
      .o_data_ce       (o_slcd_ce),
      .o_data_we       (o_slcd_we),
      .o_data_addr     (o_slcd_addr),
      .o_data_wdata    (o_slcd_wdata),
      .i_data_rdata    (i_slcd_rdata),
      .o_tag_err_valid (err_valid[ERR_SRC_SLC_TAG]),
      .o_tag_err       (err[ERR_SRC_SLC_TAG]),
      .o_data_err_valid(err_valid[ERR_SRC_SLC_DATA]),
      .o_data_err      (err[ERR_SRC_SLC_DATA]),
      .o_ce            (ce_slc),
      .o_idle          (idle_slc)
  );

  // Snoop engine
  assign pipe_snp_taken = pipe_snp_valid && pipe_snp_ready;

  ehn_snoop #(
      .UDP(1'b1)
  ) u_snoop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_node_id      (i_node_id),
      .i_pipe_valid   (pipe_snp_valid),
      .i_pipe         (pipe_snp),
      .o_pipe_ready   (pipe_snp_ready),
      .i_vb_valid     (vb_snp_valid),
      .i_vb           (vb_snp),
      .o_vb_ready     (vb_snp_ready),
      .o_txsnp_valid  (snoop_tx_valid),
      .o_txsnp        (snoop_tx),
      .i_txsnp_ready  (snoop_tx_ready),
      .i_rsp_valid    (rx_rsp_valid),
      .i_rsp          (rx_rsp),
      .i_dat_evt_valid(dat_evt_valid),
      .i_dat_evt      (dat_evt),
      .i_dat_chk      (dat_chk),
      .o_dat_chk_legal(dat_chk_legal),
      .i_abort_valid  (snp_abort_valid),
      .i_abort_owner  (snp_abort_owner),
      .i_close_valid  (trk_close_valid),
      .i_close_owner  (trk_close_owner),
      .o_done_valid   (snp_done_valid),
      .o_done         (snp_done),
      .o_err_valid    (snp_proto_err_valid),
      .o_err          (snp_proto_err),
      .o_idle         (idle_snoop)
  );

  // Protocol errors of the snoop engine and the tracker share one record
  ehn_err_merge #(
      .N(2)
  ) u_proto_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({trk_proto_err_valid, snp_proto_err_valid}),
      .i_rpt  ({trk_proto_err, snp_proto_err}),
      .o_valid(err_valid[ERR_SRC_PROTO]),
      .o_rpt  (err[ERR_SRC_PROTO])
  );

  // Shared data buffer. A posted memory write takes over its line.
  assign mem_handoff = mem_valid && mem.write && !mem.direct;

  ehn_databuf u_databuf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_node_id         (i_node_id),
      .i_dat_valid       (rx_dat_valid),
      .i_dat             (rx_dat),
      .o_evt_valid       (dat_evt_valid),
      .o_evt             (dat_evt),
      .o_chk             (dat_chk),
      .i_chk_legal       (dat_chk_legal),
      .o_free_count      (db_free_count),
      .o_take_line       (db_take_line),
      .i_take_valid      (db_take_valid),
      .i_take_owner      (db_take_owner),
      .i_take_operand    (db_take_operand),
      .i_take_addr       (db_take_addr),
      .i_fence_valid     (db_fence_valid),
      .i_fence_line      (db_fence_line),
      .i_trk_free_valid  (trk_free_valid),
      .i_trk_free_line   (trk_free_line),
      .i_vb_free_valid   (vb_free_valid),
      .i_vb_free_line    (vb_free_line),
      .i_handoff_valid   (mem_handoff),
      .i_handoff_line    (mem.line),
      .o_freed           (db_freed),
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
      .o_txdat_valid     (tx_dat_valid),
      .o_txdat           (tx_dat),
      .i_txdat_ready     (tx_dat_ready),
      .i_slc_rd_valid    (slc_dbrd_valid),
      .i_slc_rd_line     (slc_dbrd_line),
      .o_slc_rd_ready    (slc_dbrd_ready),
      .o_slc_rd_data     (slc_dbrd_data),
      .i_slc_wr_valid    (slc_dbwr_valid),
      .i_slc_wr_line     (slc_dbwr_line),
      .i_slc_wr_data     (slc_dbwr_data),
      .o_slc_wr_ready    (slc_dbwr_ready),
      .o_ram_re          (o_db_re),
      .o_ram_raddr       (o_db_raddr),
      .i_ram_rdata       (i_db_rdata),
      .o_ram_we          (o_db_we),
      .o_ram_waddr       (o_db_waddr),
      .o_ram_wdata       (o_db_wdata),
      .i_alu_cmd_valid   (alu_cmd_valid),
      .i_alu_cmd         (alu_cmd),
      .o_alu_cmd_ready   (alu_cmd_ready),
      .o_alu_done_valid  (alu_done_valid),
      .o_alu_done        (alu_done),
      .o_alu_valid       (alu_req_valid),
      .o_alu             (alu_req),
      .i_alu_valid       (alu_rsp_valid),
      .i_alu             (alu_rsp),
      .o_err_valid       (err_valid[ERR_SRC_DB]),
      .o_err             (err[ERR_SRC_DB]),
      .o_ce              (ce_db),
      .o_idle            (idle_db)
  );

  // Exclusive monitor and the near-data ALU of the data buffer
  ehn_atomic u_atomic (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_monitor_valid(monitor_valid),
      .i_monitor      (monitor_req),
      .o_monitor_valid(monitor_rsp_valid),
      .o_monitor      (monitor_rsp),
      .i_alu_valid    (alu_req_valid),
      .i_alu          (alu_req),
      .o_alu_valid    (alu_rsp_valid),
      .o_alu          (alu_rsp)
  );

  // Memory interface
  ehn_memif u_memif (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_node_id        (i_node_id),
      .i_cmd_valid      (mem_valid),
      .i_cmd            (mem),
      .o_rd_free        (memrd_free),
      .o_wr_free        (memwr_free),
      .o_rd_freed       (memrd_freed),
      .o_wr_freed       (memwr_freed),
      .o_txreq_valid    (tx_req_valid),
      .o_txreq          (tx_req),
      .i_txreq_ready    (tx_req_ready),
      .i_rsp_valid      (rx_rsp_valid),
      .i_rsp            (rx_rsp),
      .i_dat_evt_valid  (dat_evt_valid),
      .i_dat_evt        (dat_evt),
      .o_send_valid     (msend_valid),
      .o_send           (msend),
      .i_send_ready     (msend_ready),
      .i_send_done_valid(msend_done_valid),
      .i_send_done_tag  (msend_done_tag),
      .i_slc_done_valid (slc_ddone_valid),
      .i_slc_done       (slc_ddone),
      .i_trk_absorbing  (trk_absorbing),
      .o_done_valid     (mem_done_valid),
      .o_done_trk       (mem_done_trk),
      .o_err_valid      (err_valid[ERR_SRC_MEM]),
      .o_err            (err[ERR_SRC_MEM]),
      .o_idle           (idle_memif)
  );

  // Registers, error records and interrupt
  assign ce = ce_tagpipe | ce_sf | ce_slc | ce_db;

  ehn_ras_csr u_ras_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .o_cfg(cfg),
      .o_drain_req(drain_req),
      .o_degrade_clear(degrade_clear),
      .o_fence_clear(fence_clear),
      .i_fence_any(fence_any),
      .i_fence_all(fence_all),
      .o_absorb_clear(absorb_clear),
      .o_vb_absorb_clear(vb_absorb_clear),
      .i_vb_absorbed(vb_absorbed),
      .i_vb_absorb_addr(vb_absorb_addr),
      .i_init_done(init_done),
      .i_idle({
        idle_dvm,
        idle_ingress,
        idle_tracker,
        idle_tagpipe,
        idle_sf,
        idle_snoop,
        idle_db,
        idle_memif,
        idle_slc
      }),
      .i_err_valid(err_valid),
      .i_err(err),
      .i_ce(ce),
      .o_err_irq(o_err_irq)
  );


  // Assertions
  a_no_req_credit_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rxreq_lcrdv |-> init_done);

  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |=> init_done);

  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) db_take_valid[1] |-> db_take_valid[0]);

  // Only an SLC victim's line, which has no owner, is handed off as it is taken
  a_handoff_line_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mem_handoff |-> (!db_take_valid[0] || db_take_line[0] != mem.line ||
                   db_take_owner[0] == OWNER_NONE) && (!db_take_valid[1] ||
                   db_take_line[1] != mem.line || db_take_owner[1] == OWNER_NONE));

endmodule
