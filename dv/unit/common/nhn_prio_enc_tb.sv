// Priority encoder testbench

module nhn_prio_enc_lane #(
    parameter int unsigned N = 4
) (
    output int errors_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic [   N-1:0] req;
  logic [   N-1:0] onehot;
  logic [IdxW-1:0] idx;
  logic            valid;

  nhn_prio_enc #(
      .N(N)
  ) u_dut (
      .req_i   (req),
      .onehot_o(onehot),
      .idx_o   (idx),
      .valid_o (valid)
  );

  // Check one input against a scan from bit 0
  task automatic check(input logic [N-1:0] value);
    int expected;
    req = value;
    #1;
    expected = -1;
    for (int i = N - 1; i >= 0; i--) begin
      if (value[i]) expected = i;
    end
    if (valid !== (expected >= 0)) begin
      errors_o++;
      $display("TEST FAILED: N=%0d req=%h valid=%b expected %b", N, value, valid, expected >= 0);
    end else if (expected >= 0 && (idx !== IdxW'(expected) || onehot !== (N'(1) << expected))) begin
      errors_o++;
      $display("TEST FAILED: N=%0d req=%h idx=%0d onehot=%h expected index %0d", N, value, idx,
               onehot, expected);
    end else if (expected < 0 && onehot !== '0) begin
      errors_o++;
      $display("TEST FAILED: N=%0d req=0 onehot=%h", N, onehot);
    end
  endtask

  initial begin
    logic [N-1:0] value;
    errors_o = 0;

    // Walk every single bit, then random inputs
    check('0);
    for (int i = 0; i < N; i++) begin
      check(N'(1) << i);
      check(~((N'(1) << i) - N'(1)));
    end
    for (int n = 0; n < 4000; n++) begin
      for (int w = 0; w < N; w += 32) begin
        value[w+:32] = $urandom;
      end
      if (n % 3 == 0) value = value & (value << ($urandom % N));
      check(value);
    end
  end

endmodule

module nhn_prio_enc_tb;

  int errors[5];

  nhn_prio_enc_lane #(.N(1)) u_n1 (.errors_o(errors[0]));
  nhn_prio_enc_lane #(.N(5)) u_n5 (.errors_o(errors[1]));
  nhn_prio_enc_lane #(.N(16)) u_n16 (.errors_o(errors[2]));
  nhn_prio_enc_lane #(.N(37)) u_n37 (.errors_o(errors[3]));
  nhn_prio_enc_lane #(.N(64)) u_n64 (.errors_o(errors[4]));

  initial begin
    int total;
    #100000;
    total = 0;
    foreach (errors[i]) total += errors[i];
    $display("prio_enc: %0d mismatches over widths 1, 5, 16, 37 and 64", total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
