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

endmodule
