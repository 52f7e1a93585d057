// Agent link: credits, channel queues, Retry and CreditGrant

module tb_link_bfm
  import nhn_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter bit HasSnoop = 1'b1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output logic      req_valid_o,
    output req_msg_t  req_o,
    input  logic      req_credit_i,
    output logic      arsp_valid_o,
    output arsp_msg_t arsp_o,
    input  logic      arsp_credit_i,
    output logic      adat_valid_o,
    output adat_msg_t adat_o,
    input  logic      adat_credit_i,
    input  logic      snp_valid_i,
    input  snp_msg_t  snp_i,
    output logic      snp_credit_o,
    input  logic      hrsp_valid_i,
    input  hrsp_msg_t hrsp_i,
    output logic      hrsp_credit_o,
    input  logic      hdat_valid_i,
    input  hdat_msg_t hdat_i,
    output logic      hdat_credit_o
);

  localparam int unsigned ChSnp = 0;
  localparam int unsigned ChHrsp = 1;
  localparam int unsigned ChHdat = 2;
  localparam int unsigned NumRx = 3;
  localparam int unsigned MaxAgentCredits = 15;

  typedef struct {
    snp_msg_t        msg;
    longint unsigned t;
  } snp_rx_t;

  typedef struct {
    hrsp_msg_t       msg;
    longint unsigned t;
  } hrsp_rx_t;

  typedef struct {
    hdat_msg_t       msg;
    longint unsigned t;
  } hdat_rx_t;

  // Knobs: buffer size offered to the home node and credit return delay
  int unsigned buf_size[NumRx];
  int unsigned delay_min[NumRx];
  int unsigned delay_max[NumRx];
  bit credit_hold[NumRx];
  bit arsp_hold;
  bit pop_hold[NumRx];
  bit junk_idle;

  // Receive side
  int unsigned occupancy[NumRx];
  int unsigned in_home[NumRx];
  int unsigned ready_credits[NumRx];
  longint unsigned delay_line[NumRx][$];
  snp_rx_t snp_buf[$];
  hrsp_rx_t hrsp_buf[$];
  hdat_rx_t hdat_buf[$];
  snp_rx_t snp_app[$];
  hrsp_rx_t hrsp_app[$];
  hdat_rx_t hdat_app[$];

  // Send side
  req_msg_t req_q[$];
  arsp_msg_t arsp_q[$];
  adat_msg_t adat_q[$];
  int unsigned req_cred;
  int unsigned arsp_cred;
  int unsigned adat_cred;
  int unsigned req_cred_total;

  // Retry and grants
  req_msg_t sent[txn_id_t];
  req_msg_t retry_q[$];
  int unsigned retries_seen;
  int unsigned grants_seen;
  int unsigned requests_sent;
  longint unsigned first_req_credit;

  // Cycles since reset release; credits wait out the block's reset synchronizer
  int unsigned since_reset;
  bit early_credits;

  logic hdat_expect_beat1;
  txn_id_t hdat_last_txn;

  int unsigned seed_base;

  initial begin
    seed_base = $urandom() ^ (32'(PortIndex + 1) * 32'h85EB_CA6B);
    for (int i = 0; i < NumRx; i++) begin
      buf_size[i] = 4;
      delay_min[i] = 0;
      delay_max[i] = 0;
      credit_hold[i] = 0;
      pop_hold[i] = 0;
    end
    junk_idle = 1;
    early_credits = 0;
  end

  // Queue messages for sending
  function automatic void send_req(req_msg_t msg);
    if (!msg.granted) sent[msg.txn_id] = msg;
    req_q.push_back(msg);
  endfunction

  function automatic void send_arsp(arsp_msg_t msg);
    arsp_q.push_back(msg);
  endfunction

  // Queue both beats of a line so that nothing comes between them
  function automatic void send_line(adat_op_e op, trk_idx_t trk, trk_gen_t gen, logic valid,
                                    cache_state_e state, logic dirty, line_data_t data);
    adat_msg_t beat;
    for (int b = 0; b < BeatsPerLine; b++) begin
      beat.op = op;
      beat.trk = trk;
      beat.gen = gen;
      beat.valid = valid;
      beat.state = state;
      beat.dirty = dirty;
      beat.beat = 1'(b);
      beat.data = data[b*BeatW+:BeatW];
      adat_q.push_back(beat);
    end
  endfunction

  function automatic void txn_closed(txn_id_t txn);
    sent.delete(txn);
  endfunction

  function automatic int unsigned retried_unsent();
    return retry_q.size();
  endfunction

  function automatic bit idle();
    return req_q.size() == 0 && arsp_q.size() == 0 && adat_q.size() == 0 && retry_q.size() == 0 &&
        snp_buf.size() == 0 && hrsp_buf.size() == 0 && hdat_buf.size() == 0 &&
        snp_app.size() == 0 && hrsp_app.size() == 0 && hdat_app.size() == 0;
  endfunction

  function automatic void dump();
    $display("    link: credits req %0d rsp %0d data %0d; queued req %0d rsp %0d data %0d",
             req_cred, arsp_cred, adat_cred, req_q.size(), arsp_q.size(), adat_q.size());
    $display("    link: buffered snp %0d rsp %0d data %0d; home holds %0d %0d %0d credits",
             snp_buf.size(), hrsp_buf.size(), hdat_buf.size(), in_home[ChSnp], in_home[ChHrsp],
             in_home[ChHdat]);
  endfunction

  // Change the credit behaviour of one home-to-agent channel
  function automatic void set_backpressure(int unsigned ch, int unsigned size, int unsigned dmin,
                                           int unsigned dmax);
    buf_size[ch]  = (size > MaxAgentCredits) ? MaxAgentCredits : ((size == 0) ? 1 : size);
    delay_min[ch] = dmin;
    delay_max[ch] = (dmax < dmin) ? dmin : dmax;
  endfunction

  function automatic logic [255:0] junk256();
    return {8{$urandom()}};
  endfunction

  // Drive the request channel
  bit seeded_1;

  always @(posedge clk_i or negedge rst_ni) begin
    // Give every process of every instance a stream of its own
    if (!seeded_1) begin
      process::self().srandom(seed_base + 1);
      seeded_1 = 1;
    end
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
      req_o <= '0;
      req_cred = 0;
      req_cred_total = 0;
      first_req_credit = 0;
      req_q.delete();
      sent.delete();
      retry_q.delete();
    end else begin
      if (req_credit_i) begin
        req_cred++;
        req_cred_total++;
        if (req_cred_total == 1) first_req_credit = cycle;
        if (req_cred > ReqCredits)
          tb_error($sformatf(
                   "port %0d: request credits exceed the buffer of %0d", PortIndex, ReqCredits));
      end
      if (req_q.size() != 0 && req_cred != 0) begin
        req_o <= req_q.pop_front();
        req_valid_o <= 1'b1;
        req_cred--;
        requests_sent++;
      end else begin
        req_valid_o <= 1'b0;
        if (junk_idle) req_o <= req_msg_t'({junk256(), junk256()});
      end
    end
  end

  // Drive the agent response channel
  bit seeded_2;

  always @(posedge clk_i or negedge rst_ni) begin
    // Give every process of every instance a stream of its own
    if (!seeded_2) begin
      process::self().srandom(seed_base + 2);
      seeded_2 = 1;
    end
    if (!rst_ni) begin
      arsp_valid_o <= 1'b0;
      arsp_o <= '0;
      arsp_cred = 0;
      arsp_q.delete();
    end else begin
      if (arsp_credit_i) begin
        arsp_cred++;
        if (arsp_cred > ArspCredits)
          tb_error($sformatf(
                   "port %0d: response credits exceed the buffer of %0d", PortIndex, ArspCredits));
      end
      if (arsp_q.size() != 0 && arsp_cred != 0 && !arsp_hold) begin
        arsp_o <= arsp_q.pop_front();
        arsp_valid_o <= 1'b1;
        arsp_cred--;
      end else begin
        arsp_valid_o <= 1'b0;
        if (junk_idle) arsp_o <= arsp_msg_t'($urandom());
      end
    end
  end

  // Drive the agent data channel
  bit seeded_3;

  always @(posedge clk_i or negedge rst_ni) begin
    // Give every process of every instance a stream of its own
    if (!seeded_3) begin
      process::self().srandom(seed_base + 3);
      seeded_3 = 1;
    end
    if (!rst_ni) begin
      adat_valid_o <= 1'b0;
      adat_o <= '0;
      adat_cred = 0;
      adat_q.delete();
    end else begin
      if (adat_credit_i) begin
        adat_cred++;
        if (adat_cred > AdatCredits)
          tb_error($sformatf(
                   "port %0d: data credits exceed the buffer of %0d", PortIndex, AdatCredits));
      end
      if (adat_q.size() != 0 && adat_cred != 0) begin
        adat_o <= adat_q.pop_front();
        adat_valid_o <= 1'b1;
        adat_cred--;
      end else begin
        adat_valid_o <= 1'b0;
        if (junk_idle) adat_o <= adat_msg_t'({junk256(), junk256()});
      end
    end
  end

  // Handle Retry and CreditGrant; pass every other response on
  function automatic void take_hrsp(hrsp_rx_t rx);
    req_msg_t m;
    case (rx.msg.op)
      HrspRetry: begin
        retries_seen++;
        if (!sent.exists(rx.msg.txn_id)) begin
          tb_error($sformatf(
                   "port %0d: Retry for txn %0d that is not outstanding", PortIndex, rx.msg.txn_id
                   ));
          return;
        end
        m = sent[rx.msg.txn_id];
        sent.delete(rx.msg.txn_id);
        m.granted = 1'b1;
        retry_q.push_back(m);
        tb_debug($sformatf(
                 "port %0d: Retry txn %0d (%0d waiting)", PortIndex, m.txn_id, retry_q.size()));
        if (retry_q.size() > MaxOutstanding)
          tb_error($sformatf("port %0d: more than %0d retried requests", PortIndex, MaxOutstanding
                   ));
      end
      HrspCreditGrant: begin
        grants_seen++;
        if (retry_q.size() == 0) begin
          tb_error($sformatf("port %0d: CreditGrant without a retried request", PortIndex));
          return;
        end
        m = retry_q.pop_front();
        req_q.push_back(m);
        tb_debug($sformatf("port %0d: CreditGrant, resend txn %0d", PortIndex, m.txn_id));
      end
      default: hrsp_app.push_back(rx);
    endcase
  endfunction

  // Receive home-to-agent channels and return credits
  bit seeded_4;

  always @(posedge clk_i or negedge rst_ni) begin
    // Give every process of every instance a stream of its own
    if (!seeded_4) begin
      process::self().srandom(seed_base + 4);
      seeded_4 = 1;
    end
    if (!rst_ni) begin
      snp_credit_o  <= 1'b0;
      hrsp_credit_o <= 1'b0;
      hdat_credit_o <= 1'b0;
      for (int ch = 0; ch < NumRx; ch++) begin
        occupancy[ch] = 0;
        in_home[ch] = 0;
        ready_credits[ch] = 0;
        delay_line[ch].delete();
      end
      snp_buf.delete();
      hrsp_buf.delete();
      hdat_buf.delete();
      snp_app.delete();
      hrsp_app.delete();
      hdat_app.delete();
      hdat_expect_beat1 = 1'b0;
      since_reset = 0;
    end else begin
      logic [NumRx-1:0] pulse;
      if (since_reset < SyncCycles) since_reset++;

      // Capture arrivals
      if (HasSnoop && snp_valid_i) begin
        snp_rx_t rx;
        rx.msg = snp_i;
        rx.t   = cycle;
        if (in_home[ChSnp] == 0)
          tb_error($sformatf("port %0d: snoop received without a credit", PortIndex));
        else in_home[ChSnp]--;
        occupancy[ChSnp]++;
        snp_buf.push_back(rx);
      end
      if (hrsp_valid_i) begin
        hrsp_rx_t rx;
        rx.msg = hrsp_i;
        rx.t   = cycle;
        if (in_home[ChHrsp] == 0)
          tb_error($sformatf("port %0d: response received without a credit", PortIndex));
        else in_home[ChHrsp]--;
        occupancy[ChHrsp]++;
        hrsp_buf.push_back(rx);
      end
      if (hdat_valid_i) begin
        hdat_rx_t rx;
        rx.msg = hdat_i;
        rx.t   = cycle;
        if (in_home[ChHdat] == 0)
          tb_error($sformatf("port %0d: data beat received without a credit", PortIndex));
        else in_home[ChHdat]--;
        if (hdat_expect_beat1) begin
          tb_check(hdat_i.beat == 1'b1 && hdat_i.txn_id == hdat_last_txn, $sformatf(
                   "port %0d: CompData beat 1 of txn %0d missing", PortIndex, hdat_last_txn));
          hdat_expect_beat1 = 1'b0;
        end else begin
          tb_check(hdat_i.beat == 1'b0, $sformatf("port %0d: CompData starts with beat 1", PortIndex
                   ));
          hdat_expect_beat1 = 1'b1;
          hdat_last_txn = hdat_i.txn_id;
        end
        occupancy[ChHdat]++;
        hdat_buf.push_back(rx);
        tb_debug($sformatf(
                 "port %0d: CompData beat %0d txn %0d state %0d poison %0d",
                 PortIndex,
                 hdat_i.beat,
                 hdat_i.txn_id,
                 hdat_i.state,
                 hdat_i.poison
                 ));
      end

      // Consume one message per channel and cycle
      if (snp_buf.size() != 0 && !pop_hold[ChSnp]) begin
        snp_app.push_back(snp_buf.pop_front());
        occupancy[ChSnp]--;
      end
      if (hrsp_buf.size() != 0 && !pop_hold[ChHrsp]) begin
        take_hrsp(hrsp_buf.pop_front());
        occupancy[ChHrsp]--;
      end
      if (hdat_buf.size() != 0 && !pop_hold[ChHdat]) begin
        hdat_app.push_back(hdat_buf.pop_front());
        occupancy[ChHdat]--;
      end

      // Schedule freed slots for return, then pulse matured credits
      for (int ch = 0; ch < NumRx; ch++) begin
        int signed avail;
        if (ch == ChSnp && !HasSnoop) begin
          pulse[ch] = 1'b0;
          continue;
        end
        avail = int'(buf_size[ch]) - int'(occupancy[ch]) - int'(in_home[ch]) -
            int'(delay_line[ch].size()) - int'(ready_credits[ch]);
        while (avail > 0 && !credit_hold[ch]) begin
          delay_line[ch].push_back(cycle + $urandom_range(delay_min[ch], delay_max[ch]));
          avail--;
        end
        for (int i = delay_line[ch].size() - 1; i >= 0; i--) begin
          if (delay_line[ch][i] <= cycle) begin
            delay_line[ch].delete(i);
            ready_credits[ch]++;
          end
        end
        pulse[ch] = (ready_credits[ch] != 0) && (early_credits || since_reset >= SyncCycles);
        if (pulse[ch]) begin
          ready_credits[ch]--;
          in_home[ch]++;
        end
      end
      if (pulse[ChHdat]) tb_debug($sformatf("port %0d: data credit returned", PortIndex));
      snp_credit_o  <= pulse[ChSnp];
      hrsp_credit_o <= pulse[ChHrsp];
      hdat_credit_o <= pulse[ChHdat];
    end
  end

endmodule
