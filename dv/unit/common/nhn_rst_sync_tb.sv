// Reset synchronizer testbench

module nhn_rst_sync_tb;

  localparam int unsigned Period = 10;
  localparam int unsigned ReleaseEdges = 2;
  localparam int unsigned Rounds = 200;

  logic        clk;
  logic        rst_n;
  logic        rst_n_sync;
  bit          clock_on;
  int unsigned errors;
  int unsigned edges;

  nhn_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_n_sync)
  );

  initial clk = 1'b0;
  always #(Period / 2) if (clock_on) clk = ~clk;

  always @(posedge clk) edges++;

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: %s at %0t", msg, $time);
    $error("%s", msg);
  endtask

  // Output changes only at a rising edge, or at once when the input falls
  always @(rst_n_sync) begin
    if (rst_n_sync === 1'b1 && clk !== 1'b1) begin
      fail("release away from a rising edge");
    end
  end

  // Assert the input at a random point and check the output follows at once
  task automatic assert_reset();
    #($urandom_range(Period - 1) + 1);
    rst_n = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("output not low right after the input fell");
  endtask

  // Release at a random point away from the edge and count edges to release
  task automatic release_reset();
    int unsigned start_edges;
    @(negedge clk);
    #($urandom_range(Period / 2 - 2) + 1);
    rst_n       = 1'b1;
    start_edges = edges;
    while (rst_n_sync !== 1'b1) begin
      @(posedge clk);
      #1;
      if (edges - start_edges > ReleaseEdges) break;
    end
    if (edges - start_edges != ReleaseEdges) begin
      fail($sformatf("released after %0d edges", edges - start_edges));
    end
  endtask

  initial begin
    errors   = 0;
    edges    = 0;
    clock_on = 1'b1;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (rst_n_sync !== 1'b0) fail("output not low during reset");

    // Release, hold for a while, assert again mid-cycle
    for (int unsigned round = 0; round < Rounds; round++) begin
      release_reset();
      repeat ($urandom_range(5)) @(posedge clk);
      assert_reset();
      repeat ($urandom_range(3)) @(posedge clk);
    end
    $display("%0d release and assert rounds done", Rounds);

    // Short pulse between edges after release
    release_reset();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (rst_n_sync !== 1'b0) fail("short pulse not seen");
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n_sync !== 1'b0) fail("released one edge after a short pulse");

    // Assert with the clock stopped
    repeat (3) @(posedge clk);
    clock_on = 1'b0;
    #(3 * Period);
    assert_reset();
    #(3 * Period);
    if (rst_n_sync !== 1'b0) fail("output rose with the clock stopped");
    clock_on = 1'b1;
    release_reset();
    $display("short pulse and stopped clock done");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    #(Period * 100000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
