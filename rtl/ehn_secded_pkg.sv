// Hsiao SECDED check matrix

package ehn_secded_pkg;

  localparam int MAX_DATA_W = 128;
  localparam int MAX_CHECK_W = 9;
  localparam int MAX_SYNDROMES = 2 ** MAX_CHECK_W;

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] columns_t;
  typedef logic [MAX_CHECK_W-1:0][MAX_DATA_W-1:0] rows_t;

  // Next larger value with the same number of ones
  function automatic int next_of_weight(input int value);
    int lowest;
    int ripple;
    lowest = value & -value;
    ripple = value + lowest;
    return ripple | (((value ^ ripple) >> 2) >> $clog2(lowest));
  endfunction

  // Data-bit columns of the check matrix
  //
  // Columns are taken lightest odd weight first, and within a weight the one
  // that adds least to the loaded rows, to keep the parity trees even. For 64
  // data bits this gives the 56 weight-3 and 8 weight-5 columns, 26 per row.
  function automatic columns_t columns(input int data_w, input int check_w);
    columns_t result;
    logic [MAX_SYNDROMES-1:0] taken;
    int row_load[MAX_CHECK_W];
    int best_value;
    int best_load;
    int load;

    result = '0;
    taken = '0;
    row_load = '{default: 0};

    for (int column = 0; column < data_w; column++) begin
      best_value = -1;
      best_load  = 0;

      // Pick the least loaded unused column of the lowest weight left
      for (int weight = 3; weight <= check_w && best_value < 0; weight += 2) begin
        for (
            int value = (1 << weight) - 1; value < (1 << check_w); value = next_of_weight(value)
        ) begin
          if (!taken[value]) begin
            load = 0;
            for (int row = 0; row < check_w; row++) begin
              if (value[row]) load += row_load[row];
            end
            if (best_value < 0 || load < best_load) begin
              best_value = value;
              best_load  = load;
            end
          end
        end
      end

      // Take the pick
      if (best_value >= 0) begin
        taken[best_value] = 1'b1;
        result[column] = MAX_CHECK_W'(best_value);
        for (int row = 0; row < check_w; row++) begin
          if (best_value[row]) row_load[row]++;
        end
      end
    end

    return result;
  endfunction

  // Same matrix, one data mask per check bit
  function automatic rows_t rows(input int data_w, input int check_w);
    columns_t matrix;
    rows_t result;

    matrix = columns(data_w, check_w);
    result = '0;
    for (int row = 0; row < check_w; row++) begin
      for (int column = 0; column < data_w; column++) begin
        result[row][column] = matrix[column][row];
      end
    end

    return result;
  endfunction

endpackage
