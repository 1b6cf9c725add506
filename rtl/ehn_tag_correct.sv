// Tag row correction

module ehn_tag_correct
  import ehn_pkg::*;
#(
    parameter  int ENTRY_W = 32,
    localparam int CHK_W   = secded_check_w(ENTRY_W)
) (
    input logic [WAYS-1:0][ENTRY_W-1:0] i_entries,
    input logic [WAYS-1:0][CHK_W-1:0] i_syndromes,
    output logic [WAYS-1:0][ENTRY_W-1:0] o_row,
    output way_mask_t o_single,
    output way_mask_t o_double
);

  localparam ehn_secded_pkg::columns_t COLUMNS = ehn_secded_pkg::columns(ENTRY_W, CHK_W);

  logic [WAYS-1:0][ENTRY_W-1:0] flip;

  // Locate, classify and correct every way
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      for (int bit_idx = 0; bit_idx < ENTRY_W; bit_idx++) begin
        flip[way][bit_idx] = (i_syndromes[way] == COLUMNS[bit_idx][CHK_W-1:0]);
      end
      o_row[way] = i_entries[way] ^ flip[way];
      o_single[way] = $onehot(i_syndromes[way]) || (flip[way] != '0);
      o_double[way] = (i_syndromes[way] != '0) && !o_single[way];
    end
  end

  // Assertions
  // Rows read before their first write may hold X
  always_comb begin
    if (!$isunknown({i_entries, i_syndromes})) begin
      for (int way = 0; way < WAYS; way++) begin
        assert final ($onehot0(flip[way]))
        else $error("syndrome matches several tag columns");
      end
    end
  end

endmodule
