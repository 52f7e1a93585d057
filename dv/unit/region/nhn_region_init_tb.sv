// Region initialization testbench

module nhn_region_init_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned PipeLatency = 4;
  localparam int unsigned EpochCodeW = EpochW + secded_parity_w(EpochW);
  localparam int unsigned RegionLineW = LineAddrW - RegionW;
  localparam err_class_e ErrInitRefused = err_class_e'(4'd11);

  typedef struct {
    sf_set_t         set;
    longint unsigned due;
  } purge_op_t;

  typedef struct {
    md_req_t         req;
    longint unsigned due;
  } md_op_t;

  logic                          clk;
  logic                          rst_n;

  // Registers side
  logic                          init_cmd;
  region_t                       init_cmd_region;
  region_mode_e                  init_cmd_mode;
  logic                          init_busy;
  logic                          clean_cmd;
  logic                          clean_busy;

  // Between the sequencer and the region state
  logic                          init_start;
  logic                          init_raise;
  logic                          init_finish;
  region_t                       init_region;
  region_mode_e                  init_mode;
  logic                          init_raise_ready;
  region_mask_t                  region_unlock;
  logic                          state_err_valid;
  err_report_t                   state_err;
  region_mode_e [NumRegions-1:0] region_mode;
  region_mask_t                  region_init;
  epoch_t       [NumRegions-1:0] epoch;
  node_ctr_t    [  NumRoots-1:0] root;
  region_mask_t                  region_lock;

  // Busy regions, purge and metadata ports
  region_mask_t                  trk_busy;
  region_mask_t                  md_busy;
  region_mask_t                  data_busy;
  logic                          purge_req;
  sf_set_t                       purge_set;
  region_t                       purge_region;
  logic                          purge_ack;
  logic                          purge_done;
  logic                          purge_more;
  logic                          purge_busy;
  logic                          purge_restart;
  logic                          md_req_valid;
  md_req_t                       md_req;
  logic                          md_req_ready;
  logic                          md_rsp_valid;
  md_rsp_t                       md_rsp;
  logic                          err_valid;
  err_report_t                   err;

  nhn_region_init #(
      .SettleCycles(SettleCycles)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_cmd_i        (init_cmd),
      .init_cmd_region_i (init_cmd_region),
      .init_cmd_mode_i   (init_cmd_mode),
      .init_busy_o       (init_busy),
      .clean_cmd_i       (clean_cmd),
      .clean_busy_o      (clean_busy),
      .epoch_i           (epoch),
      .init_start_o      (init_start),
      .init_raise_o      (init_raise),
      .init_finish_o     (init_finish),
      .init_region_o     (init_region),
      .init_mode_o       (init_mode),
      .init_raise_ready_i(init_raise_ready),
      .region_unlock_o   (region_unlock),
      .region_trk_busy_i (trk_busy),
      .md_region_busy_i  (md_busy),
      .data_region_busy_i(data_busy),
      .purge_req_o       (purge_req),
      .purge_set_o       (purge_set),
      .purge_region_o    (purge_region),
      .purge_ack_i       (purge_ack),
      .purge_done_i      (purge_done),
      .purge_more_i      (purge_more),
      .purge_busy_o      (purge_busy),
      .purge_restart_i   (purge_restart),
      .md_req_valid_o    (md_req_valid),
      .md_req_o          (md_req),
      .md_req_ready_i    (md_req_ready),
      .md_rsp_valid_i    (md_rsp_valid),
      .md_rsp_i          (md_rsp),
      .state_err_valid_i (state_err_valid),
      .state_err_i       (state_err),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  nhn_mp_state u_state (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_start_i      (init_start),
      .init_raise_i      (init_raise),
      .init_finish_i     (init_finish),
      .init_region_i     (init_region),
      .init_mode_i       (init_mode),
      .init_raise_ready_o(init_raise_ready),
      .root_incr_valid_i (1'b0),
      .root_incr_idx_i   ('0),
      .region_mode_o     (region_mode),
      .region_init_o     (region_init),
      .epoch_o           (epoch),
      .root_o            (root),
      .err_valid_o       (state_err_valid),
      .err_o             (state_err),
      .region_lock_o     (region_lock)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef logic [EpochCodeW-1:0] epoch_code_t;

  // Stored epoch words changed at the next falling edge: flipped, or set
  epoch_code_t     epoch_flip          [NumRegions];
  bit              epoch_load          [NumRegions];
  epoch_code_t     epoch_value         [NumRegions];

  // Test state
  longint unsigned cycle;
  int unsigned     errors;
  string           test_name;
  bit              in_reset;

  // The initialization under test
  bit              active;
  region_t         target;
  region_mode_e    old_mode;
  region_mode_e    new_mode;
  epoch_t          old_epoch;
  bit              started;
  bit              purge_seen;
  bit              inv_seen;
  bit              inv_answered;
  bit              zero_seen;
  bit              zero_answered;
  int unsigned     unlocks;
  longint unsigned init_rise;
  int unsigned     inits_done;
  int unsigned     purge_ops;
  int unsigned     purge_repeats;
  int unsigned     refusals;
  int unsigned     cleans_done;

  // Snoop filter lines of the target region per set, and the pipeline
  int unsigned     lines               [    SfSets];
  int unsigned     ops_per_set         [    SfSets];
  bit              set_busy            [    SfSets];
  purge_op_t       pipe                [         $];

  // Busy windows: a region is busy while the cycle is below its bound
  longint unsigned trk_until           [NumRegions];
  longint unsigned md_until            [NumRegions];
  longint unsigned data_until          [NumRegions];
  longint unsigned late_start;
  int unsigned     late_length;
  bit              noise;

  // Metadata model
  md_op_t          md_pending          [         $];
  bit              clean_expected;
  int unsigned     ack_rate;
  int unsigned     md_ready_rate;

  // Recovery sequences: the pipeline takes no purge while one runs, its
  // filter clear removes every line, and a purge that was running restarts
  bit              rcv_hold;
  bit              purge_held;
  bit              restart_watch;
  bit              restart_offer_valid;
  sf_set_t         restart_offer_set;
  int unsigned     restarts;
  int unsigned     holds;

  // Expected records
  err_report_t     records             [         $];

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
    if (errors > 20) $finish;
  endfunction

  function automatic line_addr_t region_line(region_t region);
    return {region, RegionLineW'(0)};
  endfunction

  function automatic longint unsigned later(longint unsigned bound, longint unsigned value);
    return (value > bound) ? value : bound;
  endfunction

  // Drive the models between clock edges
  always @(negedge clk) begin
    if (!in_reset) begin
      cycle++;
      // Busy bits, with noise on other regions
      for (int r = 0; r < NumRegions; r++) begin
        trk_busy[r]  = cycle < trk_until[r];
        md_busy[r]   = cycle < md_until[r];
        data_busy[r] = cycle < data_until[r];
        if (noise && region_t'(r) != target) begin
          trk_busy[r]  = 1'($urandom);
          md_busy[r]   = 1'($urandom);
          data_busy[r] = 1'($urandom);
        end
      end
      if (cycle == late_start) trk_until[target] = later(trk_until[target], cycle + late_length);
      trk_busy[target] = cycle < trk_until[target];

      // Pipeline: accept a purge now and then, finish one after the latency
      purge_ack = purge_req && !rcv_hold && ($urandom_range(99) < ack_rate);
      if (rcv_hold && purge_busy) purge_held = 1'b1;
      purge_done = 1'b0;
      purge_more = 1'b0;
      if (pipe.size() != 0 && pipe[0].due <= cycle) begin
        purge_op_t op;
        op = pipe.pop_front();
        purge_done = 1'b1;
        if (lines[op.set] != 0) begin
          lines[op.set]--;
          // The back-invalidation takes a victim tracker of the region
          trk_until[target] = later(trk_until[target], cycle + 1 + $urandom_range(1, 20));
          // and may leave a write or a walk of the region behind it
          if ($urandom_range(1) == 0) begin
            md_until[target] = later(md_until[target], cycle + $urandom_range(1, 120));
          end
          if ($urandom_range(1) == 0) begin
            data_until[target] = later(data_until[target], cycle + $urandom_range(1, 120));
          end
        end
        purge_more = lines[op.set] != 0 || $urandom_range(19) == 0;
        set_busy[op.set] = 1'b0;
      end

      // Metadata: accept now and then, answer in any order
      md_req_ready = $urandom_range(99) < md_ready_rate;
      md_rsp_valid = 1'b0;
      md_rsp = '0;
      foreach (md_pending[i]) begin
        if (md_pending[i].due <= cycle && $urandom_range(1) == 0) begin
          md_rsp_valid = 1'b1;
          md_rsp.tag   = md_pending[i].req.tag;
          md_rsp.fail  = 1'($urandom);
          md_rsp.data  = {16{$urandom}};
          answer(md_pending[i].req);
          md_pending.delete(i);
          break;
        end
      end
    end
  end

  // Note the answer the sequencer is about to see
  function automatic void answer(md_req_t req);
    if (req.op == MdOpInvRegion) inv_answered = 1'b1;
    if (req.op == MdOpZeroNode) zero_answered = 1'b1;
  endfunction

  // Check what the sequencer does at every edge
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      // Region state while the initialization runs
      if (active) begin
        if (region_init[target] && !started) begin
          started = 1'b1;
          init_rise = cycle;
          late_start = cycle + $urandom_range(1, SettleCycles - 3);
          late_length = $urandom_range(1, 30);
        end
        if (region_init[target] && region_mode[target] !== old_mode) begin
          fail("mode changed while the region initializes");
        end
        if (started && !region_init[target]) begin
          finish_checks();
        end
      end
      for (int r = 0; r < NumRegions; r++) begin
        if (region_init[r] && !(active && region_t'(r) == target)) begin
          fail($sformatf("region %0d initializing without a command", r));
        end
      end
      if (region_unlock != '0) begin
        if (!(active && region_unlock == (region_mask_t'(1) << target))) fail("stray unlock");
        unlocks++;
      end

      // Purge requests
      if (purge_req) begin
        if (!(active && started && region_init[target])) fail("purge outside an initialization");
        if (purge_region !== target) fail("purge of another region");
        if (!purge_seen) begin
          purge_seen = 1'b1;
          if (cycle <= trk_until[target]) fail("purge before the trackers of the region drained");
          if (cycle < init_rise + SettleCycles) fail("purge before the settling time");
        end
      end
      if (purge_req && !purge_busy) fail("purge request without a running purge");
      if (purge_req && purge_ack) begin
        // After a restart the offer held through the recovery goes first,
        // then the purge starts over from the first set
        if (restart_watch && !(restart_offer_valid && purge_set == restart_offer_set)) begin
          if (purge_set != '0) fail($sformatf("restarted purge began at set %0d", purge_set));
          restart_watch = 1'b0;
        end else if (restart_watch) begin
          restart_offer_valid = 1'b0;
        end
        if (set_busy[purge_set]) fail($sformatf("set %0d sent while in flight", purge_set));
        set_busy[purge_set] = 1'b1;
        if (ops_per_set[purge_set] != 0) purge_repeats++;
        ops_per_set[purge_set]++;
        purge_ops++;
        pipe.push_back('{purge_set, cycle + PipeLatency});
      end

      // Metadata requests
      if (md_req_valid && md_req_ready) begin
        check_md(md_req);
        md_pending.push_back('{md_req, cycle + $urandom_range(1, 25)});
      end

      // Records
      if (err_valid) begin
        int found;
        found = -1;
        foreach (records[i]) if (found < 0 && records[i] == err) found = i;
        if (found < 0) fail($sformatf("unexpected record class %0d address %h", err.cls, err.addr));
        else records.delete(found);
      end
    end
  end

  // Check each metadata operation against the sequence
  function automatic void check_md(md_req_t req);
    unique case (req.op)
      MdOpInvRegion: begin
        if (!active || inv_seen || req.region !== target) fail("unexpected region invalidation");
        for (int s = 0; s < SfSets; s++) begin
          if (lines[s] != 0 || ops_per_set[s] == 0 || set_busy[s]) begin
            fail($sformatf("invalidation before set %0d was purged", s));
            break;
          end
        end
        if (cycle <= trk_until[target] || cycle <= md_until[target] ||
            cycle <= data_until[target]) begin
          fail("invalidation while work of the region is in flight");
        end
        if (epoch[target] !== old_epoch) fail("epoch raised before the invalidation");
        inv_seen = 1'b1;
      end
      MdOpZeroNode: begin
        if (!active || !inv_answered || zero_seen || req.region !== target) begin
          fail("unexpected zero node");
        end
        if (new_mode == ModePlain) fail("zero node for a plaintext region");
        if (epoch[target] !== old_epoch + 1'b1) fail("zero node before the epoch rose");
        zero_seen = 1'b1;
      end
      MdOpCleanInv: begin
        if (!clean_expected) fail("unexpected clean-and-invalidate");
        clean_expected = 1'b0;
      end
      default: fail($sformatf("metadata operation %0d", req.op));
    endcase
    if (md_pending.size() != 0) begin
      foreach (md_pending[i]) if (md_pending[i].req.tag == req.tag) fail("tag already in flight");
    end
  endfunction

  // The region is active again
  function automatic void finish_checks();
    if (!inv_answered) fail("finished before the invalidation was answered");
    if (new_mode != ModePlain && !zero_answered) fail("finished before the zero node was answered");
    if (new_mode == ModePlain && zero_seen) fail("zero node for a plaintext region");
    if (region_mode[target] !== new_mode) fail("new mode not in force at the end");
    if (epoch[target] !== old_epoch + 1'b1) fail("epoch did not rise by one");
    if (unlocks != 1) fail($sformatf("%0d unlocks of the region", unlocks));
    active = 1'b0;
    inits_done++;
  endfunction

  task automatic step(int unsigned count = 1);
    repeat (count) @(negedge clk);
    #1;
  endtask

  task automatic clear_model();
    active  = 1'b0;
    started = 1'b0;
    pipe.delete();
    md_pending.delete();
    records.delete();
    clean_expected = 1'b0;
    for (int s = 0; s < SfSets; s++) begin
      lines[s] = 0;
      ops_per_set[s] = 0;
      set_busy[s] = 1'b0;
    end
    for (int r = 0; r < NumRegions; r++) begin
      trk_until[r]  = 0;
      md_until[r]   = 0;
      data_until[r] = 0;
      epoch_flip[r] = '0;
      epoch_load[r] = 1'b0;
    end
    late_start = 0;
    rcv_hold = 1'b0;
    purge_held = 1'b0;
    restart_watch = 1'b0;
    restart_offer_valid = 1'b0;
    purge_restart = 1'b0;
    init_cmd = 1'b0;
    clean_cmd = 1'b0;
    purge_ack = 1'b0;
    purge_done = 1'b0;
    purge_more = 1'b0;
    md_rsp_valid = 1'b0;
    md_rsp = '0;
    md_req_ready = 1'b0;
    trk_busy = '0;
    md_busy = '0;
    data_busy = '0;
  endtask

  task automatic apply_reset();
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    init_cmd_region = '0;
    init_cmd_mode   = ModePlain;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Send one command and keep the model in step
  task automatic command(region_t region, region_mode_e mode);
    int unsigned filled;
    target    = region;
    new_mode  = mode;
    old_mode  = region_mode[region];
    old_epoch = epoch[region];
    active    = 1'b1;
    started   = 1'b0;
    purge_seen = 1'b0;
    inv_seen = 1'b0;
    inv_answered = 1'b0;
    zero_seen = 1'b0;
    zero_answered = 1'b0;
    unlocks = 0;
    pipe.delete();
    filled = 0;
    for (int s = 0; s < SfSets; s++) begin
      lines[s] = ($urandom_range(7) == 0) ? $urandom_range(1, 4) : 0;
      filled += lines[s];
      ops_per_set[s] = 0;
      set_busy[s] = 1'b0;
    end
    // Trackers and metadata work of the region already in flight
    trk_until[region]  = cycle + $urandom_range(0, 60);
    md_until[region]   = cycle + $urandom_range(0, 3000);
    data_until[region] = cycle + $urandom_range(0, 200);
    init_cmd_region    = region;
    init_cmd_mode      = mode;
    init_cmd           = 1'b1;
    step();
    init_cmd = 1'b0;
    $display("  region %0d to mode %0d, epoch %0d, %0d lines to purge", region, mode, old_epoch,
             filled);
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned guard;
    guard = 0;
    while ((init_busy || clean_busy || active || md_pending.size() != 0) && guard < limit) begin
      step();
      guard++;
    end
    if (guard >= limit) fail("sequencer did not finish");
    step(3);
    if (records.size() != 0) fail($sformatf("%0d records missing", records.size()));
  endtask

  // Initializations of random regions and modes
  task automatic test_sequence(int unsigned count);
    $display("sequence: %0d initializations", count);
    for (int k = 0; k < count; k++) begin
      command(region_t'($urandom), region_mode_e'($urandom_range(2)));
      wait_idle(200000);
      if (k % 3 == 0) begin
        clean_expected = 1'b1;
        clean_cmd = 1'b1;
        step();
        clean_cmd = 1'b0;
        if (!clean_busy) fail("clean-and-invalidate not running");
        wait_idle(1000);
        cleans_done++;
      end
    end
    $display("  %0d purge operations, %0d repeats of a set", purge_ops, purge_repeats);
  endtask

  // Code word of the SECDED layout: data bit i at the (i+1)th Hamming
  // position that is not a power of two, then the check bits, then the
  // overall parity
  function automatic epoch_code_t encode(epoch_t data);
    localparam int unsigned Checks = EpochCodeW - EpochW - 1;
    int unsigned position;
    logic [Checks-1:0] hamming;
    epoch_code_t code;
    hamming  = '0;
    position = 1;
    for (int unsigned i = 0; i < EpochW; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < Checks; j++) if (position[j]) hamming[j] ^= data[i];
    end
    code = {1'b0, hamming, data};
    code[EpochCodeW-1] = ^code;
    return code;
  endfunction


  for (genvar r = 0; r < NumRegions; r++) begin : g_poke
    epoch_code_t value;
    always @(negedge clk) begin
      if (epoch_flip[r] != '0 || epoch_load[r]) begin
        value = epoch_load[r] ? epoch_value[r] : u_state.g_epoch[r].code_q ^ epoch_flip[r];
        force u_state.g_epoch[r].code_q = value;
        #1 release u_state.g_epoch[r].code_q;
        epoch_flip[r] = '0;
        epoch_load[r] = 1'b0;
      end
    end
  end

  // A command at the maximum epoch purges nothing and is recorded
  task automatic test_refuse();
    region_t region;
    $display("refuse: initialization at the maximum epoch");
    region = region_t'(13);
    epoch_value[region] = encode(EpochMax);
    epoch_load[region] = 1'b1;
    step(2);
    if (epoch[region] !== EpochMax || state_err_valid) begin
      fail("maximum epoch not in place");
      return;
    end
    for (int round = 0; round < 3; round++) begin
      records.push_back('{ErrInitRefused, region_line(region), '0, '0});
      init_cmd_region = region;
      init_cmd_mode = ModeIntegrity;
      init_cmd = 1'b1;
      step();
      init_cmd = 1'b0;
      repeat (10) begin
        if (purge_req || md_req_valid || region_init[region]) fail("refused command did work");
        step();
      end
      if (init_busy) fail("refusal still busy");
      if (region_mode[region] !== ModePlain || epoch[region] !== EpochMax) begin
        fail("refusal changed the region");
      end
      refusals++;
    end
    wait_idle(100);
  endtask

  // A refusal meeting reports of the region state loses neither
  task automatic test_refuse_merge();
    $display("refuse: record beside correctable reports");
    for (int r = 20; r < 32; r++) begin
      records.push_back('{ErrCorrectable, region_line(region_t'(r)), '0, '0});
      epoch_flip[r] = epoch_code_t'(1) << $urandom_range(EpochCodeW - 1);
    end
    records.push_back('{ErrInitRefused, region_line(region_t'(13)), '0, '0});
    // Let the repairs start, so that the refusal meets their reports
    step();
    init_cmd_region = region_t'(13);
    init_cmd = 1'b1;
    step(2);
    init_cmd = 1'b0;
    wait_idle(200);
    refusals++;
  endtask

  // Commands that must be ignored
  task automatic test_ignore();
    region_t other;
    $display("ignore: a second command while busy, and the reserved mode");
    command(region_t'(5), ModeEncrypt);
    step(20);
    other = region_t'(6);
    init_cmd_region = other;
    init_cmd_mode = ModeIntegrity;
    init_cmd = 1'b1;
    step();
    init_cmd = 1'b0;
    wait_idle(200000);
    if (region_mode[other] !== ModePlain || epoch[other] !== '0) fail("second command was run");
    init_cmd_region = other;
    init_cmd_mode = ModeReserved;
    init_cmd = 1'b1;
    step();
    init_cmd = 1'b0;
    step(3);
    if (init_busy) fail("reserved mode started an initialization");
  endtask

  // Clean-and-invalidate while an initialization runs
  task automatic test_clean_overlap(int unsigned count);
    $display("clean: overlapping an initialization");
    for (int k = 0; k < count; k++) begin
      command(region_t'($urandom), region_mode_e'($urandom_range(1, 2)));
      step($urandom_range(0, 3000));
      clean_expected = 1'b1;
      clean_cmd = 1'b1;
      step();
      clean_cmd = 1'b0;
      if (!clean_busy) fail("clean-and-invalidate not running");
      // A second command while the first runs is ignored
      clean_cmd = 1'b1;
      step();
      clean_cmd = 1'b0;
      wait_idle(200000);
      if (clean_expected) fail("clean-and-invalidate never sent");
      cleans_done++;
    end
  endtask

  // One recovery sequence: no purge taken for a while, the filter cleared,
  // then a restart if a purge was held up
  task automatic recovery(int unsigned length);
    holds++;
    rcv_hold   = 1'b1;
    purge_held = 1'b0;
    step(length / 2);
    for (int s = 0; s < SfSets; s++) lines[s] = 0;
    step(length - length / 2);
    rcv_hold = 1'b0;
    if (purge_held) begin
      // Every set must be purged again after the restart
      restarts++;
      for (int s = 0; s < SfSets; s++) ops_per_set[s] = 0;
      restart_watch = 1'b1;
      restart_offer_valid = purge_req;
      restart_offer_set = purge_set;
    end
    purge_restart = purge_held;
    step();
    purge_restart = 1'b0;
  endtask

  // Initializations interrupted by recovery sequences at random points
  task automatic test_restart(int unsigned count);
    $display("restart: %0d initializations with recovery sequences", count);
    for (int k = 0; k < count; k++) begin
      command(region_t'($urandom), region_mode_e'($urandom_range(2)));
      // A few recovery sequences at random points, each often within the purge
      for (int n = $urandom_range(1, 3); n > 0 && active; n--) begin
        step($urandom_range(1, 2 * SfSets));
        if (active) recovery($urandom_range(1, 600));
      end
      wait_idle(200000);
      $display("  %0d recovery sequences, %0d purge restarts", holds, restarts);
    end
    if (restarts == 0) fail("no purge restarted");

    // A restart pulse while no purge runs changes nothing
    $display("restart: pulses outside the purge are ignored");
    command(region_t'(9), ModeIntegrity);
    while (!purge_seen) begin
      purge_restart = !purge_busy && $urandom_range(3) == 0;
      step();
    end
    purge_restart = 1'b0;
    while (purge_busy) step();
    repeat (50) begin
      purge_restart = 1'b1;
      step();
    end
    purge_restart = 1'b0;
    wait_idle(200000);
  endtask

  // Reset in the middle of an initialization, then a command right after
  task automatic test_reset(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned wait_cycles;
      wait_cycles = $urandom_range(1, 3500);
      $display("reset: round %0d after %0d cycles", round, wait_cycles);
      command(region_t'($urandom), region_mode_e'($urandom_range(1, 2)));
      step(wait_cycles);
      apply_reset();
      #1;
      if (init_busy || clean_busy || region_init != '0 || purge_req || md_req_valid) begin
        fail("sequencer not idle after reset");
      end
      for (int r = 0; r < NumRegions; r++) begin
        if (region_mode[r] !== ModePlain || epoch[r] !== '0) fail("state not reset");
      end
      command(region_t'($urandom), ModeIntegrity);
      wait_idle(200000);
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
    inits_done = 0;
    purge_ops = 0;
    purge_repeats = 0;
    refusals = 0;
    cleans_done = 0;
    restarts = 0;
    holds = 0;
    target = '0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    clear_model();
    noise = 1'b1;
    ack_rate = 60;
    md_ready_rate = 70;
    apply_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "sequence";
    case (test_name)
      "sequence": test_sequence(12);
      "fast": begin
        ack_rate = 100;
        md_ready_rate = 100;
        noise = 1'b0;
        test_sequence(6);
      end
      "refuse": begin
        test_refuse();
        test_refuse_merge();
        test_ignore();
      end
      "clean": test_clean_overlap(6);
      "reset": test_reset(6);
      "restart": test_restart(8);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d initializations, %0d refusals, %0d cleans, %0d purge operations", inits_done,
             refusals, cleans_done, purge_ops);
    if (test_name != "refuse" && inits_done == 0) fail("no initialization finished");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
