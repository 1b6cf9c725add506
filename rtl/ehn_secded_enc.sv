// SECDED encoder

module ehn_secded_enc #(
    parameter int DATA_W = 64
) (
    input  logic [                         DATA_W-1:0] i_data,
    output logic [ehn_pkg::secded_check_w(DATA_W)-1:0] o_check
);

  localparam int CHECK_W = ehn_pkg::secded_check_w(DATA_W);
  localparam ehn_secded_pkg::rows_t ROWS = ehn_secded_pkg::rows(DATA_W, CHECK_W);

  // One parity tree per check bit
  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    assign o_check[row] = ^(i_data & ROWS[row][DATA_W-1:0]);
  end

  // Assertions
  if (DATA_W < 1 || DATA_W > ehn_secded_pkg::MAX_DATA_W || CHECK_W > ehn_secded_pkg::MAX_CHECK_W)
  begin : g_bad_width
    $error("DATA_W %0d is out of range", DATA_W);
  end

endmodule
