// Data-buffer row decoder

module ehn_databuf_row_dec
  import ehn_pkg::*;
(
    // Row whose syndromes are computed
    input logic [DB_ROW_W-1:0] i_row,
    output logic [GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] o_syndrome,
    output logic [DB_META_CHK_W-1:0] o_meta_syndrome,

    // Row corrected with the given syndromes. A caller that registers the
    // syndromes passes the registered row here, and the check bits are not read.
    input logic [DB_ROW_W-1:0] i_fix_row,
    input logic [GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] i_syndrome,
    input logic [DB_META_CHK_W-1:0] i_meta_syndrome,
    output logic [DATA_W-1:0] o_data,
    output logic [GRANS_PER_BEAT-1:0] o_single,
    output logic [GRANS_PER_BEAT-1:0] o_double,
    output db_meta_t o_meta,
    output logic o_meta_single,
    output logic o_meta_double
);

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;
  localparam ehn_secded_pkg::columns_t GRAN_COLUMNS = ehn_secded_pkg::columns(GRAN_W, GRAN_CHK_W);
  localparam ehn_secded_pkg::columns_t META_COLUMNS = ehn_secded_pkg::columns(
      DB_META_W, DB_META_CHK_W
  );

  // Recompute the check bits
  for (genvar g = 0; g < GRANS_PER_BEAT; g++) begin : g_syndrome
    logic [GRAN_CHK_W-1:0] check;

    ehn_secded_enc #(
        .DATA_W(GRAN_W)
    ) u_enc (
        .i_data (i_row[g*GRAN_ECC_W+:GRAN_W]),
        .o_check(check)
    );

    assign o_syndrome[g] = check ^ i_row[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W];
  end

  logic [DB_META_CHK_W-1:0] meta_check;

  ehn_secded_enc #(
      .DATA_W(DB_META_W)
  ) u_enc_meta (
      .i_data (i_row[META_LSB+:DB_META_W]),
      .o_check(meta_check)
  );

  assign o_meta_syndrome = meta_check ^ i_row[META_CHK_LSB+:DB_META_CHK_W];

  // Locate a single flipped bit, correct and classify
  logic [GRANS_PER_BEAT-1:0][GRAN_W-1:0] flip;

  for (genvar g = 0; g < GRANS_PER_BEAT; g++) begin : g_fix
    for (genvar column = 0; column < GRAN_W; column++) begin : g_locate
      assign flip[g][column] = (i_syndrome[g] == GRAN_COLUMNS[column][GRAN_CHK_W-1:0]);
    end

    assign o_data[g*GRAN_W+:GRAN_W] = i_fix_row[g*GRAN_ECC_W+:GRAN_W] ^ flip[g];
    assign o_single[g] = $onehot(i_syndrome[g]) || (flip[g] != '0);
    assign o_double[g] = (i_syndrome[g] != '0) && !o_single[g];
  end

  logic [DB_META_W-1:0] meta_flip;

  for (genvar column = 0; column < DB_META_W; column++) begin : g_locate_meta
    assign meta_flip[column] = (i_meta_syndrome == META_COLUMNS[column][DB_META_CHK_W-1:0]);
  end

  assign o_meta = i_fix_row[META_LSB+:DB_META_W] ^ meta_flip;
  assign o_meta_single = $onehot(i_meta_syndrome) || (meta_flip != '0);
  assign o_meta_double = (i_meta_syndrome != '0) && !o_meta_single;

  // Check bits of the corrected row are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fix_check;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unused_fix_check = ^i_fix_row[META_CHK_LSB+:DB_META_CHK_W];
    for (int g = 0; g < GRANS_PER_BEAT; g++) begin
      unused_fix_check = unused_fix_check ^ (^i_fix_row[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W]);
    end
  end

  // Assertions
  // Unwritten storage upstream may hold X before its first write
  always_comb begin
    if (!$isunknown({i_syndrome, i_meta_syndrome})) begin
      for (int g = 0; g < GRANS_PER_BEAT; g++) begin
        assert final ($onehot0(flip[g]))
        else $error("syndrome matches several data columns");
        assert final (!(o_single[g] && o_double[g]))
        else $error("error flagged as both single and double");
      end
      assert final ($onehot0(meta_flip))
      else $error("syndrome matches several meta columns");
    end
  end

endmodule
