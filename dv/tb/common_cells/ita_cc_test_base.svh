// ita_cc_test_base: common part of the common-cell tests: error counting, checks, the run
// entry point and the verdict. A test extends it and implements run().
virtual class ita_cc_test_base;
  string       name   = "base";
  int unsigned errors = 0;
  int unsigned checks = 0;

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: %s: %s (at %0t)", name, msg, $time);
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  pure virtual task run();

  function bit passed();
    $display("%s: %0d checks, %0d errors", name, checks, errors);
    return errors == 0 && checks > 0;
  endfunction
endclass : ita_cc_test_base
