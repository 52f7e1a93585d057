// Recovery sequence test sequences

module tb_rcv_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned EvtRecovery = 28;
  localparam int unsigned ChHrsp = 1;
  localparam int unsigned SeqLimit = 20000;
  localparam int unsigned ResetCycles = 20;
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInit = 6'd7;

  // A request that arrives this many cycles after the failing one has been decided on
  localparam int unsigned DecideMargin = 24;

  // A CreditGrant reserved in the cycle of the failing decision, or earlier, is still sent once
  // its port's response channel is free. Those in this many cycles after the window opens are
  // taken as such, and every later one is an error.
  localparam int unsigned GrantSlack = 64;

  // Tests of this module
  string known[$] = '{
      "recovery_waiter",
      "recovery_writebacks",
      "recovery_dirty_cores",
      "recovery_reencrypt",
      "recovery_region_init",
      "recovery_second_entry",
      "recovery_reset",
      "recovery_flush_passes",
      "recovery_retry_grant",
      "recovery_scrubber",
      "recovery_step_arrivals"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // Recovery model: sequences begun since the last reset, and one sequence as the ports saw it
  int unsigned sequences;

  typedef struct {
    longint unsigned flush_t[NumCores];
    longint unsigned done_t[NumCores];
    longint unsigned first_flush;
    longint unsigned last_done;
    bit              complete;
  } rcv_seq_t;

  // What the agents saw of a sequence, by kind of request
  typedef struct {
    int unsigned retried;
    int unsigned writebacks;
    int unsigned evicts;
    int unsigned granted;
    int unsigned grants;
  } rcv_stats_t;

  int unsigned fresh_count;

  // Plaintext lines outside the sets that the tests break (12'h2A0 to 12'h350)
  function automatic line_addr_t fresh_line();
    line_addr_t a;
    sf_set_t set;
    forever begin
      fresh_count++;
      a   = line_addr_t'(30'h0090_0000) + line_addr_t'(fresh_count * 37);
      set = line_set(a);
      if (!(set_bank(set) == '0 && set >= sf_set_t'(12'h2A0) && set <= sf_set_t'(12'h350))) break;
    end
    return a;
  endfunction

  // Requests
  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 0, r);
  endtask

  task automatic store(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_store(c, a, r);
  endtask

  task automatic load(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_load(c, a, r);
  endtask

  task automatic evict(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_evict(c, a, r);
  endtask

  function automatic int unsigned snoop_mark();
    return tb_top.snoop_log.size();
  endfunction

  task automatic wait_done(input string name, ref tb_result_t r, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !r.done; i++) @(posedge tb_top.clk);
    tb_check(r.done, $sformatf("%s: no answer within %0d cycles", name, limit));
  endtask

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  // Core model knobs and counters by index
  function automatic int unsigned flush_done_count(int unsigned c);
    case (c)
      0: return tb_top.gen_core[0].u_bfm.flush_done_sent;
      1: return tb_top.gen_core[1].u_bfm.flush_done_sent;
      2: return tb_top.gen_core[2].u_bfm.flush_done_sent;
      default: return tb_top.gen_core[3].u_bfm.flush_done_sent;
    endcase
  endfunction

  function automatic int unsigned flush_count(int unsigned c);
    case (c)
      0: return tb_top.gen_core[0].u_bfm.flushes_seen;
      1: return tb_top.gen_core[1].u_bfm.flushes_seen;
      2: return tb_top.gen_core[2].u_bfm.flushes_seen;
      default: return tb_top.gen_core[3].u_bfm.flushes_seen;
    endcase
  endfunction

  function automatic int unsigned flush_writeback_count(int unsigned c);
    case (c)
      0: return tb_top.gen_core[0].u_bfm.flush_writebacks;
      1: return tb_top.gen_core[1].u_bfm.flush_writebacks;
      2: return tb_top.gen_core[2].u_bfm.flush_writebacks;
      default: return tb_top.gen_core[3].u_bfm.flush_writebacks;
    endcase
  endfunction

  function automatic void send_flush_done(int unsigned c);
    case (c)
      0: tb_top.gen_core[0].u_bfm.send_flush_done();
      1: tb_top.gen_core[1].u_bfm.send_flush_done();
      2: tb_top.gen_core[2].u_bfm.send_flush_done();
      default: tb_top.gen_core[3].u_bfm.send_flush_done();
    endcase
  endfunction

  function automatic void hold_flush_done(int unsigned c, bit on);
    case (c)
      0: tb_top.gen_core[0].u_bfm.flush_done_hold = on;
      1: tb_top.gen_core[1].u_bfm.flush_done_hold = on;
      2: tb_top.gen_core[2].u_bfm.flush_done_hold = on;
      default: tb_top.gen_core[3].u_bfm.flush_done_hold = on;
    endcase
  endfunction

  function automatic int unsigned core_lines(int unsigned c);
    case (c)
      0: return tb_top.gen_core[0].u_bfm.valid_lines();
      1: return tb_top.gen_core[1].u_bfm.valid_lines();
      2: return tb_top.gen_core[2].u_bfm.valid_lines();
      default: return tb_top.gen_core[3].u_bfm.valid_lines();
    endcase
  endfunction

  function automatic void stall_snoops(int unsigned c, bit on);
    tb_top.core_snoop_knobs(c, on, 0, 0);
  endfunction

  // Start logging every channel
  task automatic begin_test(input string name);
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    sequences = 0;
    tb_info({name, ": start"});
  endtask

  // Make one entry of a set of bank 0 uncorrectable
  task automatic break_set(input sf_set_t set);
    tb_top.u_cex_tests.break_set(set);
  endtask

  // Give every core dirty lines and share one clean line among all of them
  task automatic hold_lines(input int unsigned dirty, output line_addr_t lines[$]);
    tb_result_t r;
    line_addr_t shared = fresh_line();
    lines.delete();
    for (int c = 0; c < NumCores; c++) begin
      for (int n = 0; n < dirty; n++) begin
        line_addr_t a = fresh_line();
        store(c, a, r);
        tb_check(r.done && !r.poison, $sformatf("set-up store of %h by core %0d failed", a, c));
        lines.push_back(a);
      end
    end
    for (int c = 0; c < NumCores; c++) load(c, shared, r);
    lines.push_back(shared);
    tb_info($sformatf("every core holds %0d dirty lines, and all four share line %h", dirty, shared
            ));
  endtask

  // Wait until every core has answered one more SnpFlushAll with FlushDone, then for the
  // clear of the filter
  task automatic wait_end(input string name, input int unsigned base_done[NumCores],
                          input int unsigned limit, output bit ended);
    longint unsigned t0 = cycle;
    ended = 0;
    while (cycle - t0 < limit) begin
      bit all = 1;
      for (int c = 0; c < NumCores; c++) all &= flush_done_count(c) > base_done[c];
      if (all) begin
        ended = 1;
        break;
      end
      @(posedge tb_top.clk);
    end
    if (!ended) begin
      for (int c = 0; c < NumCores; c++)
      tb_info($sformatf(
              "%s: core %0d has seen %0d SnpFlushAll and sent %0d FlushDone",
              name,
              c,
              flush_count(
                  c
              ),
              flush_done_count(
                  c
              )
              ));
    end
    tb_check(ended, $sformatf(
             "%s: no FlushDone from every core within %0d cycles, the recovery sequence did not run",
             name,
             limit
             ));
    if (ended) begin
      sequences++;
      tb_info({name, ": every core has sent FlushDone"});
      tb_top.wait_cycles(SfClearCycles + 50);
    end
  endtask

  function automatic longint unsigned first_flush_time(int unsigned mark);
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
    if (tb_top.snoop_log[i].op == SnpFlushAll) return tb_top.snoop_log[i].t;
    return cycle;
  endfunction

  function automatic void flush_base(output int unsigned base_done[NumCores]);
    for (int c = 0; c < NumCores; c++) base_done[c] = flush_done_count(c);
  endfunction

  // First answer to a request on its port after its arrival: a home response other than
  // CreditGrant, or the first CompData beat
  function automatic bit first_answer(int unsigned port, txn_id_t txn, longint unsigned after,
                                      output hrsp_op_e op, output bit data,
                                      output longint unsigned t);
    bit found = 0;
    op = HrspComp;
    data = 0;
    t = 0;
    foreach (tb_top.hrsp_log[i]) begin
      if (tb_top.hrsp_log[i].t <= after || tb_top.hrsp_log[i].port != port ||
          tb_top.hrsp_log[i].msg.op == HrspCreditGrant || tb_top.hrsp_log[i].msg.txn_id != txn)
        continue;
      op = hrsp_op_e'(tb_top.hrsp_log[i].msg.op);
      t = tb_top.hrsp_log[i].t;
      found = 1;
      break;
    end
    foreach (tb_top.hdat_log[i]) begin
      if (tb_top.hdat_log[i].t <= after || tb_top.hdat_log[i].port != port ||
          tb_top.hdat_log[i].msg.beat != 1'b0 || tb_top.hdat_log[i].msg.txn_id != txn)
        continue;
      if (!found || tb_top.hdat_log[i].t < t) begin
        data = 1;
        t = tb_top.hdat_log[i].t;
        found = 1;
      end
      break;
    end
    return found;
  endfunction

  // Find a request in the log of what the agents sent
  function automatic bit find_request(int unsigned port, req_op_e op, line_addr_t addr,
                                      longint unsigned after, output req_msg_t msg,
                                      output longint unsigned t);
    msg = '0;
    t   = 0;
    foreach (tb_top.req_log[i]) begin
      if (tb_top.req_log[i].t < after || tb_top.req_log[i].port != port ||
          tb_top.req_log[i].msg.op != op || tb_top.req_log[i].msg.addr != addr)
        continue;
      msg = tb_top.req_log[i].msg;
      t   = tb_top.req_log[i].t;
      return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned retries_between(int unsigned port, txn_id_t txn,
                                                  longint unsigned t0, longint unsigned t1);
    int unsigned n = 0;
    foreach (tb_top.grant_log[i]) begin
      if (tb_top.grant_log[i].t >= t0 && tb_top.grant_log[i].t <= t1 &&
          tb_top.grant_log[i].port == port && tb_top.grant_log[i].msg.op == HrspRetry &&
          tb_top.grant_log[i].msg.txn_id == txn)
        n++;
    end
    return n;
  endfunction

  // Check one sequence at the ports: one SnpFlushAll per core and a FlushDone after it, no
  // other snoop while the cores flush, and from w_start to the last FlushDone no CreditGrant,
  // Retry for every new request but WriteBack and Evict, WriteGo for every WriteBack, Comp for
  // every Evict, and no Retry and a late answer for a request that uses a grant
  task automatic check_sequence(input string name, input int unsigned mark,
                                input longint unsigned w_start, output rcv_seq_t seq,
                                output rcv_stats_t st);
    int unsigned flushes[NumCores];
    int unsigned others = 0;
    rcv_stats_t counts;
    seq.complete = 1;
    seq.first_flush = '1;
    seq.last_done = 0;
    counts.retried = 0;
    counts.writebacks = 0;
    counts.evicts = 0;
    counts.granted = 0;
    counts.grants = 0;
    st = counts;
    for (int c = 0; c < NumCores; c++) begin
      flushes[c] = 0;
      seq.flush_t[c] = 0;
      seq.done_t[c] = 0;
    end

    // SnpFlushAll and FlushDone of every core
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      tb_snoop_t s = tb_top.snoop_log[i];
      if (s.op != SnpFlushAll) continue;
      if (flushes[s.core] == 0) seq.flush_t[s.core] = s.t;
      flushes[s.core]++;
    end
    for (int c = 0; c < NumCores; c++) begin
      tb_check(flushes[c] == 1, $sformatf(
               "%s: core %0d got %0d SnpFlushAll, expected one", name, c, flushes[c]));
      if (flushes[c] == 0) begin
        seq.complete = 0;
        continue;
      end
      foreach (tb_top.arsp_log[i]) begin
        if (tb_top.arsp_log[i].port == c && tb_top.arsp_log[i].msg.op == ArspFlushDone &&
            tb_top.arsp_log[i].t > seq.flush_t[c]) begin
          seq.done_t[c] = tb_top.arsp_log[i].t;
          break;
        end
      end
      tb_check(seq.done_t[c] != 0, $sformatf("%s: no FlushDone from core %0d", name, c));
      if (seq.done_t[c] == 0) seq.complete = 0;
      if (seq.flush_t[c] < seq.first_flush) seq.first_flush = seq.flush_t[c];
      if (seq.done_t[c] > seq.last_done) seq.last_done = seq.done_t[c];
    end
    if (!seq.complete) return;

    // The first SnpFlushAll is inside the sequence even when the fault's decision came sooner
    if (seq.first_flush < w_start) w_start = seq.first_flush;
    tb_info($sformatf(
            "%s: SnpFlushAll from cycle %0d, last FlushDone at %0d, window from %0d",
            name,
            seq.first_flush,
            seq.last_done,
            w_start
            ));

    // Active transactions drained before the flush, so only SnpFlushAll goes out
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      tb_snoop_t s = tb_top.snoop_log[i];
      if (s.t < seq.first_flush || s.t > seq.last_done || s.op == SnpFlushAll) continue;
      others++;
      if (others <= 4)
        tb_error($sformatf(
                 "%s: %s %h to core %0d at %0d while the cores flush",
                 name,
                 snp_name(
                     s.op
                 ),
                 s.addr,
                 s.core,
                 s.t
                 ));
    end
    check_count++;

    // No CreditGrant until the end but those reserved before the sequence
    foreach (tb_top.hrsp_log[i]) begin
      if (tb_top.hrsp_log[i].t < w_start || tb_top.hrsp_log[i].t > seq.last_done ||
          tb_top.hrsp_log[i].msg.op != HrspCreditGrant)
        continue;
      if (tb_top.hrsp_log[i].t < w_start + GrantSlack) begin
        tb_info($sformatf(
                "%s: CreditGrant to port %0d at %0d, within the slack for one reserved before the sequence",
                name,
                tb_top.hrsp_log[i].port,
                tb_top.hrsp_log[i].t
                ));
        continue;
      end
      counts.grants++;
      if (counts.grants <= 4)
        tb_error($sformatf(
                 "%s: CreditGrant to port %0d at %0d during the recovery sequence",
                 name,
                 tb_top.hrsp_log[i].port,
                 tb_top.hrsp_log[i].t
                 ));
    end
    check_count++;

    // Every request that arrived in the window
    foreach (tb_top.req_log[i]) begin
      req_event_answer(name, tb_top.req_log[i].port, tb_top.req_log[i].msg, tb_top.req_log[i].t,
                       w_start, seq.last_done, counts);
    end
    st = counts;
    tb_info($sformatf(
            "%s: in the sequence %0d requests retried, %0d WriteBacks got WriteGo, %0d Evicts got Comp, %0d granted requests waited",
            name,
            st.retried,
            st.writebacks,
            st.evicts,
            st.granted
            ));
  endtask

  function automatic void req_event_answer(string name, int unsigned port, req_msg_t m,
                                           longint unsigned t, longint unsigned w_start,
                                           longint unsigned w_end, ref rcv_stats_t st);
    hrsp_op_e op;
    bit data;
    longint unsigned ta;
    string what;
    if (t < w_start || t > w_end) return;
    what = $sformatf(
        "%s: port %0d %s %h txn %0d%0s at %0d",
        name,
        port,
        op_name(
            req_op_e'(m.op)
        ),
        m.addr,
        m.txn_id,
        m.granted ? " with a grant" : "",
        t
    );
    if (!first_answer(port, m.txn_id, t, op, data, ta)) begin
      tb_error({what, ": never answered"});
      return;
    end
    case (req_op_e'(m.op))
      ReqWriteBack: begin
        tb_check(!data && op == HrspWriteGo, {what, ": not answered WriteGo in flush mode"});
        st.writebacks++;
      end
      ReqEvict: begin
        tb_check(!data && op == HrspComp, {what, ": not answered Comp in flush mode"});
        st.evicts++;
      end
      default: begin
        if (m.granted) begin
          tb_check(data || op != HrspRetry, {what, ": answered Retry"});
          tb_check(ta > w_end, $sformatf("%s: served at %0d, before the sequence ended", what, ta));
          st.granted++;
        end else begin
          tb_check(!data && op == HrspRetry, $sformatf(
                   "%s: answered %0s at %0d instead of Retry",
                   what,
                   data ? "CompData" : (op == HrspComp ? "Comp" : "WriteGo"),
                   ta
                   ));
          st.retried++;
        end
      end
    endcase
  endfunction

  // A request suspended by the sequence: served after its end and never retried
  task automatic check_suspended(input string name, input tb_result_t r, input int unsigned port,
                                 input rcv_seq_t seq);
    req_msg_t m;
    longint unsigned t;
    tb_check(r.done && !r.aborted, {name, ": did not complete"});
    if (!r.done || !seq.complete) return;
    tb_check(r.t_done > seq.last_done, $sformatf(
             "%s: completed at %0d, before the last FlushDone at %0d", name, r.t_done, seq.last_done
             ));
    if (!find_request(port, r.op, r.addr, r.t_issue, m, t)) begin
      tb_error({name, ": not found in the request log"});
      return;
    end
    tb_check(retries_between(port, m.txn_id, r.t_issue, r.t_done) == 0, {
             name, ": answered Retry although it was suspended"});
  endtask

  // RECOVERY against the sequences the model has seen, and REGION_LOCK against the model. No core
  // is fenced in these sequences, so their clears lock nothing, even where they read an
  // uncorrectable entry.
  task automatic check_recovery_count(input string name);
    logic [31:0] value;
    read_event(EvtRecovery, value);
    tb_check(value == sequences, $sformatf(
             "%s: RECOVERY reads %0d, expected %0d", name, value, sequences));
    tb_top.mp_check_locks();
  endtask

  // The record of an uncorrectable entry of a set names a line of that set, which cannot be
  // predicted because the entry's own bits are lost, and the port and key ID of the request
  // that read it. Take it into the model's records.
  task automatic expect_sf_record(input string name, input sf_set_t set, input keyid_t keyid,
                                  input port_idx_t port, input int unsigned count);
    bit found = 0;
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] value;
      line_addr_t addr;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0] || info[7:4] != ErrSfUncorrectable) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, value);
      addr = {hi[3:0], lo[31:6]};
      if (line_set(addr) != set) continue;
      found = 1;
      tb_info($sformatf(
              "%s: filter uncorrectable record names line %h, port %0d, key ID %0d, count %0d",
              name,
              addr,
              info[10:8],
              info[21:16],
              value[15:0]
              ));
      for (int k = 0; k < count; k++)
      tb_ref_pkg::expect_record(ErrSfUncorrectable, addr, keyid, port);
      break;
    end
    tb_check(found, $sformatf("%s: no filter uncorrectable record for set %h", name, set));
  endtask

  // After the clear no core is listed: a ReadOnce of a line that cores held before the flush
  // reads memory without a snoop
  task automatic check_unlisted(input string name, input line_addr_t lines[$]);
    int unsigned mark = snoop_mark();
    int unsigned snoops = 0;
    foreach (lines[i]) begin
      tb_result_t r;
      request(PortDma, ReqReadOnce, lines[i], r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "%s: ReadOnce of %h after the sequence failed", name, lines[i]));
    end
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      foreach (lines[k]) if (tb_top.snoop_log[i].addr == lines[k]) snoops++;
    end
    tb_check(snoops == 0, $sformatf(
             "%s: %0d snoops for lines that the cleared filter cannot list", name, snoops));
    tb_info($sformatf("%s: %0d lines read without a snoop after the clear", name, lines.size()));
  endtask

  // No core holds a line right after its FlushDone
  function automatic void check_caches_empty(string name);
    for (int c = 0; c < NumCores; c++) begin
      tb_check(core_lines(c) == 0, $sformatf(
               "%s: core %0d holds %0d lines after the sequence", name, c, core_lines(c)));
    end
  endfunction

  function automatic void expect_read(string name, tb_result_t r, cache_state_e state);
    tb_check(r.done && r.got_data && !r.poison && !r.err, $sformatf(
             "%s: done %0d data %0d poison %0d err %0d", name, r.done, r.got_data, r.poison, r.err
             ));
    tb_check(r.state == state, $sformatf(
             "%s: granted %s, expected %s", name, state_name(r.state), state_name(state)));
  endfunction

  task automatic finish_traffic();
    for (int c = 0; c < NumCores; c++) begin
      stall_snoops(c, 0);
      hold_flush_done(c, 0);
    end
    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // (a) Uncorrectable entry of a line with waiters, whose owner answers late
  task automatic test_waiter();
    string name = "recovery_waiter";
    sf_set_t set = sf_set_t'(12'h2A0);
    line_addr_t a = set_line(set, 1);
    line_addr_t t = set_line(set, 2);
    line_addr_t held[$];
    tb_result_t r;
    tb_result_t ru;
    tb_result_t rs;
    tb_result_t ro;
    tb_result_t rt;
    int unsigned mark;
    int unsigned base_done[NumCores];
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    begin_test(name);
    hold_lines(2, held);

    // A is the set's only line, so its entry is in the way that is broken below
    store(0, a, r);

    tb_info($sformatf(
            "%s: core 1 ReadUnique A, core 0 holds A dirty and answers late; core 2 and the DMA wait on A",
            name
            ));
    stall_snoops(0, 1);
    ru.done = 0;
    rs.done = 0;
    ro.done = 0;
    rt.done = 0;
    mark = snoop_mark();
    fork
      request(1, ReqReadUnique, a, ru);
    join_none
    tb_top.u_tests.wait_snoop(mark, 0, a, SnpUnique, 2000);
    fork
      request(2, ReqReadShared, a, rs);
    join_none
    tb_top.wait_cycles(20);
    fork
      request(PortDma, ReqReadOnce, a, ro);
    join_none
    tb_top.wait_cycles(20);
    tb_check(!ru.done && !rs.done && !ro.done, {name, ": a request on A completed too early"});

    tb_info({name, ": A's entry becomes uncorrectable, and core 3 ReadShared T of A's set meets it"
            });
    flush_base(base_done);
    mark = snoop_mark();
    break_set(set);
    t0 = cycle;
    fork
      request(3, ReqReadShared, t, rt);
    join_none
    tb_top.wait_cycles(60);
    tb_check(!rt.done, {name, ": ReadShared T completed, it should be suspended"});
    stall_snoops(0, 0);
    wait_end(name, base_done, SeqLimit, ended);
    check_caches_empty(name);
    wait_done({name, " ReadUnique A"}, ru, 2000);
    wait_done({name, " ReadShared A"}, rs, 5000);
    wait_done({name, " ReadOnce A"}, ro, 5000);
    wait_done({name, " ReadShared T"}, rt, 5000);

    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    expect_read({name, " ReadUnique A"}, ru, StateM);
    tb_check(ru.t_done < seq.first_flush, {
             name, ": the active ReadUnique ended after the flush began"});
    expect_read({name, " waiting ReadShared A"}, rs, StateE);
    check_suspended({name, " waiting ReadShared A"}, rs, 2, seq);
    expect_read({name, " waiting ReadOnce A"}, ro, StateI);
    check_suspended({name, " waiting ReadOnce A"}, ro, PortDma, seq);
    expect_read({name, " ReadShared T"}, rt, StateE);
    check_suspended({name, " ReadShared T"}, rt, 3, seq);
    tb_check(rs.t_done <= ro.t_done, {name, ": the waiters on A were not served in their order"});
    check_recovery_count(name);
    expect_sf_record(name, set, tb_top.agent_keyid(3), 3'd3, 1);
    check_unlisted(name, held);
    finish_traffic();
  endtask

  // (b) Uncorrectable entry with WriteBacks in flight, one of which crossed a snoop
  task automatic test_writebacks();
    string name = "recovery_writebacks";
    sf_set_t set = sf_set_t'(12'h2B0);
    line_addr_t t = set_line(set, 3);
    line_addr_t x = fresh_line();
    line_addr_t dirty[NumCores][$];
    line_addr_t inflight[$];
    tb_result_t r;
    tb_result_t ru;
    tb_result_t wx;
    tb_result_t rt;
    tb_result_t wbs[NumCores][3];
    int unsigned mark;
    int unsigned base_done[NumCores];
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    bit drained = 0;
    begin_test(name);
    load(2, set_line(set, 1), r);
    for (int c = 0; c < NumCores; c++) begin
      for (int n = 0; n < 3; n++) begin
        line_addr_t a = fresh_line();
        store(c, a, r);
        dirty[c].push_back(a);
      end
    end
    store(0, x, r);
    tb_top.u_mem.set_latency(10, 10, 300, 300);

    tb_info($sformatf(
            "%s: core 1 ReadUnique X crosses core 0's WriteBack X, which waits behind it", name));
    stall_snoops(0, 1);
    ru.done = 0;
    wx.done = 0;
    rt.done = 0;
    mark = snoop_mark();
    fork
      request(1, ReqReadUnique, x, ru);
    join_none
    tb_top.u_tests.wait_snoop(mark, 0, x, SnpUnique, 2000);
    fork
      evict(0, x, wx);
    join_none
    tb_top.wait_cycles(20);

    tb_info($sformatf(
            "%s: every core writes back three lines, with write responses 300 cycles late", name));
    for (int c = 0; c < NumCores; c++) begin
      for (int n = 0; n < 3; n++) begin
        automatic int unsigned core = c;
        automatic int unsigned k = n;
        wbs[core][k].done = 0;
        inflight.push_back(dirty[core][k]);
        fork
          evict(core, dirty[core][k], wbs[core][k]);
        join_none
      end
    end
    tb_top.wait_cycles(30);

    tb_info({name, ": core 2 ReadShared T meets an uncorrectable entry"});
    flush_base(base_done);
    mark = snoop_mark();
    break_set(set);
    t0 = cycle;
    fork
      request(2, ReqReadShared, t, rt);
      begin
        // The writes in flight reach memory before any SnpFlushAll
        for (int i = 0; i < SeqLimit; i++) begin
          bit seen = 0;
          for (int k = mark; k < tb_top.snoop_log.size(); k++)
          seen |= tb_top.snoop_log[k].op == SnpFlushAll;
          if (seen) break;
          @(posedge tb_top.clk);
        end
        foreach (inflight[i]) begin
          tb_check(tb_top.u_mem.peek(inflight[i]) == tb_ref_pkg::latest(inflight[i]), $sformatf(
                   "%s: WriteBack of %h in flight had not reached memory at the first SnpFlushAll",
                   name,
                   inflight[i]
                   ));
        end
        drained = 1;
      end
    join_none
    tb_top.wait_cycles(40);
    stall_snoops(0, 0);
    wait_end(name, base_done, SeqLimit, ended);
    check_caches_empty(name);
    wait_done({name, " ReadUnique X"}, ru, 2000);
    wait_done({name, " WriteBack X"}, wx, 2000);
    wait_done({name, " ReadShared T"}, rt, 5000);
    for (int c = 0; c < NumCores; c++)
      for (int n = 0; n < 3; n++)
        wait_done($sformatf("%s WriteBack %0d of core %0d", name, n, c), wbs[c][n], 2000);
    tb_check(drained, {name, ": no SnpFlushAll was seen"});

    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    expect_read({name, " ReadUnique X"}, ru, StateM);
    tb_check(wx.got_writego && !wx.got_comp, {
             name, ": WriteBack X woken during the sequence did not get WriteGo in flush mode"});
    for (int c = 0; c < NumCores; c++)
      for (int n = 0; n < 3; n++)
        tb_check(wbs[c][n].got_writego && !wbs[c][n].err, $sformatf(
                 "%s: WriteBack %0d of core %0d did not get WriteGo", name, n, c));
    expect_read({name, " ReadShared T"}, rt, StateE);
    check_suspended({name, " ReadShared T"}, rt, 2, seq);
    tb_check(tb_top.u_mem.peek(x) == tb_ref_pkg::latest(x), {
             name, ": memory does not hold core 1's line X after its flush"});
    check_recovery_count(name);
    expect_sf_record(name, set, tb_top.agent_keyid(2), 3'd2, 1);
    tb_top.u_mem.set_latency(10, 10, 10, 10);
    check_unlisted(name, inflight);
    finish_traffic();
  endtask

  // Every event counter against the counts seen at the ports of a plaintext run
  task automatic check_plain_events(input string name);
    int unsigned matched = 0;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      logic [31:0] value;
      longint unsigned expected;
      case (e)
        0, 1, 2, 3, 4, 5: expected = tb_top.req_seen[e] - tb_top.evt_seen[EvtRetry+e];
        19, 20, 21, 22, 23, 24, 25, 26: expected = 0;
        EvtRecovery: expected = sequences;
        default: expected = tb_top.evt_seen[e];
      endcase
      read_event(e, value);
      if (value == expected) matched++;
      tb_check(value == expected, $sformatf(
               "%s: EVT_%0d reads %0d, the ports saw %0d", name, e, value, expected));
    end
    tb_info($sformatf("%s: %0d of %0d event counters match the counts", name, matched, NumEvents));
  endtask

  // (c) Uncorrectable entry under random traffic with dirty lines in every core
  task automatic test_dirty_cores();
    string name = "recovery_dirty_cores";
    sf_set_t set = sf_set_t'(12'h2C0);
    line_addr_t t = set_line(set, 4);
    line_addr_t pool[$];
    line_addr_t held[$];
    int unsigned core_weights[7] = '{30, 30, 8, 6, 10, 8, 0};
    int unsigned io_weights[7] = '{0, 0, 6, 4, 0, 0, 0};
    tb_result_t r;
    tb_result_t rt;
    int unsigned mark;
    int unsigned base_done[NumCores];
    rcv_seq_t seq;
    rcv_stats_t st;
    req_msg_t m;
    longint unsigned t_arrival;
    bit ended;
    begin_test(name);
    hold_lines(3, held);
    load(3, set_line(set, 1), r);
    for (int n = 0; n < 40; n++) pool.push_back(fresh_line());
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, 4, 0);

    tb_info($sformatf("%s: six agents run random traffic over %0d lines", name, pool.size()));
    rt.done = 0;
    fork
      tb_top.agent_random(0, 500, pool, 3, core_weights);
      tb_top.agent_random(1, 500, pool, 3, core_weights);
      tb_top.agent_random(2, 500, pool, 3, core_weights);
      tb_top.agent_random(3, 500, pool, 3, core_weights);
      tb_top.agent_random(PortDma, 250, pool, 5, io_weights);
      tb_top.agent_random(PortDebug, 250, pool, 5, io_weights);
      begin
        tb_top.wait_cycles(400);
        tb_info({
                name,
                ": the debug port's ReadOnce T meets an uncorrectable entry, core 3 flushes slowly"
                });
        flush_base(base_done);
        mark = snoop_mark();
        hold_flush_done(3, 1);
        break_set(set);
        fork
          request(PortDebug, ReqReadOnce, t, rt);
          begin
            // Keep the sequence open under traffic
            for (int i = 0; i < SeqLimit && flush_count(3) == 0; i++) @(posedge tb_top.clk);
            tb_top.wait_cycles(300);
            hold_flush_done(3, 0);
          end
        join
        wait_end(name, base_done, SeqLimit, ended);
      end
    join
    tb_top.quiesce(20000);

    // Under traffic the fault's decision can wait at stage A, so the window starts well after
    // the failing request arrived
    if (find_request(PortDebug, ReqReadOnce, t, rt.t_issue, m, t_arrival))
      check_sequence(name, mark, t_arrival + 4 * DecideMargin, seq, st);
    else tb_error({name, ": ReadOnce T not found in the request log"});
    expect_read({name, " ReadOnce T"}, rt, StateI);
    check_suspended({name, " ReadOnce T"}, rt, PortDebug, seq);
    tb_check(st.retried != 0, {name, ": no request was answered Retry while the cores flushed"});
    for (int c = 0; c < NumCores; c++) begin
      tb_check(flush_writeback_count(c) != 0, $sformatf(
               "%s: core %0d had no dirty line to write back in its flush", name, c));
    end
    check_recovery_count(name);
    expect_sf_record(name, set, tb_top.agent_keyid(PortDebug), 3'(PortDebug), 1);
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, 0, 0);
    finish_traffic();
    check_plain_events(name);
  endtask

  // (d) Uncorrectable entry while a page is re-encrypted
  task automatic test_reencrypt();
    string name = "recovery_reencrypt";
    sf_set_t set = sf_set_t'(12'h2D0);
    line_addr_t t = set_line(set, 5);
    line_addr_t page_base = line_addr_t'({RegionEnc, 24'h0013_80});
    line_addr_t x = page_base + line_addr_t'(7);
    line_addr_t w = page_base + line_addr_t'(33);
    line_addr_t v = page_base + line_addr_t'(20);
    line_addr_t u = page_base + line_addr_t'(41);
    line_addr_t page[$] = '{x, w, v, u};
    tb_result_t r;
    tb_result_t rv;
    tb_result_t rt;
    int unsigned mark;
    int unsigned base_done[NumCores];
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    begin_test(name);
    tb_top.u_mp_tests.mp_start(6'd11);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);

    tb_info({name, ": line x written 127 times, w once, v dirty in core 1, u clean in core 2"});
    tb_top.agent_req(PortDma, ReqWriteUnique, w, '1, random_line(), 0, r);
    for (int i = 0; i < 127; i++) begin
      tb_top.agent_req(PortDma, ReqWriteUnique, x, '1, random_line(), 0, r);
      tb_check(r.done && r.got_comp && !r.err, $sformatf("%s: write %0d of x failed", name, i + 1));
    end
    store(1, v, r);
    tb_top.core_flush(1);
    store(1, v, r);
    load(2, u, r);
    load(0, set_line(set, 1), r);
    tb_top.u_mp_tests.settle(20000);

    tb_info({
            name,
            ": the 128th write of x re-encrypts the page, core 3 ReadShared T meets an uncorrectable entry"
            });
    flush_base(base_done);
    mark = snoop_mark();
    rv.done = 0;
    rt.done = 0;
    fork
      tb_top.agent_req(PortDma, ReqWriteUnique, x, '1, random_line(), 0, rv);
    join_none
    tb_top.wait_cycles(40);
    break_set(set);
    t0 = cycle;
    fork
      request(3, ReqReadShared, t, rt);
    join_none
    wait_end(name, base_done, SeqLimit, ended);
    wait_done({name, " overflowing write of x"}, rv, 20000);
    wait_done({name, " ReadShared T"}, rt, 5000);
    tb_check(rv.got_comp && !rv.err, {name, ": the overflowing write of x did not complete"});
    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    expect_read({name, " ReadShared T"}, rt, StateE);
    check_suspended({name, " ReadShared T"}, rt, 3, seq);
    tb_info($sformatf(
            "%s: the overflowing write completed at %0d, the last FlushDone came at %0d",
            name,
            rv.t_done,
            seq.last_done
            ));

    tb_info({name, ": every line of the page reads back its plaintext"});
    tb_top.u_mp_tests.settle(20000);
    foreach (page[i]) begin
      request(PortDma, ReqReadOnce, page[i], r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "%s: ReadOnce of %h after the re-encryption failed", name, page[i]));
    end
    check_recovery_count(name);
    expect_sf_record(name, set, tb_top.agent_keyid(3), 3'd3, 1);
    tb_top.u_mp_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // (e) Uncorrectable entry while a region initialization purges the filter
  task automatic test_region_init();
    string name = "recovery_region_init";
    sf_set_t set = sf_set_t'(12'h2E0);
    line_addr_t t = set_line(set, 6);
    line_addr_t lines[$];
    int unsigned writes[line_addr_t];
    tb_result_t r;
    tb_result_t rt;
    int unsigned mark;
    int unsigned base_done[NumCores];
    int unsigned purged = 0;
    int unsigned cycles;
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    bit init_done = 0;
    epoch_t epoch;
    begin_test(name);
    tb_top.u_mp_tests.mp_start(6'd12);

    tb_info($sformatf("%s: the cores hold dirty and clean lines of region %0d", name, RegionInit));
    for (int c = 0; c < NumCores; c++) begin
      for (int n = 0; n < 6; n++) begin
        line_addr_t a = line_addr_t'({RegionInit, 24'h0020_00}) + line_addr_t'(c * 601 + n * 37);
        if (n < 3) store(c, a, r);
        else load(c, a, r);
        lines.push_back(a);
      end
    end
    load(1, set_line(set, 1), r);
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, 40, 0);
    tb_top.u_mp_tests.settle(20000);
    foreach (lines[i])
      writes[lines[i]] = tb_top.u_mem.wr_count.exists(lines[i]) ? tb_top.u_mem.wr_count[lines[i]] :
          0;

    tb_info({name, ": the initialization to encrypt-only starts its purge"});
    flush_base(base_done);
    mark = snoop_mark();
    rt.done = 0;
    fork
      begin
        tb_top.mp_region_init(RegionInit, ModeEncrypt, cycles);
        init_done = 1;
      end
    join_none
    for (int i = 0; i < 20000 && purged < 2; i++) begin
      purged = 0;
      for (int k = mark; k < tb_top.snoop_log.size(); k++)
      if (tb_top.snoop_log[k].op == SnpCleanInvalid && line_region(
              tb_top.snoop_log[k].addr
          ) == RegionInit)
        purged++;
      @(posedge tb_top.clk);
    end
    tb_check(purged >= 2, {name, ": the purge sent no back-invalidation"});
    tb_info($sformatf(
            "%s: %0d lines purged, the DMA's ReadOnce T meets an uncorrectable entry", name, purged
            ));
    break_set(set);
    t0 = cycle;
    fork
      request(PortDma, ReqReadOnce, t, rt);
    join_none
    wait_end(name, base_done, SeqLimit, ended);
    for (int i = 0; i < 200000 && !init_done; i++) @(posedge tb_top.clk);
    tb_check(init_done, {name, ": the initialization did not end after the sequence"});
    wait_done({name, " ReadOnce T"}, rt, 5000);

    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    expect_read({name, " ReadOnce T"}, rt, StateI);
    check_suspended({name, " ReadOnce T"}, rt, PortDma, seq);
    tb_top.mp_read_epoch(RegionInit, epoch);
    tb_check(epoch == 1, $sformatf("%s: epoch %0d after one initialization", name, epoch));
    foreach (lines[i]) begin
      int unsigned now = tb_top.u_mem.wr_count.exists(
          lines[i]
      ) ? tb_top.u_mem.wr_count[lines[i]] : 0;
      tb_check(now == writes[lines[i]], $sformatf(
               "%s: line %h of the initializing region was written to memory", name, lines[i]));
    end
    for (int c = 0; c < NumCores; c++)
      foreach (lines[i])
        tb_check(tb_top.core_state(c, lines[i]) == StateI, $sformatf(
                 "%s: core %0d holds %h after the initialization", name, c, lines[i]));

    tb_info({name, ": every line of the region reads as zeros"});
    foreach (lines[i]) begin
      request(PortDma, ReqReadOnce, lines[i], r);
      tb_check(r.done && r.got_data && !r.poison && r.data == '0, $sformatf(
               "%s: ReadOnce of %h after the initialization is not a zero line", name, lines[i]));
    end
    check_recovery_count(name);
    expect_sf_record(name, set, tb_top.agent_keyid(PortDma), 3'(PortDma), 1);
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, 0, 0);
    tb_top.u_mp_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // (f) A second uncorrectable entry found by a request already in the pipeline
  task automatic test_second_entry();
    string name = "recovery_second_entry";
    sf_set_t set1 = sf_set_t'(12'h2F0);
    sf_set_t set2 = sf_set_t'(12'h300);
    line_addr_t t1 = set_line(set1, 7);
    line_addr_t t2 = set_line(set2, 7);
    line_addr_t held[$];
    tb_result_t r;
    tb_result_t r1;
    tb_result_t r2;
    int unsigned mark;
    int unsigned base_done[NumCores];
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    begin_test(name);
    hold_lines(2, held);
    load(2, set_line(set1, 1), r);
    load(3, set_line(set2, 1), r);

    tb_info({name, ": cores 0 and 1 read lines of two sets with uncorrectable entries in one cycle"
            });
    flush_base(base_done);
    mark = snoop_mark();
    break_set(set1);
    break_set(set2);
    t0 = cycle;
    r1.done = 0;
    r2.done = 0;
    fork
      request(0, ReqReadShared, t1, r1);
      request(1, ReqReadShared, t2, r2);
    join_none
    wait_end(name, base_done, SeqLimit, ended);
    wait_done({name, " ReadShared T1"}, r1, 5000);
    wait_done({name, " ReadShared T2"}, r2, 5000);
    tb_top.wait_cycles(SfClearCycles + 200);
    tb_check(flush_count(0) == 1 && flush_count(3) == 1, $sformatf(
             "%s: %0d and %0d SnpFlushAll to cores 0 and 3, one sequence expected",
             name,
             flush_count(
                 0
             ),
             flush_count(
                 3
             )
             ));

    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    expect_read({name, " ReadShared T1"}, r1, StateE);
    expect_read({name, " ReadShared T2"}, r2, StateE);
    check_suspended({name, " ReadShared T1"}, r1, 0, seq);
    check_suspended({name, " ReadShared T2"}, r2, 1, seq);
    check_recovery_count(name);
    expect_sf_record(name, set1, tb_top.agent_keyid(0), 3'd0, 1);
    expect_sf_record(name, set2, tb_top.agent_keyid(1), 3'd1, 1);

    tb_info({name, ": the clear removed both entries, so the sets serve requests again"});
    for (int k = 0; k < 4; k++) begin
      load(k, set_line(set1, 20 + k), r);
      expect_read($sformatf("%s: load of set 1 by core %0d", name, k), r, StateE);
      request(PortDebug, ReqReadOnce, set_line(set2, 20 + k), r);
      expect_read($sformatf("%s: ReadOnce %0d of set 2", name, k), r, StateI);
    end
    check_recovery_count(name);
    tb_top.check_records();
    finish_traffic();
  endtask

  // (g) Reset in the middle of a sequence, then traffic
  task automatic test_reset();
    string name = "recovery_reset";
    sf_set_t set = sf_set_t'(12'h310);
    line_addr_t t = set_line(set, 8);
    line_addr_t held[$];
    line_addr_t pool[$];
    int unsigned core_weights[7] = '{30, 30, 8, 6, 10, 8, 0};
    int unsigned io_weights[7] = '{0, 0, 6, 4, 0, 0, 0};
    tb_result_t r;
    tb_result_t rt;
    int unsigned mark;
    int unsigned flushes;
    logic [31:0] value;
    bit flushed;
    begin_test(name);
    hold_lines(3, held);
    load(0, set_line(set, 1), r);

    tb_info({name, ": core 2 holds its FlushDone, core 1 ReadShared T meets an uncorrectable entry"
            });
    hold_flush_done(2, 1);
    mark = snoop_mark();
    break_set(set);
    rt.done = 0;
    fork
      request(1, ReqReadShared, t, rt);
    join_none
    flushed = 0;
    for (int i = 0; i < SeqLimit && !flushed; i++) begin
      flushed = 1;
      for (int c = 0; c < NumCores; c++) begin
        if (c == 2) flushed &= flush_count(c) == 1;
        else flushed &= flush_done_count(c) == 1;
      end
      @(posedge tb_top.clk);
    end
    tb_check(flushed, {name, ": the cores were not flushed"});
    tb_top.wait_cycles(100);
    tb_check(!rt.done, {name, ": ReadShared T completed although core 2 has not sent FlushDone"});
    read_event(EvtRecovery, value);
    tb_check(value == 1, $sformatf("%s: RECOVERY reads %0d during the sequence", name, value));

    tb_info({name, ": reset while the sequence waits for core 2"});
    tb_top.reset_dut(ResetCycles);
    hold_flush_done(2, 0);
    sequences = 0;
    tb_top.wait_ready();
    mark = snoop_mark();

    tb_info({name, ": a ReadShared of T in the first cycle after the credits return"});
    request(0, ReqReadShared, t, r);
    expect_read({name, " ReadShared T after reset"}, r, StateE);
    tb_check(rt.aborted, {name, ": the suspended ReadShared T was not ended by the reset"});
    check_recovery_count(name);
    tb_top.check_records();

    tb_info({name, ": random traffic after the reset, also in the set that was broken"});
    for (int n = 0; n < 32; n++) pool.push_back(fresh_line());
    for (int n = 0; n < 6; n++) pool.push_back(set_line(set, 30 + n));
    fork
      tb_top.agent_random(0, 120, pool, 3, core_weights);
      tb_top.agent_random(1, 120, pool, 3, core_weights);
      tb_top.agent_random(2, 120, pool, 3, core_weights);
      tb_top.agent_random(3, 120, pool, 3, core_weights);
      tb_top.agent_random(PortDma, 60, pool, 5, io_weights);
      tb_top.agent_random(PortDebug, 60, pool, 5, io_weights);
    join
    flushes = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
      if (tb_top.snoop_log[i].op == SnpFlushAll) flushes++;
    tb_check(flushes == 0, $sformatf("%s: %0d SnpFlushAll after the reset", name, flushes));
    check_recovery_count(name);
    finish_traffic();
  endtask

  // Flush-mode WriteBacks pass suspended requests of their line: the owner's flush WriteBack
  // passes the failing request, and a WriteBack that waited behind a request that the sequence
  // suspends passes it too
  task automatic test_flush_passes();
    string name = "recovery_flush_passes";
    sf_set_t set_a = sf_set_t'(12'h320);
    sf_set_t set_t = sf_set_t'(12'h330);
    line_addr_t a = set_line(set_a, 1);
    line_addr_t b = fresh_line();
    line_addr_t t = set_line(set_t, 2);
    line_addr_t held[$];
    tb_result_t r;
    tb_result_t ra;
    tb_result_t ro;
    tb_result_t rb;
    tb_result_t wb;
    tb_result_t rt;
    req_msg_t m;
    longint unsigned tm;
    hrsp_op_e op;
    bit data;
    longint unsigned ta;
    int unsigned mark;
    int unsigned base_done[NumCores];
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    begin_test(name);
    hold_lines(1, held);

    tb_info(
        {name, ": core 0 holds A dirty, core 1 ReadShared A meets an uncorrectable entry of A's set"
        });
    store(0, a, r);
    flush_base(base_done);
    mark = snoop_mark();
    break_set(set_a);
    t0 = cycle;
    ra.done = 0;
    fork
      request(1, ReqReadShared, a, ra);
    join_none
    wait_end(name, base_done, SeqLimit, ended);
    wait_done({name, " ReadShared A"}, ra, 5000);
    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      tb_check(!(tb_top.snoop_log[i].addr == a && tb_top.snoop_log[i].op != SnpFlushAll), $sformatf(
               "%s: %s for A to core %0d, the suspended request must not snoop",
               name,
               snp_name(
                   tb_top.snoop_log[i].op
               ),
               tb_top.snoop_log[i].core
               ));
    end
    if (find_request(0, ReqWriteBack, a, t0, m, tm)) begin
      tb_check(first_answer(0, m.txn_id, tm, op, data, ta) && !data && op == HrspWriteGo, {
               name, ": core 0's flush WriteBack of A did not get WriteGo"});
      tb_check(ta < ra.t_done, {name, ": the flush WriteBack of A did not pass the suspended read"
               });
    end else begin
      tb_error({name, ": core 0 sent no WriteBack of A in its flush"});
    end
    expect_read({name, " ReadShared A"}, ra, StateE);
    check_suspended({name, " ReadShared A"}, ra, 1, seq);
    expect_sf_record(name, set_a, tb_top.agent_keyid(1), 3'd1, 1);
    check_recovery_count(name);

    tb_info({
            name,
            ": DMA ReadOnce B waits for core 0, core 1 ReadShared B and core 0's WriteBack B wait behind it"
            });
    store(0, b, r);
    load(2, set_line(set_t, 1), r);
    stall_snoops(0, 1);
    ro.done = 0;
    rb.done = 0;
    wb.done = 0;
    rt.done = 0;
    mark = snoop_mark();
    fork
      request(PortDma, ReqReadOnce, b, ro);
    join_none
    tb_top.u_tests.wait_snoop(mark, 0, b, SnpOnce, 2000);
    fork
      request(1, ReqReadShared, b, rb);
    join_none
    tb_top.wait_cycles(20);
    fork
      evict(0, b, wb);
    join_none
    tb_top.wait_cycles(20);
    tb_check(!ro.done && !rb.done && !wb.done, {name, ": a request on B completed too early"});

    tb_info({name, ": core 3 ReadShared T meets an uncorrectable entry, then core 0 answers"});
    flush_base(base_done);
    mark = snoop_mark();
    break_set(set_t);
    t0 = cycle;
    fork
      request(3, ReqReadShared, t, rt);
    join_none
    tb_top.wait_cycles(40);
    stall_snoops(0, 0);
    wait_end(name, base_done, SeqLimit, ended);
    wait_done({name, " ReadOnce B"}, ro, 2000);
    wait_done({name, " WriteBack B"}, wb, 2000);
    wait_done({name, " ReadShared B"}, rb, 5000);
    wait_done({name, " ReadShared T"}, rt, 5000);
    check_sequence(name, mark, t0 + DecideMargin, seq, st);
    expect_read({name, " ReadOnce B"}, ro, StateI);
    tb_check(ro.t_done < seq.first_flush, {name, ": the active ReadOnce ended after the flush began"
             });
    tb_check(wb.got_writego && !wb.got_comp, {
             name, ": WriteBack B did not get WriteGo in flush mode"});
    tb_check(wb.t_done < rb.t_done, {name, ": WriteBack B did not pass the suspended ReadShared B"
             });
    if (seq.complete)
      tb_check(wb.t_done <= seq.done_t[0], {
               name,
               ": WriteBack B completed after core 0's FlushDone, it did not pass the suspended read"
               });
    expect_read({name, " ReadShared B"}, rb, StateE);
    check_suspended({name, " ReadShared B"}, rb, 1, seq);
    expect_read({name, " ReadShared T"}, rt, StateE);
    check_suspended({name, " ReadShared T"}, rt, 3, seq);
    tb_check(tb_top.u_mem.peek(b) == tb_ref_pkg::latest(b), {
             name, ": memory does not hold core 0's line B"});
    expect_sf_record(name, set_t, tb_top.agent_keyid(3), 3'd3, 1);
    check_recovery_count(name);
    finish_traffic();
  endtask

  // Retry and no CreditGrant during the sequence, a request that uses a grant given before it
  // waits without Retry, and grants resume at the end
  task automatic test_retry_grant();
    string name = "recovery_retry_grant";
    sf_set_t set = sf_set_t'(12'h340);
    line_addr_t a = set_line(set, 1);
    int unsigned read_weights[7] = '{0, 0, 1, 0, 0, 0, 0};
    tb_result_t re;
    int unsigned mark;
    int unsigned base_done[NumCores];
    int unsigned grants_after = 0;
    longint unsigned t_hold;
    longint unsigned t0;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    bit grant_held = 0;
    begin_test(name);
    tb_top.u_tests.make_unique(a, 0, 0);
    for (int ag = 1; ag < NumAgents; ag++) tb_top.agent_limits(ag, MaxOutstanding, 0);
    tb_top.u_dbg.u_link.set_backpressure(ChHrsp, 15, 0, 0);
    tb_top.u_mem.set_latency(1500, 1500, 60, 60);

    tb_info({name, ": five agents saturate the trackers with slow reads"});
    re.done = 0;
    fork
      tb_top.core_stream(1, line_addr_t'(30'h0210_0000), 60, ReqReadOnce);
      tb_top.core_stream(2, line_addr_t'(30'h0220_0000), 60, ReqReadOnce);
      tb_top.core_stream(3, line_addr_t'(30'h0230_0000), 60, ReqReadOnce);
      begin
        line_addr_t pool[$];
        for (int n = 0; n < 64; n++) pool.push_back(line_addr_t'(30'h0240_0000 + n));
        tb_top.agent_random(PortDma, 60, pool, 0, read_weights);
      end
      begin
        line_addr_t pool[$];
        for (int n = 0; n < 64; n++) pool.push_back(line_addr_t'(30'h0250_0000 + n));
        tb_top.agent_random(PortDebug, 60, pool, 0, read_weights);
      end
      begin
        int unsigned i = 0;
        while (tb_top.retries_total == 0 && i < 20000) begin
          @(posedge tb_top.clk);
          i++;
        end
        tb_check(tb_top.retries_total != 0, {name, ": no Retry under saturation"});

        // Keep the debug port's responses in its buffer until one of them is a CreditGrant
        tb_top.u_dbg.u_link.pop_hold[ChHrsp] = 1;
        t_hold = cycle;
        for (i = 0; i < 20000 && !grant_held; i++) begin
          foreach (tb_top.grant_log[k])
          if (tb_top.grant_log[k].t >= t_hold && tb_top.grant_log[k].port == PortDebug &&
              tb_top.grant_log[k].msg.op == HrspCreditGrant)
            grant_held = 1;
          @(posedge tb_top.clk);
        end
        tb_check(grant_held, {name, ": no CreditGrant to the debug port to hold"});

        tb_info({
                name,
                ": core 0 Evict A meets an uncorrectable entry while a grant waits at the debug port"
                });
        flush_base(base_done);
        mark = snoop_mark();
        break_set(set);
        t0 = cycle;
        evict(0, a, re);
        tb_check(re.done && re.got_comp && !re.err && re.state == StateI, {
                 name, ": the Evict did not complete with Comp I"});
        tb_top.wait_cycles(10);
        tb_top.u_dbg.u_link.pop_hold[ChHrsp] = 0;
        wait_end(name, base_done, SeqLimit, ended);
      end
    join
    tb_top.quiesce(40000);

    // The Evict's Comp shows that its decision has started the sequence. The active reads keep
    // the drain long, so a grant made during it would leave well after the slack.
    check_sequence(name, mark, re.t_done, seq, st);
    tb_check(seq.first_flush > re.t_done + 8 * GrantSlack, $sformatf(
             "%s: the drain ended %0d cycles after the Evict's Comp, too soon to see a grant",
             name,
             seq.first_flush - re.t_done
             ));
    tb_check(st.retried != 0, {name, ": no request was answered Retry during the sequence"});
    tb_check(st.granted != 0, {name, ": no request with a grant arrived during the sequence"});
    foreach (tb_top.grant_log[i])
      if (tb_top.grant_log[i].t > seq.last_done && tb_top.grant_log[i].msg.op == HrspCreditGrant)
        grants_after++;
    tb_check(grants_after != 0, {name, ": no CreditGrant after the sequence"});
    tb_info($sformatf("%s: %0d CreditGrants after the sequence", name, grants_after));
    check_recovery_count(name);
    expect_sf_record(name, set, tb_top.agent_keyid(0), 3'd0, 1);
    tb_top.u_mem.set_latency(10, 10, 10, 10);
    for (int ag = 1; ag < NumAgents; ag++) tb_top.agent_limits(ag, 8, 0);
    tb_top.u_dbg.u_link.set_backpressure(ChHrsp, 4, 0, 0);
    finish_traffic();
  endtask

  // The scrubber finds the entry, after FlushDone messages that nobody asked for were dropped
  task automatic test_scrubber();
    string name = "recovery_scrubber";
    sf_set_t set = sf_set_t'(12'h350);
    line_addr_t held[$];
    tb_result_t r;
    int unsigned mark;
    int unsigned base_done[NumCores];
    int unsigned snoops;
    rcv_seq_t seq;
    rcv_stats_t st;
    bit ended;
    begin_test(name);
    hold_lines(2, held);
    load(2, set_line(set, 1), r);

    tb_info({name, ": every core sends a FlushDone that no SnpFlushAll asked for"});
    mark = snoop_mark();
    for (int c = 0; c < NumCores; c++) send_flush_done(c);
    tb_top.wait_cycles(200);
    tb_check(snoop_mark() == mark, {name, ": the home node snooped after unrequested FlushDones"});
    check_recovery_count(name);
    tb_top.check_records();
    load(0, set_line(set, 2), r);
    expect_read({name, " ReadShared after the unrequested FlushDones"}, r, StateE);

    tb_info({name, ": the scrubber visits a set every cycle and finds an uncorrectable entry"});
    flush_base(base_done);
    mark = snoop_mark();
    break_set(set);
    tb_top.u_apb.write(RegCtrl, 32'h1);
    tb_top.u_apb.write(RegScrubInterval, 32'h1);
    wait_end(name, base_done, SeqLimit, ended);
    tb_top.u_apb.write(RegScrubInterval, 32'h400);
    check_sequence(name, mark, first_flush_time(mark), seq, st);
    check_caches_empty(name);
    check_recovery_count(name);
    expect_sf_record(name, set, '0, '0, 1);
    check_unlisted(name, held);
    snoops = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
      if (tb_top.snoop_log[i].op == SnpFlushAll) snoops++;
    tb_check(snoops == NumCores, $sformatf(
             "%s: %0d SnpFlushAll for one uncorrectable entry", name, snoops));
    finish_traffic();
  endtask

  // Requests that arrive in each step of a sequence in which core 1 misses its FlushDone and is
  // fenced. Reads are answered Retry in the flush, settle and clear steps. Core 1 still holds
  // its lines, so its WriteBacks and Evicts arrive in the settle and clear steps and just after
  // the end, and get WriteGo and Comp with the WriteData dropped. The clear reads the broken
  // entry while core 1 is fenced, so every region locks down.
  task automatic test_step_arrivals();
    localparam int unsigned Fenced = 1;
    localparam int unsigned StepFlushTimeout = 300;
    localparam int unsigned WriteLatency = 1500;
    localparam int unsigned DirtyPerCore = 2;
    localparam logic [ApbAddrW-1:0] RegFlushTimeout = 12'h038;
    string name = "recovery_step_arrivals";
    sf_set_t set = sf_set_t'(12'h2C0);
    line_addr_t t = set_line(set, 2);
    line_addr_t own[6];
    line_data_t old[6];
    int unsigned writes[6];
    tb_result_t rt;
    tb_result_t r;
    tb_result_t late[6];
    tb_result_t own_r[6];
    int unsigned mark;
    longint unsigned t_flush;
    longint unsigned t_fenced;
    logic [3:0] fenced;
    rcv_stats_t st;
    begin_test(name);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSfUncorrectable) | 32'(1 << ErrSnpTimeout));
    tb_top.u_apb.write(RegFlushTimeout, StepFlushTimeout);

    tb_info({name, ": cores 0, 2 and 3 hold dirty lines, core 1 holds three dirty and three clean"
            });
    for (int c = 0; c < NumCores; c++) begin
      if (c == Fenced) continue;
      for (int n = 0; n < DirtyPerCore; n++) begin
        store(c, fresh_line(), r);
        tb_check(r.done && !r.poison, $sformatf("%s: set-up store by core %0d failed", name, c));
      end
    end
    foreach (own[i]) begin
      own[i] = fresh_line();
      old[i] = tb_top.u_mem.peek(own[i]);
      if (i % 2 == 0) store(Fenced, own[i], r);
      else load(Fenced, own[i], r);
      tb_check(r.done && !r.poison, $sformatf("%s: set-up access to %h failed", name, own[i]));
    end
    tb_top.quiesce(5000);
    foreach (own[i]) writes[i] = tb_top.u_cex_tests.wr_count(own[i]);

    // The flush's write responses come long after the fence, so the settle step lasts
    tb_top.u_mem.set_latency(10, 10, WriteLatency, WriteLatency);
    tb_info({name, ": core 1 stops taking snoops, and core 3 meets an uncorrectable entry"});
    stall_snoops(Fenced, 1);
    mark = snoop_mark();
    break_set(set);
    rt.done = 0;
    fork
      request(3, ReqReadShared, t, rt);
    join_none
    for (int i = 0; i < SeqLimit && first_flush_time(mark) == cycle; i++) @(posedge tb_top.clk);
    t_flush = first_flush_time(mark);
    tb_check(t_flush < cycle, {name, ": no SnpFlushAll"});

    tb_info({name, ": flush step, the DMA port and core 0 read"});
    tb_top.wait_cycles(50);
    foreach (late[i]) late[i].done = 0;
    fork
      request(PortDma, ReqReadOnce, fresh_line(), late[0]);
      load(0, fresh_line(), late[1]);
    join_none

    tb_top.u_to_tests.wait_fenced(4'(1 << Fenced), 4 * StepFlushTimeout, t_fenced);
    tb_check(t_fenced != 0 && cycle < t_flush + WriteLatency, {
             name, ": core 1 was not fenced while the flush's writes were in flight"});
    tb_top.u_cex_tests.lock_all_regions();
    foreach (own[i]) begin
      own_r[i].done = 0;
      if (i % 2 == 0) tb_ref_pkg::rebase(own[i], old[i]);
    end

    tb_info({name, ": settle step, core 1 gives up two lines, the DMA port and core 2 read"});
    fork
      evict(Fenced, own[0], own_r[0]);
      evict(Fenced, own[1], own_r[1]);
      request(PortDma, ReqReadOnce, fresh_line(), late[2]);
      load(2, fresh_line(), late[3]);
    join_none

    // The clear starts once the flush's writes have completed and takes SfSets + 3 cycles
    tb_top.wait_cycles(int'(t_flush + WriteLatency + SfSets / 2 - cycle));
    tb_info({name, ": clear step, core 1 gives up two lines, the DMA port and core 0 read"});
    fork
      evict(Fenced, own[2], own_r[2]);
      evict(Fenced, own[3], own_r[3]);
      request(PortDma, ReqReadOnce, fresh_line(), late[4]);
      load(0, fresh_line(), late[5]);
    join_none

    tb_info({name, ": core 1 gives up its last two lines once the suspended read is served"});
    wait_done({name, " suspended ReadShared T"}, rt, SeqLimit);
    evict(Fenced, own[4], own_r[4]);
    evict(Fenced, own[5], own_r[5]);
    sequences++;
    tb_top.u_to_tests.expect_poison({name, ": suspended ReadShared T after the lockdown"}, rt);

    // Every arrival from the first SnpFlushAll to the middle of the clear: the six reads, the flush
    // WriteBacks of cores 0, 2 and 3, and core 1's two WriteBacks and two Evicts
    st = '{default: 0};
    foreach (tb_top.req_log[i]) begin
      req_event_answer(name, tb_top.req_log[i].port, tb_top.req_log[i].msg, tb_top.req_log[i].t,
                       t_flush, t_flush + WriteLatency + SfSets / 2 + 20, st);
    end
    tb_info($sformatf(
            "%s: in the sequence %0d requests retried, %0d WriteBacks got WriteGo, %0d Evicts got Comp",
            name,
            st.retried,
            st.writebacks,
            st.evicts
            ));
    tb_check(st.retried == 6 && st.writebacks == 2 + 3 * DirtyPerCore && st.evicts == 2, {
             name, ": not every request of the flush, settle and clear steps was seen"});
    foreach (own_r[i]) begin
      wait_done($sformatf("%s core 1 gives up %h", name, own[i]), own_r[i], 2000);
      if (i % 2 == 0)
        tb_check(own_r[i].got_writego && !own_r[i].err, $sformatf(
                 "%s: core 1's WriteBack of %h did not get WriteGo", name, own[i]));
      else
        tb_check(own_r[i].got_comp && !own_r[i].err, $sformatf(
                 "%s: core 1's Evict of %h did not get Comp", name, own[i]));
    end
    tb_top.u_mem.set_latency(10, 10, 10, 10);
    foreach (late[i]) begin
      wait_done($sformatf("%s retried read %0d", name, i), late[i], 5000);
      tb_top.u_to_tests.expect_poison($sformatf("%s: retried read %0d after the lockdown", name, i),
                                      late[i]);
    end

    // Core 1 then takes its SnpFlushAll with nothing left to give up, and its FlushDone is dropped
    stall_snoops(Fenced, 0);
    tb_top.quiesce(5000);
    foreach (own[i]) begin
      if (i % 2 != 0) continue;
      tb_check(tb_top.u_cex_tests.wr_count(own[i]) == writes[i] && tb_top.u_mem.peek(own[i]
               ) == old[i], $sformatf(
               "%s: the fenced core's WriteData of %h reached memory", name, own[i]));
    end

    tb_top.u_cex_tests.read_fenced(fenced);
    tb_check(fenced == 4'(1 << Fenced), $sformatf(
             "%s: FENCED reads %h, expected core 1 only", name, fenced));
    tb_top.u_cex_tests.expect_clear_lockdown(name, set, tb_top.agent_keyid(3), 3'd3, Fenced);
    check_recovery_count(name);
    finish_traffic();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "recovery_waiter": test_waiter();
      "recovery_writebacks": test_writebacks();
      "recovery_dirty_cores": test_dirty_cores();
      "recovery_reencrypt": test_reencrypt();
      "recovery_region_init": test_region_init();
      "recovery_second_entry": test_second_entry();
      "recovery_reset": test_reset();
      "recovery_flush_passes": test_flush_passes();
      "recovery_retry_grant": test_retry_grant();
      "recovery_scrubber": test_scrubber();
      "recovery_step_arrivals": test_step_arrivals();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
