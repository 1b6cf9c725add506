// Common-module testbench helpers

package tb_pkg;

  int unsigned checks;
  int unsigned errors;

  // Check width of a Hsiao code, kept apart from the package under test
  function automatic int secded_check_w(input int data_w);
    int check_w;
    check_w = 1;
    while ((1 << (check_w - 1)) < data_w + check_w) check_w++;
    return check_w;
  endfunction

  // Count one check and report it when it fails
  function automatic void expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Draw a percentage-weighted coin
  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

endpackage
