// Data-buffer corrected row write-back

module ehn_databuf_fix
  import ehn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row reads to watch, with their data a cycle later
    input logic [1:0] i_rd_valid,
    input logic [1:0][DB_LINE_W-1:0] i_rd_line,
    input logic [1:0][DB_ROW_W-1:0] i_ram_rdata,

    // Writes from every other source, which take the port first
    input logic [1:0] i_busy_we,
    input logic [1:0][DB_LINE_W-1:0] i_busy_waddr,

    // Lines freed or handed off this cycle
    input logic [DB_LINES-1:0] i_release,

    // Write-back
    output logic [1:0] o_we,
    output logic [1:0][DB_LINE_W-1:0] o_waddr,
    output logic [1:0][DB_ROW_W-1:0] o_wdata
);

  localparam int META_LSB = GRANS_PER_BEAT * GRAN_ECC_W;
  localparam int META_CHK_LSB = META_LSB + DB_META_W;

  typedef logic [DB_LINE_W-1:0] line_t;
  typedef logic [DB_ROW_W-1:0] row_t;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic look_valid_r;
    line_t look_line_r;
    logic raw_valid_r;
    line_t raw_line_r;
    row_t raw_row_r;
    logic fix_valid_r;
    line_t fix_line_r;
    row_t fix_row_r;

    // Drop a row once its line is rewritten or let go of
    function automatic logic lost(input line_t line);
      return (i_busy_we[b] && i_busy_waddr[b] == line) || i_release[line];
    endfunction

    logic look_lost;
    logic raw_lost;
    logic fix_lost;
    logic read_lost;

    assign read_lost = lost(i_rd_line[b]);
    assign look_lost = lost(look_line_r);
    assign raw_lost = lost(raw_line_r);
    assign fix_lost = lost(fix_line_r);

    // Check the registered row
    logic [GRANS_PER_BEAT-1:0][GRAN_CHK_W-1:0] syndrome;
    logic [DB_META_CHK_W-1:0] meta_syndrome;
    logic [DATA_W-1:0] data;
    logic [GRANS_PER_BEAT-1:0] single;
    logic [GRANS_PER_BEAT-1:0] double;
    db_meta_t meta;
    logic meta_single;
    logic meta_double;
    logic correctable;

    ehn_databuf_row_dec u_dec (
        .i_row          (raw_row_r),
        .o_syndrome     (syndrome),
        .o_meta_syndrome(meta_syndrome),
        .i_fix_row      (raw_row_r),
        .i_syndrome     (syndrome),
        .i_meta_syndrome(meta_syndrome),
        .o_data         (data),
        .o_single       (single),
        .o_double       (double),
        .o_meta         (meta),
        .o_meta_single  (meta_single),
        .o_meta_double  (meta_double)
    );

    assign correctable = ((single != '0) || meta_single) && (double == '0) && !meta_double;

    // Rebuild the row. A flipped check bit shows as a syndrome of one bit,
    // which is cleared by adding the syndrome back to the stored check bits.
    row_t fixed;

    always_comb begin
      fixed = raw_row_r;
      for (int g = 0; g < GRANS_PER_BEAT; g++) begin
        fixed[g*GRAN_ECC_W+:GRAN_W] = data[g*GRAN_W+:GRAN_W];
        if ($onehot(syndrome[g])) begin
          fixed[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W] = raw_row_r[g*GRAN_ECC_W+GRAN_W+:GRAN_CHK_W] ^
              syndrome[g];
        end
      end
      fixed[META_LSB+:DB_META_W] = meta;
      if ($onehot(meta_syndrome)) begin
        fixed[META_CHK_LSB+:DB_META_CHK_W] = raw_row_r[META_CHK_LSB+:DB_META_CHK_W] ^ meta_syndrome;
      end
    end

    // Follow each read to its data, then hold one corrected row until a cycle
    // with the write port free. A second corrected row meanwhile is counted
    // by its reader but not written back.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        look_valid_r <= 1'b0;
        raw_valid_r  <= 1'b0;
        fix_valid_r  <= 1'b0;
      end else begin
        look_valid_r <= i_rd_valid[b] && !read_lost;
        raw_valid_r  <= look_valid_r && !look_lost;
        if (fix_valid_r && (o_we[b] || fix_lost)) begin
          fix_valid_r <= 1'b0;
        end else if (!fix_valid_r && raw_valid_r && !raw_lost && correctable) begin
          fix_valid_r <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      look_line_r <= i_rd_line[b];
      if (look_valid_r) begin
        raw_line_r <= look_line_r;
        raw_row_r  <= i_ram_rdata[b];
      end
      if (!fix_valid_r && raw_valid_r) begin
        fix_line_r <= raw_line_r;
        fix_row_r  <= fixed;
      end
    end

    assign o_we[b] = fix_valid_r && !i_busy_we[b];
    assign o_waddr[b] = fix_line_r;
    assign o_wdata[b] = fix_row_r;

    // Assertions
    logic fix_due_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fix_due_r <= 1'b0;
      end else begin
        fix_due_r <= raw_valid_r && !fix_valid_r && correctable && !raw_lost;
      end
    end

    a_fix_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_due_r |-> fix_valid_r);
  end

  // The write-back never takes the port from another write
  a_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_we & i_busy_we) == '0);

endmodule
