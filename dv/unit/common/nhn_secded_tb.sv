// SECDED encoder and decoder testbench

module nhn_secded_lane #(
    parameter int unsigned DataW = 32,
    parameter int unsigned ExpectedParityW = 7,
    parameter int unsigned RandomWords = 200,
    parameter int unsigned AllPairWords = 6,
    parameter int unsigned RandomPairs = 64
) (
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CodeW = DataW + nhn_pkg::secded_parity_w(DataW);

  logic [DataW-1:0] data;
  logic [CodeW-1:0] code;
  logic [CodeW-1:0] flips;
  logic [DataW-1:0] decoded;
  logic             ce;
  logic             ue;

  nhn_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  nhn_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i(code ^ flips),
      .data_o(decoded),
      .ce_o  (ce),
      .ue_o  (ue)
  );

  int unsigned clean_checks;
  int unsigned single_checks;
  int unsigned double_checks;
  int unsigned triple_checks;

  task automatic fail(string msg);
    errors_o++;
    $display("TEST FAILED: width %0d: %s", DataW, msg);
    $error("width %0d: %s", DataW, msg);
  endtask

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < DataW; i += 32) value = (value << 32) | DataW'($urandom);
    return value;
  endfunction

  // Apply one word and flip pattern and check the decoder
  task automatic check(input logic [DataW-1:0] word, input logic [CodeW-1:0] pattern);
    data  = word;
    flips = pattern;
    #1;
    case ($countones(
        pattern
    ))
      0: begin
        clean_checks++;
        if (decoded !== word || ce !== 1'b0 || ue !== 1'b0) begin
          fail($sformatf("clean word %h gave %h ce %b ue %b", word, decoded, ce, ue));
        end
      end
      1: begin
        single_checks++;
        if (decoded !== word || ce !== 1'b1 || ue !== 1'b0) begin
          fail($sformatf("word %h flips %h gave %h ce %b ue %b", word, pattern, decoded, ce, ue));
        end
      end
      2: begin
        double_checks++;
        if (ue !== 1'b1 || ce !== 1'b0) begin
          fail($sformatf("word %h flips %h gave ce %b ue %b", word, pattern, ce, ue));
        end
      end

      // Three flips may be miscorrected, but never pass as clean or raise both flags
      default: begin
        triple_checks++;
        if ((ce ^ ue) !== 1'b1) begin
          fail($sformatf("word %h flips %h gave ce %b ue %b", word, pattern, ce, ue));
        end
      end
    endcase
  endtask

  task automatic check_word(input logic [DataW-1:0] word, input bit all_pairs);
    check(word, '0);
    for (int unsigned i = 0; i < CodeW; i++) begin
      check(word, CodeW'(1) << i);
    end
    if (all_pairs) begin
      for (int unsigned i = 0; i < CodeW; i++) begin
        for (int unsigned j = i + 1; j < CodeW; j++) begin
          check(word, (CodeW'(1) << i) | (CodeW'(1) << j));
        end
      end
    end else begin
      for (int unsigned k = 0; k < RandomPairs; k++) begin
        int unsigned i = $urandom_range(CodeW - 1);
        int unsigned j = (i + 1 + $urandom_range(CodeW - 2)) % CodeW;
        check(word, (CodeW'(1) << i) | (CodeW'(1) << j));
      end
    end
    for (int unsigned k = 0; k < RandomPairs; k++) begin
      logic [CodeW-1:0] pattern = '0;
      while ($countones(pattern) < 3) pattern[$urandom_range(CodeW-1)] = 1'b1;
      check(word, pattern);
    end
  endtask

  initial begin
    data          = '0;
    flips         = '0;
    done_o        = 1'b0;
    errors_o      = 0;
    clean_checks  = 0;
    single_checks = 0;
    double_checks = 0;
    triple_checks = 0;
    wait (start_i);

    if (CodeW != DataW + ExpectedParityW) begin
      fail($sformatf("code width %0d, expected %0d", CodeW, DataW + ExpectedParityW));
    end

    // Every single flip and every pair on edge and random words
    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int unsigned w = 0; w < AllPairWords; w++) check_word(random_data(), 1'b1);

    // Every single flip and random pairs on more random words
    for (int unsigned w = 0; w < RandomWords; w++) check_word(random_data(), 1'b0);

    $display("width %0d (code %0d): %0d clean, %0d single, %0d double, %0d triple checks", DataW,
             CodeW, clean_checks, single_checks, double_checks, triple_checks);
    done_o = 1'b1;
  end

endmodule

module nhn_secded_tb;

  localparam int unsigned NumLanes = 5;

  logic                start;
  logic [NumLanes-1:0] done;
  int                  errors[NumLanes];

  // Filter entry at full size and at the layout size
  nhn_secded_lane #(
      .DataW          (32),
      .ExpectedParityW(7)
  ) u_entry_full (
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  nhn_secded_lane #(
      .DataW          (35),
      .ExpectedParityW(7)
  ) u_entry_layout (
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // Metadata word and tree counter
  nhn_secded_lane #(
      .DataW          (64),
      .ExpectedParityW(8)
  ) u_word (
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  nhn_secded_lane #(
      .DataW          (56),
      .ExpectedParityW(7)
  ) u_counter (
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // Shortest code with every check bit in use
  nhn_secded_lane #(
      .DataW          (4),
      .ExpectedParityW(4)
  ) u_small (
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // Stop a hung test
  initial begin
    #10000000;
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    int total;
    start = 1'b0;
    #1 start = 1'b1;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
