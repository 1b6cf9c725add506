// SECDED decoder

module ehn_secded_dec #(
    parameter int DATA_W = 64
) (
    input  logic [                         DATA_W-1:0] i_data,
    input  logic [ehn_pkg::secded_check_w(DATA_W)-1:0] i_check,
    output logic [                         DATA_W-1:0] o_data,
    output logic                                       o_single,
    output logic                                       o_double,
    output logic [ehn_pkg::secded_check_w(DATA_W)-1:0] o_syndrome
);

  localparam int CHECK_W = ehn_pkg::secded_check_w(DATA_W);
  localparam ehn_secded_pkg::columns_t COLUMNS = ehn_secded_pkg::columns(DATA_W, CHECK_W);

  logic [CHECK_W-1:0] check_calc;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_flip;
  logic               check_flip;

  // Recompute the check bits
  ehn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check_calc)
  );

  assign syndrome = check_calc ^ i_check;

  // Locate a single flipped bit
  for (genvar column = 0; column < DATA_W; column++) begin : g_locate
    assign data_flip[column] = (syndrome == COLUMNS[column][CHECK_W-1:0]);
  end

  assign check_flip = $onehot(syndrome);

  // Correct and classify
  assign o_data = i_data ^ data_flip;
  assign o_single = check_flip || (|data_flip);
  assign o_double = (syndrome != '0) && !o_single;
  assign o_syndrome = syndrome;

  // Assertions
  // Unwritten storage upstream may hold X before its first write
  always_comb begin
    if (!$isunknown({i_data, i_check})) begin
      assert final ($onehot0(data_flip))
      else $error("syndrome matches several data columns");
      assert final (!(o_single && o_double))
      else $error("error flagged as both single and double");
    end
  end

endmodule
