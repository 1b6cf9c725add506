// Testbench observers for the slice netlist

// SF RAM writes, seen at the inputs of the RAM wrappers, which the netlist keeps
module ehn_gate_sf_observer
  import ehn_pkg::*;
#(
    parameter int BANK_AW = 7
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
    write = i_ce[bank] === 1'b1 && i_we[bank] === 1'b1;
    row   = int'(i_addr[bank]);
    data  = i_wdata[bank];
  endfunction

  // Give the testbench this scope
  initial ehn_tb_sf_register();

endmodule

// Victim-buffer entries, bound by the file that gate_vb_bind.py writes from the netlist
module ehn_gate_vb_observer
  import ehn_pkg::*;
(
    input logic [VB_ENTRIES-1:0] i_valid,
    input line_addr_t [VB_ENTRIES-1:0] i_addr,
    input rnf_vec_t [VB_ENTRIES-1:0] i_presence
);

  import "DPI-C" context function void ehn_tb_vb_register();

  export "DPI-C" function ehn_tb_vb_entry;

  // Read one live entry
  function automatic void ehn_tb_vb_entry(input int index, output bit valid, output longint addr,
                                          output int presence);
    valid = i_valid[index];
    addr = 64'(i_addr[index]);
    presence = int'(i_presence[index]);
  endfunction

  // Give the testbench this scope
  initial ehn_tb_vb_register();

endmodule

// Stall-counter reads, which need internal nets that the netlist lacks. A test that reads them
// stops here rather than seeing made-up values.
module ehn_gate_no_probes;

  export "DPI-C" function ehn_tb_perf_count;

  function automatic longint ehn_tb_perf_count(input int index);
    $fatal(1, "gate-level: the stall counters are not visible in the netlist");
    return 0;
  endfunction

endmodule

bind ehn_slice ehn_gate_sf_observer #(
    .BANK_AW(7)
) u_gate_sf_observer (
    .i_ce({
      \g_tag_bank[3].u_sf .i_ce,
      \g_tag_bank[2].u_sf .i_ce,
      \g_tag_bank[1].u_sf .i_ce,
      \g_tag_bank[0].u_sf .i_ce
    }),
    .i_we({
      \g_tag_bank[3].u_sf .i_we,
      \g_tag_bank[2].u_sf .i_we,
      \g_tag_bank[1].u_sf .i_we,
      \g_tag_bank[0].u_sf .i_we
    }),
    .i_addr({
      \g_tag_bank[3].u_sf .i_addr,
      \g_tag_bank[2].u_sf .i_addr,
      \g_tag_bank[1].u_sf .i_addr,
      \g_tag_bank[0].u_sf .i_addr
    }),
    .i_wdata({
      \g_tag_bank[3].u_sf .i_wdata,
      \g_tag_bank[2].u_sf .i_wdata,
      \g_tag_bank[1].u_sf .i_wdata,
      \g_tag_bank[0].u_sf .i_wdata
    })
);

bind ehn_slice ehn_gate_no_probes u_gate_no_probes ();
