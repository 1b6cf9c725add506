// Snoop-filter arrays and degraded sets

module ehn_sf
  import ehn_pkg::*;
#(
    parameter int SF_SETS = SF_SETS_FULL,
    localparam int SF_SET_W = $clog2(SF_SETS),
    localparam int SF_BANK_AW = SF_SET_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_rd_valid,
    input logic [SF_SET_W-1:0] i_rd_set,
    output sf_entry_t [WAYS-1:0] o_row,
    output way_mask_t o_single,
    output way_mask_t o_double,
    output logic o_degraded,
    input logic i_wr_valid,
    input logic [SF_SET_W-1:0] i_wr_set,
    input sf_entry_t [WAYS-1:0] i_wr_row,
    input logic i_init_valid,
    input logic [SF_BANK_AW-1:0] i_init_idx,
    input logic i_degrade_valid,
    input logic [SF_SET_W-1:0] i_degrade_set,
    input logic i_degrade_clear,
    output logic [TAG_BANKS-1:0] o_ram_ce,
    output logic [TAG_BANKS-1:0] o_ram_we,
    output logic [TAG_BANKS-1:0][SF_BANK_AW-1:0] o_ram_addr,
    output logic [TAG_BANKS-1:0][SF_ROW_W-1:0] o_ram_wdata,
    input logic [TAG_BANKS-1:0][SF_ROW_W-1:0] i_ram_rdata,
    output logic o_vb_avail,
    output vb_id_t o_vb_alloc_idx,
    output owner_t o_vb_alloc_owner,
    input logic i_vb_alloc_valid,
    input vb_alloc_t i_vb_alloc,
    output logic [VB_ENTRIES-1:0] o_vb_valid,
    output line_addr_t [VB_ENTRIES-1:0] o_vb_addr,
    output logic [VB_ENTRIES-1:0] o_vb_freed,
    output logic o_snp_valid,
    output snp_cmd_t o_snp,
    input logic i_snp_ready,
    input logic i_snp_done_valid,
    input snp_done_t i_snp_done,
    output logic o_vpass_valid,
    output vb_pass_t o_vpass,
    input logic i_vpass_ready,
    input logic i_vb_done_valid,
    input vb_id_t i_vb_done_idx,
    input logic i_vb_done_slc,
    input logic i_slc_done_valid,
    input slc_ddone_t i_slc_done,
    output logic o_free_valid,
    output db_line_t o_free_line,
    output logic o_abort_valid,
    output owner_t o_abort_owner,
    input logic i_absorb_clear,
    output logic [VB_TXN_IDS-1:0] o_absorbed,
    output line_addr_t [VB_TXN_IDS-1:0] o_absorb_addr,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_vb_err_valid,
    output err_rpt_t o_vb_err,
    output logic [CE_SOURCES-1:0] o_ce,
    output logic o_idle
);

  localparam int BANK_W = $clog2(TAG_BANKS);
  localparam int INFO_SET_W = 12;

  typedef logic [SF_CHK_W-1:0] sf_check_t;
  typedef logic [WAYS-1:0][SF_WAY_W-1:0] sf_word_row_t;

  logic rd_valid_s2_r;
  logic [SF_SET_W-1:0] set_s2_r;
  logic [BANK_W-1:0] bank_s2;

  logic valid_s3_r;
  logic [SF_SET_W-1:0] set_s3_r;
  sf_word_row_t words_s3_r;
  sf_check_t [WAYS-1:0] syndrome_s3_r;
  logic degraded_s3_r;
  logic degraded_s2;

  sf_word_row_t words_s2;
  sf_check_t [WAYS-1:0] syndrome_s2;
  sf_entry_t [WAYS-1:0] entries_s3;
  way_mask_t single;
  way_mask_t double;

  logic [SF_SETS-1:0] degraded_r;
  logic [SF_SETS-1:0] degraded_nxt;

  way_t first_double;

  logic [INFO_SET_W-1:0] set_info;
  logic err_valid_r;
  err_rpt_t err_r;
  logic ce_r;
  logic unused_cfg;

  // Encode and write rows, and read them
  ehn_tag_banks #(
      .SETS   (SF_SETS),
      .ENTRY_W(SF_ENTRY_W)
  ) u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (i_rd_valid),
      .i_rd_set    (i_rd_set),
      .i_wr_valid  (i_wr_valid),
      .i_wr_set    (i_wr_set),
      .i_wr_row    (i_wr_row),
      .i_init_valid(i_init_valid),
      .i_init_idx  (i_init_idx),
      .o_ram_ce    (o_ram_ce),
      .o_ram_we    (o_ram_we),
      .o_ram_addr  (o_ram_addr),
      .o_ram_wdata (o_ram_wdata)
  );

  // Track the read into S2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_s2_r <= 1'b0;
    end else begin
      rd_valid_s2_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      set_s2_r <= i_rd_set;
    end
  end

  assign bank_s2 = set_s2_r[BANK_W-1:0];

  // Degraded sets
  assign degraded_s2 = (degraded_r[set_s2_r] && !i_degrade_clear) ||
                       (i_degrade_valid && i_degrade_set == set_s2_r);

  always_comb begin
    degraded_nxt = i_degrade_clear ? '0 : degraded_r;
    if (i_degrade_valid) begin
      degraded_nxt[i_degrade_set] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      degraded_r <= '0;
    end else begin
      degraded_r <= degraded_nxt;
    end
  end

  // Compute the syndrome of every way in S2, and leave the bit flip to S3
  assign words_s2 = i_ram_rdata[bank_s2];

  ehn_tag_syndrome #(
      .ENTRY_W(SF_ENTRY_W)
  ) u_syndrome (
      .i_words    (words_s2),
      .o_syndromes(syndrome_s2)
  );

  // Register the raw row and its syndromes at the end of S2. They are held until
  // the next read, so a pass held in S3 keeps its row.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s3_r <= 1'b0;
    end else begin
      valid_s3_r <= rd_valid_s2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_s2_r) begin
      set_s3_r <= set_s2_r;
      words_s3_r <= words_s2;
      syndrome_s3_r <= syndrome_s2;
      degraded_s3_r <= degraded_s2;
    end
  end

  // Locate, classify and correct every way in S3
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      entries_s3[way] = words_s3_r[way][SF_ENTRY_W-1:0];
    end
  end

  ehn_tag_correct #(
      .ENTRY_W(SF_ENTRY_W)
  ) u_correct (
      .i_entries  (entries_s3),
      .i_syndromes(syndrome_s3_r),
      .o_row      (o_row),
      .o_single   (single),
      .o_double   (double)
  );

  assign o_single   = single;
  assign o_double   = double;
  assign o_degraded = degraded_s3_r;

  // Pick the first uncorrectable way for the report
  always_comb begin
    first_double = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (double[way]) begin
        first_double = WAY_W'(way);
      end
    end
  end

  always_comb begin
    set_info = '0;
    set_info[SF_SET_W-1:0] = set_s3_r;
  end

  // Report errors one cycle after S3, once per pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      ce_r <= 1'b0;
    end else begin
      err_valid_r <= valid_s3_r && (|double);
      ce_r <= valid_s3_r && (|single);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_s3_r) begin
      err_r.sev  <= ERR_SEV_UNCORR;
      err_r.addr <= ADDR_W'(set_s3_r) << LINE_OFF_W;
      err_r.info <= {double, set_info, first_double};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  always_comb begin
    o_ce = '0;
    o_ce[CE_SF] = ce_r;
  end

  // Victim buffer
  logic vb_err_valid;
  err_rpt_t vb_err;

  ehn_sf_vb u_vb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wdog_limit    (i_cfg.wdog_limit),
      .o_avail         (o_vb_avail),
      .o_alloc_idx     (o_vb_alloc_idx),
      .o_alloc_owner   (o_vb_alloc_owner),
      .i_alloc_valid   (i_vb_alloc_valid),
      .i_alloc         (i_vb_alloc),
      .o_valid         (o_vb_valid),
      .o_addr          (o_vb_addr),
      .o_freed         (o_vb_freed),
      .o_snp_valid     (o_snp_valid),
      .o_snp           (o_snp),
      .i_snp_ready     (i_snp_ready),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_vpass_valid   (o_vpass_valid),
      .o_vpass         (o_vpass),
      .i_vpass_ready   (i_vpass_ready),
      .i_done_valid    (i_vb_done_valid),
      .i_done_idx      (i_vb_done_idx),
      .i_done_slc      (i_vb_done_slc),
      .i_slc_done_valid(i_slc_done_valid),
      .i_slc_done      (i_slc_done),
      .o_free_valid    (o_free_valid),
      .o_free_line     (o_free_line),
      .o_abort_valid   (o_abort_valid),
      .o_abort_owner   (o_abort_owner),
      .i_absorb_clear  (i_absorb_clear),
      .o_absorbed      (o_absorbed),
      .o_absorb_addr   (o_absorb_addr),
      .o_err_valid     (vb_err_valid),
      .o_err           (vb_err),
      .o_idle          (o_idle)
  );

  assign unused_cfg = ^i_cfg;
  assign o_vb_err_valid = vb_err_valid;
  assign o_vb_err = vb_err;

  // Assertions
  a_ce_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_r |-> $past(valid_s3_r));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_degrade_valid, i_degrade_clear}
  ));

endmodule
