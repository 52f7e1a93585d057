// Agent port bench

module nhn_port_bench #(
    parameter nhn_pkg::port_idx_t PortIdx = '0,
    parameter bit IsCore = 1'b1
);
  import nhn_pkg::*;

  localparam int unsigned MaxRetried = 16;
  localparam int unsigned MaxLinkCredits = 15;
  localparam int unsigned WatchdogCycles = 300000;

  // Channel indices
  localparam int ChReq = 0;
  localparam int ChArsp = 1;
  localparam int ChAdat = 2;
  localparam int ChSnp = 0;
  localparam int ChHrsp = 1;
  localparam int ChHdat = 2;
  localparam int InDepth[3] = '{ReqCredits, ArspCredits, AdatCredits};
  localparam int unsigned HdatW = $bits(hdat_msg_t);

  logic      clk;
  logic      rst_n;
  logic      init_done;
  logic      req_valid;
  req_msg_t  req;
  logic      req_credit;
  logic      arsp_valid;
  arsp_msg_t arsp;
  logic      arsp_credit;
  logic      adat_valid;
  adat_msg_t adat;
  logic      adat_credit;
  logic      snp_valid;
  snp_msg_t  snp;
  logic      snp_credit;
  logic      hrsp_valid;
  hrsp_msg_t hrsp;
  logic      hrsp_credit;
  logic      hdat_valid;
  hdat_msg_t hdat;
  logic      hdat_credit;
  logic      pipe_req_valid;
  req_info_t pipe_req;
  logic      pipe_req_granted;
  logic      pipe_req_ready;
  logic      new_ok;
  logic      grant_ok;
  logic      retry;
  logic      wb_wait;
  logic      credit_grant;
  logic      arsp_in_valid;
  arsp_msg_t arsp_in;
  logic      arsp_in_ready;
  logic      adat_in_valid;
  adat_msg_t adat_in;
  logic      adat_in_ready;
  logic      snp_out_valid;
  snp_msg_t  snp_out;
  logic      snp_out_ready;
  logic      hrsp_out_valid;
  hrsp_msg_t hrsp_out;
  logic      hrsp_out_ready;
  logic      hdat_out_valid;
  hdat_msg_t hdat_out;
  logic      hdat_out_ready;

  nhn_port #(
      .PortIdx(PortIdx),
      .IsCore (IsCore)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_i       (init_done),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_credit_o      (req_credit),
      .arsp_valid_i      (arsp_valid),
      .arsp_i            (arsp),
      .arsp_credit_o     (arsp_credit),
      .adat_valid_i      (adat_valid),
      .adat_i            (adat),
      .adat_credit_o     (adat_credit),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .snp_credit_i      (snp_credit),
      .hrsp_valid_o      (hrsp_valid),
      .hrsp_o            (hrsp),
      .hrsp_credit_i     (hrsp_credit),
      .hdat_valid_o      (hdat_valid),
      .hdat_o            (hdat),
      .hdat_credit_i     (hdat_credit),
      .pipe_req_valid_o  (pipe_req_valid),
      .pipe_req_o        (pipe_req),
      .pipe_req_granted_o(pipe_req_granted),
      .pipe_req_ready_i  (pipe_req_ready),
      .new_ok_i          (new_ok),
      .grant_ok_i        (grant_ok),
      .retry_o           (retry),
      .wb_wait_o         (wb_wait),
      .credit_grant_i    (credit_grant),
      .arsp_in_valid_o   (arsp_in_valid),
      .arsp_in_o         (arsp_in),
      .arsp_in_ready_i   (arsp_in_ready),
      .adat_in_valid_o   (adat_in_valid),
      .adat_in_o         (adat_in),
      .adat_in_ready_i   (adat_in_ready),
      .snp_out_valid_i   (snp_out_valid),
      .snp_out_i         (snp_out),
      .snp_out_ready_o   (snp_out_ready),
      .hrsp_out_valid_i  (hrsp_out_valid),
      .hrsp_out_i        (hrsp_out),
      .hrsp_out_ready_o  (hrsp_out_ready),
      .hdat_out_valid_i  (hdat_out_valid),
      .hdat_out_i        (hdat_out),
      .hdat_out_ready_o  (hdat_out_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Messages in flight, each tagged with the cycle it entered
  typedef struct {
    req_msg_t msg;
    longint   cycle;
    bit       resend;
  } req_entry_t;

  typedef struct {
    arsp_msg_t msg;
    longint    cycle;
  } arsp_entry_t;

  typedef struct {
    adat_msg_t msg;
    longint    cycle;
  } adat_entry_t;

  // Knobs, in percent per cycle
  int                      rate_in                                        [3];
  int                      rate_out                                       [3];
  int                      rate_consume                                   [3];
  int                      rate_in_ready                                  [3];
  int                      rate_grant;
  int                      new_ok_mode;  // 0 random phases, 1 low, 2 high
  int                      agent_capacity                                 [3];
  bit                      traffic_on;
  bit                      granted_without_grant;
  bit                      no_writeback;
  bit                      flush_window;
  int                      n_flush_granted;
  int                      n_flush_wb;
  int                      n_flush_retried;
  int                      n_wb_waits;

  // Agent state
  int                      agent_in_credits                               [3];
  int                      agent_buffered                                 [3];
  int                      agent_given                                    [3];
  int                      link_received                                  [3];
  int                      agent_initial                                  [3];
  int                      agent_out_avail                                [3];
  req_msg_t                agent_retried                                  [$];
  int                      agent_tokens;
  int                      retries_received;
  int                      grants_received;
  int                      agent_unresolved;
  txn_id_t                 agent_next_txn;
  int                      agent_seq                                      [3];

  // Home-node side models
  req_entry_t              req_fifo                                       [$];
  arsp_entry_t             arsp_fifo                                      [$];
  adat_entry_t             adat_fifo                                      [$];
  int                      owed                                           [3];
  bit                      expect_credit                                  [3];
  bit                      init_seen;
  longint                  init_at;
  int                      supply_grants;
  int                      supply_retries;
  bit                      new_ok_phase;

  // Transaction-unit side models
  snp_msg_t                snp_pending                                    [$];
  hrsp_msg_t               hrsp_pending                                   [$];
  hdat_msg_t               hdat_pending                                   [$];
  hrsp_msg_t               hrsp_expect                                    [$];
  txn_id_t                 retry_expect                                   [$];
  longint                  retry_cycle                                    [$];
  int                      grants_expected;
  bit                      reg_full                                       [3];
  logic        [HdatW-1:0] reg_data                                       [3];
  int                      link_credits                                   [3];
  bit                      hrsp_loaded_prev;
  hrsp_msg_t               hrsp_loaded_msg;
  int                      hrsp_txn_wait;
  int                      max_hrsp_txn_wait;
  longint                  max_retry_latency;
  int                      grant_wait;
  int                      max_grant_wait;
  bit                      next_beat;

  // Statistics
  longint                  cycle;
  longint                  n_req_sent;
  longint                  n_req_taken;
  longint                  n_req_granted;
  longint                  n_retried;
  longint                  n_grants;
  longint                  n_link_out                                     [3];
  longint                  n_in_popped                                    [3];
  int                      errors;
  string                   test_name;

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
    if (errors > 20) $finish;
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Clear every model and hold the block in reset
  task automatic enter_reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    init_at = -1;
    req_valid = 1'b0;
    req = '0;
    arsp_valid = 1'b0;
    arsp = '0;
    adat_valid = 1'b0;
    adat = '0;
    snp_credit = 1'b0;
    hrsp_credit = 1'b0;
    hdat_credit = 1'b0;
    pipe_req_ready = 1'b0;
    new_ok = 1'b0;
    grant_ok = 1'b0;
    credit_grant = 1'b0;
    arsp_in_ready = 1'b0;
    adat_in_ready = 1'b0;
    snp_out_valid = 1'b0;
    snp_out = '0;
    hrsp_out_valid = 1'b0;
    hrsp_out = '0;
    hdat_out_valid = 1'b0;
    hdat_out = '0;
    for (int ch = 0; ch < 3; ch++) begin
      agent_in_credits[ch] = 0;
      agent_buffered[ch] = 0;
      agent_given[ch] = 0;
      link_received[ch] = 0;
      agent_initial[ch] = agent_capacity[ch];
      agent_out_avail[ch] = 0;
      owed[ch] = 0;
      expect_credit[ch] = 1'b0;
      reg_full[ch] = 1'b0;
      link_credits[ch] = 0;
    end
    agent_retried.delete();
    retries_received = 0;
    grants_received = 0;
    agent_tokens = 0;
    agent_unresolved = 0;
    req_fifo.delete();
    arsp_fifo.delete();
    adat_fifo.delete();
    init_seen = 1'b0;
    supply_grants = 0;
    supply_retries = 0;
    snp_pending.delete();
    hrsp_pending.delete();
    hdat_pending.delete();
    hrsp_expect.delete();
    retry_expect.delete();
    retry_cycle.delete();
    grants_expected = 0;
    hrsp_loaded_prev = 1'b0;
    hrsp_txn_wait = 0;
    grant_wait = 0;
    next_beat = 1'b0;
  endtask

  // Outputs must be idle while the block is in reset
  task automatic check_reset_outputs();
    if (req_credit || arsp_credit || adat_credit) fail("credit returned in reset");
    if (snp_valid || hrsp_valid || hdat_valid) fail("link output valid in reset");
    if (pipe_req_valid || retry || arsp_in_valid || adat_in_valid) fail("internal valid in reset");
  endtask

  // Build a new message for each source
  function automatic req_msg_t new_request();
    req_msg_t msg;
    msg.op = req_op_e'($urandom_range(7));
    while (no_writeback && msg.op inside {ReqWriteBack, ReqEvict})
    msg.op = req_op_e'($urandom_range(7));
    msg.addr = line_addr_t'({$urandom, $urandom});
    msg.keyid = keyid_t'($urandom);
    msg.txn_id = agent_next_txn++;
    msg.granted = granted_without_grant && chance(20);
    msg.mask = {$urandom, $urandom};
    return msg;
  endfunction

  function automatic arsp_msg_t new_arsp();
    arsp_msg_t msg;
    msg = arsp_msg_t'({$urandom, $urandom});
    msg.trk = trk_idx_t'(agent_seq[ChArsp]);
    msg.gen = trk_gen_t'(agent_seq[ChArsp] >> TrkIdxW);
    agent_seq[ChArsp]++;
    return msg;
  endfunction

  function automatic adat_msg_t new_adat();
    adat_msg_t msg;
    for (int w = 0; w < BeatW / 32; w++) msg.data[w*32+:32] = $urandom;
    msg.op = adat_op_e'($urandom_range(1));
    msg.trk = trk_idx_t'(agent_seq[ChAdat]);
    msg.gen = trk_gen_t'($urandom);
    msg.valid = $urandom_range(1);
    msg.state = cache_state_e'($urandom_range(3));
    msg.dirty = $urandom_range(1);
    msg.beat = agent_seq[ChAdat] % 2;
    agent_seq[ChAdat]++;
    return msg;
  endfunction

  function automatic snp_msg_t new_snp();
    snp_msg_t msg;
    msg = snp_msg_t'({$urandom, $urandom});
    msg.op = snp_op_e'($urandom_range(5));
    return msg;
  endfunction

  function automatic hrsp_msg_t new_hrsp();
    hrsp_msg_t msg;
    msg = hrsp_msg_t'($urandom);
    msg.op = hrsp_op_e'($urandom_range(1));
    return msg;
  endfunction

  function automatic hdat_msg_t new_hdat();
    hdat_msg_t msg;
    for (int w = 0; w < BeatW / 32; w++) msg.data[w*32+:32] = $urandom;
    msg.txn_id = txn_id_t'($urandom);
    msg.trk = trk_idx_t'($urandom);
    msg.state = cache_state_e'($urandom_range(3));
    msg.poison = $urandom_range(1);
    msg.beat = next_beat;
    next_beat = !next_beat;
    return msg;
  endfunction

  // Drive the agent side and the supply for one cycle
  task automatic drive_inputs();
    bit may_send_new;
    bit resend;

    // Requests: a granted resend first, then new requests within the retry limit
    req_valid = 1'b0;
    resend = 1'b0;
    init_done = init_at >= 0 && cycle >= init_at;
    if (agent_in_credits[ChReq] > 0 && chance(rate_in[ChReq])) begin
      if (agent_tokens > 0 && agent_retried.size() > 0) begin
        req = agent_retried.pop_front();
        req.granted = 1'b1;
        agent_tokens--;
        req_valid = 1'b1;
        resend = 1'b1;
      end else begin
        may_send_new = agent_retried.size() + agent_unresolved < MaxRetried;
        if (may_send_new && traffic_on) begin
          req = new_request();
          agent_unresolved++;
          req_valid = 1'b1;
        end
      end
    end
    if (req_valid) begin
      req_entry_t entry;
      entry.msg = req;
      entry.cycle = cycle;
      entry.resend = resend;
      req_fifo.push_back(entry);
      agent_in_credits[ChReq]--;
      n_req_sent++;
    end

    arsp_valid = 1'b0;
    if (agent_in_credits[ChArsp] > 0 && traffic_on && chance(rate_in[ChArsp])) begin
      arsp_entry_t entry;
      arsp = new_arsp();
      arsp_valid = 1'b1;
      entry.msg = arsp;
      entry.cycle = cycle;
      arsp_fifo.push_back(entry);
      agent_in_credits[ChArsp]--;
    end

    adat_valid = 1'b0;
    if (agent_in_credits[ChAdat] > 0 && traffic_on && chance(rate_in[ChAdat])) begin
      adat_entry_t entry;
      adat = new_adat();
      adat_valid = 1'b1;
      entry.msg = adat;
      entry.cycle = cycle;
      adat_fifo.push_back(entry);
      agent_in_credits[ChAdat]--;
    end

    // Agent returns initial credits and credits for consumed messages
    for (int ch = 0; ch < 3; ch++) begin
      bit pulse;
      pulse = 1'b0;
      if (!IsCore && ch == ChSnp) begin
        pulse = 1'b0;
      end else if (agent_initial[ch] > 0 && chance(50)) begin
        agent_initial[ch]--;
        pulse = 1'b1;
      end else if (agent_buffered[ch] > 0 && chance(rate_consume[ch])) begin
        agent_buffered[ch]--;
        pulse = 1'b1;
      end
      if (pulse) agent_given[ch]++;
      case (ch)
        ChSnp:   snp_credit = pulse;
        ChHrsp:  hrsp_credit = pulse;
        default: hdat_credit = pulse;
      endcase
    end

    // Supply: new_ok phases and grants for retried requests
    if (cycle % 50 == 0) new_ok_phase = chance(60);
    case (new_ok_mode)
      1: new_ok = 1'b0;
      2: new_ok = 1'b1;
      default: new_ok = new_ok_phase && chance(85);
    endcase
    credit_grant = 1'b0;
    if (supply_retries > 0 && chance(rate_grant)) begin
      credit_grant = 1'b1;
      supply_retries--;
      supply_grants++;
      grants_expected++;
    end
    grant_ok = supply_grants > 0;

    arsp_in_ready = chance(rate_in_ready[ChArsp]);
    adat_in_ready = chance(rate_in_ready[ChAdat]);

    // Transaction-unit outputs are probed with valid low first
    snp_out_valid = 1'b0;
    hrsp_out_valid = 1'b0;
    hdat_out_valid = 1'b0;
    pipe_req_ready = 1'b0;
  endtask

  // Offer the transaction unit's messages after probing the readies
  task automatic drive_txn_outputs();
    logic [2:0] ready_idle;
    logic [2:0] ready_busy;

    ready_idle = {hdat_out_ready, hrsp_out_ready, snp_out_ready};

    if (traffic_on && IsCore && chance(rate_out[ChSnp]) && snp_pending.size() < 2) begin
      snp_pending.push_back(new_snp());
    end
    if (traffic_on && chance(rate_out[ChHrsp]) && hrsp_pending.size() < 2) begin
      hrsp_pending.push_back(new_hrsp());
    end
    if (traffic_on && chance(rate_out[ChHdat]) && hdat_pending.size() < 2) begin
      hdat_pending.push_back(new_hdat());
    end

    if (snp_pending.size() > 0 && chance(80)) begin
      snp_out_valid = 1'b1;
      snp_out = snp_pending[0];
    end
    if (hrsp_pending.size() > 0 && chance(90)) begin
      hrsp_out_valid = 1'b1;
      hrsp_out = hrsp_pending[0];
    end
    if (hdat_pending.size() > 0 && chance(80)) begin
      hdat_out_valid = 1'b1;
      hdat_out = hdat_pending[0];
    end
    #1;
    ready_busy = {hdat_out_ready, hrsp_out_ready, snp_out_ready};
    if (ready_idle !== ready_busy) begin
      fail($sformatf("output ready changed with valid: %b then %b", ready_idle, ready_busy));
    end
  endtask

  // Check the credit-return timing of one input channel
  task automatic check_in_credit(int ch, logic credit, bit popped, bit init_rise);
    int sum;
    if (credit !== expect_credit[ch]) begin
      fail($sformatf("input channel %0d credit %b, expected %b", ch, credit, expect_credit[ch]));
    end
    if (credit) agent_in_credits[ch]++;
    if (agent_in_credits[ch] > InDepth[ch]) fail($sformatf("channel %0d over-credited", ch));
    sum = owed[ch] + int'(popped) + (init_rise ? InDepth[ch] : 0);
    expect_credit[ch] = sum > 0;
    owed[ch] = sum > 0 ? sum - 1 : 0;
  endtask

  // Output register with a credit counter: ready, send and data
  task automatic check_out_reg(int ch, logic ready, logic load, logic [HdatW-1:0] load_data,
                               logic link_valid, logic [HdatW-1:0] link_data, logic credit);
    bit send;
    send = reg_full[ch] && link_credits[ch] > 0;
    if (ready !== (!reg_full[ch] || send)) begin
      fail($sformatf(
           "output %0d ready %b, register full %b, credits %0d",
           ch,
           ready,
           reg_full[ch],
           link_credits[ch]
           ));
    end
    if (link_valid !== send) begin
      fail($sformatf("output %0d valid %b, expected %b", ch, link_valid, send));
    end
    if (send && link_data !== reg_data[ch]) begin
      fail($sformatf("output %0d data differs from the accepted message", ch));
    end
    if (send) begin
      link_credits[ch]--;
      reg_full[ch] = 1'b0;
      n_link_out[ch]++;
      link_received[ch]++;
      agent_buffered[ch]++;
    end
    if (load) begin
      reg_full[ch] = 1'b1;
      reg_data[ch] = load_data;
    end
    if (credit) link_credits[ch]++;
  endtask

  // Agent side of the home response channel
  task automatic receive_hrsp();
    if (!hrsp_valid) return;
    n_link_out[ChHrsp]++;
    link_received[ChHrsp]++;
    agent_buffered[ChHrsp]++;
    case (hrsp.op)
      HrspRetry: begin
        req_entry_t dummy;
        if (retry_expect.size() == 0) begin
          fail("Retry without a retried request");
          return;
        end
        if (hrsp.txn_id !== retry_expect[0] || hrsp.trk !== '0 || hrsp.err !== 1'b0) begin
          fail($sformatf("Retry txn_id %0d, expected %0d", hrsp.txn_id, retry_expect[0]));
        end
        if (cycle - retry_cycle[0] > max_retry_latency) max_retry_latency = cycle - retry_cycle[0];
        void'(retry_expect.pop_front());
        void'(retry_cycle.pop_front());
        retries_received++;
      end
      HrspCreditGrant: begin
        if (grants_expected == 0) fail("CreditGrant without credit_grant_i");
        else grants_expected--;
        if (hrsp.txn_id !== '0 || hrsp.err !== 1'b0) fail("CreditGrant fields not zero");
        if (grants_received >= retries_received) fail("CreditGrant ahead of its Retry");
        grants_received++;
        agent_tokens++;
        grant_wait = 0;
      end
      default: begin
        if (hrsp_expect.size() == 0) fail("home response from nowhere");
        else if (hrsp !== hrsp_expect[0]) fail("home response differs from the accepted one");
        else void'(hrsp_expect.pop_front());
      end
    endcase
  endtask

  // Sample every output of the cycle, check it and step the models
  task automatic check_cycle();
    bit       init_rise;
    bit       head_ready;
    bit       head_may_take;
    bit       head_wb;
    bit       head_resend;
    req_msg_t head;
    bit       req_pop;
    bit       txn_loaded;
    bit       has_credit;

    init_rise = init_done && !init_seen;

    // Request head, offer and Retry
    head_ready = req_fifo.size() > 0 && req_fifo[0].cycle < cycle;
    head = head_ready ? req_fifo[0].msg : '0;
    head_resend = head_ready && req_fifo[0].resend;
    head_may_take = head_ready && ((head.granted && grant_ok) || new_ok);
    head_wb = head_ready && head.op inside {ReqWriteBack, ReqEvict};
    if (wb_wait !== (head_wb && !(head.granted && grant_ok))) begin
      fail($sformatf("wb_wait %b for a head op %0d", wb_wait, head.op));
    end
    if (wb_wait && !new_ok) n_wb_waits++;
    if (pipe_req_valid !== head_may_take) begin
      fail($sformatf("pipe_req_valid %b, expected %b", pipe_req_valid, head_may_take));
    end
    if (pipe_req_valid) begin
      if (pipe_req.op !== head.op || pipe_req.addr !== head.addr || pipe_req.keyid !== head.keyid ||
          pipe_req.txn_id !== head.txn_id || pipe_req.mask !== head.mask ||
          pipe_req.port !== PortIdx) begin
        fail("pipe_req differs from the head request");
      end
      if (pipe_req_granted !== (head.granted && grant_ok)) fail("pipe_req_granted wrong");
    end
    if (retry && !(head_ready && !head_may_take))
      fail("Retry for a request that may take a tracker");
    if (retry && head_wb) fail("WriteBack or Evict answered Retry");
    if (head_ready && !head_may_take && !head_wb && !retry && retry_expect.size() == 0) begin
      fail("request without a tracker neither offered nor retried");
    end
    req_pop = 1'b0;
    if (pipe_req_valid && pipe_req_ready) begin
      req_pop = 1'b1;
      n_req_taken++;
      if (flush_window) begin
        if (pipe_req_granted) n_flush_granted++;
        else if (head_wb) n_flush_wb++;
        else fail("a new request took a tracker in flush mode");
      end
      if (pipe_req_granted) begin
        supply_grants--;
        n_req_granted++;
      end
      if (!head_resend) agent_unresolved--;
    end
    if (retry) begin
      req_pop = 1'b1;
      n_retried++;
      if (flush_window) n_flush_retried++;
      if (flush_window && head.granted && grant_ok) fail("granted request retried in flush mode");
      retry_expect.push_back(head.txn_id);
      retry_cycle.push_back(cycle);
      supply_retries++;
      agent_retried.push_back(head);
      if (!head_resend) agent_unresolved--;
    end
    if (req_pop) void'(req_fifo.pop_front());
    check_in_credit(ChReq, req_credit, req_pop, init_rise);

    // Agent response and data buffers
    if (arsp_in_valid !== (arsp_fifo.size() > 0 && arsp_fifo[0].cycle < cycle)) begin
      fail("arsp_in_valid does not follow the buffer");
    end
    if (arsp_in_valid && arsp_in !== arsp_fifo[0].msg) fail("arsp_in differs from the arrival");
    if (arsp_in_valid && arsp_in_ready) begin
      void'(arsp_fifo.pop_front());
      n_in_popped[ChArsp]++;
    end
    check_in_credit(ChArsp, arsp_credit, arsp_in_valid && arsp_in_ready, init_rise);

    if (adat_in_valid !== (adat_fifo.size() > 0 && adat_fifo[0].cycle < cycle)) begin
      fail("adat_in_valid does not follow the buffer");
    end
    if (adat_in_valid && adat_in !== adat_fifo[0].msg) fail("adat_in differs from the arrival");
    if (adat_in_valid && adat_in_ready) begin
      void'(adat_fifo.pop_front());
      n_in_popped[ChAdat]++;
    end
    check_in_credit(ChAdat, adat_credit, adat_in_valid && adat_in_ready, init_rise);

    // Snoop and home data registers
    if (IsCore) begin
      check_out_reg(ChSnp, snp_out_ready, snp_out_valid && snp_out_ready, HdatW'(snp_out),
                    snp_valid, HdatW'(snp), snp_credit);
    end else if (snp_valid || snp_out_ready) begin
      fail("snoop channel active on an I/O port");
    end
    if (snp_out_valid && snp_out_ready) void'(snp_pending.pop_front());
    check_out_reg(ChHdat, hdat_out_ready, hdat_out_valid && hdat_out_ready, HdatW'(hdat_out),
                  hdat_valid, HdatW'(hdat), hdat_credit);
    if (hdat_out_valid && hdat_out_ready) void'(hdat_pending.pop_front());

    // Home response: credits, the previous cycle's load and the message order
    has_credit = link_credits[ChHrsp] > 0;
    if (hrsp_valid && !has_credit) fail("home response sent without a credit");
    if (hrsp_loaded_prev && has_credit && !(hrsp_valid && hrsp === hrsp_loaded_msg)) begin
      fail("accepted home response not sent in the next cycle");
    end
    if (hrsp_loaded_prev && !has_credit && hrsp_valid) fail("home response overtook a held one");
    receive_hrsp();
    if (hrsp_valid) link_credits[ChHrsp]--;
    if (hrsp_credit) link_credits[ChHrsp]++;
    txn_loaded = hrsp_out_valid && hrsp_out_ready;
    if (txn_loaded) begin
      hrsp_expect.push_back(hrsp_out);
      void'(hrsp_pending.pop_front());
      if (hrsp_txn_wait > max_hrsp_txn_wait) max_hrsp_txn_wait = hrsp_txn_wait;
      hrsp_txn_wait = 0;
    end else if (hrsp_out_valid) begin
      hrsp_txn_wait++;
    end
    if (hrsp_loaded_prev && !hrsp_valid) begin
      // still held: the load stays pending until a credit arrives
    end else begin
      hrsp_loaded_prev = 1'b0;
    end
    if (txn_loaded) begin
      hrsp_loaded_prev = 1'b1;
      hrsp_loaded_msg  = hrsp_out;
    end
    if (grants_expected > 0) begin
      grant_wait++;
      if (grant_wait > max_grant_wait) max_grant_wait = grant_wait;
    end

    // Agent-side credit accounting of the three output channels
    for (int ch = 0; ch < 3; ch++) begin
      if (agent_given[ch] < link_received[ch]) fail($sformatf("output %0d overrun", ch));
      if (agent_given[ch] - link_received[ch] > MaxLinkCredits) fail("agent over-credited");
    end

    if (init_done) init_seen = 1'b1;
  endtask

  // One clock cycle of the whole bench
  task automatic run_cycle();
    @(posedge clk);
    #1;
    cycle++;
    drive_inputs();
    #1;
    // Without trackers for new requests, the supply still serves a waiting WriteBack or Evict
    if (new_ok_mode == 1) begin
      new_ok = wb_wait && chance(30);
      #1;
    end
    drive_txn_outputs();
    if (pipe_req_valid) pipe_req_ready = chance(rate_in_ready[ChReq]);
    #1;
    check_cycle();
  endtask

  task automatic run(int count);
    for (int c = 0; c < count; c++) begin
      run_cycle();
      if (c % 10000 == 9999) begin
        $display("  cycle %0d: requests %0d, taken %0d, retried %0d, link out %0d/%0d/%0d", cycle,
                 n_req_sent, n_req_taken, n_retried, n_link_out[0], n_link_out[1], n_link_out[2]);
      end
    end
  endtask

  // Let everything in flight finish and check that nothing was lost
  task automatic drain();
    traffic_on  = 1'b0;
    new_ok_mode = 2;
    rate_grant  = 100;
    for (int ch = 0; ch < 3; ch++) begin
      rate_consume[ch] = 100;
      rate_in_ready[ch] = 100;
      rate_in[ch] = 100;
    end
    for (int c = 0; c < 2000; c++) begin
      bit busy;
      run_cycle();
      busy = req_fifo.size() > 0 || arsp_fifo.size() > 0 || adat_fifo.size() > 0 ||
          agent_retried.size() > 0 || retry_expect.size() > 0 || hrsp_expect.size() > 0 ||
          grants_expected > 0 || snp_pending.size() > 0 || hrsp_pending.size() > 0 ||
          hdat_pending.size() > 0 || supply_grants > 0;
      for (int ch = 0; ch < 3; ch++) busy |= reg_full[ch];
      if (!busy && c > 20) break;
    end
    if (req_fifo.size() > 0 || arsp_fifo.size() > 0 || adat_fifo.size() > 0) begin
      fail("input messages left after the drain");
    end
    if (agent_retried.size() > 0 || retry_expect.size() > 0 || grants_expected > 0) begin
      fail($sformatf(
           "retries left: %0d held, %0d Retry and %0d CreditGrant unsent",
           agent_retried.size(),
           retry_expect.size(),
           grants_expected
           ));
    end
    if (hrsp_expect.size() > 0 || snp_pending.size() > 0 || hrsp_pending.size() > 0 ||
        hdat_pending.size() > 0) begin
      fail("output messages left after the drain");
    end
    for (int ch = 0; ch < 3; ch++) begin
      if (reg_full[ch]) fail($sformatf("output %0d still holds a message", ch));
      if (agent_in_credits[ch] != InDepth[ch]) begin
        fail($sformatf("input channel %0d credits %0d after the drain", ch, agent_in_credits[ch]));
      end
    end
    traffic_on = 1'b1;
  endtask

  task automatic set_rates(int percent);
    for (int ch = 0; ch < 3; ch++) begin
      rate_in[ch] = percent;
      rate_out[ch] = percent;
      rate_consume[ch] = percent;
      rate_in_ready[ch] = percent;
    end
    rate_grant = percent;
  endtask

  // Release reset; init_done rises in the given cycle after it
  task automatic start(int init_delay);
    enter_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    init_at = cycle + 1 + init_delay;
  endtask

  // Initial credits: four per input channel in the four cycles after init
  task automatic test_credits();
    longint first;
    int     count [3];
    $display("credits: initial credit return and one credit per pop");
    set_rates(0);
    start(30);
    for (int ch = 0; ch < 3; ch++) count[ch] = 0;
    first = -1;
    for (int c = 0; c < 40; c++) begin
      run_cycle();
      if (req_credit || arsp_credit || adat_credit) begin
        if (first < 0) first = cycle;
        if (!(req_credit && arsp_credit && adat_credit)) fail("channels out of step");
        if (cycle > init_at + 4 || cycle <= init_at) begin
          fail($sformatf("initial credit in cycle %0d, init_done from cycle %0d", cycle, init_at));
        end
        count[0]++;
      end
    end
    if (first != init_at + 1 || count[0] != 4) begin
      fail($sformatf(
           "initial credits from %0d cycles after init_done, %0d of them", first - init_at, count[0]
           ));
    end
    set_rates(60);
    new_ok_mode = 2;
    run(3000);
    drain();
  endtask

  // Retry at the port and CreditGrant on credit_grant_i
  task automatic test_retry();
    $display("retry: requests without a tracker are answered Retry");
    set_rates(50);
    rate_grant = 0;
    new_ok_mode = 1;
    granted_without_grant = 1'b1;
    no_writeback = 1'b1;
    start(5);
    run(400);
    if (n_retried != MaxRetried || n_req_taken != 0) begin
      fail($sformatf(
           "%0d requests retried and %0d taken, expected the agent's limit of %0d",
           n_retried,
           n_req_taken,
           MaxRetried
           ));
    end
    $display("  %0d retried, %0d CreditGrants owed", n_retried, supply_retries);
    rate_grant = 30;
    run(400);
    if (n_req_granted == 0) fail("no granted request taken");
    new_ok_mode = 0;
    run(3000);
    drain();
    $display("  retried %0d, granted takes %0d, longest Retry latency %0d", n_retried,
             n_req_granted, max_retry_latency);

    $display("retry: WriteBack and Evict wait for a tracker instead");
    no_writeback = 1'b0;
    new_ok_mode  = 1;
    n_wb_waits   = 0;
    run(3000);
    new_ok_mode = 0;
    drain();
    $display("  %0d cycles with a WriteBack or Evict waiting at the head", n_wb_waits);
    if (n_wb_waits == 0) fail("no WriteBack or Evict waited at the head");
  endtask

  // Flush mode of the recovery sequence: the supply opens no new request and
  // makes no grant, so every request is retried except WriteBack, Evict and
  // those that carry a grant made before, which take their promised tracker
  task automatic test_flush();
    $display("flush: grants owed, then flush mode");
    set_rates(60);
    rate_grant = 40;
    granted_without_grant = 1'b1;
    no_writeback = 1'b0;
    new_ok_mode = 0;
    start(3);
    run(2000);
    new_ok_mode = 1;
    rate_grant = 0;
    flush_window = 1'b1;
    n_flush_granted = 0;
    n_flush_wb = 0;
    n_flush_retried = 0;
    run(3000);
    flush_window = 1'b0;
    $display("  in flush mode: %0d granted takes, %0d WriteBack or Evict takes, %0d retried",
             n_flush_granted, n_flush_wb, n_flush_retried);
    if (n_flush_granted == 0 || n_flush_wb == 0 || n_flush_retried == 0) begin
      fail("flush mode missed a granted take, a WriteBack take or a Retry");
    end
    new_ok_mode = 0;
    rate_grant  = 40;
    run(1000);
    drain();
  endtask

  // Every output starved of credits, then released
  task automatic test_backpressure();
    $display("backpressure: each output held without credits");
    set_rates(70);
    new_ok_mode = 0;
    start(5);
    run(500);
    for (int ch = 0; ch < 3; ch++) begin
      if (!IsCore && ch == ChSnp) continue;
      $display("  output %0d starved", ch);
      rate_consume[ch] = 0;
      run(300);
      if (link_credits[ch] != 0 || (ch == ChHrsp ? hrsp_out_ready : !reg_full[ch])) begin
        fail($sformatf("output %0d not held", ch));
      end
      rate_consume[ch] = 70;
      run(300);
    end
    $display("  input buffers held");
    for (int ch = 0; ch < 3; ch++) rate_in_ready[ch] = 0;
    run(200);
    for (int ch = 0; ch < 3; ch++) begin
      if (agent_in_credits[ch] != 0) fail($sformatf("input %0d kept credits when full", ch));
      rate_in_ready[ch] = 70;
    end
    run(500);
    drain();
  endtask

  // Retries, grants and the transaction unit all want the home response output
  task automatic test_contention();
    $display("contention: retries, grants and responses share one output");
    set_rates(100);
    rate_grant  = 60;
    new_ok_mode = 1;
    for (int ch = 0; ch < 3; ch++) agent_capacity[ch] = MaxLinkCredits;
    start(5);
    max_hrsp_txn_wait = 0;
    max_grant_wait = 0;
    run(4000);
    $display("  longest response wait %0d cycles, longest Retry latency %0d, grant wait %0d",
             max_hrsp_txn_wait, max_retry_latency, max_grant_wait);
    if (max_hrsp_txn_wait > 2) fail("transaction unit starved on the home response output");
    if (max_retry_latency > 16) fail("Retry starved on the home response output");
    if (max_grant_wait > 16) fail("CreditGrant starved on the home response output");
    if (n_retried < 500) fail("too few retries to contend");
    $display("  credits withheld from the home response output");
    rate_consume[ChHrsp] = 0;
    run(2000);
    rate_consume[ChHrsp] = 100;
    run(1000);
    drain();
    $display("  retried %0d, granted %0d", n_retried, n_req_granted);
  endtask

  // Random traffic with backpressure phases
  task automatic test_random();
    $display("random: all channels with changing rates");
    set_rates(60);
    granted_without_grant = 1'b1;
    start($urandom_range(40, 2));
    for (int phase = 0; phase < 30; phase++) begin
      for (int ch = 0; ch < 3; ch++) begin
        rate_in[ch] = $urandom_range(100);
        rate_out[ch] = $urandom_range(100);
        rate_consume[ch] = $urandom_range(4) == 0 ? 0 : $urandom_range(100, 5);
        rate_in_ready[ch] = $urandom_range(4) == 0 ? 0 : $urandom_range(100, 5);
      end
      rate_grant  = $urandom_range(60, 5);
      new_ok_mode = $urandom_range(2);
      run(1000);
    end
    drain();
  endtask

  // Reset in mid-traffic, then traffic in the first cycles after it
  task automatic test_reset();
    $display("reset: reset under traffic");
    set_rates(70);
    for (int round = 0; round < 5; round++) begin
      start(round);
      rate_in[ChReq] = 100;
      run(30);
      rate_in[ChReq] = 70;
      run($urandom_range(2000, 300));
      $display("  round %0d: reset after %0d requests", round, n_req_sent);
      @(posedge clk);
      #1 rst_n = 1'b0;
      #2 check_reset_outputs();
      @(posedge clk);
      #2 check_reset_outputs();
    end
    start(1);
    run(500);
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    agent_next_txn = '0;
    for (int ch = 0; ch < 3; ch++) begin
      agent_capacity[ch] = $urandom_range(MaxLinkCredits, 1);
      agent_seq[ch] = 0;
      n_link_out[ch] = 0;
      n_in_popped[ch] = 0;
    end
    traffic_on = 1'b1;
    granted_without_grant = 1'b0;
    new_ok_mode = 0;
    new_ok_phase = 1'b1;
    max_retry_latency = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("port %0d (%s), agent capacities %0d/%0d/%0d", PortIdx, IsCore ? "core" : "I/O",
             agent_capacity[0], agent_capacity[1], agent_capacity[2]);
    case (test_name)
      "credits": test_credits();
      "retry": test_retry();
      "flush": test_flush();
      "backpressure": test_backpressure();
      "contention": test_contention();
      "random": test_random();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("requests %0d, taken %0d (granted %0d), retried %0d, outputs %0d/%0d/%0d", n_req_sent,
             n_req_taken, n_req_granted, n_retried, n_link_out[0], n_link_out[1], n_link_out[2]);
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
