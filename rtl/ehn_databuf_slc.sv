// Data-buffer port of the SLC

module ehn_databuf_slc
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Line read by the SLC, data two cycles after the grant
    input logic i_rd_valid,
    input db_line_t i_rd_line,
    output logic o_rd_ready,
    output slc_db_rdata_t o_rd_data,

    // Line written by the SLC
    input logic [BEATS_PER_LINE-1:0] i_wr_valid,
    input db_line_t i_wr_line,
    input slc_db_wdata_t i_wr_data,
    output logic [BEATS_PER_LINE-1:0] o_wr_ready,

    // Read port arbitration: an inbound merge first, then the SLC and sends in turn
    input  logic i_merge_busy,
    input  logic i_send_want,
    output logic o_grant,

    // Beat banks that the inbound pipeline may write this cycle, from a register
    input logic [BEATS_PER_LINE-1:0] i_wr_busy,
    output logic [BEATS_PER_LINE-1:0] o_ram_we,
    output logic [BEATS_PER_LINE-1:0][DB_ROW_W-1:0] o_ram_wdata,

    // Line state
    input logic [DB_LINES-1:0][1:0] i_beat_any,
    input logic [DB_LINES-1:0][1:0] i_beat_derr,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    output logic o_err_valid,
    output err_rpt_t o_err,
    output logic [1:0] o_ce
);

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;
  localparam logic [1:0] KIND_SLC = 2'd0;

  // Alternate with sends once the SLC has waited a cycle
  logic turn_r;

  assign o_grant = i_rd_valid && !i_merge_busy && (turn_r || !i_send_want);
  assign o_rd_ready = o_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else begin
      turn_r <= i_rd_valid && !o_grant;
    end
  end

  // Remember which beats of the line hold data
  logic ram_valid_r;
  db_line_t ram_line_r;
  logic [1:0] ram_any_r;
  logic [1:0] ram_derr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_valid_r <= 1'b0;
      ram_any_r   <= '0;
      ram_derr_r  <= '0;
    end else begin
      ram_valid_r <= o_grant;
      if (o_grant) begin
        ram_any_r  <= i_beat_any[i_rd_line];
        ram_derr_r <= i_beat_derr[i_rd_line];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_grant) begin
      ram_line_r <= i_rd_line;
    end
  end

  logic rd_valid_r;
  db_line_t rd_line_r;
  logic [1:0] rd_any_r;
  logic [1:0] rd_derr_r;
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_W-1:0] rd_data_r;
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] rd_syndrome_r;
  db_meta_t [1:0] rd_meta_r;
  logic [1:0][DB_META_CHK_W-1:0] rd_meta_syndrome_r;

  // Compute the syndromes of both beats as the rows arrive. The RAM read data
  // arrives late in its cycle, so the correction runs in the next one, from
  // the registered rows and syndromes.
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] ram_syndrome;
  logic [1:0][DB_META_CHK_W-1:0] ram_meta_syndrome;
  logic [1:0][DB_ROW_W-1:0] fix_row;
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_W-1:0] dec_data;
  logic [1:0][GRANS_PER_BEAT-1:0] dec_single;
  logic [1:0][GRANS_PER_BEAT-1:0] dec_double;
  logic [1:0][GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] dec_syndrome;
  db_meta_t [1:0] dec_meta;
  logic [1:0] dec_meta_single;
  logic [1:0] dec_meta_double;
  logic [1:0][DB_META_CHK_W-1:0] dec_meta_syndrome;

  for (genvar b = 0; b < 2; b++) begin : g_beat
    ehn_databuf_row_dec u_dec (
        .i_row          (i_ram_rdata[b]),
        .o_syndrome     (ram_syndrome[b]),
        .o_meta_syndrome(ram_meta_syndrome[b]),
        .i_fix_row      (fix_row[b]),
        .i_syndrome     (rd_syndrome_r[b]),
        .i_meta_syndrome(rd_meta_syndrome_r[b]),
        .o_data         (dec_data[b]),
        .o_single       (dec_single[b]),
        .o_double       (dec_double[b]),
        .o_meta         (dec_meta[b]),
        .o_meta_single  (dec_meta_single[b]),
        .o_meta_double  (dec_meta_double[b])
    );

    always_comb begin
      fix_row[b] = '0;
      fix_row[b][META_LSB+:DB_META_W] = rd_meta_r[b];
      for (int g = 0; g < GRANS_PER_BEAT; g++) begin
        fix_row[b][g*GRAN_ECC_W+:GRAN_W] = rd_data_r[b][g];
      end
    end

    assign dec_syndrome[b] = rd_syndrome_r[b];
    assign dec_meta_syndrome[b] = rd_meta_syndrome_r[b];
  end

  // Register the rows with their syndromes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_any_r   <= '0;
      rd_derr_r  <= '0;
    end else begin
      rd_valid_r <= ram_valid_r;
      if (ram_valid_r) begin
        rd_any_r  <= ram_any_r;
        rd_derr_r <= ram_derr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_valid_r) begin
      rd_line_r <= ram_line_r;
      rd_syndrome_r <= ram_syndrome;
      rd_meta_syndrome_r <= ram_meta_syndrome;
      for (int b = 0; b < 2; b++) begin
        rd_meta_r[b] <= i_ram_rdata[b][META_LSB+:DB_META_W];
        for (int g = 0; g < GRANS_PER_BEAT; g++) begin
          rd_data_r[b][g] <= i_ram_rdata[b][g*GRAN_ECC_W+:GRAN_W];
        end
      end
    end
  end

  // Poison bad granules, and every granule of a beat that arrived with DERR and
  // no poison bits. A bad meta word poisons the whole beat and sets every byte
  // enable. A beat never written reads as no bytes.
  logic [1:0][GRANS_PER_BEAT-1:0] bad;
  logic [1:0] beat_single;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bad[b] = rd_any_r[b] ? (dec_double[b] | {GRANS_PER_BEAT{dec_meta_double[b]}}) : '0;
      beat_single[b] = rd_any_r[b] && ((dec_single[b] != '0) || dec_meta_single[b]);
      for (int g = 0; g < GRANS_PER_BEAT; g++) begin
        o_rd_data.data[b*GRANS_PER_BEAT+g] = dec_data[b][g];
        o_rd_data.poison[b*GRANS_PER_BEAT+g] = bad[b][g] ||
            (rd_any_r[b] && (dec_meta[b].poison[g] || rd_derr_r[b]));
      end
      if (!rd_any_r[b]) begin
        o_rd_data.be[b*BE_W+:BE_W] = '0;
      end else if (dec_meta_double[b]) begin
        o_rd_data.be[b*BE_W+:BE_W] = '1;
      end else begin
        o_rd_data.be[b*BE_W+:BE_W] = dec_meta[b].be;
      end
    end
  end

  // Report from registers a cycle after the check
  logic check_valid_r;
  logic [1:0] ce_r;
  logic [1:0][GRANS_PER_BEAT-1:0] check_bad_r;
  logic [7:0] check_syndrome_r;
  db_line_t check_line_r;
  logic [7:0] bad_syndrome;

  always_comb begin
    bad_syndrome = '0;
    for (int b = 1; b >= 0; b--) begin
      if (rd_any_r[b] && dec_meta_double[b]) begin
        bad_syndrome = 8'(dec_meta_syndrome[b]);
      end
      for (int g = GRANS_PER_BEAT - 1; g >= 0; g--) begin
        if (rd_any_r[b] && dec_double[b][g]) begin
          bad_syndrome = 8'(dec_syndrome[b][g]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      ce_r <= '0;
    end else begin
      check_valid_r <= rd_valid_r && (bad != '0);
      ce_r <= rd_valid_r ? beat_single : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      check_bad_r <= bad;
      check_syndrome_r <= bad_syndrome;
      check_line_r <= rd_line_r;
    end
  end

  assign o_err_valid = check_valid_r;
  assign o_ce = ce_r;

  always_comb begin
    o_err = '0;
    o_err.sev = ERR_SEV_UNCORR;
    o_err.info[31:30] = KIND_SLC;
    o_err.info[29:24] = check_line_r;
    o_err.info[23:16] = {check_bad_r[1], check_bad_r[0]};
    o_err.info[7:0] = check_syndrome_r;
  end

  // Build the rows of a line write, every byte enable set
  assign o_wr_ready = ~i_wr_busy;
  assign o_ram_we   = i_wr_valid & ~i_wr_busy;

  for (genvar b = 0; b < 2; b++) begin : g_row
    db_meta_t meta;
    logic [DB_META_CHK_W-1:0] meta_check;

    assign meta.poison = i_wr_data.poison[b*GRANS_PER_BEAT+:GRANS_PER_BEAT];
    assign meta.be = '1;

    ehn_secded_enc #(
        .DATA_W(DB_META_W)
    ) u_enc_meta (
        .i_data (meta),
        .o_check(meta_check)
    );

    for (genvar g = 0; g < GRANS_PER_BEAT; g++) begin : g_gran
      assign o_ram_wdata[b][g*GRAN_ECC_W+:GRAN_ECC_W] = i_wr_data.gran[b*GRANS_PER_BEAT+g];
    end

    assign o_ram_wdata[b][META_LSB+:DB_META_W] = meta;
    assign o_ram_wdata[b][META_CHK_LSB+:DB_META_CHK_W] = meta_check;
  end

  // Assertions
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd_line
  ));

  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_wr_valid & ~o_wr_ready) != '0 |=> $stable(
      i_wr_line
  ));

endmodule
