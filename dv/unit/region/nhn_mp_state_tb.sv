// Region state testbench

module nhn_mp_state_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned EpochCodeW = EpochW + secded_parity_w(EpochW);
  localparam int unsigned RootCodeW = NodeCtrW + secded_parity_w(NodeCtrW);
  localparam int unsigned RegionsPerRoot = NumRegions / NumRoots;
  // A faulty word must be reported within this many cycles of the flip
  localparam int unsigned ReportBound = NumRegions + NumRoots + 4;

  typedef logic [EpochCodeW-1:0] epoch_code_t;
  typedef logic [RootCodeW-1:0] root_code_t;

  // Expected report, matched in any order
  typedef struct {
    err_class_e      cls;
    line_addr_t      addr;
    longint unsigned due;
  } report_t;

  logic                          clk;
  logic                          rst_n;
  logic                          init_start;
  logic                          init_raise;
  logic                          init_finish;
  region_t                       init_region;
  region_mode_e                  init_mode;
  logic                          init_raise_ready;
  logic                          root_incr_valid;
  root_idx_t                     root_incr_idx;
  region_mode_e [NumRegions-1:0] region_mode;
  region_mask_t                  region_init;
  epoch_t       [NumRegions-1:0] epoch;
  node_ctr_t    [  NumRoots-1:0] root;
  logic                          err_valid;
  err_report_t                   err;
  region_mask_t                  region_lock;

  nhn_mp_state u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_start_i      (init_start),
      .init_raise_i      (init_raise),
      .init_finish_i     (init_finish),
      .init_region_i     (init_region),
      .init_mode_i       (init_mode),
      .init_raise_ready_o(init_raise_ready),
      .root_incr_valid_i (root_incr_valid),
      .root_incr_idx_i   (root_incr_idx),
      .region_mode_o     (region_mode),
      .region_init_o     (region_init),
      .epoch_o           (epoch),
      .root_o            (root),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .region_lock_o     (region_lock)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model
  region_mode_e    model_mode   [NumRegions];
  bit              model_init   [NumRegions];
  epoch_t          model_epoch  [NumRegions];
  node_ctr_t       model_root   [  NumRoots];
  bit              root_lost    [  NumRoots];
  bit              epoch_unknown[NumRegions];
  region_mask_t    expect_lock;
  region_mask_t    seen_lock;
  report_t         expected     [         $];
  report_t         optional     [         $];

  // Bit flips, applied at the next falling edge
  epoch_code_t     epoch_flip   [NumRegions];
  root_code_t      root_flip    [  NumRoots];

  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     reports;
  int unsigned     increments;
  int unsigned     raises;
  string           test_name;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
    if (errors > 20) $finish;
  endfunction

  // Code word of the SECDED layout: data bit i at the (i+1)th Hamming
  // position that is not a power of two, then the check bits, then the
  // overall parity
  function automatic logic [RootCodeW-1:0] encode(logic [NodeCtrW-1:0] data, int unsigned width);
    int unsigned checks;
    int unsigned position;
    logic [7:0] hamming;
    logic [RootCodeW-1:0] code;
    checks = 1;
    while ((1 << checks) < width + checks + 1) checks++;
    hamming  = '0;
    position = 1;
    for (int unsigned i = 0; i < width; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < checks; j++) if (position[j]) hamming[j] ^= data[i];
    end
    code = '0;
    for (int unsigned i = 0; i < width; i++) code[i] = data[i];
    for (int unsigned j = 0; j < checks; j++) code[width+j] = hamming[j];
    code[width+checks] = ^code;
    return code;
  endfunction

  function automatic line_addr_t region_line(int unsigned region);
    return {region_t'(region), 24'h0};
  endfunction

  // Flip stored code bits through the flops of each word
  for (genvar r = 0; r < NumRegions; r++) begin : g_flip_epoch
    epoch_code_t value;
    always @(negedge clk) begin
      if (epoch_flip[r] != '0) begin
        value = u_dut.g_epoch[r].code_q ^ epoch_flip[r];
        force u_dut.g_epoch[r].code_q = value;
        #1 release u_dut.g_epoch[r].code_q;
        epoch_flip[r] = '0;
      end
    end
  end

  for (genvar n = 0; n < NumRoots; n++) begin : g_flip_root
    root_code_t value;
    always @(negedge clk) begin
      if (root_flip[n] != '0) begin
        value = u_dut.g_root[n].code_q ^ root_flip[n];
        force u_dut.g_root[n].code_q = value;
        #1 release u_dut.g_root[n].code_q;
        root_flip[n] = '0;
      end
    end
  end

  epoch_code_t stored_epoch[NumRegions];
  root_code_t  stored_root [  NumRoots];

  for (genvar r = 0; r < NumRegions; r++) begin : g_read_epoch
    assign stored_epoch[r] = u_dut.g_epoch[r].code_q;
  end

  for (genvar n = 0; n < NumRoots; n++) begin : g_read_root
    assign stored_root[n] = u_dut.g_root[n].code_q;
  end

  function automatic epoch_code_t read_epoch_code(int unsigned r);
    return stored_epoch[r];
  endfunction

  function automatic root_code_t read_root_code(int unsigned n);
    return stored_root[n];
  endfunction

  function automatic epoch_code_t random_flips(int unsigned width, int unsigned count);
    epoch_code_t bits;
    bits = '0;
    while ($countones(bits) < count) bits[$urandom_range(width-1)] = 1'b1;
    return bits;
  endfunction

  function automatic root_code_t random_root_flips(int unsigned count);
    root_code_t bits;
    bits = '0;
    while ($countones(bits) < count) bits[$urandom_range(RootCodeW-1)] = 1'b1;
    return bits;
  endfunction

  // Flip one bit (correctable) or two (uncorrectable) of an epoch
  task automatic flip_epoch(int unsigned r, int unsigned count);
    epoch_flip[r] = random_flips(EpochCodeW, count);
    if (count == 1) begin
      expected.push_back('{ErrCorrectable, region_line(r), cycle + ReportBound});
    end else begin
      expected.push_back('{ErrMdUncorrectable, region_line(r), cycle + ReportBound});
      epoch_unknown[r] = 1'b1;
      expect_lock[r]   = 1'b1;
    end
  endtask

  task automatic flip_root(int unsigned n, int unsigned count);
    root_flip[n] = random_root_flips(count);
    if (count == 1) begin
      expected.push_back('{ErrCorrectable, region_line(n * RegionsPerRoot), cycle + ReportBound});
    end else begin
      expected.push_back('{ErrMdUncorrectable, region_line(n * RegionsPerRoot), cycle + ReportBound
                         });
      root_lost[n] = 1'b1;
      for (int r = n * RegionsPerRoot; r < (n + 1) * RegionsPerRoot; r++) begin
        epoch_unknown[r] = 1'b1;
        expect_lock[r]   = 1'b1;
      end
    end
  endtask

  // Check the outputs against the model before the edge, then advance it
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int r = 0; r < NumRegions; r++) begin
        if (region_mode[r] !== model_mode[r]) begin
          fail($sformatf("region %0d mode %0d, expected %0d", r, region_mode[r], model_mode[r]));
        end
        if (region_init[r] !== model_init[r]) begin
          fail($sformatf("region %0d initializing %b, expected %b", r, region_init[r], model_init[r]
               ));
        end
        if (!epoch_unknown[r] && epoch[r] !== model_epoch[r]) begin
          fail($sformatf("region %0d epoch %h, expected %h", r, epoch[r], model_epoch[r]));
        end
      end
      for (int n = 0; n < NumRoots; n++) begin
        if (!root_lost[n] && root[n] !== model_root[n]) begin
          fail($sformatf("root %0d is %h, expected %h", n, root[n], model_root[n]));
        end
      end

      // Reports, each matching one expected fault
      if (err_valid) begin
        int found;
        found = -1;
        reports++;
        foreach (expected[i]) begin
          if (found < 0 && expected[i].cls == err.cls && expected[i].addr == err.addr) found = i;
        end
        if (found >= 0) begin
          expected.delete(found);
        end else begin
          foreach (optional[i]) begin
            if (found < 0 && optional[i].cls == err.cls && optional[i].addr == err.addr) found = i;
          end
          if (found < 0) begin
            fail($sformatf("unexpected report class %0d address %h", err.cls, err.addr));
          end else begin
            optional.delete(found);
          end
        end
        if (err.keyid != '0 || err.port != '0) fail("report with key ID or port");
      end
      // A lost word saturates the epochs it covers, seen from the cycle of the lock
      for (int r = 0; r < NumRegions; r++) begin
        if (region_lock[r]) begin
          if (!expect_lock[r]) fail($sformatf("region %0d locked without a lost word", r));
          epoch_unknown[r] = 1'b0;
          model_epoch[r]   = EpochMax;
        end
      end
      foreach (expected[i]) begin
        if (cycle > expected[i].due) begin
          fail($sformatf(
               "fault class %0d address %h not reported in time", expected[i].cls, expected[i].addr
               ));
          expected.delete(i);
          break;
        end
      end
      seen_lock |= region_lock;

      // Commands of this cycle
      if (init_start) model_init[init_region] = 1'b1;
      if (init_raise && init_raise_ready) begin
        if (model_epoch[init_region] != EpochMax) model_epoch[init_region]++;
        raises++;
      end
      if (init_finish) begin
        model_init[init_region] = 1'b0;
        model_mode[init_region] = init_mode;
      end
      if (root_incr_valid && !root_lost[root_incr_idx]) begin
        model_root[root_incr_idx]++;
        increments++;
      end
    end
  end

  task automatic step(int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic clear_inputs();
    init_start      = 1'b0;
    init_raise      = 1'b0;
    init_finish     = 1'b0;
    root_incr_valid = 1'b0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    clear_inputs();
    init_region = '0;
    init_mode = ModePlain;
    root_incr_idx = '0;
    for (int r = 0; r < NumRegions; r++) begin
      model_mode[r]  = ModePlain;
      model_init[r]  = 1'b0;
      model_epoch[r] = '0;
      epoch_flip[r]  = '0;
    end
    for (int n = 0; n < NumRoots; n++) begin
      model_root[n] = '0;
      root_lost[n]  = 1'b0;
      root_flip[n]  = '0;
    end
    for (int r = 0; r < NumRegions; r++) epoch_unknown[r] = 1'b0;
    expected.delete();
    optional.delete();
    expect_lock = '0;
    seen_lock   = '0;
    step(3);
    rst_n = 1'b1;
  endtask

  task automatic wait_reports();
    int unsigned guard;
    guard = 0;
    while (expected.size() != 0 && guard < 2 * ReportBound) begin
      step();
      guard++;
    end
    step(3);
    if (expected.size() != 0) fail($sformatf("%0d faults never reported", expected.size()));
    optional.delete();
    if (seen_lock !== expect_lock) begin
      fail($sformatf("locked regions %h, expected %h", seen_lock, expect_lock));
    end
    check_stored();
  endtask

  // Every stored word written back clean
  task automatic check_stored();
    logic [RootCodeW-1:0] stored[NumRegions + NumRoots];
    for (int r = 0; r < NumRegions; r++) stored[r] = RootCodeW'(read_epoch_code(r));
    for (int n = 0; n < NumRoots; n++) stored[NumRegions+n] = read_root_code(n);
    for (int r = 0; r < NumRegions; r++) begin
      if (stored[r] !== encode(NodeCtrW'(model_epoch[r]), EpochW)) begin
        fail($sformatf(
             "region %0d stores %h, expected the clean word of %h", r, stored[r], model_epoch[r]));
      end
    end
    for (int n = 0; n < NumRoots; n++) begin
      if (!root_lost[n] && stored[NumRegions+n] !== encode(model_root[n], NodeCtrW)) begin
        fail($sformatf("root %0d stores %h, expected the clean word", n, stored[NumRegions+n]));
      end
    end
  endtask

  // One initialization of a region through the three commands
  task automatic initialize(int unsigned r, region_mode_e mode, int unsigned gap);
    init_region = region_t'(r);
    init_mode   = mode;
    init_start  = 1'b1;
    step();
    init_start = 1'b0;
    step(gap);
    init_raise = 1'b1;
    step();
    while (!init_raise_ready) step();
    init_raise = 1'b0;
    step(gap);
    init_finish = 1'b1;
    step();
    init_finish = 1'b0;
  endtask

  task automatic test_reset_values();
    $display("reset values");
    step(5);
    for (int r = 0; r < NumRegions; r++) begin
      if (region_mode[r] !== ModePlain || region_init[r] !== 1'b0 || epoch[r] !== '0) begin
        fail($sformatf("region %0d not at its reset value", r));
      end
    end
    for (int n = 0; n < NumRoots; n++) if (root[n] !== '0) fail("root not zero after reset");
    if (err_valid || region_lock != '0) fail("report or lock after reset");
  endtask

  // Initializations and increments, with the old mode in force until the end
  task automatic test_commands();
    $display("commands: initializations and root increments");
    for (int k = 0; k < 200; k++) begin
      int unsigned r;
      r = $urandom_range(NumRegions - 1);
      initialize(r, region_mode_e'($urandom_range(2)), $urandom_range(3));
      repeat ($urandom_range(
          4
      )) begin
        root_incr_valid = 1'b1;
        root_incr_idx   = root_idx_t'($urandom);
        step();
      end
      root_incr_valid = 1'b0;
    end
    $display("  %0d raises, %0d increments", raises, increments);
  endtask

  // An epoch at its maximum stays there
  epoch_code_t max_code;

  // Load a region's epoch with its check bits into the stored word, at a
  // falling edge. The block shows the word from the next cycle on, once its
  // corrected copy is registered, so the model takes it a cycle later.
  epoch_code_t preset_code [NumRegions];
  bit          preset_due  [NumRegions];
  epoch_t      preset_value[NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : g_preset
    always @(negedge clk) begin
      if (preset_due[r]) begin
        force u_dut.g_epoch[r].code_q = preset_code[r];
        #1 release u_dut.g_epoch[r].code_q;
        preset_due[r] = 1'b0;
        @(negedge clk);
        model_epoch[r] = preset_value[r];
      end
    end
  end

  task automatic preset_epoch(int unsigned r, epoch_t value);
    preset_code[r]  = EpochCodeW'(encode(NodeCtrW'(value), EpochW));
    preset_value[r] = value;
    preset_due[r]   = 1'b1;
  endtask

  task automatic test_saturate();
    $display("saturate: raise at the maximum epoch");
    max_code = EpochCodeW'(encode(NodeCtrW'(EpochMax), EpochW));
    preset_epoch(9, EpochMax);
    step(2);
    if (stored_epoch[9] !== max_code) fail("preset of region 9 not stored");
    initialize(9, ModeIntegrity, 1);
    step(2);
    if (epoch[9] !== EpochMax) fail("epoch left its maximum");
  endtask

  // A preset loads a correct code word, and raises go on from it
  task automatic test_preset();
    epoch_t value;
    $display("preset: epochs loaded into the stored words");
    for (int k = 0; k < 64; k++) begin
      int unsigned r;
      r = $urandom_range(NumRegions - 1);
      case (k % 4)
        0: value = EpochMax;
        1: value = EpochMax - 1;
        2: value = '0;
        default: value = epoch_t'($urandom);
      endcase
      preset_epoch(r, value);
      step();
      #1;
      if (stored_epoch[r] !== EpochCodeW'(encode(NodeCtrW'(value), EpochW))) begin
        fail($sformatf("region %0d holds %h after a preset to %h", r, stored_epoch[r], value));
      end
      step($urandom_range(1, 3));
    end

    // Two presets in one cycle, then raises up to the maximum and past it
    preset_epoch(20, 16'h1234);
    preset_epoch(21, EpochMax - 1);
    step(2);
    initialize(21, ModeEncrypt, 1);
    step();
    if (epoch[21] !== EpochMax) fail("raise from a preset did not reach the maximum");
    initialize(21, ModeIntegrity, 0);
    step(ReportBound);
    if (epoch[21] !== EpochMax || epoch[20] !== 16'h1234) fail("preset epochs changed");
    $display("  presets checked, no report raised");
  endtask

  // Single and double flips, one at a time and many together
  task automatic test_faults();
    $display("faults: single and double flips in epochs and roots");
    for (int k = 0; k < 40; k++) begin
      flip_epoch($urandom_range(NumRegions - 1), 1);
      step($urandom_range(1, 3));
      flip_root($urandom_range(NumRoots - 1), 1);
      step($urandom_range(1, 3));
    end
    wait_reports();

    $display("faults: every word at once");
    for (int r = 0; r < NumRegions; r++) flip_epoch(r, 1);
    for (int n = 0; n < NumRoots; n++) flip_root(n, 1);
    wait_reports();

    $display("faults: flips under increments of the same root");
    for (int k = 0; k < 50; k++) begin
      int unsigned n;
      n = $urandom_range(NumRoots - 1);
      for (int r = 0; r < NumRegions; r += $urandom_range(1, 4)) flip_epoch(r, 1);
      flip_root(n, 1);
      root_incr_valid = 1'b1;
      root_incr_idx   = root_idx_t'(n);
      step($urandom_range(1, 3));
      root_incr_valid = 1'b0;
      wait_reports();
    end
    wait_reports();

    $display("faults: flip before a raise waits for the repair");
    for (int k = 0; k < 20; k++) begin
      int unsigned r;
      r = $urandom_range(NumRegions - 1);
      init_region = region_t'(r);
      init_start = 1'b1;
      step();
      init_start = 1'b0;
      for (int j = 0; j < 40; j++) if (j != r) flip_epoch(j, 1);
      flip_epoch(r, 1);
      step();
      init_raise = 1'b1;
      do begin
        @(posedge clk);
        if (init_raise_ready && stored_epoch[r] !== EpochCodeW'(encode(
                model_epoch[r], EpochW
            ))) begin
          fail("raise ready with a faulty epoch");
        end
        @(negedge clk);
      end while (!init_raise_ready);
      init_raise  = 1'b0;
      init_mode   = ModeEncrypt;
      init_finish = 1'b1;
      step();
      init_finish = 1'b0;
      wait_reports();
    end

    $display("faults: uncorrectable epoch");
    for (int k = 0; k < 4; k++) begin
      int unsigned r;
      r = $urandom_range(NumRegions - 1);
      flip_epoch(r, 2);
      wait_reports();
    end

    $display("faults: uncorrectable root");
    begin
      int unsigned n;
      n = $urandom_range(NumRoots - 1);
      flip_root(n, 2);
      root_incr_valid = 1'b1;
      root_incr_idx   = root_idx_t'(n);
      step();
      root_incr_valid = 1'b0;
      wait_reports();
    end
  endtask

  // Second faults that meet a write of the word

  // Flip the given bits of a word at the next falling edge and expect one
  // correctable report of it
  task automatic flip_word_bits(bit is_root, int unsigned index, root_code_t bits);
    if (is_root) begin
      root_flip[index] = bits;
      expected.push_back('{ErrCorrectable, region_line(index * RegionsPerRoot), cycle + ReportBound
                         });
    end else begin
      epoch_flip[index] = EpochCodeW'(bits);
      expected.push_back('{ErrCorrectable, region_line(index), cycle + ReportBound});
    end
  endtask

  // Let the flips of this falling edge land before new ones are set
  task automatic next_edge();
    @(negedge clk);
    #2;
  endtask

  // A single flip, then a second one on the same word the given number of
  // falling edges later. With one faulty word the repair is written in the
  // cycle after the first flip, so a delay of one puts the second flip in
  // the repair's cycle. Both are counted and nothing is locked.
  task automatic second_flip(bit is_root, int unsigned index, int unsigned delay, bit same_bit);
    int unsigned width;
    int unsigned first;
    int unsigned other;
    width = is_root ? RootCodeW : EpochCodeW;
    first = $urandom_range(width - 1);
    other = (first + $urandom_range(1, width - 1)) % width;
    #2;
    flip_word_bits(is_root, index, root_code_t'(1) << first);
    next_edge();
    for (int unsigned i = 1; i < delay; i++) next_edge();
    flip_word_bits(is_root, index, root_code_t'(1) << (same_bit ? first : other));
    next_edge();
    wait_reports();
  endtask

  task automatic test_second_fault();
    int unsigned r;
    int unsigned n;
    int unsigned x;
    $display("second_fault: a second flip in the cycle of the repair and after it");
    for (int k = 0; k < 8; k++) begin
      for (int unsigned delay = 1; delay <= 3; delay++) begin
        for (int same = 0; same < 2; same++) begin
          second_flip(1'b0, $urandom_range(NumRegions - 1), delay, same[0]);
          second_flip(1'b1, $urandom_range(NumRoots - 1), delay, same[0]);
        end
      end
    end
    $display("  %0d reports", reports);

    // A flip that goes away before its word is taken up is still reported.
    // Which of two flagged words goes first is free, so the word whose bit
    // flips back may instead meet its repair and be counted twice.
    $display("second_fault: a flip that goes away before its word is taken up");
    for (int k = 0; k < 16; k++) begin
      r = $urandom_range(NumRegions - 1);
      x = (r + $urandom_range(1, NumRegions - 1)) % NumRegions;
      n = $urandom_range(EpochCodeW - 1);
      #2;
      flip_word_bits(1'b0, x, root_code_t'(1) << $urandom_range(EpochCodeW - 1));
      flip_word_bits(1'b0, r, root_code_t'(1) << n);
      next_edge();
      epoch_flip[r] = epoch_code_t'(1) << n;
      optional.push_back('{ErrCorrectable, region_line(r), cycle + ReportBound});
      next_edge();
      wait_reports();
    end

    // An epoch that faults in the cycle in which a lost root saturates it
    $display("second_fault: an epoch flip as its lost root saturates it");
    n = $urandom_range(NumRoots - 1);
    r = n * RegionsPerRoot + $urandom_range(RegionsPerRoot - 1);
    #2;
    flip_root(n, 2);
    next_edge();
    flip_word_bits(1'b0, r, root_code_t'(1) << $urandom_range(EpochCodeW - 1));
    next_edge();
    wait_reports();
    $display("  %0d reports in all", reports);
  endtask

  // Random commands, increments and flips
  task automatic test_random(int unsigned count);
    $display("random: %0d cycles", count);
    for (int c = 0; c < count; c++) begin
      root_incr_valid = $urandom_range(2) == 0;
      root_incr_idx   = root_idx_t'($urandom);
      if ($urandom_range(49) == 0) flip_epoch($urandom_range(NumRegions - 1), 1);
      if ($urandom_range(99) == 0) flip_root($urandom_range(NumRoots - 1), 1);
      step();
      if ($urandom_range(199) == 0) begin
        root_incr_valid = 1'b0;
        initialize($urandom_range(NumRegions - 1), region_mode_e'($urandom_range(2)),
                   $urandom_range(2));
      end
    end
    root_incr_valid = 1'b0;
    wait_reports();
    $display("  %0d reports, %0d increments, %0d raises", reports, increments, raises);
  endtask

  // Reset in the middle of work, then a command in the first cycle after
  task automatic test_reset(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      $display("reset: round %0d", round);
      test_random(300);
      init_region = region_t'($urandom_range(NumRegions - 1));
      init_start  = 1'b1;
      flip_epoch(3, 1);
      flip_root(2, 1);
      step();
      reset_all();
      test_reset_values();
      initialize($urandom_range(NumRegions - 1), ModeIntegrity, 0);
      root_incr_valid = 1'b1;
      root_incr_idx   = 3;
      step();
      root_incr_valid = 1'b0;
      step(2);
    end
  endtask

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  initial begin
    cycle = 0;
    errors = 0;
    reports = 0;
    increments = 0;
    raises = 0;
    reset_all();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case (test_name)
      "directed": begin
        test_reset_values();
        test_commands();
        test_saturate();
        test_preset();
        test_faults();
      end
      "random": test_random(20000);
      "reset":  test_reset(5);
      "second_fault": begin
        test_faults();
        test_second_fault();
        test_random(2000);
      end
      "preset": begin
        test_preset();
        test_random(2000);
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
