// SLC tag arrays

module ehn_slc_tag
  import ehn_pkg::*;
#(
    parameter int SLC_SETS = SLC_SETS_FULL,
    localparam int SLC_SET_W = $clog2(SLC_SETS),
    localparam int SLC_TAG_BANK_AW = SLC_SET_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rd_valid,
    input slc_rd_t i_rd,
    output slc_tag_entry_t [WAYS-1:0] o_row,
    output way_mask_t o_single,
    output way_mask_t o_double,
    input logic i_wr_valid,
    input slc_wr_t i_wr,
    input logic i_init_valid,
    input logic [SLC_TAG_BANK_AW-1:0] i_init_idx,
    output logic [TAG_BANKS-1:0] o_ram_ce,
    output logic [TAG_BANKS-1:0] o_ram_we,
    output logic [TAG_BANKS-1:0][SLC_TAG_BANK_AW-1:0] o_ram_addr,
    output logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] o_ram_wdata,
    input logic [TAG_BANKS-1:0][SLC_TAG_ROW_W-1:0] i_ram_rdata,
    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic o_ce
);

  localparam int BANK_W = $clog2(TAG_BANKS);
  localparam int INFO_SET_W = 12;

  typedef logic [SLC_TAG_CHK_W-1:0] tag_check_t;
  typedef logic [WAYS-1:0][SLC_TAG_WAY_W-1:0] tag_word_row_t;

  logic [SLC_SET_W-1:0] rd_set;
  logic [SLC_SET_W-1:0] wr_set;

  logic rd_valid_s2_r;
  logic [SLC_SET_W-1:0] set_s2_r;
  // One copy of the bank select for each way, kept apart so that each drives
  // only its own way's select
  (* keep *) logic [WAYS-1:0][TAG_BANKS-1:0] bank_hot_s2_r;
  tag_word_row_t words_s2;
  tag_check_t [WAYS-1:0] syndrome_s2;
  slc_tag_entry_t [WAYS-1:0] entries_s2;
  slc_tag_entry_t [WAYS-1:0] row_s2;
  way_mask_t single_s2;
  way_mask_t double_s2;

  logic valid_s3_r;
  logic [SLC_SET_W-1:0] set_s3_r;
  slc_tag_entry_t [WAYS-1:0] row_s3_r;
  way_mask_t single_s3_r;
  way_mask_t double_s3_r;

  way_t first_double;
  logic [SLC_TAG_W-1:0] first_double_tag;
  line_addr_t bad_line;
  logic [INFO_SET_W-1:0] set_info;

  logic err_valid_r;
  err_rpt_t err_r;
  logic ce_r;

  assign rd_set = i_rd.set[SLC_SET_W-1:0];
  assign wr_set = i_wr.set[SLC_SET_W-1:0];

  // Encode and write rows, and read them
  ehn_tag_banks #(
      .SETS   (SLC_SETS),
      .ENTRY_W(SLC_TAG_ENTRY_W)
  ) u_banks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (i_rd_valid),
      .i_rd_set    (rd_set),
      .i_wr_valid  (i_wr_valid),
      .i_wr_set    (wr_set),
      .i_wr_row    (i_wr.row),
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
      set_s2_r <= rd_set;
      for (int way = 0; way < WAYS; way++) begin
        for (int bank = 0; bank < TAG_BANKS; bank++) begin
          bank_hot_s2_r[way][bank] <= (rd_set[BANK_W-1:0] == BANK_W'(bank));
        end
      end
    end
  end

  // Select the bank read by a one-hot AND-OR, so that its select leaves
  // registers with no decode ahead of its wide fanout
  always_comb begin
    words_s2 = '0;
    for (int way = 0; way < WAYS; way++) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        words_s2[way] = words_s2[way] |
            (i_ram_rdata[bank][way*SLC_TAG_WAY_W+:SLC_TAG_WAY_W] &
             {SLC_TAG_WAY_W{bank_hot_s2_r[way][bank]}});
      end
    end
  end

  // Compute the syndromes, then locate, classify and correct every way in S2,
  // so that S3 starts its tag compare from registers
  ehn_tag_syndrome #(
      .ENTRY_W(SLC_TAG_ENTRY_W)
  ) u_syndrome (
      .i_words    (words_s2),
      .o_syndromes(syndrome_s2)
  );

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      entries_s2[way] = words_s2[way][SLC_TAG_ENTRY_W-1:0];
    end
  end

  ehn_tag_correct #(
      .ENTRY_W(SLC_TAG_ENTRY_W)
  ) u_correct (
      .i_entries  (entries_s2),
      .i_syndromes(syndrome_s2),
      .o_row      (row_s2),
      .o_single   (single_s2),
      .o_double   (double_s2)
  );

  // Hold the corrected row until the next read, so that a pass held in S3
  // keeps its row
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
      row_s3_r <= row_s2;
      single_s3_r <= single_s2;
      double_s3_r <= double_s2;
    end
  end

  assign o_row = row_s3_r;
  assign o_single = single_s3_r;
  assign o_double = double_s3_r;

  // Pick the first uncorrectable way for the report
  always_comb begin
    first_double = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (double_s3_r[way]) begin
        first_double = WAY_W'(way);
      end
    end
  end

  // Rebuild the line address from the tag bits as read. The odd-weight code
  // never matches a data column on a double-bit error, so that way's row
  // holds its bits uncorrected.
  assign first_double_tag = row_s3_r[first_double].tag;
  assign bad_line = LINE_ADDR_W'({first_double_tag, set_s3_r});

  always_comb begin
    set_info = '0;
    set_info[SLC_SET_W-1:0] = set_s3_r;
  end

  // Report one cycle after S3, once per pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      ce_r <= 1'b0;
    end else begin
      err_valid_r <= valid_s3_r && (|double_s3_r);
      ce_r <= valid_s3_r && (|single_s3_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_s3_r) begin
      err_r.sev  <= ERR_SEV_UNCORR;
      err_r.addr <= {bad_line, LINE_OFF_W'(0)};
      err_r.info <= {double_s3_r, set_info, first_double};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_ce = ce_r;

  // Assertions

`ifndef SYNTHESIS
  for (genvar way = 0; way < WAYS; way++) begin : g_bank_hot
    a_bank_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rd_valid_s2_r |-> bank_hot_s2_r[way] == bank_hot_s2_r[0] && $onehot(
        bank_hot_s2_r[way]
    ));
  end

  a_rd_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_valid |-> SLC_SET_W_MAX'(rd_set) == i_rd.set)
  else $error("SLC tag read past the last set");

  a_wr_set_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_valid |-> SLC_SET_W_MAX'(wr_set) == i_wr.set)
  else $error("SLC tag write past the last set");

  a_error_kinds_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_s3_r |-> (single_s3_r & double_s3_r) == '0)
  else $error("tag way flagged both corrected and uncorrectable");

  a_error_way_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_err_valid |-> o_err.info[INFO_SET_W+WAY_W+32'(o_err.info[WAY_W-1:0])])
  else $error("tag error report names a way without an uncorrectable error");

  // Check each way's correction against the encoder. A way with a zero
  // syndrome passes unchanged, and a corrected way encodes to its stored
  // check bits, or to one bit from them when a check bit had flipped.
  for (genvar way = 0; way < WAYS; way++) begin : g_decode
    tag_check_t recheck;

    ehn_secded_enc #(
        .DATA_W(SLC_TAG_ENTRY_W)
    ) u_recheck (
        .i_data (row_s2[way]),
        .o_check(recheck)
    );

    a_clean_way :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rd_valid_s2_r && syndrome_s2[way] == '0 |->
                     row_s2[way] == entries_s2[way] && !single_s2[way] && !double_s2[way])
    else $error("tag way with a zero syndrome was changed");

    a_corrected_way :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rd_valid_s2_r && single_s2[way] |->
                     $onehot0(recheck ^ words_s2[way][SLC_TAG_WAY_W-1:SLC_TAG_ENTRY_W]))
    else $error("corrected tag way does not encode to its check bits");
  end
`endif

endmodule
