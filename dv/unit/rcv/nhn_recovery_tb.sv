// Recovery controller testbench

module nhn_recovery_tb;
  import nhn_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned PipeDepth = 4;

  typedef enum int {
    PhaseIdle,
    PhaseDrain,
    PhaseFlush,
    PhaseSettle,
    PhaseClear
  } phase_e;

  logic               clk;
  logic               rst_n;
  logic               rcv_start;
  logic               rcv_active;
  logic               rcv_event;
  logic               drain_busy;
  logic               pipe_idle;
  core_mask_t         flush_snp_req;
  core_mask_t         flush_snp_sent;
  core_mask_t         flush_done;
  logic               clear_req;
  logic               sf_busy;
  logic               purge_busy;
  logic               purge_restart;
  logic        [23:0] flush_timeout;
  core_mask_t         fence_req;
  core_mask_t         fenced;
  logic               err_valid;
  err_report_t        err;

  nhn_recovery u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rcv_start_i     (rcv_start),
      .rcv_active_o    (rcv_active),
      .rcv_event_o     (rcv_event),
      .drain_busy_i    (drain_busy),
      .pipe_idle_i     (pipe_idle),
      .flush_snp_req_o (flush_snp_req),
      .flush_snp_sent_i(flush_snp_sent),
      .flush_done_i    (flush_done),
      .flush_timeout_i (flush_timeout),
      .fence_req_i     (fence_req),
      .fenced_o        (fenced),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .clear_req_o     (clear_req),
      .sf_busy_i       (sf_busy),
      .purge_busy_i    (purge_busy),
      .purge_restart_o (purge_restart)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Environment: trackers, pipeline, snoop engine, cores, filter and purge
  int         tracker_life     [       $];
  int         pipe_age         [       $];
  int         snoop_delay      [NumCores];
  int         done_delay       [NumCores];
  bit         snoop_sent       [NumCores];
  bit         done_sent        [NumCores];
  int         sf_clear_left;
  bit         purge_running;

  // Knobs
  string      test_name;
  int         p_pipe;
  int         p_tracker;
  int         max_life;
  int         max_snoop_delay;
  int         max_done_delay;
  int         clear_cycles;
  bit         grants_in_settle;
  int         p_fence;
  core_mask_t fence_next;

  // Reference model of the sequence
  phase_e     model_phase;
  core_mask_t model_snp_req;
  core_mask_t model_done;
  bit         model_purge_seen;
  bit         model_event;
  bit         model_restart;
  int         model_elapsed;
  core_mask_t model_fenced;
  int         model_records    [NumCores];
  core_mask_t model_pending;
  bit         model_err_valid;
  core_idx_t  model_err_port;
  int         records_seen     [NumCores];
  int         fences;

  // Statistics
  longint     cycle;
  int         errors;
  int         sequences;
  int         restarts;
  int         snoops_sent      [NumCores];
  int         dones_sent       [NumCores];
  int         clears;

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
  endtask

  function automatic bit model_active();
    return model_phase != PhaseIdle;
  endfunction

  function automatic bit model_clear();
    return model_phase == PhaseSettle && !drain_busy && pipe_idle;
  endfunction

  // Compare every output with the model
  task automatic check_outputs();
    if (rcv_active !== model_active()) begin
      fail($sformatf(
           "rcv_active %b, expected %b in %s", rcv_active, model_active(), model_phase.name()));
    end
    if (rcv_event !== model_event)
      fail($sformatf("rcv_event %b, expected %b", rcv_event, model_event));
    if (flush_snp_req !== model_snp_req) begin
      fail($sformatf("flush_snp_req %b, expected %b", flush_snp_req, model_snp_req));
    end
    if (clear_req !== model_clear()) begin
      fail($sformatf(
           "clear_req %b, expected %b in %s (drain %b, pipe idle %b)",
           clear_req,
           model_clear(),
           model_phase.name(),
           drain_busy,
           pipe_idle
           ));
    end
    if (purge_restart !== model_restart) begin
      fail($sformatf("purge_restart %b, expected %b", purge_restart, model_restart));
    end
    if (fenced !== model_fenced) fail($sformatf("fenced %b, expected %b", fenced, model_fenced));
    if (err_valid !== model_err_valid || (err_valid && err.port != port_idx_t'(model_err_port))) begin
      fail($sformatf(
           "fence record valid %b port %0d, expected %b port %0d",
           err_valid,
           err.port,
           model_err_valid,
           model_err_port
           ));
    end
    if (err_valid) begin
      if (err.cls != ErrSnpTimeout || err.addr != '0 || err.keyid != '0 || err.port >= NumCores) begin
        fail($sformatf(
             "fence record class %0d addr %h key ID %0d port %0d",
             err.cls,
             err.addr,
             err.keyid,
             err.port
             ));
      end else begin
        records_seen[err.port]++;
        if (records_seen[err.port] > model_records[err.port]) begin
          fail($sformatf("fence record of core %0d before its fence", err.port));
        end
      end
    end
  endtask

  // Advance the model by one cycle of the inputs now driven
  task automatic update_model();
    phase_e     next_phase;
    core_mask_t next_snp_req;
    core_mask_t next_done;
    bit         next_seen;
    bit         next_restart;

    core_mask_t expired;
    core_mask_t fresh;

    next_phase   = model_phase;
    next_snp_req = model_snp_req & ~flush_snp_sent;
    next_done    = model_done;
    expired      = '0;
    fresh        = fence_req & ~model_fenced;
    next_seen    = model_purge_seen || purge_busy;
    next_restart = 1'b0;
    case (model_phase)
      PhaseIdle: begin
        next_seen = rcv_start && purge_busy;
        if (rcv_start) next_phase = PhaseDrain;
      end
      PhaseDrain: begin
        if (!drain_busy) begin
          next_phase    = PhaseFlush;
          next_snp_req  = ~(model_fenced | fresh);
          next_done     = model_fenced | fresh;
          model_elapsed = 0;
        end
      end
      PhaseFlush: begin
        // A core has FLUSH_TIMEOUT cycles after the one in which its
        // SnpFlushAll was asked for
        if (flush_timeout != 0 && model_elapsed == int'(flush_timeout)) begin
          expired = ~(model_done | flush_done) & ~model_fenced;
        end
        fresh = fresh | expired;
        model_elapsed++;
        next_done = model_done | flush_done | fresh;
        if (model_done == '1) next_phase = PhaseSettle;
      end
      PhaseSettle: begin
        if (model_clear()) next_phase = PhaseClear;
      end
      PhaseClear: begin
        if (!sf_busy) begin
          next_phase   = PhaseIdle;
          next_restart = model_purge_seen;
        end
      end
      default: fail("model phase");
    endcase
    if (model_phase != PhaseDrain || drain_busy) next_snp_req = next_snp_req & ~fresh;
    model_event      = model_phase == PhaseIdle && rcv_start;
    model_phase      = next_phase;
    model_snp_req    = next_snp_req;
    model_done       = next_done;
    model_purge_seen = next_seen;
    model_restart    = next_restart;
    model_fenced     = model_fenced | fresh;

    // Records go out one per cycle, lowest core first, from the second cycle after the fence
    model_err_valid  = model_pending != '0;
    model_err_port   = '0;
    for (int c = NumCores - 1; c >= 0; c--) if (model_pending[c]) model_err_port = core_idx_t'(c);
    if (model_err_valid) model_pending[model_err_port] = 1'b0;
    model_pending = model_pending | fresh;
    for (int c = 0; c < NumCores; c++) begin
      if (fresh[c]) begin
        model_records[c]++;
        fences++;
      end
    end
  endtask

  task automatic reset_model();
    model_phase      = PhaseIdle;
    model_snp_req    = '0;
    model_done       = '0;
    model_purge_seen = 1'b0;
    model_event      = 1'b0;
    model_restart    = 1'b0;
    model_elapsed    = 0;
    model_fenced     = '0;
    model_pending    = '0;
    model_err_valid  = 1'b0;
    model_err_port   = '0;
    for (int c = 0; c < NumCores; c++) begin
      model_records[c] = 0;
      records_seen[c]  = 0;
    end
  endtask

  task automatic reset_environment();
    tracker_life.delete();
    pipe_age.delete();
    for (int c = 0; c < NumCores; c++) begin
      snoop_delay[c] = 0;
      done_delay[c]  = 0;
      snoop_sent[c]  = 1'b0;
      done_sent[c]   = 1'b0;
    end
    sf_clear_left  = 0;
    purge_running  = 1'b0;
    rcv_start      = 1'b0;
    drain_busy     = 1'b0;
    pipe_idle      = 1'b1;
    flush_snp_sent = '0;
    flush_done     = '0;
    sf_busy        = 1'b0;
    purge_busy     = 1'b0;
    flush_timeout  = '0;
    fence_req      = '0;
    fence_next     = '0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    reset_environment();
    reset_model();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Add trackers that stay busy for a while
  task automatic add_trackers(int count);
    repeat (count) tracker_life.push_back(1 + $urandom_range(max_life));
  endtask

  // One cycle of the environment. The filter's busy output includes the
  // clear request, which holds stage A in that cycle.
  task automatic env_cycle(bit start_now);
    bit clear_now;

    @(posedge clk);
    #1;
    cycle++;

    // Level inputs of this cycle from the environment's state
    drain_busy = tracker_life.size() != 0;
    pipe_idle = pipe_age.size() == 0;
    purge_busy = purge_running;
    rcv_start = start_now;
    flush_done = '0;
    flush_snp_sent = '0;
    fence_req = fence_next;
    fence_next = '0;
    if (p_fence != 0 && $urandom_range(9999) < p_fence) begin
      fence_req[$urandom_range(NumCores-1)] = 1'b1;
    end

    // Snoop engine: send a requested SnpFlushAll after its delay
    for (int c = 0; c < NumCores; c++) begin
      if (flush_snp_req[c] && !snoop_sent[c]) begin
        if (snoop_delay[c] == 0) begin
          flush_snp_sent[c] = 1'b1;
          snoop_sent[c] = 1'b1;
          snoops_sent[c]++;
          done_delay[c] = $urandom_range(max_done_delay);
        end else begin
          snoop_delay[c]--;
        end
      end
    end

    // Cores: WriteBacks busy trackers, then FlushDone
    for (int c = 0; c < NumCores; c++) begin
      // The snoop engine drops a fenced core's FlushDone
      if (snoop_sent[c] && !done_sent[c] && !flush_snp_sent[c] && !model_fenced[c]) begin
        if (done_delay[c] == 0) begin
          flush_done[c] = 1'b1;
          done_sent[c]  = 1'b1;
          dones_sent[c]++;
        end else begin
          done_delay[c]--;
          if ($urandom_range(99) < 20) add_trackers(1);
        end
      end
    end

    sf_busy = sf_clear_left != 0;
    #1;
    clear_now = clear_req;
    if (clear_now) sf_busy = 1'b1;
    #1;
    check_outputs();
    if (purge_restart) restarts++;
    update_model();

    // Filter clear runs from the cycle after the request
    if (clear_now) begin
      if (sf_clear_left != 0) fail("clear requested while the filter is busy");
      if (!pipe_idle || drain_busy) fail("clear requested while work is in flight");
      for (int c = 0; c < NumCores; c++) begin
        if (!done_sent[c] && !model_fenced[c]) begin
          fail($sformatf("clear before the FlushDone of core %0d", c));
        end
      end
      sf_clear_left = clear_cycles;
      clears++;
    end else if (sf_clear_left != 0) begin
      sf_clear_left--;
    end

    // Trackers retire
    for (int i = tracker_life.size() - 1; i >= 0; i--) begin
      tracker_life[i]--;
      if (tracker_life[i] == 0) tracker_life.delete(i);
    end

    // Pipeline: operations move through R to D, and stage A enters while
    // the filter is not busy. In flush mode new trackers come only from
    // WriteBacks and Evicts, which this environment adds above.
    for (int i = pipe_age.size() - 1; i >= 0; i--) begin
      pipe_age[i]++;
      if (pipe_age[i] == PipeDepth) begin
        pipe_age.delete(i);
        if (!rcv_active && $urandom_range(99) < p_tracker) add_trackers(1);
      end
    end
    if (!sf_busy && $urandom_range(
            99
        ) < p_pipe && (model_phase != PhaseSettle || grants_in_settle)) begin
      pipe_age.push_back(0);
    end
  endtask

  // Wait for the end of a sequence, with traffic and no new start
  task automatic run_to_end(int limit);
    int count;
    count = 0;
    while ((rcv_active || model_active()) && count < limit) begin
      env_cycle(1'b0);
      count++;
    end
    if (count >= limit) fail($sformatf("sequence not ended after %0d cycles", limit));
    env_cycle(1'b0);
  endtask

  // Start one sequence and check what each core saw
  task automatic one_sequence(int trackers, bit purge);
    int sent_before[NumCores];
    int done_before[NumCores];
    int clears_before;
    core_mask_t fenced_before;

    fenced_before = model_fenced;
    for (int c = 0; c < NumCores; c++) begin
      sent_before[c] = snoops_sent[c];
      done_before[c] = dones_sent[c];
      snoop_sent[c]  = 1'b0;
      done_sent[c]   = 1'b0;
      snoop_delay[c] = $urandom_range(max_snoop_delay);
    end
    clears_before = clears;
    add_trackers(trackers);
    purge_running = purge;
    env_cycle(1'b1);
    sequences++;
    run_to_end(200000);
    purge_running = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      if (fenced_before[c] || model_fenced[c]) begin
        // A core fenced on request may have sent its FlushDone before the fence
        if ((dones_sent[c] != done_before[c] &&
             (fenced_before[c] || p_fence == 0 || dones_sent[c] > done_before[c] + 1)) ||
            snoops_sent[c] > sent_before[c] + 1 ||
            (fenced_before[c] && snoops_sent[c] != sent_before[c])) begin
          fail($sformatf(
               "fenced core %0d saw %0d SnpFlushAll and sent %0d FlushDone",
               c,
               snoops_sent[c] - sent_before[c],
               dones_sent[c] - done_before[c]
               ));
        end
      end else if (snoops_sent[c] != sent_before[c] + 1 || dones_sent[c] != done_before[c] + 1) begin
        fail($sformatf(
             "core %0d saw %0d SnpFlushAll and sent %0d FlushDone",
             c,
             snoops_sent[c] - sent_before[c],
             dones_sent[c] - done_before[c]
             ));
      end
    end
    if (clears != clears_before + 1) fail($sformatf("%0d clears", clears - clears_before));
  endtask

  task automatic idle(int count);
    repeat (count) env_cycle(1'b0);
  endtask

  // Each phase in turn with fixed delays
  task automatic test_directed();
    $display("directed: sequence with no work in flight");
    max_life = 1;
    max_snoop_delay = 0;
    max_done_delay = 0;
    p_pipe = 0;
    p_tracker = 0;
    one_sequence(0, 0);

    $display("directed: trackers busy at the start, no SnpFlushAll before they drain");
    max_life = 60;
    one_sequence(10, 0);

    $display("directed: FlushDone in a different order from the snoops");
    max_snoop_delay = 30;
    max_done_delay  = 80;
    one_sequence(3, 0);

    $display("directed: interrupted purge restarts at the end");
    one_sequence(5, 1);
    if (restarts != 1) fail("purge_restart expected once");

    $display("directed: granted requests keep the pipeline busy before the clear");
    p_pipe = 60;
    grants_in_settle = 1'b1;
    one_sequence(5, 0);
    grants_in_settle = 1'b0;
    idle(10);
  endtask

  // Many sequences with random traffic, delays and purges
  task automatic test_random();
    int rounds;
    rounds = 200;
    $display("random: %0d sequences", rounds);
    for (int r = 0; r < rounds; r++) begin
      p_pipe           = $urandom_range(80);
      p_tracker        = $urandom_range(50);
      max_life         = 1 + $urandom_range(200);
      max_snoop_delay  = $urandom_range(40);
      max_done_delay   = $urandom_range(300);
      clear_cycles     = 1 + $urandom_range(600);
      grants_in_settle = $urandom_range(1);
      idle($urandom_range(50));
      one_sequence($urandom_range(30), $urandom_range(1));
      if (r % 50 == 49) $display("  %0d sequences, %0d purge restarts", r + 1, restarts);
      if (errors > 10) break;
    end
    if (restarts == 0) fail("no purge restart seen");
  endtask

  // Wait until every fence record has come out
  task automatic check_records();
    idle(NumCores + 2);
    for (int c = 0; c < NumCores; c++) begin
      if (records_seen[c] != model_records[c]) begin
        fail($sformatf(
             "core %0d: %0d fence records, expected %0d", c, records_seen[c], model_records[c]));
      end
    end
  endtask

  // FlushDone timeouts: a core that never answers and one whose SnpFlushAll
  // never leaves for want of a credit are fenced, and the sequence goes on
  task automatic test_fence();
    $display("fence: core 1 never sends FlushDone, core 3 never gets its SnpFlushAll");
    max_life        = 20;
    max_snoop_delay = 0;
    max_done_delay  = 20;
    p_pipe          = 20;
    p_tracker       = 0;
    flush_timeout   = 24'd200;
    for (int c = 0; c < NumCores; c++) begin
      snoop_sent[c] = 1'b0;
      done_sent[c]  = 1'b0;
    end
    add_trackers(3);
    env_cycle(1'b1);
    sequences++;
    snoop_delay[3] = 1000000;
    while (!snoop_sent[1] && model_active()) env_cycle(1'b0);
    done_delay[1] = 1000000;
    run_to_end(5000);
    check_records();
    if (model_fenced != 4'b1010) fail($sformatf("fenced %b, expected 1010", model_fenced));
    if (clears != 1) fail("the sequence did not end with a clear");

    $display("fence: the next sequence asks only cores 0 and 2, a FlushDone at the limit counts");
    for (int c = 0; c < NumCores; c++) snoop_delay[c] = 0;
    max_done_delay = 0;
    one_sequence(2, 0);
    if (model_fenced != 4'b1010) fail("a fence changed in the second sequence");

    $display("fence: timeout 0 waits for ever");
    flush_timeout  = '0;
    max_done_delay = 3000;
    one_sequence(0, 0);
    check_records();
    if (fences != 2) fail($sformatf("%0d fences, expected 2", fences));
  endtask

  // Random FlushDone delays around the timeout
  task automatic test_fence_random();
    int rounds;
    rounds = 150;
    $display("fence_random: %0d sequences with FlushDone near the timeout", rounds);
    for (int r = 0; r < rounds; r++) begin
      p_pipe          = $urandom_range(60);
      p_tracker       = $urandom_range(30);
      max_life        = 1 + $urandom_range(100);
      max_snoop_delay = $urandom_range(40);
      max_done_delay  = $urandom_range(400);
      clear_cycles    = 1 + $urandom_range(100);
      flush_timeout   = 24'(1 + $urandom_range(500));
      idle($urandom_range(20));
      one_sequence($urandom_range(10), 0);
      if (model_fenced == '1) begin
        check_records();
        $display("fence_random: every core fenced after %0d sequences, reset", r + 1);
        reset_all();
      end
      if (errors > 10) break;
    end
    check_records();
    $display("fence_random: cores fenced %b after %0d fences", model_fenced, fences);
    if (fences == 0) fail("no fence seen");
  endtask

  // One cycle of the environment with a fence request from another unit
  task automatic request_fence(core_mask_t cores);
    fence_next = cores;
    env_cycle(1'b0);
  endtask

  // Fence requests from other units, outside and inside a sequence
  task automatic test_fence_request();
    $display("fence_request: core 2 fenced outside a sequence");
    max_life        = 20;
    max_snoop_delay = 0;
    max_done_delay  = 20;
    p_pipe          = 20;
    p_tracker       = 0;
    flush_timeout   = '0;
    request_fence(4'b0100);
    idle(2);
    check_records();
    if (fenced != 4'b0100) fail($sformatf("fenced %b, expected 0100", fenced));

    $display("fence_request: cores 0 and 3 in one cycle, core 2 again, records lowest first");
    request_fence(4'b1101);
    check_records();
    if (fenced != 4'b1101) fail($sformatf("fenced %b, expected 1101", fenced));
    expect_fences(3);

    $display("fence_request: core 1 fenced while the sequence waits for its FlushDone");
    for (int c = 0; c < NumCores; c++) begin
      snoop_sent[c] = 1'b0;
      done_sent[c]  = 1'b0;
    end
    add_trackers(2);
    env_cycle(1'b1);
    sequences++;
    while (!snoop_sent[1] && model_active()) env_cycle(1'b0);
    done_delay[1] = 1000000;
    idle(5);
    request_fence(4'b0010);
    run_to_end(5000);
    check_records();
    if (fenced != 4'b1111) fail($sformatf("fenced %b, expected 1111", fenced));
    if (clears != 1) fail("the sequence did not end with a clear");
    expect_fences(4);

    $display("fence_request: core 0 fenced in the cycle the SnpFlushAlls are asked for");
    reset_all();
    begin
      int sent_before;
      sent_before = snoops_sent[0];
      for (int c = 0; c < NumCores; c++) begin
        snoop_sent[c] = 1'b0;
        done_sent[c]  = 1'b0;
      end
      max_life = 3;
      p_pipe   = 0;
      add_trackers(1);
      env_cycle(1'b1);
      sequences++;
      while (model_phase == PhaseDrain && tracker_life.size() != 0) env_cycle(1'b0);
      if (model_phase != PhaseDrain) fail("the drain ended before the fence (test set-up)");
      request_fence(4'b0001);
      if (model_phase != PhaseFlush) fail("the fence did not meet the start of the flush");
      run_to_end(5000);
      check_records();
      if (snoops_sent[0] != sent_before) fail("a core fenced as the flush began got SnpFlushAll");
      if (fenced != 4'b0001) fail($sformatf("fenced %b, expected 0001", fenced));
      expect_fences(5);
    end
  endtask

  task automatic expect_fences(int count);
    if (fences != count) fail($sformatf("%0d fences, expected %0d", fences, count));
  endtask

  // Random fence requests in every phase, with FlushDone timeouts
  task automatic test_fence_request_random();
    int rounds;
    rounds = 150;
    $display("fence_request_random: %0d sequences with fence requests", rounds);
    for (int r = 0; r < rounds; r++) begin
      p_pipe          = $urandom_range(60);
      p_tracker       = $urandom_range(30);
      max_life        = 1 + $urandom_range(100);
      max_snoop_delay = $urandom_range(40);
      max_done_delay  = $urandom_range(400);
      clear_cycles    = 1 + $urandom_range(100);
      flush_timeout   = 24'(1 + $urandom_range(500));
      p_fence         = 1 + $urandom_range(30);
      idle($urandom_range(20));
      one_sequence($urandom_range(10), 0);
      if (model_fenced == '1) begin
        p_fence = 0;
        check_records();
        reset_all();
      end
      if (errors > 10) break;
    end
    p_fence = 0;
    check_records();
    $display("fence_request_random: %0d fences", fences);
    if (fences == 0) fail("no fence seen");
  endtask

  // Reset in every phase, then a start in the first cycle after reset
  task automatic test_reset();
    for (int phase = PhaseDrain; phase <= PhaseClear; phase++) begin
      phase_e target;
      target = phase_e'(phase);
      $display("reset: in phase %s", target.name());
      for (int c = 0; c < NumCores; c++) begin
        snoop_sent[c]  = 1'b0;
        done_sent[c]   = 1'b0;
        snoop_delay[c] = 5;
      end
      max_life = 40;
      max_done_delay = 30;
      add_trackers(4);
      purge_running = 1'b1;
      env_cycle(1'b1);
      while (model_phase != target) env_cycle(1'b0);
      idle(2);
      @(posedge clk);
      #1 rst_n = 1'b0;
      #1;
      if (rcv_active || flush_snp_req != '0 || clear_req || purge_restart || rcv_event) begin
        fail("outputs not idle in reset");
      end
      reset_environment();
      reset_model();
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;
      for (int c = 0; c < NumCores; c++) snoop_delay[c] = 2;
      one_sequence(2, 0);
      if (purge_restart) fail("purge restart after a reset");
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    sequences = 0;
    restarts = 0;
    clears = 0;
    fences = 0;
    for (int c = 0; c < NumCores; c++) begin
      snoops_sent[c] = 0;
      dones_sent[c]  = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    p_pipe = 30;
    p_tracker = 20;
    max_life = 50;
    max_snoop_delay = 10;
    max_done_delay = 100;
    clear_cycles = SfClearCycles;
    grants_in_settle = 1'b0;
    p_fence = 0;
    reset_all();
    case (test_name)
      "directed": test_directed();
      "random": test_random();
      "reset": test_reset();
      "fence": test_fence();
      "fence_random": test_fence_random();
      "fence_request": test_fence_request();
      "fence_request_random": test_fence_request_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%0d sequences, %0d clears, %0d purge restarts", sequences, clears, restarts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $error("watchdog");
    $finish;
  end

endmodule
