// Tag row syndromes

module ehn_tag_syndrome
  import ehn_pkg::*;
#(
    parameter  int ENTRY_W = 32,
    localparam int CHK_W   = secded_check_w(ENTRY_W),
    localparam int WORD_W  = ENTRY_W + CHK_W
) (
    input  logic [WAYS-1:0][WORD_W-1:0] i_words,
    output logic [WAYS-1:0][ CHK_W-1:0] o_syndromes
);

  // Recompute the check bits of every way
  for (genvar way = 0; way < WAYS; way++) begin : g_check
    logic [CHK_W-1:0] check;

    ehn_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .i_data (i_words[way][ENTRY_W-1:0]),
        .o_check(check)
    );

    assign o_syndromes[way] = check ^ i_words[way][WORD_W-1:ENTRY_W];
  end

  // Assertions

`ifndef SYNTHESIS
  // Rebuild every syndrome from the columns that the decoders match, so that
  // the encoder's rows and the decoders' columns stay one matrix. Rows read
  // before their first write may hold X.
  localparam ehn_secded_pkg::columns_t COLUMNS = ehn_secded_pkg::columns(ENTRY_W, CHK_W);

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [CHK_W-1:0] rebuilt;
      rebuilt = i_words[way][WORD_W-1:ENTRY_W];
      for (int bit_idx = 0; bit_idx < ENTRY_W; bit_idx++) begin
        if (i_words[way][bit_idx]) begin
          rebuilt = rebuilt ^ COLUMNS[bit_idx][CHK_W-1:0];
        end
      end
      if (!$isunknown(i_words[way])) begin
        assert final (rebuilt == o_syndromes[way])
        else $error("syndrome of way %0d differs from the check matrix's columns", way);
      end
    end
  end
`endif

endmodule
