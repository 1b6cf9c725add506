// System-level cache, bypassed in this build

module ehn_slc
  import ehn_pkg::*;
#(
    parameter int SLC_SETS = SLC_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SLC_TAG_BANK_AW = SLC_SET_W - 2,
    localparam int SLC_DATA_AW = SLC_SET_W - 2 + WAY_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_rd_valid,
    input slc_rd_t i_rd,
    output slc_tag_entry_t [WAYS-1:0] o_row,
    output way_mask_t o_single,
    output way_mask_t o_double,
    input logic i_wr_valid,
    input slc_wr_t i_wr,
    input logic i_init_valid,
    input logic [SLC_TAG_BANK_AW-1:0] i_init_idx,
    input logic i_dcmd_valid,
    input slc_dcmd_t i_dcmd,
    output logic o_dcmd_ready,
    output logic o_ddone_valid,
    output slc_ddone_t o_ddone,
    output logic o_maint_valid,
    output slc_maint_t o_maint,
    input logic i_maint_ready,
    output logic [TAG_BANKS-1:0] o_tag_ce,
    output logic [TAG_BANKS-1:0] o_tag_we,
    output logic [TAG_BANKS-1:0][SLC_TAG_BANK_AW-1:0] o_tag_addr,
    output logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] o_tag_wdata,
    input logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] i_tag_rdata,
    output logic [SLC_DATA_BANKS-1:0] o_data_ce,
    output logic [SLC_DATA_BANKS-1:0] o_data_we,
    output logic [SLC_DATA_BANKS-1:0][SLC_DATA_AW-1:0] o_data_addr,
    output logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] o_data_wdata,
    input logic [SLC_DATA_BANKS-1:0][SLC_DATA_ROW_W-1:0] i_data_rdata,
    output logic o_tag_err_valid,
    output err_rpt_t o_tag_err,
    output logic o_data_err_valid,
    output err_rpt_t o_data_err,
    output logic [CE_SOURCES-1:0] o_ce,
    output logic o_idle
);

  logic unused_inputs;

  // Miss every lookup and keep the arrays idle. Tag and init writes are dropped.
  assign o_row = '0;
  assign o_single = '0;
  assign o_double = '0;
  assign o_dcmd_ready = 1'b1;
  assign o_ddone_valid = 1'b0;
  assign o_ddone = '0;
  assign o_maint_valid = 1'b0;
  assign o_maint = '0;
  assign o_tag_ce = '0;
  assign o_tag_we = '0;
  assign o_tag_addr = '0;
  assign o_tag_wdata = '0;
  assign o_data_ce = '0;
  assign o_data_we = '0;
  assign o_data_addr = '0;
  assign o_data_wdata = '0;
  assign o_tag_err_valid = 1'b0;
  assign o_tag_err = '0;
  assign o_data_err_valid = 1'b0;
  assign o_data_err = '0;
  assign o_ce = '0;
  assign o_idle = 1'b1;

  assign unused_inputs = ^{i_cfg, i_rd_valid, i_rd, i_wr_valid, i_wr, i_init_valid, i_init_idx,
                           i_dcmd, i_tag_rdata, i_data_rdata, i_maint_ready};

  // Assertions
  a_no_data_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dcmd_valid)
  else $error("SLC data command in a build without SLC");

endmodule
