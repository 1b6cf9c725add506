// System-level cache arrays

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
    input logic i_drain_req,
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
    output logic o_dbrd_valid,
    output db_line_t o_dbrd_line,
    input logic i_dbrd_ready,
    input slc_db_rdata_t i_dbrd_data,
    output logic [BEATS_PER_LINE-1:0] o_dbwr_valid,
    output db_line_t o_dbwr_line,
    output slc_db_wdata_t o_dbwr_data,
    input logic [BEATS_PER_LINE-1:0] i_dbwr_ready,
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

  // Tag arrays
  logic tag_ce;

  ehn_slc_tag #(
      .SLC_SETS(SLC_SETS)
  ) u_tag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (i_rd_valid),
      .i_rd        (i_rd),
      .o_row       (o_row),
      .o_single    (o_single),
      .o_double    (o_double),
      .i_wr_valid  (i_wr_valid),
      .i_wr        (i_wr),
      .i_init_valid(i_init_valid),
      .i_init_idx  (i_init_idx),
      .o_ram_ce    (o_tag_ce),
      .o_ram_we    (o_tag_we),
      .o_ram_addr  (o_tag_addr),
      .o_ram_wdata (o_tag_wdata),
      .i_ram_rdata (i_tag_rdata),
      .o_err_valid (o_tag_err_valid),
      .o_err       (o_tag_err),
      .o_ce        (tag_ce)
  );

  // Data banks
  logic poison_valid;
  slc_maint_t poison;
  logic poison_ready;
  logic data_ce;
  logic data_idle;

  ehn_slc_data #(
      .SLC_SETS(SLC_SETS)
  ) u_data (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dcmd_valid  (i_dcmd_valid),
      .i_dcmd        (i_dcmd),
      .o_dcmd_ready  (o_dcmd_ready),
      .o_ddone_valid (o_ddone_valid),
      .o_ddone       (o_ddone),
      .o_poison_valid(poison_valid),
      .o_poison      (poison),
      .i_poison_ready(poison_ready),
      .o_ram_ce      (o_data_ce),
      .o_ram_we      (o_data_we),
      .o_ram_addr    (o_data_addr),
      .o_ram_wdata   (o_data_wdata),
      .i_ram_rdata   (i_data_rdata),
      .o_dbrd_valid  (o_dbrd_valid),
      .o_dbrd_line   (o_dbrd_line),
      .i_dbrd_ready  (i_dbrd_ready),
      .i_dbrd_data   (i_dbrd_data),
      .o_dbwr_valid  (o_dbwr_valid),
      .o_dbwr_line   (o_dbwr_line),
      .o_dbwr_data   (o_dbwr_data),
      .i_dbwr_ready  (i_dbwr_ready),
      .o_err_valid   (o_data_err_valid),
      .o_err         (o_data_err),
      .o_ce          (data_ce),
      .o_idle        (data_idle)
  );

  // Scrubber and maintenance requests
  logic scrub_idle;

  ehn_slc_scrub #(
      .SLC_SETS(SLC_SETS)
  ) u_scrub (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_scrub_en      (i_cfg.scrub_en),
      .i_scrub_interval(i_cfg.scrub_interval),
      .i_drain_req     (i_drain_req),
      .i_poison_valid  (poison_valid),
      .i_poison        (poison),
      .o_poison_ready  (poison_ready),
      .o_maint_valid   (o_maint_valid),
      .o_maint         (o_maint),
      .i_maint_ready   (i_maint_ready),
      .o_idle          (scrub_idle)
  );

  always_comb begin
    o_ce = '0;
    o_ce[CE_SLC_TAG] = tag_ce;
    o_ce[CE_SLC_DATA] = data_ce;
  end

  assign o_idle = data_idle && scrub_idle;

  // Only the scrubber settings are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_cfg = ^i_cfg;

  // Assertions

`ifndef SYNTHESIS
  // Count the data commands that have not reported done
  int unsigned open_commands;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_commands <= 0;
    end else begin
      open_commands <= open_commands + 32'(i_dcmd_valid) - 32'(o_ddone_valid);
    end
  end

  a_done_has_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ddone_valid |-> open_commands != 0)
  else $error("SLC data done without a command");

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> open_commands == 0)
  else $error("SLC reports idle with a data command open");

  a_no_command_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_dcmd_ready)
  else $error("SLC data command port ready in reset");

  a_dcmd_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dcmd_valid |-> SLC_SET_W_MAX'(i_dcmd.set[SLC_SET_W-1:0]) == i_dcmd.set)
  else $error("SLC data command past the last set");

  a_dcmd_line_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dcmd_valid |-> i_dcmd.addr[SLC_SET_W-1:0] == i_dcmd.set[SLC_SET_W-1:0])
  else $error("SLC data command for a line of another set");

  a_maint_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_maint_valid |-> SLC_SET_W_MAX'(o_maint.set[SLC_SET_W-1:0]) == o_maint.set)
  else $error("maintenance pass past the last set");
`endif

endmodule
