// Crypto interface testbench

module nhn_cry_if_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  // Cycles of the post-reset filter clear, in which the block sends no crypto
  // request
  localparam int unsigned ClearCycles = SfSets / 4;

  // Expected result of one accepted request
  typedef struct {
    int unsigned     client;
    cry_tag_t        tag;
    cry_rsp_t        rsp;
    logic            mac_ok;
    longint unsigned accepted;
  } expect_t;

  logic                                clk;
  logic                                rst_n;

  logic            [NumCryClients-1:0] req_valid;
  cry_client_req_t [NumCryClients-1:0] req;
  logic            [NumCryClients-1:0] req_ready;
  logic            [NumCryClients-1:0] rsp_valid;
  cry_client_rsp_t [NumCryClients-1:0] rsp;
  logic                                cry_req_valid;
  cry_req_t                            cry_req;
  logic                                cry_rsp_valid;
  cry_rsp_t                            cry_rsp;
  logic                                idle;

  // Engine, which a test can leave running through a block reset, and answers
  // that no request of the block asked for
  logic                                engine_rst_n;
  logic                                keep_engine;
  logic                                engine_rsp_valid;
  cry_rsp_t                            engine_rsp;
  logic                                stray_valid;
  cry_rsp_t                            stray_rsp;

  assign engine_rst_n  = rst_n || keep_engine;
  assign cry_rsp_valid = engine_rsp_valid || stray_valid;
  assign cry_rsp       = stray_valid ? stray_rsp : engine_rsp;

  nhn_cry_if u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .cry_req_valid_o(cry_req_valid),
      .cry_req_o      (cry_req),
      .cry_rsp_valid_i(cry_rsp_valid),
      .cry_rsp_i      (cry_rsp),
      .idle_o         (idle)
  );

  cry_engine_model u_engine (
      .clk_i      (clk),
      .rst_ni     (engine_rst_n),
      .req_valid_i(cry_req_valid),
      .req_i      (cry_req),
      .rsp_valid_o(engine_rsp_valid),
      .rsp_o      (engine_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge clk) cycle++;

  // Stimulus and expectations
  int unsigned     rate          [NumCryClients];
  int unsigned     to_send       [NumCryClients];
  cry_tag_t        next_tag      [NumCryClients];
  expect_t         pending       [            $];
  bit              engine_due;
  cry_req_t        engine_expect;
  int unsigned     waited        [NumCryClients];
  int unsigned     max_wait;
  longint unsigned accepted;
  longint unsigned answered;
  longint unsigned checked_macs;
  longint unsigned failed_macs;
  longint unsigned busy_cycles;
  longint unsigned grant_cycles;
  bit              in_reset;
  bit              quiet;
  longint unsigned quiet_answers;
  string           test_name;

  // Result the engine owes a request, from its keystream and tag functions
  function automatic cry_rsp_t engine_result(cry_req_t r);
    cry_rsp_t   o;
    line_data_t stream;
    stream = u_engine.keystream(r.keyid, r.addr, r.counter);
    o.data = (r.op == CryMac) ? r.data : r.data ^ stream;
    o.mac  = u_engine.tag(r.keyid, r.addr, r.counter, (r.op == CryEncrypt) ? o.data : r.data);
    return o;
  endfunction

  // Build one random request with a right or wrong expected MAC
  function automatic cry_client_req_t random_request(int unsigned client);
    cry_client_req_t r;
    cry_rsp_t        truth;
    r.req.op = cry_op_e'($urandom_range(2));
    r.req.keyid = keyid_t'($urandom);
    r.req.addr = {$urandom, $urandom};
    r.req.counter = {$urandom, $urandom, $urandom};
    for (int w = 0; w < LineW / 32; w++) r.req.data[32*w+:32] = $urandom;
    r.tag = next_tag[client];
    next_tag[client] = next_tag[client] + 1'b1;
    r.check = 1'($urandom);
    truth = engine_result(r.req);
    r.expect_mac = truth.mac;
    if ($urandom_range(2) == 0) r.expect_mac[$urandom_range(MacW-1)] ^= 1'b1;
    return r;
  endfunction

  // Drive the clients between clock edges
  always @(negedge clk) begin
    if (!in_reset) begin
      for (int c = 0; c < NumCryClients; c++) begin
        if (!req_valid[c] && to_send[c] > 0 && $urandom_range(99) < rate[c]) begin
          req_valid[c] <= 1'b1;
          req[c]       <= random_request(c);
        end
      end
    end
  end

  // Check handshakes, engine requests and results at every edge
  always @(posedge clk) begin
    if (rst_n) begin
      tb_check(idle == (pending.size() == 0), $sformatf(
               "idle %b with %0d results pending", idle, pending.size()));
      tb_check($onehot0(req_ready), "at most one client ready");
      tb_check((req_ready & ~req_valid) == '0, "ready only for a valid client");

      // Engine request one cycle after acceptance
      tb_check(cry_req_valid == engine_due, $sformatf(
               "engine request valid %b, expected %b", cry_req_valid, engine_due));
      if (engine_due && cry_req_valid) begin
        tb_check(cry_req == engine_expect, "engine request differs from the accepted request");
      end
      engine_due = 1'b0;

      // Results in acceptance order, each to its own client
      for (int c = 0; c < NumCryClients; c++) begin
        if (rsp_valid[c]) begin
          expect_t e;
          if (pending.size() == 0) begin
            tb_error($sformatf("client %0d result with nothing pending", c));
            continue;
          end
          e = pending.pop_front();
          answered++;
          tb_check(e.client == c, $sformatf(
                   "result for client %0d, expected client %0d", c, e.client));
          tb_check(rsp[c].tag == e.tag, $sformatf("tag %0d, expected %0d", rsp[c].tag, e.tag));
          tb_check(rsp[c].data == e.rsp.data, "result data");
          tb_check(rsp[c].mac == e.rsp.mac, "result MAC");
          tb_check(rsp[c].mac_ok == e.mac_ok, $sformatf(
                   "mac_ok %b, expected %b", rsp[c].mac_ok, e.mac_ok));
          tb_check(cycle - e.accepted <= CryptoLatency + 3, $sformatf(
                   "result %0d cycles after acceptance", cycle - e.accepted));
          if (!e.mac_ok) failed_macs++;
        end
      end
      tb_check($countones(rsp_valid) <= 1, "one result per cycle");

      // Answers while no request of the block is in the engine
      if (quiet && cry_rsp_valid) quiet_answers++;

      // Fairness: a waiting client is passed over at most twice
      if (req_valid != '0) busy_cycles++;
      if (req_ready != '0) grant_cycles++;
      for (int c = 0; c < NumCryClients; c++) begin
        if (req_valid[c] && !req_ready[c] && req_ready != '0) begin
          waited[c]++;
          if (waited[c] > max_wait) max_wait = waited[c];
          tb_check(waited[c] < NumCryClients, $sformatf(
                   "client %0d passed over %0d times", c, waited[c]));
        end
      end

      // Take the accepted request
      for (int c = 0; c < NumCryClients; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          expect_t e;
          e.client = c;
          e.tag = req[c].tag;
          e.rsp = engine_result(req[c].req);
          e.mac_ok = !req[c].check || (e.rsp.mac == req[c].expect_mac);
          e.accepted = cycle;
          if (req[c].check) checked_macs++;
          pending.push_back(e);
          engine_due = 1'b1;
          engine_expect = req[c].req;
          accepted++;
          waited[c] = 0;
          to_send[c]--;
          req_valid[c] <= 1'b0;
        end
      end
    end else begin
      tb_check(req_ready == '0 && rsp_valid == '0 && !cry_req_valid, "outputs idle in reset");
    end
  end

  task automatic clear_model();
    pending.delete();
    engine_due = 1'b0;
    for (int c = 0; c < NumCryClients; c++) begin
      waited[c]  = 0;
      to_send[c] = 0;
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) begin
      req_valid = NumCryClients'($urandom);
      @(negedge clk);
    end
    req_valid = '0;
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic wait_drained();
    int unsigned guard;
    guard = 0;
    while ((to_send[0] + to_send[1] + to_send[2] != 0 || req_valid != '0 ||
            pending.size() != 0) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    tb_check(guard < 100000, "traffic drained");
    repeat (3) @(negedge clk);
    tb_check(idle, "idle after the traffic drained");
  endtask

  // Traffic from every client at random rates, checked result by result
  task automatic random_traffic(int unsigned count, int unsigned min_rate);
    for (int c = 0; c < NumCryClients; c++) begin
      rate[c] = $urandom_range(min_rate, 100);
      to_send[c] = count;
    end
    wait_drained();
  endtask

  // Random rates per client
  task automatic test_random(int unsigned count);
    tb_info($sformatf("random: %0d requests per client", count));
    random_traffic(count, 10);
  endtask

  // Every client always asks, so a request is taken in every cycle
  task automatic test_saturate(int unsigned count);
    longint unsigned grants_before;
    longint unsigned busy_before;
    tb_info($sformatf("saturate: %0d requests per client", count));
    grants_before = grant_cycles;
    busy_before   = busy_cycles;
    for (int c = 0; c < NumCryClients; c++) begin
      rate[c] = 100;
      to_send[c] = count;
    end
    wait_drained();
    tb_check(grant_cycles - grants_before == busy_cycles - busy_before, $sformatf(
             "%0d grants in %0d cycles with a request",
             grant_cycles - grants_before,
             busy_cycles - busy_before
             ));
    tb_info($sformatf(
            "saturate: %0d grants in %0d busy cycles",
            grant_cycles - grants_before,
            busy_cycles - busy_before
            ));
  endtask

  // One client alone, and the sequencer client tied off
  task automatic test_single();
    for (int c = 0; c < NumCryClients; c++) begin
      tb_info($sformatf("single: client %0d alone", c));
      rate = '{default: 0};
      rate[c] = 100;
      to_send[c] = 200;
      wait_drained();
    end
    tb_info("single: data path and metadata together");
    rate = '{100, 70};
    to_send = '{500, 500};
    wait_drained();
  endtask

  // Reset after at least min_wait cycles of full-rate traffic from every client
  task automatic reset_in_traffic(int unsigned min_wait);
    for (int c = 0; c < NumCryClients; c++) begin
      rate[c] = 100;
      to_send[c] = 1000;
    end
    repeat ($urandom_range(min_wait, 60)) @(negedge clk);
    apply_reset($urandom_range(1, 4));
  endtask

  // Reset with results in flight, then a request in the first cycle after
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      tb_info($sformatf("reset: round %0d", round));
      reset_in_traffic(5);
      tb_check(pending.size() == 0, "model cleared");
      for (int c = 0; c < NumCryClients; c++) to_send[c] = 20;
      rate = '{default: 100};
      wait_drained();
    end
  endtask

  // Drive one answer that no request asked for
  task automatic stray_answer();
    stray_rsp.data = {LineW / 32{$urandom}};
    stray_rsp.mac  = {$urandom, $urandom};
    stray_valid    = 1'b1;
    @(negedge clk);
    stray_valid = 1'b0;
  endtask

  // Hold the clients for a post-reset clear and drive stray answers in its first
  // cycle, half way through and in its last cycle
  task automatic quiet_clear(string phase);
    longint unsigned first_answer;
    tb_info($sformatf("stray: %s, %0d cycles without requests", phase, ClearCycles));
    tb_check(pending.size() == 0 && req_valid == '0, "nothing outstanding before the clear");
    first_answer = quiet_answers;
    quiet = 1'b1;
    for (int unsigned k = 0; k < ClearCycles; k++) begin
      if (k == 0 || k == ClearCycles / 2 || k == ClearCycles - 1) stray_answer();
      else @(negedge clk);
      tb_check(idle, $sformatf("idle in cycle %0d of the clear", k));
    end
    repeat (3) @(negedge clk);
    quiet = 1'b0;
    tb_check(pending.size() == 0, "no result expected");
    tb_info($sformatf("stray: %s, %0d answers dropped", phase, quiet_answers - first_answer));
    tb_check(quiet_answers - first_answer >= 3, "stray answers driven");
  endtask

  // Answers with no tag queued: during the clear after the first reset, after
  // the clear once traffic has drained, and from an engine left running through
  // resets in mid-traffic
  task automatic test_stray();
    longint unsigned first_answer;
    keep_engine = 1'b1;
    quiet_clear("after the first reset");
    random_traffic(200, 30);
    quiet_clear("after traffic drained");
    random_traffic(200, 30);
    for (int round = 0; round < 6; round++) begin
      tb_info($sformatf("stray: reset in mid-traffic, round %0d", round));
      first_answer = quiet_answers;
      reset_in_traffic(20);
      quiet_clear("engine kept through the reset");
      tb_check(quiet_answers - first_answer > 3, $sformatf(
               "%0d answers from before the reset", quiet_answers - first_answer - 3));
      random_traffic(50, 30);
    end
  endtask

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  initial begin
    cycle = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    keep_engine = 1'b0;
    stray_valid = 1'b0;
    stray_rsp = '0;
    quiet = 1'b0;
    quiet_answers = 0;
    req_valid = '0;
    req = '0;
    max_wait = 0;
    accepted = 0;
    answered = 0;
    checked_macs = 0;
    failed_macs = 0;
    busy_cycles = 0;
    grant_cycles = 0;
    for (int c = 0; c < NumCryClients; c++) begin
      next_tag[c] = cry_tag_t'($urandom);
      rate[c] = 0;
    end
    for (int k = 0; k < NumKeyIds; k++)
    u_engine.load_key(keyid_t'(k), {$urandom, $urandom, $urandom, $urandom});
    clear_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    case (test_name)
      "random": begin
        test_random(3000);
        test_saturate(2000);
      end
      "single": test_single();
      "reset":  test_reset();
      "stray":  test_stray();
      default:  tb_error($sformatf("unknown test %s", test_name));
    endcase

    tb_info($sformatf(
            "%0d accepted, %0d answered, %0d MACs checked, %0d mismatches, longest wait %0d",
            accepted,
            answered,
            checked_macs,
            failed_macs,
            max_wait
            ));
    if (test_name != "reset" && test_name != "stray") begin
      tb_check(accepted == answered && accepted > 0, "every accepted request answered");
      tb_check(failed_macs > 0 && failed_macs < checked_macs, "both MAC outcomes seen");
    end
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", error_count);
    $finish;
  end

endmodule
