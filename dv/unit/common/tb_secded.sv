// SECDED encoder and decoder against code properties

module tb_secded #(
    parameter int DATA_W  = 64,
    parameter int WORDS   = 40,
    parameter int DOUBLES = 200
) (
    output logic o_done
);

  import tb_pkg::*;

  localparam int CHECK_W = tb_pkg::secded_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data_in;
  logic [CHECK_W-1:0] dec_check_in;
  logic [ DATA_W-1:0] dec_data_out;
  logic               dec_single;
  logic               dec_double;
  logic [CHECK_W-1:0] dec_syndrome;

  ehn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (enc_data),
      .o_check(enc_check)
  );

  ehn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data    (dec_data_in),
      .i_check   (dec_check_in),
      .o_data    (dec_data_out),
      .o_single  (dec_single),
      .o_double  (dec_double),
      .o_syndrome(dec_syndrome)
  );

  logic [CHECK_W-1:0] column[DATA_W];

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i++) value[i] = 1'($urandom_range(1));
    return value;
  endfunction

  task automatic encode(input logic [DATA_W-1:0] data, output logic [CHECK_W-1:0] check);
    enc_data = data;
    #1;
    check = enc_check;
  endtask

  task automatic decode(input logic [CODE_W-1:0] code);
    {dec_check_in, dec_data_in} = code;
    #1;
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] other;
    logic [CHECK_W-1:0] check;
    logic [CHECK_W-1:0] check_other;
    logic [CHECK_W-1:0] check_sum;
    logic [CODE_W-1:0] code;
    logic [CHECK_W-1:0] expected_syndrome;
    int row_weight[CHECK_W];
    int package_check_w;
    int first_bit;
    int second_bit;
    int singles;
    int doubles;

    o_done = 1'b0;
    singles = 0;
    doubles = 0;
    enc_data = '0;
    dec_data_in = '0;
    dec_check_in = '0;

    // Check width against the independent formula
    package_check_w = ehn_pkg::secded_check_w(DATA_W);
    expect_true(
        package_check_w == CHECK_W, $sformatf(
        "secded %0d: package gives %0d check bits, expected %0d", DATA_W, package_check_w, CHECK_W
        ));

    // Zero data encodes to zero check bits
    encode('0, check);
    expect_true(check == '0, $sformatf("secded %0d: zero data gives check %b", DATA_W, check));

    // Every data column has odd weight of at least 3 and is unique
    foreach (row_weight[row]) row_weight[row] = 0;
    for (int j = 0; j < DATA_W; j++) begin
      encode(DATA_W'(1) << j, column[j]);
      expect_true($countones(column[j]) >= 3 && $countones(column[j]) % 2 == 1, $sformatf(
                  "secded %0d: column %0d is %b", DATA_W, j, column[j]));
      for (int k = 0; k < j; k++) begin
        expect_true(column[k] != column[j], $sformatf(
                    "secded %0d: columns %0d and %0d are equal", DATA_W, k, j));
      end
      for (int row = 0; row < CHECK_W; row++) row_weight[row] += column[j][row];
    end

    // The (72,64) code has 26 ones in every row
    if (DATA_W == 64) begin
      foreach (row_weight[row]) begin
        expect_true(row_weight[row] == 26, $sformatf(
                    "secded 64: row %0d has %0d ones", row, row_weight[row]));
      end
    end

    // The encoder is linear
    for (int word = 0; word < WORDS; word++) begin
      data  = random_data();
      other = random_data();
      encode(data, check);
      encode(other, check_other);
      encode(data ^ other, check_sum);
      expect_true(check_sum == (check ^ check_other), $sformatf(
                  "secded %0d: encoder is not linear for %h, %h", DATA_W, data, other));
    end

    for (int word = 0; word < WORDS; word++) begin
      if (word == 0) data = '0;
      else if (word == 1) data = '1;
      else data = random_data();
      encode(data, check);

      // A clean word passes unchanged
      decode({check, data});
      expect_true(dec_data_out == data && !dec_single && !dec_double && dec_syndrome == '0,
                  $sformatf(
                  "secded %0d: clean word %h flagged (single %0b double %0b)",
                  DATA_W,
                  data,
                  dec_single,
                  dec_double
                  ));

      // Every single flip is corrected
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        code = {check, data};
        code[bit_index] = ~code[bit_index];
        decode(code);
        expected_syndrome = (bit_index < DATA_W) ? column[bit_index] :
            CHECK_W'(1) << (bit_index - DATA_W);
        expect_true(
            dec_data_out == data && dec_single && !dec_double && dec_syndrome == expected_syndrome,
            $sformatf(
            "secded %0d: flip of bit %0d in %h gives %h single %0b double %0b",
            DATA_W,
            bit_index,
            data,
            dec_data_out,
            dec_single,
            dec_double
            ));
        singles++;
      end

      // Random double flips are flagged and never taken as single
      for (int pair = 0; pair < DOUBLES; pair++) begin
        first_bit  = $urandom_range(CODE_W - 1);
        second_bit = $urandom_range(CODE_W - 2);
        if (second_bit >= first_bit) second_bit++;
        code = {check, data};
        code[first_bit] = ~code[first_bit];
        code[second_bit] = ~code[second_bit];
        decode(code);
        expect_true(dec_double && !dec_single, $sformatf(
                    "secded %0d: flips of bits %0d and %0d give single %0b double %0b",
                    DATA_W,
                    first_bit,
                    second_bit,
                    dec_single,
                    dec_double
                    ));
        doubles++;
      end
    end

    $display("secded DATA_W=%0d: %0d check bits, %0d single and %0d double flips", DATA_W, CHECK_W,
             singles, doubles);
    o_done = 1'b1;
  end

endmodule
