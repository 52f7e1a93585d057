// FIFO testbench

module nhn_fifo_lane #(
    parameter int unsigned Depth = 4,
    parameter int unsigned RandomCycles = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Width = 16;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              push_valid;
  logic [ Width-1:0] push_data;
  logic              push_ready;
  logic              pop_valid;
  logic [ Width-1:0] pop_data;
  logic              pop_ready;
  logic [CountW-1:0] count;

  nhn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_data_i (push_data),
      .push_ready_o(push_ready),
      .pop_valid_o (pop_valid),
      .pop_data_o  (pop_data),
      .pop_ready_i (pop_ready),
      .count_o     (count)
  );

  logic        [Width-1:0] model          [$];
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             full_cycles;
  int unsigned             blocked_pushes;

  task automatic fail(string msg);
    errors_o++;
    $display("TEST FAILED: depth %0d: %s at %0t", Depth, msg, $time);
    $error("depth %0d: %s", Depth, msg);
  endtask

  // Compare the outputs with the model
  task automatic check_outputs(string when);
    if (push_ready !== (model.size() < Depth)) begin
      fail($sformatf("%s: push_ready %b with %0d entries", when, push_ready, model.size()));
    end
    if (pop_valid !== (model.size() > 0)) begin
      fail($sformatf("%s: pop_valid %b with %0d entries", when, pop_valid, model.size()));
    end
    if (count !== CountW'(model.size())) begin
      fail($sformatf("%s: count %0d with %0d entries", when, count, model.size()));
    end
    if (model.size() > 0 && pop_data !== model[0]) begin
      fail($sformatf("%s: pop_data %h, expected %h", when, pop_data, model[0]));
    end
  endtask

  // Drive one cycle and update the model at the rising edge
  task automatic cycle(input logic push, input logic [Width-1:0] data, input logic pop);
    logic push_accept;
    logic pop_accept;
    check_outputs("before inputs");
    push_valid = push;
    push_data  = data;
    pop_ready  = pop;
    #1;
    check_outputs("after inputs");
    push_accept = push_valid && push_ready;
    pop_accept  = pop_ready && pop_valid;
    if (push_accept) begin
      pushes++;
    end else if (push_valid) begin
      blocked_pushes++;
    end
    if (model.size() == Depth) begin
      full_cycles++;
    end
    @(posedge clk_i);
    if (pop_accept) begin
      void'(model.pop_front());
      pops++;
    end
    if (push_accept) begin
      model.push_back(data);
    end
    @(negedge clk_i);
  endtask

  // Fill to full, push against a full FIFO, then drain
  task automatic directed();
    logic [Width-1:0] data;
    for (int unsigned i = 0; i < Depth; i++) begin
      cycle(1'b1, Width'(16'h1000 + i), 1'b0);
    end
    if (push_ready !== 1'b0 || count !== CountW'(Depth)) begin
      fail("not full after Depth pushes");
    end

    // Hold a blocked push for a few cycles
    data = Width'(16'hBEEF);
    repeat (3) cycle(1'b1, data, 1'b0);
    cycle(1'b1, data, 1'b1);
    cycle(1'b0, '0, 1'b0);

    // Drain and check the order
    while (model.size() > 0) begin
      cycle(1'b0, '0, 1'b1);
    end
    if (pop_valid !== 1'b0 || count !== '0) begin
      fail("not empty after drain");
    end

    // A push into an empty FIFO pops no earlier than the next cycle
    cycle(1'b1, Width'(16'h55AA), 1'b1);
    if (pop_valid !== 1'b1) begin
      fail("pushed entry not visible one cycle later");
    end
    cycle(1'b0, '0, 1'b1);
  endtask

  // Random traffic with phases of light and heavy backpressure
  task automatic random_traffic();
    logic                    push;
    logic        [Width-1:0] data;
    int unsigned             push_percent;
    int unsigned             pop_percent;
    push = 1'b0;
    data = '0;
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      if (i % 1000 == 0) begin
        push_percent = $urandom_range(10, 95);
        pop_percent  = $urandom_range(10, 95);
      end

      // A blocked push keeps its data
      if (!(push && !push_ready)) begin
        push = $urandom_range(99) < push_percent;
        data = Width'($urandom);
      end
      cycle(push, data, $urandom_range(99) < pop_percent);
    end
  endtask

  initial begin
    push_valid     = 1'b0;
    push_data      = '0;
    pop_ready      = 1'b0;
    done_o         = 1'b0;
    errors_o       = 0;
    pushes         = 0;
    pops           = 0;
    full_cycles    = 0;
    blocked_pushes = 0;
    wait (start_i);
    @(negedge clk_i);
    directed();
    $display("depth %0d: directed fill, full and drain done", Depth);
    random_traffic();
    while (model.size() > 0) cycle(1'b0, '0, 1'b1);
    $display("depth %0d: %0d pushes, %0d pops, %0d blocked pushes, %0d cycles full", Depth, pushes,
             pops, blocked_pushes, full_cycles);
    if (full_cycles == 0 || blocked_pushes == 0) begin
      fail("random traffic never filled the FIFO");
    end
    done_o = 1'b1;
  end

endmodule

module nhn_fifo_tb;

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

  nhn_fifo_lane #(
      .Depth(1)
  ) u_depth1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  nhn_fifo_lane #(
      .Depth(2)
  ) u_depth2 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  nhn_fifo_lane #(
      .Depth(4)
  ) u_depth4 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  nhn_fifo_lane #(
      .Depth(5)
  ) u_depth5 (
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
