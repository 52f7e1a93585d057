// Two-level round-robin pick testbench

module nhn_mp_pick_tb;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumDuts = 4;
  localparam int unsigned MaxN = 72;

  typedef logic [MaxN-1:0] vec_t;

  // Widths and modes of the picks under test: the data path's 64 entries
  // and the region state block's 72 words, each shown at once and held
  localparam int unsigned Widths[NumDuts] = '{64, 64, 72, 72};
  localparam bit Holds[NumDuts] = '{1'b0, 1'b1, 1'b0, 1'b1};

  logic            clk;
  logic            rst_n;
  vec_t            req            [NumDuts];
  vec_t            flag           [NumDuts];
  logic            take           [NumDuts];
  logic            dut_valid      [NumDuts];
  int unsigned     dut_idx        [NumDuts];
  vec_t            dut_onehot     [NumDuts];
  logic            dut_flag       [NumDuts];

  // Model: the last winner of each pick and, for a held pick, what it holds
  int              model_last     [NumDuts];
  bit              model_held     [NumDuts];
  int unsigned     model_held_idx [NumDuts];
  bit              model_held_flag[NumDuts];

  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     takes          [NumDuts];
  int unsigned     longest_wait   [NumDuts];
  int unsigned     waited         [NumDuts] [MaxN];
  string           test_name;

  for (genvar d = 0; d < NumDuts; d++) begin : g_dut
    localparam int unsigned N = Widths[d];
    localparam int unsigned IdxW = $clog2(N);

    logic [IdxW-1:0] idx;
    logic [   N-1:0] onehot;

    nhn_mp_pick #(
        .N   (N),
        .Hold(Holds[d])
    ) u_pick (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .req_i   (req[d][N-1:0]),
        .valid_o (dut_valid[d]),
        .idx_o   (idx),
        .onehot_o(onehot),
        .flag_i  (flag[d][N-1:0]),
        .flag_o  (dut_flag[d]),
        .take_i  (take[d])
    );

    assign dut_idx[d]    = int'(idx);
    assign dut_onehot[d] = vec_t'(onehot);
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
    if (errors > 20) $finish;
  endfunction

  // Round-robin choice: the lowest request after the last winner, or else
  // the lowest request
  function automatic int choose(vec_t bits, int unsigned n, int last);
    for (int i = last + 1; i < int'(n); i++) begin
      if (bits[i]) return i;
    end
    for (int i = 0; i < int'(n); i++) begin
      if (bits[i]) return i;
    end
    return -1;
  endfunction

  // Expected outputs of each pick before the edge
  task automatic check_outputs(int unsigned d);
    int unsigned n;
    int          pick;
    bit          valid;
    int unsigned idx;
    bit          flag_now;
    n = Widths[d];
    if (Holds[d]) begin
      valid    = model_held[d];
      idx      = model_held_idx[d];
      flag_now = model_held_flag[d];
    end else begin
      pick     = choose(req[d], n, model_last[d]);
      valid    = pick >= 0;
      idx      = valid ? unsigned'(pick) : 0;
      flag_now = valid ? flag[d][idx] : 1'b0;
    end
    if (dut_valid[d] !== valid) begin
      fail($sformatf("pick %0d: valid %0b, expected %0b", d, dut_valid[d], valid));
    end else if (valid && dut_idx[d] != idx) begin
      fail($sformatf("pick %0d: index %0d, expected %0d", d, dut_idx[d], idx));
    end else if (valid && dut_flag[d] !== flag_now) begin
      fail($sformatf("pick %0d: flag %0b of entry %0d, expected %0b", d, dut_flag[d], idx, flag_now
           ));
    end else if (dut_onehot[d] !== (valid ? vec_t'(1) << idx : '0)) begin
      fail($sformatf("pick %0d: one-hot %h for index %0d", d, dut_onehot[d], idx));
    end
  endtask

  // Follow one edge in the model
  task automatic step_model(int unsigned d, int unsigned taken_idx);
    int unsigned n;
    int          pick;
    vec_t        left;
    n = Widths[d];
    if (Holds[d]) begin
      if (!model_held[d] || take[d]) begin
        left = req[d];
        if (model_held[d]) left[model_held_idx[d]] = 1'b0;
        pick = choose(left, n, model_last[d]);
        model_held[d] = pick >= 0;
        if (pick >= 0) begin
          model_held_idx[d]  = unsigned'(pick);
          model_held_flag[d] = flag[d][pick];
          model_last[d]      = pick;
        end
      end
    end else if (take[d]) begin
      model_last[d] = taken_idx;
    end
  endtask

  // Count how long each request waits, in takes of its own pick
  task automatic count_wait(int unsigned d);
    if (!take[d]) return;
    takes[d]++;
    for (int unsigned i = 0; i < Widths[d]; i++) begin
      if (i == unsigned'(dut_idx[d])) begin
        if (waited[d][i] > longest_wait[d]) longest_wait[d] = waited[d][i];
        waited[d][i] = 0;
      end else if (req[d][i]) begin
        waited[d][i]++;
      end
    end
  endtask

  // New requests and flags. A request stays until it is taken and drops in
  // the cycle after its take, as the operation table's wait masks do. Load
  // gives the chance in percent that an idle entry asks.
  task automatic drive(int unsigned d, int unsigned load);
    for (int unsigned i = 0; i < Widths[d]; i++) begin
      if (!req[d][i] && ($urandom_range(99) < load)) req[d][i] = 1'b1;
      flag[d][i] = $urandom_range(1);
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    for (int unsigned d = 0; d < NumDuts; d++) begin
      req[d]             = '0;
      flag[d]            = '0;
      take[d]            = 1'b0;
      model_last[d]      = -1;
      model_held[d]      = 1'b0;
      model_held_idx[d]  = 0;
      model_held_flag[d] = 1'b0;
      takes[d]           = 0;
      longest_wait[d]    = 0;
      for (int unsigned i = 0; i < MaxN; i++) waited[d][i] = 0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Random requests, takes in some cycles, and phases of light and heavy load
  task automatic test_random(int unsigned count);
    int unsigned load;
    int unsigned taken_idx[NumDuts];
    $display("random: %0d cycles on %0d picks", count, NumDuts);
    load = 0;
    for (int unsigned c = 0; c < count; c++) begin
      if (c % 1000 == 0) load = $urandom_range(40);
      @(negedge clk);
      cycle++;
      for (int unsigned d = 0; d < NumDuts; d++) begin
        check_outputs(d);
        take[d]      = dut_valid[d] && ($urandom_range(3) != 0);
        taken_idx[d] = dut_idx[d];
        count_wait(d);
      end
      @(posedge clk);
      #1;
      for (int unsigned d = 0; d < NumDuts; d++) begin
        step_model(d, taken_idx[d]);
        if (take[d]) req[d][taken_idx[d]] = 1'b0;
        take[d] = 1'b0;
        drive(d, load);
      end
      if ((c + 1) % 5000 == 0) $display("random: %0d cycles", c + 1);
    end
    for (int unsigned d = 0; d < NumDuts; d++) begin
      $display("random: pick %0d (%0d entries, %s): %0d takes, longest wait %0d takes", d,
               Widths[d], Holds[d] ? "held" : "shown", takes[d], longest_wait[d]);
      if (takes[d] == 0) fail($sformatf("pick %0d never took a request", d));
      if (longest_wait[d] >= Widths[d]) begin
        fail($sformatf("pick %0d: a request waited %0d takes", d, longest_wait[d]));
      end
    end
  endtask

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  initial begin
    cycle  = 0;
    errors = 0;
    reset_all();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case (test_name)
      "random": test_random(Cycles);
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
