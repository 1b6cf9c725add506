// Victim buffer observer

module ehn_tb_vb_observer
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

bind ehn_sf_vb ehn_tb_vb_observer u_tb_vb_observer (
    .i_valid   (valid_r),
    .i_addr    (addr_r),
    .i_presence(presence_r)
);
