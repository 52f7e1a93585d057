// Page re-encryption test sequences

module tb_reenc_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  // Tests of this module
  string known[$] = '{};

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
