// Tracker supply testbench

module nhn_trk_supply_tb;
  import nhn_pkg::*;

  localparam int unsigned MaxRetried = 16;
  localparam int unsigned RetryQueueDepth = NumPorts * MaxRetried;
  localparam int unsigned WatchdogCycles = 400000;

  logic                   clk;
  logic                   rst_n;
  trk_mask_t              trk_release;
  trk_mask_t              seq_release;
  logic                   a_new_avail;
  trk_idx_t               a_trk_idx;
  logic                   a_take;
  logic                   a_take_granted;
  port_idx_t              a_take_port;
  logic                   d_rsv_avail;
  trk_idx_t               d_rsv_idx;
  logic                   d_take_rsv;
  port_mask_t             new_ok;
  port_mask_t             grant_ok;
  port_mask_t             retry;
  port_mask_t             wb_wait;
  port_mask_t             credit_grant;
  logic                   seq_active;
  logic                   seq_avail;
  trk_idx_t               seq_idx;
  logic                   seq_take;
  logic                   flush_mode;
  logic       [TrkIdxW:0] free_count;

  nhn_trk_supply u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .trk_release_i   (trk_release),
      .seq_release_i   (seq_release),
      .a_new_avail_o   (a_new_avail),
      .a_trk_idx_o     (a_trk_idx),
      .a_take_i        (a_take),
      .a_take_granted_i(a_take_granted),
      .a_take_port_i   (a_take_port),
      .d_rsv_avail_o   (d_rsv_avail),
      .d_rsv_idx_o     (d_rsv_idx),
      .d_take_rsv_i    (d_take_rsv),
      .new_ok_o        (new_ok),
      .grant_ok_o      (grant_ok),
      .retry_i         (retry),
      .wb_wait_i       (wb_wait),
      .credit_grant_o  (credit_grant),
      .seq_active_i    (seq_active),
      .seq_avail_o     (seq_avail),
      .seq_idx_o       (seq_idx),
      .seq_take_i      (seq_take),
      .flush_mode_i    (flush_mode),
      .free_count_o    (free_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model of the supply
  typedef struct {
    int port;
    int ticket;
    longint cycle;
    int ahead;
    longint grants_at_push;
  } retry_entry_t;

  bit           model_busy          [NumTrackers];
  bit           model_seq_holds     [NumTrackers];
  bit           model_seq_returning [NumTrackers];
  int           model_seq_held;
  int           model_grants        [   NumPorts];
  int           model_grant_total;
  retry_entry_t model_queue         [          $];
  port_mask_t   model_credit_grant;
  longint       model_grants_issued;
  int           model_tickets;

  // Environment state
  int           life                [NumTrackers];
  int           seq_life            [NumTrackers];
  int           port_queue          [   NumPorts] [$];
  int           waiting_grant       [   NumPorts];
  int           ungranted_queued    [   NumPorts];

  // Knobs
  string        test_name;
  bit           seq_next;
  bit           seq_take_next;
  trk_mask_t    seq_release_next;
  bit           flush_next;
  port_mask_t   wb_next;
  int           p_new;
  int           p_wb;
  bit           bursty;
  int           p_ready;
  int           p_victim;
  int           p_seq_take;
  int           seq_period;
  int           max_life;
  int           cycles;

  // Statistics
  longint       cycle;
  longint       retries_seen;
  longint       grants_seen;
  longint       takes_new;
  longint       takes_granted;
  longint       takes_victim;
  longint       takes_seq;
  longint       takes_seq_reserve;
  int           max_seq_held;
  longint       takes_wb;
  longint       max_wait_cycles;
  int           max_ahead;
  int           max_queue;
  int           min_spare;
  int           victim_wait;
  int           max_victim_wait;
  int           errors;

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
  endtask

  function automatic int model_free();
    int count;
    count = 0;
    for (int t = 0; t < NumTrackers; t++) if (!model_busy[t]) count++;
    return count;
  endfunction

  function automatic int model_lowest_free();
    for (int t = 0; t < NumTrackers; t++) if (!model_busy[t]) return t;
    return -1;
  endfunction

  function automatic int model_highest_free();
    for (int t = NumTrackers - 1; t >= 0; t--) if (!model_busy[t]) return t;
    return -1;
  endfunction

  function automatic int model_second_highest_free();
    bit seen;
    seen = 1'b0;
    for (int t = NumTrackers - 1; t >= 0; t--) begin
      if (!model_busy[t]) begin
        if (seen) return t;
        seen = 1'b1;
      end
    end
    return -1;
  endfunction

  // What the sequencer still lacks of its share while a page is re-encrypted
  function automatic int model_seq_want();
    return seq_active && model_seq_held < SequencerReserve ? SequencerReserve - model_seq_held : 0;
  endfunction

  function automatic int model_limit();
    return InternalReserve + model_seq_want() + model_grant_total;
  endfunction

  // Beyond the reserve and the grants, or one reserve tracker while it holds none
  function automatic bit model_seq_avail();
    if (model_seq_want() == 0) return 1'b0;
    if (model_free() > InternalReserve + model_grant_total) return 1'b1;
    return model_seq_held == 0 && model_free() > model_grant_total + 1;
  endfunction

  // A waiting WriteBack or Evict passes the retry queue and flush mode, and holds grants
  function automatic bit model_new_ok_port(int p);
    return model_free() > model_limit() && ((model_queue.size() == 0 && !flush_mode) || wb_wait[p]);
  endfunction

  function automatic bit model_new_ok();
    return model_free() > model_limit() &&
        ((model_queue.size() == 0 && !flush_mode) || wb_wait != '0);
  endfunction

  function automatic bit model_grant_now();
    return model_queue.size() != 0 && !flush_mode &&
        model_free() > model_limit() + (wb_wait != '0 ? 1 : 0);
  endfunction

  // Compare every output with the model
  task automatic check_outputs();
    int free_now;
    free_now = model_free();
    if (free_count !== (TrkIdxW + 1)'(free_now)) begin
      fail($sformatf("free_count %0d, expected %0d", free_count, free_now));
    end
    if (free_now > 0 && a_trk_idx !== trk_idx_t'(model_lowest_free())) begin
      fail($sformatf("a_trk_idx %0d, expected lowest free %0d", a_trk_idx, model_lowest_free()));
    end
    if (free_now > 0 && d_rsv_idx !== trk_idx_t'(model_highest_free())) begin
      fail($sformatf("d_rsv_idx %0d, expected highest free %0d", d_rsv_idx, model_highest_free()));
    end
    if (a_new_avail !== model_new_ok()) begin
      fail($sformatf(
           "a_new_avail %b, expected %b (free %0d, grants %0d, queue %0d)",
           a_new_avail,
           model_new_ok(),
           free_now,
           model_grant_total,
           model_queue.size()
           ));
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (new_ok[p] !== model_new_ok_port(p)) begin
        fail($sformatf(
             "new_ok[%0d] %b, expected %b (wb_wait %b)", p, new_ok[p], model_new_ok_port(p), wb_wait
             ));
      end
    end
    if (d_rsv_avail !== (free_now > model_grant_total)) begin
      fail($sformatf(
           "d_rsv_avail %b, free %0d, grants %0d", d_rsv_avail, free_now, model_grant_total));
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (grant_ok[p] !== (model_grants[p] > 0)) begin
        fail($sformatf("grant_ok[%0d] %b, model grants %0d", p, grant_ok[p], model_grants[p]));
      end
    end
    if (credit_grant !== model_credit_grant) begin
      fail($sformatf("credit_grant %b, expected %b", credit_grant, model_credit_grant));
    end
    if (seq_avail !== model_seq_avail()) begin
      fail($sformatf(
           "seq_avail %b, expected %b (free %0d, held %0d, grants %0d)",
           seq_avail,
           model_seq_avail(),
           free_now,
           model_seq_held,
           model_grant_total
           ));
    end
    if (free_now > 1 && seq_idx !== trk_idx_t'(model_second_highest_free())) begin
      fail($sformatf("seq_idx %0d, expected %0d", seq_idx, model_second_highest_free()));
    end
    if (flush_mode && credit_grant != '0 && model_credit_grant == '0) begin
      fail("grant in flush mode");
    end
  endtask

  // Advance the model by one cycle of the inputs now driven
  task automatic update_model();
    port_mask_t next_grant;
    int         a_index;
    int         d_index;
    int         s_index;

    // Grant the queue head
    next_grant = '0;
    if (model_grant_now()) begin
      retry_entry_t entry;
      entry = model_queue.pop_front();
      if (model_grants_issued - entry.grants_at_push != longint'(entry.ahead)) begin
        fail($sformatf(
             "port %0d retry %0d granted after %0d grants with %0d ahead",
             entry.port,
             entry.ticket,
             model_grants_issued - entry.grants_at_push,
             entry.ahead
             ));
      end
      if (cycle - entry.cycle > max_wait_cycles) max_wait_cycles = cycle - entry.cycle;
      model_grants[entry.port]++;
      model_grant_total++;
      model_grants_issued++;
      next_grant[entry.port] = 1'b1;
    end

    // Takes
    a_index = model_lowest_free();
    d_index = model_highest_free();
    s_index = model_second_highest_free();
    if (seq_take) begin
      if (!model_seq_avail()) fail("sequencer take without an offer");
      if (model_free() <= InternalReserve + model_grant_total) takes_seq_reserve++;
      model_busy[s_index] = 1'b1;
      model_seq_holds[s_index] = 1'b1;
      model_seq_held++;
      if (model_seq_held > SequencerReserve) fail("sequencer holds more than its share");
      if (model_seq_held > max_seq_held) max_seq_held = model_seq_held;
    end
    if (a_take) begin
      model_busy[a_index] = 1'b1;
      if (a_take_granted) begin
        model_grants[a_take_port]--;
        model_grant_total--;
      end
    end
    if (d_take_rsv) model_busy[d_index] = 1'b1;

    // Releases. A tracker the sequencer gives back returns to the pool one
    // cycle later.
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_release[t]) model_busy[t] = 1'b0;
      if (model_seq_returning[t]) begin
        model_busy[t] = 1'b0;
        model_seq_held--;
      end
      model_seq_returning[t] = seq_release[t];
      if (seq_release[t]) begin
        if (!model_seq_holds[t]) fail($sformatf("sequencer releases tracker %0d it lacks", t));
        model_seq_holds[t] = 1'b0;
      end
    end

    // Retries in port order
    for (int p = 0; p < NumPorts; p++) begin
      if (retry[p]) begin
        retry_entry_t entry;
        entry.port = p;
        entry.ticket = model_tickets++;
        entry.cycle = cycle;
        entry.ahead = model_queue.size();
        entry.grants_at_push = model_grants_issued;
        if (entry.ahead > max_ahead) max_ahead = entry.ahead;
        model_queue.push_back(entry);
      end
    end
    if (model_queue.size() > RetryQueueDepth) fail("retry queue beyond its depth");
    if (model_queue.size() > max_queue) max_queue = model_queue.size();
    model_credit_grant = next_grant;
  endtask

  task automatic reset_all();
    rst_n            = 1'b0;
    trk_release      = '0;
    seq_release      = '0;
    seq_take         = 1'b0;
    a_take           = 1'b0;
    a_take_granted   = 1'b0;
    a_take_port      = '0;
    d_take_rsv       = 1'b0;
    retry            = '0;
    wb_wait          = '0;
    seq_active       = 1'b0;
    flush_mode       = 1'b0;
    seq_next         = 1'b0;
    seq_take_next    = 1'b0;
    seq_release_next = '0;
    flush_next       = 1'b0;
    wb_next          = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      model_busy[t] = 1'b0;
      model_seq_holds[t] = 1'b0;
      model_seq_returning[t] = 1'b0;
      life[t] = 0;
      seq_life[t] = 0;
    end
    model_seq_held = 0;
    for (int p = 0; p < NumPorts; p++) begin
      model_grants[p] = 0;
      port_queue[p].delete();
      waiting_grant[p] = 0;
      ungranted_queued[p] = 0;
    end
    model_grant_total = 0;
    model_queue.delete();
    model_credit_grant = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Directed cycle: drive the given inputs, check, and step the model
  task automatic step(trk_mask_t release_mask, bit take, bit take_granted, int take_port,
                      bit take_victim, port_mask_t retry_mask);
    @(posedge clk);
    #1;
    cycle++;
    seq_active = seq_next;
    flush_mode = flush_next;
    wb_wait    = wb_next;
    #1;
    check_outputs();
    trk_release    = release_mask;
    a_take         = take;
    a_take_granted = take_granted;
    a_take_port    = port_idx_t'(take_port);
    d_take_rsv     = take_victim;
    retry          = retry_mask;
    seq_take       = seq_take_next;
    seq_release    = seq_release_next;
    #1;
    update_model();
    seq_take_next    = 1'b0;
    seq_release_next = '0;
  endtask

  // Directed cycle of the sequencer alone
  task automatic seq_step(bit take, trk_mask_t release_mask);
    seq_take_next    = take;
    seq_release_next = release_mask;
    step('0, 0, 0, 0, 0, '0);
  endtask

  function automatic trk_mask_t model_seq_mask();
    trk_mask_t mask;
    for (int t = 0; t < NumTrackers; t++) mask[t] = model_seq_holds[t];
    return mask;
  endfunction

  task automatic idle(int count);
    repeat (count) step('0, 0, 0, 0, 0, '0);
  endtask

  // Take every tracker: port requests down to the reserve, then victims
  task automatic fill_pool();
    while (model_new_ok()) step('0, 1, 0, 0, 0, '0);
    while (model_free() > model_grant_total) step('0, 0, 0, 0, 1, '0);
  endtask

  task automatic expect_true(bit condition, string msg);
    if (!condition) fail(msg);
  endtask

  // Random environment: agents, stage A, stage D and tracker lifetimes
  task automatic random_cycle();
    trk_mask_t  release_mask;
    port_mask_t retry_mask;
    port_mask_t offered;
    bit         offer_granted[NumPorts];
    int         pick;
    int         count;

    @(posedge clk);
    #1;
    cycle++;
    if (seq_period != 0 && cycle % seq_period == 0) seq_next = !seq_next;
    seq_active = seq_next;
    flush_mode = flush_next;

    // Agents see CreditGrant and send one retried request again
    for (int p = 0; p < NumPorts; p++) begin
      if (credit_grant[p]) begin
        grants_seen++;
        if (waiting_grant[p] == 0) fail($sformatf("port %0d granted without a retry", p));
        waiting_grant[p]--;
        port_queue[p].push_back(1);
      end
    end

    // Agents issue new requests within the retried-request limit
    for (int p = 0; p < NumPorts; p++) begin
      if ($urandom_range(
              99
          ) < p_new && waiting_grant[p] + ungranted_queued[p] < MaxRetried &&
              port_queue[p].size() < 4) begin
        if ($urandom_range(99) < p_wb) begin
          port_queue[p].push_back(2);
        end else begin
          port_queue[p].push_back(0);
          ungranted_queued[p]++;
        end
      end
    end

    // Ports tell which heads are a WriteBack or Evict
    for (int p = 0; p < NumPorts; p++) begin
      wb_wait[p] = port_queue[p].size() != 0 && port_queue[p][0] == 2;
    end
    #1;
    check_outputs();

    // Ports offer their heads or answer Retry
    retry_mask = '0;
    offered    = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (port_queue[p].size() != 0) begin
        bit granted;
        granted = port_queue[p][0] == 1 && grant_ok[p];
        if (port_queue[p][0] == 1 && !grant_ok[p])
          fail($sformatf("port %0d resend without grant", p));
        if (granted || new_ok[p]) begin
          offered[p] = 1'b1;
          offer_granted[p] = granted;
        end else if (port_queue[p][0] == 2) begin
          // A WriteBack or Evict waits at the head
        end else begin
          retry_mask[p] = 1'b1;
          void'(port_queue[p].pop_front());
          ungranted_queued[p]--;
          waiting_grant[p]++;
          retries_seen++;
        end
      end
    end

    // Stage A takes one offered request
    a_take = 1'b0;
    a_take_granted = 1'b0;
    a_take_port = '0;
    if (offered != '0 && $urandom_range(99) < p_ready) begin
      count = $countones(offered);
      pick  = $urandom_range(count - 1);
      for (int p = 0; p < NumPorts; p++) begin
        if (offered[p]) begin
          if (pick == 0) begin
            a_take = 1'b1;
            a_take_granted = offer_granted[p];
            a_take_port = port_idx_t'(p);
            if (offer_granted[p]) takes_granted++;
            else if (port_queue[p][0] == 2) takes_wb++;
            else takes_new++;
            if (port_queue[p][0] == 0) ungranted_queued[p]--;
            void'(port_queue[p].pop_front());
            life[a_trk_idx] = 1 + $urandom_range(max_life);
          end
          pick--;
        end
      end
    end

    // Stage D takes a reserve tracker for a victim
    d_take_rsv = 1'b0;
    if (victim_wait > 0 || $urandom_range(99) < p_victim) begin
      if (d_rsv_avail) begin
        d_take_rsv = 1'b1;
        life[d_rsv_idx] = 1 + $urandom_range(max_life);
        takes_victim++;
        if (victim_wait > max_victim_wait) max_victim_wait = victim_wait;
        victim_wait = 0;
      end else begin
        victim_wait++;
      end
    end

    // The sequencer takes while offered and gives each tracker back later
    seq_take = 1'b0;
    if (seq_avail && $urandom_range(99) < p_seq_take) begin
      seq_take = 1'b1;
      seq_life[seq_idx] = 1 + $urandom_range(max_life);
      takes_seq++;
    end

    // Trackers retire
    release_mask = '0;
    seq_release  = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (!(a_take && t == a_trk_idx) && !(d_take_rsv && t == d_rsv_idx) &&
          !(seq_take && t == seq_idx)) begin
        if (life[t] > 0) begin
          if (life[t] == 1) release_mask[t] = 1'b1;
          life[t]--;
        end
        if (seq_life[t] > 0) begin
          if (seq_life[t] == 1) seq_release[t] = 1'b1;
          seq_life[t]--;
        end
      end
    end

    trk_release = release_mask;
    retry       = retry_mask;
    #1;
    if (model_free() - model_grant_total < min_spare) min_spare = model_free() - model_grant_total;
    update_model();
  endtask

  // Reset state, one take from each side, and several releases at once
  task automatic test_basic();
    $display("basic: reset state and takes");
    step('0, 0, 0, 0, 0, '0);
    expect_true(free_count == 64 && a_trk_idx == 0 && d_rsv_idx == 63, "reset offers");
    step('0, 1, 0, 0, 1, '0);
    step('0, 1, 0, 0, 1, '0);
    idle(1);
    expect_true(a_trk_idx == 2 && d_rsv_idx == 61 && free_count == 60, "offers after takes");
    step(64'h8000_0000_0000_0003, 0, 0, 0, 0, '0);
    step('0, 0, 0, 0, 0, '0);
    expect_true(a_trk_idx == 0 && d_rsv_idx == 63 && free_count == 63, "offers after releases");
    idle(2);
  endtask

  // Freed trackers refill the reserve before any grant (design review finding 2)
  task automatic test_reserve();
    $display("reserve: empty pool, retries queued, trackers freed one at a time");
    fill_pool();
    idle(1);
    expect_true(model_free() == 0 && !d_rsv_avail && !a_new_avail, "pool empty");
    step('0, 0, 0, 0, 0, 6'b100101);
    step('0, 0, 0, 0, 0, 6'b000010);
    expect_true(!new_ok[3], "new requests held while the retry queue is not empty");
    for (int t = 0; t < InternalReserve; t++) begin
      trk_mask_t one;
      one = '0;
      one[t] = 1'b1;
      step(one, 0, 0, 0, 0, '0);
      idle(2);
      expect_true(d_rsv_avail && grant_ok == '0, $sformatf("tracker %0d went to the reserve", t));
    end
    step(64'h100, 0, 0, 0, 0, '0);
    idle(3);
    expect_true(grant_ok == 6'b000001, "the ninth free tracker is granted to the oldest retry");
    step(64'h200, 0, 0, 0, 0, '0);
    idle(3);
    expect_true(grant_ok == 6'b000101, "one more grant, keeping eight spare beyond the grants");
    step(64'hffff_ffff_ffff_fc00, 0, 0, 0, 0, '0);
    idle(6);
    expect_true(grant_ok == 6'b100111 && model_queue.size() == 0, "remaining retries granted");
    step('0, 1, 1, 0, 0, '0);
    step('0, 1, 1, 2, 0, '0);
    step('0, 1, 1, 5, 0, '0);
    step('0, 1, 1, 1, 0, '0);
    idle(1);
    expect_true(grant_ok == '0 && model_grant_total == 0, "grants consumed");
    idle(2);
  endtask

  // Flush mode makes no grant and takes no new request
  task automatic test_flush();
    $display("flush: no grants and no new requests");
    reset_all();
    step('0, 0, 0, 0, 0, 6'b001000);
    flush_next = 1'b1;
    idle(20);
    expect_true(!a_new_avail && grant_ok == '0 && d_rsv_avail, "flush holds grants");
    flush_next = 1'b0;
    idle(3);
    expect_true(grant_ok == 6'b001000, "grant after flush");
    step('0, 1, 1, 3, 0, '0);
    idle(2);
  endtask

  // The sequencer share raises the limit for ports and grants
  task automatic test_sequencer();
    $display("sequencer: share of 24 held back from ports");
    reset_all();
    seq_next = 1'b1;
    idle(1);
    while (model_new_ok()) step('0, 1, 0, 0, 0, '0);
    expect_true(model_free() == InternalReserve + SequencerReserve, "ports stop at 32 free");
    step('0, 0, 0, 0, 0, 6'b010000);
    idle(3);
    expect_true(grant_ok == '0, "no grant inside the sequencer share");
    seq_next = 1'b0;
    idle(3);
    expect_true(grant_ok == 6'b010000, "grant once the share is released");
    step('0, 1, 1, 4, 0, '0);
    idle(2);
  endtask

  // The sequencer fills its share ahead of grants and new requests, and draws
  // on the reserve only while it holds nothing
  task automatic test_sequencer_share();
    trk_mask_t held;
    int        released;

    $display("sequencer share: takes up to 24, ahead of ports and grants");
    reset_all();
    seq_next = 1'b1;
    idle(1);
    while (model_seq_avail()) seq_step(1, '0);
    idle(1);
    expect_true(model_seq_held == SequencerReserve && !seq_avail, "sequencer stops at 24");
    while (model_new_ok()) step('0, 1, 0, 0, 0, '0);
    expect_true(model_free() == InternalReserve, "ports take down to the reserve");

    $display("sequencer share: a tracker it gives back comes back to it, not to a retry");
    step('0, 0, 0, 0, 0, 6'b000010);
    held = model_seq_mask();
    released = 0;
    for (int t = 0; t < NumTrackers && released < 4; t++) begin
      if (held[t]) begin
        trk_mask_t one;
        one = '0;
        one[t] = 1'b1;
        seq_step(0, one);
        released++;
      end
    end
    idle(2);
    expect_true(seq_avail && grant_ok == '0 && !new_ok[0], "freed trackers wait for the sequencer");
    while (model_seq_avail()) seq_step(1, '0);
    expect_true(model_seq_held == SequencerReserve && model_free() == InternalReserve,
                "share refilled from the freed trackers");
    seq_step(0, model_seq_mask());
    idle(2);
    expect_true(grant_ok == '0 && seq_avail, "no grant while the sequencer lacks its share");
    seq_next = 1'b0;
    idle(3);
    expect_true(grant_ok == 6'b000010 && !seq_avail, "grant once the page is done");
    step('0, 1, 1, 1, 0, '0);
    idle(2);

    $display("sequencer share: one reserve tracker while it holds none");
    reset_all();
    while (model_new_ok()) step('0, 1, 0, 0, 0, '0);
    seq_next = 1'b1;
    idle(2);
    expect_true(seq_avail && model_free() == InternalReserve,
                "reserve offered to an empty sequencer");
    seq_step(1, '0);
    idle(1);
    expect_true(!seq_avail && d_rsv_avail, "only one reserve tracker for the sequencer");
    step('0, 0, 0, 0, 1, '0);
    seq_step(0, model_seq_mask());
    idle(2);
    expect_true(seq_avail, "offered again once its given-back tracker has returned");
    while (model_free() > 1) step('0, 0, 0, 0, 1, '0);
    idle(1);
    expect_true(!seq_avail && d_rsv_avail, "the last free tracker stays with the victims");
    step(64'h1, 0, 0, 0, 0, '0);
    idle(1);
    expect_true(seq_avail, "two free trackers, one for the sequencer");
    seq_step(1, '0);
    seq_next = 1'b0;
    seq_step(0, model_seq_mask());
    idle(2);

    $display("sequencer share: served in flush mode, while grants wait");
    reset_all();
    while (model_new_ok()) step('0, 1, 0, 0, 0, '0);
    step('0, 0, 0, 0, 0, 6'b000100);
    flush_next = 1'b1;
    seq_next   = 1'b1;
    step(64'hffff_0000, 0, 0, 0, 0, '0);
    idle(2);
    expect_true(seq_avail && grant_ok == '0 && new_ok == '0, "flush mode serves the sequencer");
    while (model_seq_avail()) seq_step(1, '0);
    expect_true(model_seq_held == 16, "sequencer took the 16 freed trackers in flush mode");
    seq_step(0, model_seq_mask());
    seq_next   = 1'b0;
    flush_next = 1'b0;
    idle(3);
    expect_true(grant_ok == 6'b000100, "grant after flush mode and the page");
    step('0, 1, 1, 2, 0, '0);
    idle(2);
  endtask

  // A WriteBack or Evict waits for a tracker and takes it ahead of queued retries
  task automatic test_writeback();
    $display("writeback: saturated pool, retries queued, a WriteBack waits and goes first");
    reset_all();
    while (model_new_ok()) step('0, 1, 0, 0, 0, '0);
    step('0, 0, 0, 0, 0, 6'b000011);
    wb_next = 6'b000100;
    idle(3);
    expect_true(!new_ok[2] && grant_ok == '0, "the WriteBack waits without a free tracker");
    step(64'h1, 0, 0, 0, 0, '0);
    idle(3);
    expect_true(new_ok[2] && !new_ok[3] && grant_ok == '0,
                "the freed tracker is offered to the WriteBack and not granted");
    step('0, 1, 0, 2, 0, '0);
    wb_next = '0;
    idle(3);
    expect_true(grant_ok == '0 && model_queue.size() == 2, "the retries still wait");
    step(64'h2, 0, 0, 0, 0, '0);
    idle(3);
    expect_true(grant_ok == 6'b000001, "the next free tracker goes to the oldest retry");

    $display("writeback: flush mode holds grants, not a WriteBack");
    flush_next = 1'b1;
    wb_next    = 6'b010000;
    step(64'hc, 0, 0, 0, 0, '0);
    idle(3);
    expect_true(new_ok == 6'b010000 && grant_ok == 6'b000001, "the WriteBack passes flush mode");
    step('0, 1, 0, 4, 0, '0);
    wb_next = '0;
    flush_next = 1'b0;
    idle(3);
    expect_true(grant_ok == 6'b000011, "grant after flush mode");
    step('0, 1, 1, 0, 0, '0);
    step('0, 1, 1, 1, 0, '0);
    idle(2);
  endtask

  // Random traffic against the model
  task automatic test_random();
    bit seq_run;
    seq_run = seq_period != 0;
    $display("%s: %0d cycles, new %0d%%, ready %0d%%, victim %0d%%, life up to %0d", test_name,
             cycles, p_new, p_ready, p_victim, max_life);
    min_spare = NumTrackers;
    for (int c = 0; c < cycles; c++) begin
      if (bursty && c % 3000 == 0) p_new = $urandom_range(70, 2);
      random_cycle();
      if (c % 20000 == 19999) begin
        $display(
            "  cycle %0d: retries %0d, grants %0d, new takes %0d, granted takes %0d, victims %0d",
            c + 1, retries_seen, grants_seen, takes_new, takes_granted, takes_victim);
      end
      if (errors > 10) break;
    end

    // Drain: stop new requests and the sequencer, and let every retried request finish
    p_new = 0;
    p_victim = 0;
    seq_period = 0;
    seq_next = 1'b0;
    for (int c = 0; c < 20000; c++) begin
      bit busy;
      random_cycle();
      busy = model_queue.size() != 0 || model_grant_total != 0 || credit_grant != '0;
      for (int p = 0; p < NumPorts; p++) begin
        busy |= port_queue[p].size() != 0 || waiting_grant[p] != 0;
      end
      if (!busy) break;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (waiting_grant[p] != 0 || port_queue[p].size() != 0) begin
        fail($sformatf(
             "port %0d still holds %0d retried requests after the drain", p, waiting_grant[p]));
      end
    end
    $display("  retries %0d, grants %0d, new takes %0d, granted takes %0d, victims %0d",
             retries_seen, grants_seen, takes_new, takes_granted, takes_victim);
    $display("  WriteBack and Evict takes %0d", takes_wb);
    if (p_wb != 0 && takes_wb == 0) fail("no WriteBack or Evict took a tracker");
    $display("  longest wait %0d cycles, most ahead %0d, deepest queue %0d, least spare %0d",
             max_wait_cycles, max_ahead, max_queue, min_spare);
    $display("  longest victim wait %0d cycles", max_victim_wait);
    $display("  sequencer takes %0d, from the reserve %0d, most held %0d", takes_seq,
             takes_seq_reserve, max_seq_held);
    if (seq_run && (takes_seq == 0 || max_seq_held != SequencerReserve)) begin
      fail("the sequencer never filled its share");
    end
    if (retries_seen != grants_seen) fail("every retry must be granted");
    if (test_name == "saturate" && (retries_seen < 1000 || max_ahead < 20)) begin
      fail("saturation did not build a retry queue");
    end
    if (max_ahead > RetryQueueDepth - 1) fail("retry queue deeper than its bound");
  endtask

  // Reset in mid-traffic, then a take in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      $display("reset: round %0d, traffic then reset", round);
      p_new = 80;
      p_victim = 20;
      for (int c = 0; c < 3000; c++) random_cycle();
      if (model_queue.size() == 0 && round == 0) fail("no retry queued before the reset");
      @(posedge clk);
      #1 rst_n = 1'b0;
      trk_release = '0;
      a_take = 1'b0;
      d_take_rsv = 1'b0;
      retry = '0;
      #2;
      if (credit_grant != '0 || grant_ok != '0 || free_count != 64) begin
        fail("outputs not idle in reset");
      end
      reset_all();
      step('0, 1, 0, 0, 1, '0);
      step('0, 1, 0, 0, 0, '0);
      idle(1);
      expect_true(free_count == 61 && a_trk_idx == 2 && d_rsv_idx == 62, "takes after reset");
      step(64'h8000_0000_0000_0003, 0, 0, 0, 0, '0);
    end
  endtask

  // One cycle of stage A's granted take, a victim and the sequencer, those of
  // the wanted set that are offered, with random trackers released or none
  task automatic last_step(input bit [2:0] wanted, input bit releases, output bit [2:0] taken);
    trk_mask_t release_mask;
    int        grant_port;

    @(posedge clk);
    #1;
    cycle++;
    seq_active = seq_next;
    flush_mode = flush_next;
    wb_wait    = '0;
    #1;
    check_outputs();
    grant_port = -1;
    for (int p = 0; p < NumPorts; p++) if (grant_ok[p] && grant_port < 0) grant_port = p;
    a_take         = wanted[2] && grant_port >= 0;
    a_take_granted = a_take;
    a_take_port    = port_idx_t'(a_take ? grant_port : 0);
    d_take_rsv     = wanted[1] && d_rsv_avail;
    seq_take       = wanted[0] && seq_avail;
    release_mask   = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      bit chosen;
      chosen = releases && $urandom_range(99) < 3;
      release_mask[t] = chosen && model_busy[t] && !model_seq_holds[t] && !model_seq_returning[t];
    end
    trk_release = release_mask;
    seq_release = '0;
    retry       = '0;
    taken       = {a_take, d_take_rsv, seq_take};
    #1;
    update_model();
  endtask

  // The last few trackers taken from both ends in one cycle, with releases
  // beside them, so that the offers of the next cycle come from the third
  // highest, from the second lowest or from the released trackers alone.
  // Every pool of one to six free trackers is tried with up to two grants,
  // with and without the sequencer, and with every set of takes, with and
  // without releases.
  task automatic test_last_trackers();
    bit [2:0] taken;
    int       corners;
    int       emptied;
    bit       seen    [4][8];

    $display("last trackers: up to three takes on a pool of one to six free trackers");
    corners = 0;
    emptied = 0;
    seen    = '{default: '{default: 1'b0}};
    for (int target = 1; target <= 6; target++) begin
      for (int grants = 0; grants <= (target < 2 ? target : 2); grants++) begin
        for (int seq = 0; seq < 2; seq++) begin
          for (int wanted = 2; wanted < 16; wanted++) begin
            reset_all();
            seq_next = seq[0];
            idle(1);

            // Queue retries for the grants while the pool is full
            for (int g = 0; g < grants; g++) begin
              port_mask_t one;
              one = '0;
              one[$urandom_range(NumPorts-1)] = 1'b1;
              step('0, 0, 0, 0, 0, one);
            end
            idle(3);

            // Take down to the target with scattered releases on the way
            while (model_new_ok()) begin
              trk_mask_t one;
              int        pick;
              one  = '0;
              pick = $urandom_range(NumTrackers - 1);
              if ($urandom_range(99) < 10) begin
                one[pick] = model_busy[pick] && !model_seq_holds[pick] && !model_seq_returning[pick];
              end
              step(one, 1, 0, 0, 0, '0);
            end
            while (model_free() > target && model_free() > model_grant_total) begin
              step('0, 0, 0, 0, 1, '0);
            end
            if (model_free() != target) continue;

            // Take the wanted set, then random sets, then let the offers settle
            for (int c = 0; c < 4; c++) begin
              int free_before;
              free_before = model_free();
              if (c == 0) last_step(3'(wanted >> 1), wanted[0], taken);
              else last_step(3'($urandom_range(7)), 1'b1, taken);
              if ($countones(taken) >= 2 && free_before <= 3) corners++;
              if (taken != '0 && $countones(taken) == free_before) emptied++;
              if (free_before <= 3) seen[free_before][taken] = 1'b1;
            end
            idle(3);
          end
        end
      end
    end
    $display("  rounds with two or more takes on three or fewer trackers %0d, pools emptied %0d",
             corners, emptied);
    if (!seen[1][3'b100] || !seen[2][3'b110] || !seen[2][3'b011] || !seen[3][3'b101] ||
        !seen[3][3'b111]) begin
      fail("a set of takes on the last trackers was not reached");
    end
    if (corners < 20 || emptied < 20) begin
      fail("the last trackers were not taken together often enough");
    end
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    p_new = 50;
    p_wb = 20;
    p_ready = 70;
    p_victim = 5;
    max_life = 110;
    cycles = 50000;
    seq_period = 0;
    p_seq_take = 0;
    reset_all();
    case (test_name)
      "directed": begin
        test_basic();
        test_reserve();
        test_flush();
        test_sequencer();
        test_writeback();
      end
      "sequencer": test_sequencer_share();
      "random": begin
        bursty = 1'b1;
        test_random();
      end
      "random_seq": begin
        bursty = 1'b1;
        seq_period = 4000;
        p_seq_take = 60;
        test_random();
      end
      "saturate": begin
        p_new = 90;
        p_ready = 90;
        p_victim = 30;
        max_life = 150;
        cycles = 60000;
        test_random();
      end
      "reset": test_reset();
      "last_trackers": test_last_trackers();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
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
