// Banked tag RAM ports

module ehn_tag_banks
  import ehn_pkg::*;
#(
    parameter int SETS = 4096,
    parameter int ENTRY_W = 32,
    localparam int CHK_W = secded_check_w(ENTRY_W),
    localparam int ROW_W = WAYS * (ENTRY_W + CHK_W),
    localparam int SET_W = $clog2(SETS),
    localparam int BANK_AW = SET_W - $clog2(TAG_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rd_valid,
    input logic [SET_W-1:0] i_rd_set,
    input logic i_wr_valid,
    input logic [SET_W-1:0] i_wr_set,
    input logic [WAYS-1:0][ENTRY_W-1:0] i_wr_row,
    input logic i_init_valid,
    input logic [BANK_AW-1:0] i_init_idx,
    output logic [TAG_BANKS-1:0] o_ram_ce,
    output logic [TAG_BANKS-1:0] o_ram_we,
    output logic [TAG_BANKS-1:0][BANK_AW-1:0] o_ram_addr,
    output logic [TAG_BANKS-1:0][ROW_W-1:0] o_ram_wdata
);

  localparam int BANK_W = $clog2(TAG_BANKS);

  typedef logic [CHK_W-1:0] check_t;

  logic [WAYS-1:0][ENTRY_W-1:0] wr_entries;
  logic [ROW_W-1:0] wr_words;
  logic [SET_W-1:0] rd_set;
  logic [SET_W-1:0] wr_set;

  assign rd_set = i_rd_set;
  assign wr_set = i_wr_set;

  // Encode the row to write, all invalid during the init walk
  assign wr_entries = i_init_valid ? '0 : i_wr_row;

  for (genvar way = 0; way < WAYS; way++) begin : g_encode
    check_t check;

    ehn_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .i_data (wr_entries[way]),
        .o_check(check)
    );

    assign wr_words[way*(ENTRY_W+CHK_W)+:ENTRY_W+CHK_W] = {check, wr_entries[way]};
  end

  // Drive the bank ports
  always_comb begin
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      o_ram_ce[bank] = 1'b0;
      o_ram_we[bank] = 1'b0;
      o_ram_addr[bank] = rd_set[SET_W-1:BANK_W];
      o_ram_wdata[bank] = wr_words;
      if (i_init_valid) begin
        o_ram_ce[bank]   = 1'b1;
        o_ram_we[bank]   = 1'b1;
        o_ram_addr[bank] = i_init_idx;
      end else if (i_wr_valid && wr_set[BANK_W-1:0] == BANK_W'(bank)) begin
        o_ram_ce[bank]   = 1'b1;
        o_ram_we[bank]   = 1'b1;
        o_ram_addr[bank] = wr_set[SET_W-1:BANK_W];
      end else if (i_rd_valid && rd_set[BANK_W-1:0] == BANK_W'(bank)) begin
        o_ram_ce[bank] = 1'b1;
      end
    end
  end

  // Assertions
  a_rd_wr_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_valid && i_wr_valid |-> rd_set[BANK_W-1:0] != wr_set[BANK_W-1:0])
  else $error("tag read and write to one bank in one cycle");

  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_init_valid |-> !i_rd_valid && !i_wr_valid)
  else $error("tag init write overlaps a pass");

  a_ram_single_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ram_we & ~o_ram_ce) == '0);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_rd_valid, i_wr_valid, i_init_valid}
  ));

endmodule
