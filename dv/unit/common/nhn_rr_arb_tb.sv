// Round-robin arbiter testbench

module nhn_rr_arb_lane #(
    parameter int unsigned N = 4,
    parameter int unsigned RandomCycles = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic [   N-1:0] req;
  logic            advance;
  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            valid;

  nhn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  // Model: the search starts at the index after the last used winner
  int unsigned next_first;
  int unsigned waited     [N];
  int unsigned max_wait;
  int unsigned grants     [N];

  task automatic fail(string msg);
    errors_o++;
    $display("TEST FAILED: N=%0d: %s at %0t", N, msg, $time);
    $error("N=%0d: %s", N, msg);
  endtask

  function automatic int model_winner(logic [N-1:0] requests);
    for (int unsigned step = 0; step < N; step++) begin
      int unsigned candidate = (next_first + step) % N;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  // Drive one cycle and check the combinational grant
  task automatic cycle(input logic [N-1:0] requests, input logic use_grant);
    int winner;
    req     = requests;
    advance = use_grant;
    #1;
    winner = model_winner(requests);
    if (valid !== (winner >= 0)) begin
      fail($sformatf("valid %b for requests %h", valid, requests));
    end
    if (winner >= 0) begin
      if (gnt !== N'(1) << winner) begin
        fail($sformatf("grant %h, expected index %0d for requests %h", gnt, winner, requests));
      end
      if (gnt_idx !== IdxW'(winner)) begin
        fail($sformatf("grant index %0d, expected %0d", gnt_idx, winner));
      end
    end else if (gnt !== '0) begin
      fail($sformatf("grant %h without requests", gnt));
    end

    // Count how many used grants each waiting requester sits through
    if (use_grant && winner >= 0) begin
      grants[winner]++;
      for (int unsigned i = 0; i < N; i++) begin
        if (i == winner || !requests[i]) begin
          waited[i] = 0;
        end else begin
          waited[i]++;
          if (waited[i] > max_wait) max_wait = waited[i];
          if (waited[i] >= N) begin
            fail($sformatf("requester %0d passed over %0d times", i, waited[i]));
          end
        end
      end
      next_first = (winner + 1) % N;
    end
    @(negedge clk_i);
  endtask

  function automatic logic [N-1:0] random_requests(int unsigned percent);
    logic [N-1:0] requests;
    for (int unsigned i = 0; i < N; i++) requests[i] = $urandom_range(99) < percent;
    return requests;
  endfunction

  initial begin
    logic [N-1:0] held;
    int unsigned percent;
    req        = '0;
    advance    = 1'b0;
    done_o     = 1'b0;
    errors_o   = 0;
    next_first = 0;
    max_wait   = 0;
    foreach (waited[i]) waited[i] = 0;
    foreach (grants[i]) grants[i] = 0;
    wait (start_i);
    @(negedge clk_i);

    // Everyone requests: grants rotate in index order
    for (int unsigned i = 0; i < 3 * N; i++) begin
      if (gnt_idx !== IdxW'(i % N) && i > 0) begin
        fail($sformatf("rotation step %0d granted %0d", i, gnt_idx));
      end
      cycle('1, 1'b1);
    end

    // Without advance the grant stays put
    cycle('1, 1'b0);
    held = gnt;
    repeat (5) cycle('1, 1'b0);
    if (gnt !== held) fail("grant moved without advance");
    $display("N=%0d: directed rotation and hold done", N);

    // Random requests and advances
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      if (i % 500 == 0) percent = $urandom_range(5, 100);
      cycle(random_requests(percent), $urandom_range(99) < 80);
    end
    cycle('0, 1'b1);
    $display("N=%0d: longest wait %0d grants, requester 0 won %0d times", N, max_wait, grants[0]);
    done_o = 1'b1;
  end

endmodule

module nhn_rr_arb_tb;

  localparam int unsigned NumLanes = 4;
  localparam int unsigned WatchdogCycles = 200000;

  logic                       clk;
  logic                       rst_n;
  logic                       start;
  logic        [NumLanes-1:0] done;
  int                         errors [NumLanes];
  int unsigned                cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  nhn_rr_arb_lane #(
      .N(1)
  ) u_n1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  nhn_rr_arb_lane #(
      .N(3)
  ) u_n3 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  nhn_rr_arb_lane #(
      .N(6)
  ) u_n6 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  nhn_rr_arb_lane #(
      .N(64)
  ) u_n64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int total;
    cycles = 0;
    rst_n  = 1'b0;
    start  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    start = 1'b1;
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
