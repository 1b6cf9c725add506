// Snoop-filter RAM write observer

module ehn_tb_sf_observer
  import ehn_pkg::*;
#(
    parameter int BANK_AW = 8
) (
    input logic [TAG_BANKS-1:0] i_ce,
    input logic [TAG_BANKS-1:0] i_we,
    input logic [TAG_BANKS-1:0][BANK_AW-1:0] i_addr,
    input logic [TAG_BANKS-1:0][SF_ROW_W-1:0] i_wdata
);

  import "DPI-C" context function void ehn_tb_sf_register();

  export "DPI-C" function ehn_tb_sf_write;

  // Read the write presented to one bank
  function automatic void ehn_tb_sf_write(input int bank, output bit write, output int row,
                                          output bit [SF_ROW_W-1:0] data);
    write = i_ce[bank] && i_we[bank];
    row   = int'(i_addr[bank]);
    data  = i_wdata[bank];
  endfunction

  // Give the testbench this scope
  initial ehn_tb_sf_register();

endmodule

bind ehn_sf ehn_tb_sf_observer #(
    .BANK_AW(SF_BANK_AW)
) u_tb_sf_observer (
    .i_ce   (o_ram_ce),
    .i_we   (o_ram_we),
    .i_addr (o_ram_addr),
    .i_wdata(o_ram_wdata)
);
