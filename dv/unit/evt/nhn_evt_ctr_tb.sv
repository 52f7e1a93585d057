// Event counter unit testbench

module nhn_evt_ctr_tb;
  import nhn_evt_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam longint unsigned CtrMax = (64'd1 << EvtCtrW) - 1;
  localparam int unsigned IncMax = (1 << EvtIncW) - 1;

  logic                                         clk;
  logic                                         rst_n;
  longint unsigned                              cycle;
  logic            [NumEvents-1:0][EvtIncW-1:0] inc;
  evt_idx_t                                     rd_idx;
  evt_ctr_t                                     rd_data;
  logic                                         clear_valid;
  evt_idx_t                                     clear_idx;
  logic                                         clear_all;

  nhn_evt_ctr u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .inc_i        (inc),
      .rd_idx_i     (rd_idx),
      .rd_data_o    (rd_data),
      .clear_valid_i(clear_valid),
      .clear_idx_i  (clear_idx),
      .clear_all_i  (clear_all)
  );

  // Reference model: the counts of one cycle land at the second edge after
  // they are driven, and a clear drops the counts that land with it
  longint unsigned model         [NumEvents];
  int unsigned     pending       [NumEvents];
  longint unsigned counted       [NumEvents];
  int unsigned     errors;
  int unsigned     checks;
  int unsigned     saturations;
  string           test_name;

  // Traffic shape
  int unsigned     inc_percent;
  int unsigned     clear_percent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    wait (cycle == WatchdogCycles);
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", msg, cycle);
    $error("%s", msg);
    $finish;
  endfunction

  function automatic void model_reset();
    foreach (model[e]) begin
      model[e]   = 0;
      pending[e] = 0;
    end
  endfunction

  // Advance the model at every edge out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int e = 0; e < NumEvents; e++) begin
        if (clear_all || (clear_valid && clear_idx == evt_idx_t'(e))) begin
          model[e] = 0;
        end else begin
          model[e] = model[e] + pending[e];
          if (model[e] > CtrMax) begin
            model[e] = CtrMax;
            saturations++;
          end
        end
        pending[e] = inc[e];
        counted[e] += inc[e];
      end
    end
  end

  // Read one counter through the read port and compare it with the model
  task automatic check_one(int unsigned e, string where);
    rd_idx = evt_idx_t'(e);
    #1;
    checks++;
    if (longint'(rd_data) != model[e]) begin
      fail($sformatf("%s: counter %0d reads %0d, expected %0d", where, e, rd_data, model[e]));
    end
  endtask

  // Read every counter within one cycle, and zero past the last
  task automatic check_all(string where);
    for (int e = 0; e < NumEvents; e++) check_one(e, where);
    for (int e = NumEvents; e < (1 << EvtIdxW); e++) begin
      rd_idx = evt_idx_t'(e);
      #1;
      if (rd_data !== '0) fail($sformatf("%s: index %0d reads %0h", where, e, rd_data));
    end
  endtask

  function automatic void drive_idle();
    inc         = '0;
    clear_valid = 1'b0;
    clear_idx   = '0;
    clear_all   = 1'b0;
  endfunction

  // One cycle of random counts and clears, driven after the falling edge
  task automatic drive_random();
    for (int e = 0; e < NumEvents; e++) begin
      if ($urandom_range(99) < inc_percent) begin
        inc[e] = ($urandom_range(3) == 0) ? evt_inc_t'(IncMax) : evt_inc_t'($urandom_range(IncMax));
      end else begin
        inc[e] = '0;
      end
    end
    clear_valid = $urandom_range(99) < clear_percent;
    clear_idx   = evt_idx_t'($urandom_range(NumEvents - 1));
    clear_all   = $urandom_range(999) < clear_percent;
  endtask

  // Run random cycles with a check of one counter in each
  task automatic run_random(int unsigned cycles);
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      check_one($urandom_range(NumEvents - 1), "random");
      drive_random();
      if (k % 5000 == 4999) begin
        $display("[%0d] %0d random cycles, %0d checks", cycle, k + 1, checks);
      end
    end
    @(negedge clk);
    drive_idle();
    repeat (2) @(negedge clk);
    check_all("after random traffic");
  endtask

  // Load every counter near its maximum, as a test setup, and the model
  // with the same values
  evt_ctr_t [NumEvents-1:0] preload_value;

  task automatic preload_near_max();
    @(negedge clk);
    for (int e = 0; e < NumEvents; e++) begin
      preload_value[e] = evt_ctr_t'(CtrMax - $urandom_range(40));
      model[e] = preload_value[e];
    end
    force u_dut.ctr_q = preload_value;
    #1 release u_dut.ctr_q;
  endtask

  // Counters stop at the maximum and clear from there
  task automatic test_saturate();
    drive_idle();
    repeat (2) @(negedge clk);
    preload_near_max();
    inc_percent   = 70;
    clear_percent = 0;
    run_random(200);
    for (int e = 0; e < NumEvents; e++) begin
      if (model[e] != CtrMax) fail($sformatf("counter %0d not driven to saturation", e));
    end

    // A saturated counter still clears, alone or with the rest
    @(negedge clk);
    clear_valid = 1'b1;
    clear_idx   = evt_idx_t'(5);
    inc[5]      = evt_inc_t'(IncMax);
    @(negedge clk);
    drive_idle();
    repeat (2) @(negedge clk);
    check_all("single clear at saturation");
    clear_all = 1'b1;
    @(negedge clk);
    drive_idle();
    check_all("clear of all at saturation");
    $display("[%0d] %0d saturating additions seen", cycle, saturations);
    if (saturations == 0) fail("no counter saturated");
  endtask

  // Clears meeting counts in every phase of the pipeline
  task automatic test_clear();
    for (int k = 0; k < 400; k++) begin
      int unsigned e;
      e = $urandom_range(NumEvents - 1);
      @(negedge clk);
      drive_idle();
      inc[e] = evt_inc_t'($urandom_range(1, IncMax));
      if ($urandom_range(1)) begin
        repeat ($urandom_range(2)) @(negedge clk);
        clear_valid = 1'b1;
        clear_idx   = evt_idx_t'(e);
      end else begin
        repeat ($urandom_range(2)) @(negedge clk);
        clear_all = 1'b1;
      end
      @(negedge clk);
      drive_idle();
      check_one(e, "clear against counts");
      @(negedge clk);
      check_one(e, "clear against counts");
    end
    inc_percent   = 50;
    clear_percent = 20;
    run_random(4000);
  endtask

  // Reset in mid-traffic drops the counts in flight, and counting resumes in
  // the first cycle after it
  task automatic test_reset();
    inc_percent   = 60;
    clear_percent = 2;
    for (int round = 0; round < 6; round++) begin
      run_random(300 + $urandom_range(300));
      @(negedge clk);
      drive_random();
      rst_n = 1'b0;
      repeat ($urandom_range(
          1, 4
      )) begin
        @(negedge clk);
        drive_random();
      end
      check_all("in reset");
      rst_n = 1'b1;
      drive_random();
      @(negedge clk);
      check_all("first cycle after reset");
      $display("[%0d] reset %0d checked", cycle, round);
    end
  endtask

  initial begin
    rst_n         = 1'b0;
    errors        = 0;
    checks        = 0;
    saturations   = 0;
    rd_idx        = '0;
    inc_percent   = 40;
    clear_percent = 1;
    drive_idle();
    model_reset();
    foreach (counted[e]) counted[e] = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("[%0d] event counter test %s", cycle, test_name);
    repeat (3) @(negedge clk);
    check_all("in reset");
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        run_random(20000);
        inc_percent   = 95;
        clear_percent = 0;
        run_random(5000);
      end
      "saturate": test_saturate();
      "clear": test_clear();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("[%0d] %0d counter reads checked", cycle, checks);
    for (int e = 0; e < NumEvents; e++) begin
      if (counted[e] == 0) fail($sformatf("event %0d never counted", e));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
