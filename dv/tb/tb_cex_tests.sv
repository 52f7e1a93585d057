// Protocol model counterexample sequences

module tb_cex_tests;
  import nhn_pkg::*;
  import tb_pkg::*;

  // Tests of this module
  string known[$] = '{};

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  task automatic run(input string name);
    tb_top.wait_ready();
    tb_error({"no sequence for test ", name});
  endtask

endmodule
