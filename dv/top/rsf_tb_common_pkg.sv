package rsf_tb_common_pkg;

  // ---------------------------------------------------------------- TRAFFIC
  typedef enum int {
    PATTERN_UNIFORM,
    PATTERN_TRANS_DIAGONAL,
    PATTERN_BI_DIAGONAL,
    PATTERN_SPREAD
  } pattern_e;

  // ---------------------------------------------------------------- RESULTS
  // verilator lint_off DECLFILENAME
  class test_result;
    // verilator lint_on DECLFILENAME
    string name;
    int failures;

    function new(string test_name);
      name = test_name;
      failures = 0;
    endfunction

    function void check(bit ok, string what);
      if (!ok) begin
        failures++;
        $display("ERROR %s: %s", name, what);
      end
    endfunction

    function void figure(string what, string value, bit ok);
      string verdict;
      if (ok) verdict = "met";
      else verdict = "missed";
      $display("RESULT %s %s: %s (%s)", name, what, value, verdict);
      check(ok, {what, " missed its target"});
    endfunction
  endclass

endpackage
