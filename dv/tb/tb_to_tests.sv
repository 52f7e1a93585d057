// Snoop timeout, fenced core and write path test sequences

module tb_to_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned Timeout = 64;
  localparam int unsigned SeqLimit = 12000;
  localparam int unsigned FlushTimeout = 3000;
  localparam int unsigned ReencTarget = 900;
  localparam real WriteBackTarget = 0.30;
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionInitA = 6'd9;
  localparam region_t RegionFillA = 6'd10;
  localparam region_t RegionInitB = 6'd11;
  localparam region_t RegionFillB = 6'd12;
  localparam int unsigned EvtRecovery = 28;

  // Registers of the recovery sequence's FlushDone timeout
  localparam logic [ApbAddrW-1:0] RegFlushTimeout = 12'h038;
  localparam logic [ApbAddrW-1:0] RegFenced = 12'h03C;

  // Tests of this module
  string known[$] = '{
      "to_lost_snoops",
      "to_lost_snoops_per_tracker",
      "to_late_dirty",
      "to_snoop_credit_held",
      "to_fenced_core",
      "to_same_decision",
      "to_init_poison_table",
      "to_reenc_cold",
      "to_wb_int_throughput"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  int unsigned fresh_count;

  // Plaintext lines of region 0 spread over sets, clear of the sets that the tests break
  function automatic line_addr_t fresh_line();
    line_addr_t a;
    forever begin
      fresh_count++;
      a = line_addr_t'(30'h00B0_0000) + line_addr_t'(fresh_count * 37);
      if (!(set_bank(
              line_set(a)
          ) == '0 && line_set(
              a
          ) >= sf_set_t'(12'h2A0) && line_set(
              a
          ) <= sf_set_t'(12'h2C0)))
        break;
    end
    return a;
  endfunction

  // Line of a chosen set and region
  function automatic line_addr_t region_set_line(region_t r, sf_set_t set, int unsigned index);
    return set_line(set, (int'(r) << (SfTagW - RegionW)) | index);
  endfunction

  // Requests
  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 0, r);
  endtask

  task automatic request_raw(input int unsigned a, input req_op_e op, input line_addr_t addr,
                             output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 1, r);
  endtask

  task automatic write_unique(input int unsigned a, input line_addr_t addr, input byte_mask_t mask,
                              input line_data_t data, output tb_result_t r);
    tb_top.agent_req(a, ReqWriteUnique, addr, mask, data, 0, r);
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

  function automatic int unsigned snoops_of(int unsigned mark, int unsigned core, line_addr_t addr);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
    if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].addr == addr) n++;
    return n;
  endfunction

  function automatic int unsigned snoops_to(int unsigned mark, int unsigned core);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++) if (tb_top.snoop_log[i].core == core) n++;
    return n;
  endfunction

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  task automatic wait_done(input string name, ref tb_result_t r, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !r.done; i++) @(posedge tb_top.clk);
    tb_check(r.done, $sformatf("%s: no answer within %0d cycles", name, limit));
  endtask

  // End the test at once when traffic has stopped, instead of waiting for the cycle watchdog
  task automatic stop_if_stuck(input bit stuck, input string what);
    if (!stuck) return;
    tb_error({what, ": no progress, the test stops here"});
    tb_top.report_outstanding();
    tb_top.finish_test();
  endtask

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  task automatic short_timeout();
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_apb.write(RegIrqEnable, 32'hFFFE);
  endtask

  function automatic void expect_poison(string name, tb_result_t r);
    tb_check(r.done && r.got_data && r.poison && r.data == '0, $sformatf(
             "%s: expected poisoned CompData, done %0d data %0d poison %0d err %0d",
             name,
             r.done,
             r.got_data,
             r.poison,
             r.err
             ));
  endfunction

  function automatic void expect_err(string name, tb_result_t r);
    tb_check(r.done && r.got_comp && r.err && !r.got_writego && !r.got_data, $sformatf(
             "%s: expected Comp with err and no WriteGo, done %0d comp %0d err %0d WriteGo %0d data %0d",
             name,
             r.done,
             r.got_comp,
             r.err,
             r.got_writego,
             r.got_data
             ));
  endfunction

  // Core model knobs by index
  function automatic int unsigned flush_done_count(int unsigned c);
    case (c)
      0: return tb_top.gen_core[0].u_bfm.flush_done_sent;
      1: return tb_top.gen_core[1].u_bfm.flush_done_sent;
      2: return tb_top.gen_core[2].u_bfm.flush_done_sent;
      default: return tb_top.gen_core[3].u_bfm.flush_done_sent;
    endcase
  endfunction

  // Time of the first home response or CompData beat to a request after its arrival
  function automatic bit answer_of(int unsigned port, req_op_e op, line_addr_t addr,
                                   longint unsigned after, output hrsp_op_e rsp, output bit data);
    txn_id_t txn;
    longint unsigned t = 0;
    bit found = 0;
    rsp  = HrspComp;
    data = 0;
    foreach (tb_top.req_log[i]) begin
      if (tb_top.req_log[i].t < after || tb_top.req_log[i].port != port ||
          tb_top.req_log[i].msg.op != op || tb_top.req_log[i].msg.addr != addr)
        continue;
      txn = tb_top.req_log[i].msg.txn_id;
      t = tb_top.req_log[i].t;
      found = 1;
      break;
    end
    if (!found) return 0;
    foreach (tb_top.hrsp_log[i]) begin
      if (tb_top.hrsp_log[i].t <= t || tb_top.hrsp_log[i].port != port ||
          tb_top.hrsp_log[i].msg.op inside {HrspRetry, HrspCreditGrant} ||
          tb_top.hrsp_log[i].msg.txn_id != txn)
        continue;
      rsp = hrsp_op_e'(tb_top.hrsp_log[i].msg.op);
      return 1;
    end
    foreach (tb_top.hdat_log[i]) begin
      if (tb_top.hdat_log[i].t <= t || tb_top.hdat_log[i].port != port ||
          tb_top.hdat_log[i].msg.txn_id != txn)
        continue;
      data = 1;
      return 1;
    end
    return 0;
  endfunction

  // The cores of a mask stream ReadShared over their own lines; returns the rate between the
  // first and the last eighth, and the Retry and CreditGrant answers of the phase
  task automatic stream_phase(input string tag, input line_addr_t base[NumCores],
                              input logic [NumCores-1:0] cores, input int unsigned lines,
                              output real rate, output int unsigned retries,
                              output int unsigned grants);
    int unsigned total = $countones(cores) * lines;
    int unsigned skip = total / 8;
    int unsigned count0 = tb_top.lines_delivered;
    int unsigned retries0 = tb_top.retries_total;
    int unsigned grants0 = tb_top.grants_total;
    longint unsigned t0 = 0;
    longint unsigned t1 = 0;
    fork
      if (cores[0]) tb_top.core_stream(0, base[0], lines, ReqReadShared);
      if (cores[1]) tb_top.core_stream(1, base[1], lines, ReqReadShared);
      if (cores[2]) tb_top.core_stream(2, base[2], lines, ReqReadShared);
      if (cores[3]) tb_top.core_stream(3, base[3], lines, ReqReadShared);
      begin
        while (tb_top.lines_delivered - count0 < skip) @(posedge tb_top.clk);
        t0 = cycle;
        while (tb_top.lines_delivered - count0 < total - skip) @(posedge tb_top.clk);
        t1 = cycle;
      end
    join
    tb_top.quiesce(20000);
    rate = real'(total - 2 * skip) / real'(t1 - t0);
    retries = tb_top.retries_total - retries0;
    grants = tb_top.grants_total - grants0;
    tb_info($sformatf(
            "%s: %0d lines in %0d cycles, %.3f lines per cycle, %0d Retry and %0d CreditGrant answers",
            tag,
            total - 2 * skip,
            t1 - t0,
            rate,
            retries,
            grants
            ));
    tb_top.flush_all();
    tb_top.quiesce(20000);
  endtask

  // Compare a stream after the losses with the same stream before them
  function automatic void compare_streams(string tag, real rate_before, real rate_after,
                                          int unsigned retries_before, int unsigned retries_after,
                                          int unsigned grants_before, int unsigned grants_after,
                                          int unsigned requests);
    localparam real RateShare = 0.95;
    tb_info($sformatf(
            "%s: %.3f lines per cycle after the losses against %.3f before (%.1f%%), Retry %0d against %0d",
            tag,
            rate_after,
            rate_before,
            100.0 * rate_after / rate_before,
            retries_after,
            retries_before
            ));
    tb_check(rate_after >= RateShare * rate_before, $sformatf(
             "%s: %.3f lines per cycle after the losses, below 95%% of %.3f",
             tag,
             rate_after,
             rate_before
             ));
    tb_check(retries_after <= retries_before + requests / 20, $sformatf(
             "%s: %0d Retry answers after the losses against %0d before",
             tag,
             retries_after,
             retries_before
             ));
    tb_check(grants_after == retries_after && grants_before == retries_before, $sformatf(
             "%s: CreditGrant %0d for %0d Retry after, %0d for %0d before",
             tag,
             grants_after,
             retries_after,
             grants_before,
             retries_before
             ));
  endfunction

  // Poisoned answers per line in the loss rounds
  int unsigned poisons_of[line_addr_t];

  // One reader's share of the lines of a loss round
  task automatic read_share(input int unsigned reader, input line_addr_t lines[$],
                            input int unsigned first);
    for (int i = first; i < lines.size(); i += 3) begin
      tb_result_t r;
      request(reader, ReqReadShared, lines[i], r);
      tb_check(r.done && r.got_data, $sformatf(
               "ReadShared %h of core %0d did not complete", lines[i], reader));
      if (r.poison) poisons_of[lines[i]]++;
    end
  endtask

  // One round of losses: the owner dirties every line, then three readers read them at once. A
  // holder that keeps trackers busy gets its CompAcks back before the flush.
  task automatic loss_round(input line_addr_t lines[$], input int unsigned owner,
                            input int unsigned readers[3], input int unsigned holder = NumCores);
    int unsigned ids[$];
    foreach (lines[i])
      ids.push_back(tb_top.post_cmd(owner, make_cmd(CmdStore, ReqReadUnique, lines[i])));
    foreach (ids[i]) begin
      tb_result_t r;
      while (!tb_top.cmd_finished(owner, ids[i])) @(posedge tb_top.clk);
      r = tb_top.cmd_result(owner, ids[i]);
      tb_check(r.done && !r.poison && !r.err, $sformatf(
               "store of %h by core %0d failed", lines[i], owner));
    end
    fork
      read_share(readers[0], lines, 0);
      read_share(readers[1], lines, 1);
      read_share(readers[2], lines, 2);
    join
    if (holder < NumCores) tb_top.core_response_hold(holder, 0);
    tb_top.quiesce(20000);
    tb_top.flush_all();
    tb_top.quiesce(20000);
  endtask

  // Keep trackers busy: a core reads fresh lines and holds its CompAcks
  task automatic hold_trackers(input int unsigned c, input int unsigned count);
    if (count == 0) return;
    tb_top.core_response_hold(c, 1);
    for (int unsigned i = 0; i < count; i++) begin
      tb_result_t r;
      request(c, ReqReadShared, fresh_line(), r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "core %0d could not read a line to hold its tracker", c));
    end
  endtask

  // Loss of snoops by one core model
  function automatic void set_losses(int unsigned c, int unsigned percent, bit once_per_tracker);
    case (c)
      0: begin
        tb_top.gen_core[0].u_bfm.drop_percent = percent;
        tb_top.gen_core[0].u_bfm.drop_once_per_tracker = once_per_tracker;
      end
      1: begin
        tb_top.gen_core[1].u_bfm.drop_percent = percent;
        tb_top.gen_core[1].u_bfm.drop_once_per_tracker = once_per_tracker;
      end
      2: begin
        tb_top.gen_core[2].u_bfm.drop_percent = percent;
        tb_top.gen_core[2].u_bfm.drop_once_per_tracker = once_per_tracker;
      end
      default: begin
        tb_top.gen_core[3].u_bfm.drop_percent = percent;
        tb_top.gen_core[3].u_bfm.drop_once_per_tracker = once_per_tracker;
      end
    endcase
  endfunction

  function automatic void dropped_by(int unsigned c, output snp_msg_t lost[$]);
    case (c)
      0: lost = tb_top.gen_core[0].u_bfm.dropped_snoops;
      1: lost = tb_top.gen_core[1].u_bfm.dropped_snoops;
      2: lost = tb_top.gen_core[2].u_bfm.dropped_snoops;
      default: lost = tb_top.gen_core[3].u_bfm.dropped_snoops;
    endcase
  endfunction

  // Cycle in which a snoop left for a core, 0 if never
  function automatic longint unsigned snoop_sent(int unsigned core, snp_msg_t sn);
    longint unsigned t = 0;
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].trk == sn.trk &&
          tb_top.snoop_log[i].gen == sn.gen && tb_top.snoop_log[i].addr == sn.addr)
        t = tb_top.snoop_log[i].t;
    end
    return t;
  endfunction

  // Cycle of the last ReadShared of a line that arrived at a port by a cycle, 0 if none
  function automatic longint unsigned read_arrival(line_addr_t addr, longint unsigned by);
    longint unsigned t = 0;
    foreach (tb_top.req_log[i]) begin
      if (tb_top.req_log[i].msg.op == ReqReadShared && tb_top.req_log[i].msg.addr == addr &&
          tb_top.req_log[i].t <= by)
        t = tb_top.req_log[i].t;
    end
    return t;
  endfunction

  // to_lost_snoops: a core that loses half of its snoops for good is fenced at the timeout of
  // the second snoop of one tracker that it leaves unanswered. Its requests are then refused, no
  // reader gets older data than the latest write, and the other cores keep their grants and
  // their throughput.
  task automatic test_lost_snoops();
    localparam int unsigned StreamLines = 256;
    localparam int unsigned Loser = 1;
    localparam int unsigned RoundLimit = 20000;
    localparam int unsigned LossLines = 15;
    localparam int unsigned MaxRounds = 40;
    localparam logic [NumCores-1:0] Others = 4'b1101;
    // Three cores keep as many reads open as four do with MaxOutstanding each
    localparam int unsigned OthersLimit = 21;
    string tag = "to_lost_snoops";
    int unsigned readers[3] = '{0, 2, 3};
    line_addr_t base[NumCores];
    line_addr_t lines[$];
    line_addr_t f[6];
    int unsigned reader_of[line_addr_t];
    int unsigned drops_of[line_addr_t];
    bit has_record[line_addr_t];
    bit seen_trk[trk_idx_t];
    snp_msg_t lost[$];
    real rate_four;
    real rate_before;
    real rate_after;
    int unsigned retries_four;
    int unsigned grants_four;
    int unsigned retries_before;
    int unsigned retries_after;
    int unsigned grants_before;
    int unsigned grants_after;
    int unsigned first_lost;
    int unsigned rounds = 0;
    int unsigned fence_records = 0;
    int unsigned kept = 0;
    bit rounds_done = 0;
    logic [3:0] fenced_value = '0;
    longint unsigned zero_t = 0;
    longint unsigned one_t = 0;
    longint unsigned due = 0;
    longint unsigned earliest = 0;
    tb_result_t r;

    short_timeout();
    for (int c = 0; c < NumCores; c++) base[c] = line_addr_t'(30'h00C0_0000 + c * 30'h0001_0000);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, MaxOutstanding, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);

    tb_info({tag, ": four cores, then cores 0, 2 and 3, stream ReadShared before any loss"});
    stream_phase({tag, " (four cores, before)"}, base, '1, StreamLines, rate_four, retries_four,
                 grants_four);
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, OthersLimit, 0);
    stream_phase({tag, " (cores 0, 2 and 3, before)"}, base, Others, StreamLines, rate_before,
                 retries_before, grants_before);

    // Lose snoops of core 1 until it is fenced, polling FENCED throughout
    for (int i = 0; i < LossLines; i++) begin
      lines.push_back(fresh_line());
      reader_of[lines[i]] = readers[i%3];
      tb_ref_pkg::poison_allowed[lines[i]] = 1;
    end
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, 8, 0);
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    first_lost = tb_top.gen_core[Loser].u_bfm.dropped_snoops.size();
    set_losses(Loser, 50, 0);
    tb_info({tag, ": core 1 loses half of its snoops for good until it is fenced"});
    fork
      begin
        while (one_t == 0 && rounds < MaxRounds) begin
          bit stuck = 0;
          fork
            loss_round(lines, Loser, readers);
            begin
              tb_top.wait_cycles(RoundLimit);
              stuck = 1;
            end
          join_any
          disable fork;
          stop_if_stuck(stuck, $sformatf("%s: loss round %0d", tag, rounds));
          rounds++;
        end
        rounds_done = 1;
      end
      begin
        logic [31:0] data;
        while (one_t == 0 && !rounds_done) begin
          tb_top.u_apb.read(RegFenced, data);
          if (data[3:0] != '0) begin
            one_t = tb_top.u_apb.last_done;
            fenced_value = data[3:0];
            tb_ref_pkg::core_fenced[Loser] = 1;
          end else begin
            zero_t = tb_top.u_apb.last_done;
          end
        end
      end
    join
    set_losses(Loser, 0, 0);
    tb_top.log_enable = 0;
    dropped_by(Loser, lost);
    tb_info($sformatf(
            "%s: %0d snoops lost for good in %0d rounds, FENCED read 0 at %0d and %h at %0d",
            tag,
            lost.size() - first_lost,
            rounds,
            zero_t,
            fenced_value,
            one_t
            ));
    if (one_t == 0) begin
      tb_error($sformatf(
               "%s: core 1 not fenced after %0d lost answers", tag, lost.size() - first_lost));
      tb_top.finish_test();
    end
    tb_check(fenced_value == 4'(1 << Loser), $sformatf(
             "%s: FENCED reads %h, expected %h", tag, fenced_value, 4'(1 << Loser)));

    // The first tracker that has two lost snoops sets the fence at the second one's timeout
    for (int i = first_lost; i < lost.size(); i++) begin
      longint unsigned sent = snoop_sent(Loser, lost[i]);
      longint unsigned arrived = read_arrival(lost[i].addr, sent);
      drops_of[lost[i].addr]++;
      if (seen_trk.exists(lost[i].trk)) begin
        if (due == 0 || sent + Timeout + 1 < due) due = sent + Timeout + 1;
        if (earliest == 0 || arrived + Timeout + 1 < earliest) earliest = arrived + Timeout + 1;
      end
      seen_trk[lost[i].trk] = 1;
    end
    tb_info($sformatf(
            "%s: the fence is due between cycles %0d and %0d, after lost snoops of %0d trackers",
            tag,
            earliest,
            due,
            seen_trk.size()
            ));
    tb_check(due != 0, $sformatf(
             "%s: core 1 fenced although no tracker has two of its snoops lost", tag));
    tb_check(due == 0 || zero_t <= due, $sformatf(
             "%s: FENCED read 0 at %0d, the fence was due at %0d", tag, zero_t, due));
    tb_check(one_t >= earliest, $sformatf(
             "%s: FENCED read 1 at %0d, before the earliest timeout of a second loss at %0d",
             tag,
             one_t,
             earliest
             ));

    // Every lost answer gives a record of its line with its reader; snoops queued for core 1
    // when it was fenced can add more, each with a poisoned read
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      line_addr_t addr;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      addr = {hi[3:0], lo[31:6]};
      if (info[7:4] != ErrSnpTimeout) begin
        tb_error($sformatf("%s: record of class %0d at %h", tag, info[7:4], addr));
      end else if (addr == '0) begin
        fence_records++;
        tb_check(info[10:8] == Loser && info[21:16] == '0 && count[15:0] == 1, $sformatf(
                 "%s: fence record with port %0d, key ID %0d and count %0d",
                 tag,
                 info[10:8],
                 info[21:16],
                 count[15:0]
                 ));
      end else if (!reader_of.exists(addr)) begin
        tb_error($sformatf("%s: snoop timeout record of line %h, which no one read", tag, addr));
      end else begin
        int unsigned drops = drops_of.exists(addr) ? drops_of[addr] : 0;
        int unsigned poisons = poisons_of.exists(addr) ? poisons_of[addr] : 0;
        has_record[addr] = 1;
        tb_check(info[10:8] == reader_of[addr] && info[21:16] == tb_top.agent_keyid(reader_of[addr]
                 ), $sformatf(
                 "%s: record of %h with port %0d and key ID %0d, read by core %0d",
                 tag,
                 addr,
                 info[10:8],
                 info[21:16],
                 reader_of[addr]
                 ));
        tb_check(count[15:0] >= drops && count[15:0] <= poisons, $sformatf(
                 "%s: record of %h counts %0d timeouts for %0d lost answers and %0d poisoned reads",
                 tag,
                 addr,
                 count[15:0],
                 drops,
                 poisons
                 ));
      end
      tb_top.u_apb.write(RegErrInfo0 + ErrRecordStride * n, 32'h1);
    end
    tb_check(fence_records == 1, $sformatf("%s: %0d fence records, expected 1", tag, fence_records
             ));
    foreach (drops_of[addr])
      tb_check(has_record.exists(addr), $sformatf(
               "%s: no record of %h, whose answer was lost %0d times", tag, addr, drops_of[addr]));
    tb_top.check_records();

    // The fenced core's requests are refused
    tb_info({tag, ": core 1's requests are refused"});
    for (int i = 0; i < 6; i++) f[i] = fresh_line();
    request(Loser, ReqReadShared, f[0], r);
    expect_poison({tag, ": ReadShared of the fenced core"}, r);
    request(Loser, ReqReadUnique, f[1], r);
    expect_poison({tag, ": ReadUnique of the fenced core"}, r);
    request(Loser, ReqReadOnce, f[2], r);
    expect_poison({tag, ": ReadOnce of the fenced core"}, r);
    request_raw(Loser, ReqCleanUnique, f[3], r);
    expect_err({tag, ": CleanUnique of the fenced core"}, r);
    write_unique(Loser, f[4], '1, random_line(), r);
    expect_err({tag, ": WriteUnique of the fenced core"}, r);
    tb_check(wr_count(f[4]) == 0, {tag, ": WriteUnique of the fenced core wrote memory"});
    request_raw(Loser, ReqEvict, f[5], r);
    tb_check(r.done && r.got_comp && !r.err, {tag, ": Evict of the fenced core: no Comp"});

    // A line whose latest data only core 1 held must read as poison, any other its latest data
    foreach (lines[i]) begin
      if (tb_top.u_mem.peek(lines[i]) != tb_ref_pkg::latest(lines[i])) begin
        tb_ref_pkg::poison_required[lines[i]] = 1;
        kept++;
      end
      request(PortDma, ReqReadOnce, lines[i], r);
      tb_check(r.done && r.got_data, $sformatf("%s: ReadOnce of %h did not complete", tag, lines[i]
               ));
    end
    tb_info($sformatf(
            "%s: %0d of %0d lines lost their latest data with the fenced core", tag, kept, LossLines
            ));
    tb_top.quiesce(5000);
    tb_top.check_records();
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);

    tb_info({tag, ": cores 0, 2 and 3 stream again after the losses"});
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, OthersLimit, 0);
    stream_phase({tag, " (cores 0, 2 and 3, after)"}, base, Others, StreamLines, rate_after,
                 retries_after, grants_after);
    compare_streams(tag, rate_before, rate_after, retries_before, retries_after, grants_before,
                    grants_after, 3 * StreamLines);
    compare_streams({tag, " against four cores before"}, rate_four, rate_after, retries_four,
                    retries_after, grants_four, grants_after, NumCores * StreamLines);
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == Loser && tb_top.snoop_log[i].t >= one_t)
        tb_error($sformatf(
                 "%s: %s %h to core 1 at %0d, after FENCED read 1",
                 tag,
                 snp_name(
                     tb_top.snoop_log[i].op
                 ),
                 tb_top.snoop_log[i].addr,
                 tb_top.snoop_log[i].t
                 ));
    end
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
  endtask

  // to_lost_snoops_per_tracker: every core loses half of its snoops for good, but at most one of
  // each tracker, so no core is fenced. More answers are lost than there are trackers, and the
  // four cores keep their grants and their throughput.
  task automatic test_lost_snoops_per_tracker();
    // Stream long enough that the Retry count's own variation, which comes from the order in
    // which the four streams meet at full trackers, stays well inside the margin
    localparam int unsigned StreamLines = 1024;
    localparam int unsigned Lost = NumTrackers + InternalReserve;
    localparam int unsigned RoundLimit = 20000;
    localparam int unsigned LossLines = 15;
    localparam int unsigned MaxRounds = 80;
    localparam int unsigned HeldStep = 8;
    localparam int unsigned HeldSteps = 5;
    string tag = "to_lost_snoops_per_tracker";
    line_addr_t base[NumCores];
    line_addr_t lines[$];
    int unsigned first_lost[NumCores];
    int unsigned lost_by[NumCores];
    int unsigned dropped = 0;
    int unsigned rounds = 0;
    real rate_before;
    real rate_after;
    int unsigned retries_before;
    int unsigned retries_after;
    int unsigned grants_before;
    int unsigned grants_after;
    logic [31:0] value;
    snp_msg_t lost[$];

    short_timeout();
    for (int c = 0; c < NumCores; c++) base[c] = line_addr_t'(30'h00C0_0000 + c * 30'h0001_0000);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, MaxOutstanding, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);

    tb_info({tag, ": four cores stream ReadShared before any snoop is lost"});
    stream_phase({tag, " (before)"}, base, '1, StreamLines, rate_before, retries_before,
                 grants_before);

    // Each round one core owns the lines and loses snoops of trackers it has not lost before, two
    // cores read them, and the fourth keeps 0 to 32 trackers busy, so that the reads run on other
    // trackers from round to round
    for (int i = 0; i < LossLines; i++) begin
      lines.push_back(fresh_line());
      tb_ref_pkg::poison_allowed[lines[i]] = 1;
    end
    for (int c = 0; c < NumCores; c++) begin
      dropped_by(c, lost);
      first_lost[c] = lost.size();
      lost_by[c] = 0;
      set_losses(c, 50, 1);
    end
    tb_info($sformatf(
            "%s: the owner of each round loses half of its snoops, one per tracker, until %0d are lost",
            tag,
            Lost
            ));
    while (dropped < Lost && rounds < MaxRounds) begin
      int unsigned owner = rounds % NumCores;
      int unsigned holder = (rounds + 1) % NumCores;
      int unsigned held = HeldStep * ((rounds / NumCores) % HeldSteps);
      int unsigned readers[3];
      int unsigned reader_of[line_addr_t];
      int unsigned next = 0;
      int unsigned mark;
      bit stuck = 0;
      for (int c = 0; c < NumCores; c++) begin
        if (c == owner || c == holder) continue;
        readers[next] = c;
        next++;
      end
      readers[2] = readers[0];
      reader_of.delete();
      foreach (lines[i]) reader_of[lines[i]] = readers[i%3];
      dropped_by(owner, lost);
      mark = lost.size();
      fork
        begin
          hold_trackers(holder, held);
          loss_round(lines, owner, readers, holder);
        end
        begin
          tb_top.wait_cycles(RoundLimit);
          stuck = 1;
        end
      join_any
      disable fork;
      stop_if_stuck(stuck, $sformatf("%s: loss round %0d", tag, rounds));

      // Each lost answer is one timeout of its line, recorded with the line's reader
      dropped_by(owner, lost);
      for (int i = mark; i < lost.size(); i++) begin
        int unsigned reader = reader_of[lost[i].addr];
        tb_ref_pkg::expect_record(ErrSnpTimeout, lost[i].addr, tb_top.agent_keyid(reader),
                                  port_idx_t'(reader));
        lost_by[owner]++;
        dropped++;
      end
      rounds++;
    end
    for (int c = 0; c < NumCores; c++) set_losses(c, 0, 0);
    tb_info($sformatf(
            "%s: %0d snoops lost for good in %0d rounds, %0d, %0d, %0d and %0d by cores 0 to 3",
            tag,
            dropped,
            rounds,
            lost_by[0],
            lost_by[1],
            lost_by[2],
            lost_by[3]
            ));
    tb_check(dropped >= Lost, $sformatf(
             "%s: only %0d snoops lost in %0d rounds (test set-up)", tag, dropped, rounds));
    for (int c = 0; c < NumCores; c++) begin
      bit seen_trk[trk_idx_t];
      dropped_by(c, lost);
      for (int i = first_lost[c]; i < lost.size(); i++) begin
        tb_check(!seen_trk.exists(lost[i].trk), $sformatf(
                 "%s: core %0d lost two snoops of tracker %0d (test set-up)", tag, c, lost[i].trk));
        seen_trk[lost[i].trk] = 1;
      end
    end
    tb_top.u_apb.read(RegFenced, value);
    tb_check(value[3:0] == '0, $sformatf(
             "%s: FENCED reads %h, although no core lost two snoops of one tracker", tag, value[3:0]
             ));
    tb_top.check_records();
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);

    tb_info({tag, ": the same stream after the losses"});
    stream_phase({tag, " (after)"}, base, '1, StreamLines, rate_after, retries_after, grants_after);
    compare_streams(tag, rate_before, rate_after, retries_before, retries_after, grants_before,
                    grants_after, NumCores * StreamLines);
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
  endtask

  // to_late_dirty: dirty data that arrives after the timeout is never written, and later readers
  // get the latest data or poison, even when the answer's tracker already serves another line
  task automatic test_late_dirty();
    localparam int unsigned MaxTries = 200;
    tb_result_t r;
    line_addr_t x = fresh_line();
    line_addr_t y = fresh_line();
    line_addr_t z = fresh_line();
    snp_msg_t stale;
    snp_msg_t sn;
    bit ok;
    bit reused = 0;
    int unsigned writes;
    int unsigned tries = 0;

    short_timeout();
    tb_top.u_tests.make_unique(x, 1, 1);
    tb_top.u_tests.make_unique(y, 3, 1);
    writes = wr_count(x);

    tb_info("to_late_dirty: core 0 ReadUnique X, the M owner core 1 holds its answer");
    tb_top.u_cex_tests.hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[x] = 1;
    fork
      request(0, ReqReadUnique, x, r);
      tb_top.u_cex_tests.take_snoop(1, SnpUnique, x, 2000, stale, ok);
    join
    expect_poison("to_late_dirty: ReadUnique X past the timeout", r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, x, tb_top.agent_keyid(0), 3'd0);

    // Wait until the held answer's tracker serves a ReadOnce of Y, then send the late answer
    tb_info($sformatf(
            "to_late_dirty: DMA ReadOnce Y until tracker %0d serves it, then core 1 answers X",
            stale.trk
            ));
    tb_top.u_cex_tests.hand_snoops(3, 1);
    while (ok && !reused && tries < MaxTries) begin
      tb_result_t ry;
      tries++;
      fork
        request(PortDma, ReqReadOnce, y, ry);
        begin
          bit got;
          tb_top.u_cex_tests.take_snoop(3, SnpOnce, y, 2000, sn, got);
          if (got && sn.trk == stale.trk) begin
            reused = 1;
            tb_info($sformatf(
                    "to_late_dirty: tracker %0d (generation %0d, then %0d) serves Y after %0d requests",
                    sn.trk,
                    stale.gen,
                    sn.gen,
                    tries
                    ));
            tb_top.u_cex_tests.answer(1, stale, 1, 1);
            tb_top.wait_cycles(30);
          end
          if (got) tb_top.u_cex_tests.answer(3, sn, 1, 1);
        end
      join
      tb_check(
          ry.done && ry.got_data && !ry.poison && ry.data == tb_ref_pkg::latest(y), $sformatf(
          "to_late_dirty: ReadOnce Y %0d is not the owner's line (poison %0d)", tries, ry.poison));
    end
    tb_check(reused, $sformatf(
             "to_late_dirty: tracker %0d not used again within %0d requests", stale.trk, tries));
    if (ok && !reused) tb_top.u_cex_tests.answer(1, stale, 1, 1);
    tb_top.u_cex_tests.hand_snoops(1, 0);
    tb_top.u_cex_tests.hand_snoops(3, 0);
    tb_top.quiesce(5000);
    tb_check(
        wr_count(x) == writes, $sformatf(
        "to_late_dirty: late dirty data of X written to memory (%0d writes)", wr_count(x) - writes
        ));
    tb_top.u_tests.expect_state("to_late_dirty: after the late SnpData", 1, x, StateI);

    tb_info("to_late_dirty: the latest data of X is lost, so every read of X is poisoned");
    tb_ref_pkg::poison_required[x] = 1;
    request(2, ReqReadShared, x, r);
    expect_poison("to_late_dirty: ReadShared X after the late answer", r);
    request(PortDebug, ReqReadOnce, x, r);
    expect_poison("to_late_dirty: ReadOnce X after the late answer", r);
    write_unique(PortDma, x, '1, random_line(), r);
    tb_top.u_tests.expect_result("to_late_dirty: full WriteUnique X", r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(x);
    tb_ref_pkg::poison_allowed.delete(x);
    request(0, ReqReadShared, x, r);
    tb_top.u_tests.expect_result("to_late_dirty: ReadShared X after the full write", r, 1, 0,
                                 StateE);

    // Late SnpData of a SnpShared: the owner keeps the line in S, memory stays old
    tb_info("to_late_dirty: core 0 ReadShared Z, the M owner core 1 answers after the timeout");
    tb_top.u_tests.make_unique(z, 1, 1);
    writes = wr_count(z);
    tb_top.u_cex_tests.hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[z] = 1;
    fork
      request(0, ReqReadShared, z, r);
      tb_top.u_cex_tests.take_snoop(1, SnpShared, z, 2000, sn, ok);
    join
    expect_poison("to_late_dirty: ReadShared Z past the timeout", r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, z, tb_top.agent_keyid(0), 3'd0);
    if (ok) tb_top.u_cex_tests.answer(1, sn, 1, 1);
    tb_top.u_cex_tests.hand_snoops(1, 0);
    tb_top.quiesce(5000);
    tb_check(wr_count(z) == writes, "to_late_dirty: late dirty data of Z written to memory");
    request(2, ReqReadShared, z, r);
    tb_check(r.done && r.got_data, "to_late_dirty: ReadShared Z by core 2 did not complete");
    tb_info($sformatf(
            "to_late_dirty: core 2 ReadShared Z got %0s",
            r.poison ? "poison" : "the latest data from core 1"
            ));

    // Once no core holds Z, only memory is left, which holds older data
    tb_top.flush_all();
    tb_top.quiesce(5000);
    tb_ref_pkg::poison_required[z] = 1;
    request(PortDebug, ReqReadOnce, z, r);
    expect_poison("to_late_dirty: ReadOnce Z after the caches gave it up", r);
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
  endtask

  // to_snoop_credit_held: a core that keeps its snoop credits is timed out from the moment the
  // snoop is queued, and the snoop is never sent
  task automatic test_snoop_credit_held();
    localparam int unsigned Margin = 40;
    tb_result_t r;
    tb_result_t rs[4];
    int unsigned agents[4] = '{0, 2, PortDma, PortDebug};
    req_op_e ops[4] = '{ReqReadShared, ReqReadUnique, ReqReadOnce, ReqWriteUnique};
    line_addr_t a[4];
    line_addr_t b = fresh_line();
    line_data_t old_data;
    int unsigned mark;
    int unsigned late = 0;

    short_timeout();
    for (int i = 0; i < 4; i++) begin
      a[i] = fresh_line();
      tb_top.u_tests.make_unique(a[i], 1, 1);
    end
    tb_top.u_tests.make_unique(b, 1, 1);

    tb_info("to_snoop_credit_held: core 1 answers snoops but returns no snoop credit");
    tb_top.gen_core[1].u_bfm.u_link.credit_hold[0] = 1;
    for (int i = 0; i < 8 && tb_top.gen_core[1].u_bfm.u_link.in_home[0] != 0; i++) begin
      request(PortDma, ReqReadOnce, b, r);
      tb_check(r.done && !r.poison && r.data == tb_ref_pkg::latest(b), $sformatf(
               "to_snoop_credit_held: ReadOnce %0d with credits left is not the owner's line", i));
    end
    tb_check(tb_top.gen_core[1].u_bfm.u_link.in_home[0] == 0,
             "to_snoop_credit_held: the home node still holds snoop credits of core 1");

    tb_info("to_snoop_credit_held: four requests to lines of core 1 wait for its snoop credit");
    mark = snoop_mark();
    foreach (a[i]) tb_ref_pkg::poison_allowed[a[i]] = 1;
    old_data = tb_top.u_mem.peek(a[3]);
    foreach (rs[i]) rs[i].done = 0;
    for (int i = 0; i < 4; i++) begin
      automatic int k = i;
      fork
        begin
          if (ops[k] == ReqWriteUnique) write_unique(agents[k], a[k], '1, random_line(), rs[k]);
          else request(agents[k], ops[k], a[k], rs[k]);
        end
      join_none
    end
    for (int i = 0; i < 1000 && !(rs[0].done && rs[1].done && rs[2].done && rs[3].done); i++)
      @(posedge tb_top.clk);
    for (int i = 0; i < 4; i++)
      tb_check(rs[i].done, $sformatf(
               "to_snoop_credit_held: %s of agent %0d not answered within 1000 cycles",
               op_name(
                   ops[i]
               ),
               agents[i]
               ));
    for (int i = 0; i < 4; i++) begin
      string name = $sformatf("to_snoop_credit_held: %s of agent %0d", op_name(ops[i]), agents[i]);
      longint unsigned took = rs[i].t_done - rs[i].t_issue;
      if (!rs[i].done) continue;
      if (ops[i] == ReqWriteUnique) begin
        tb_check(rs[i].got_comp && rs[i].err, $sformatf(
                 "%s: expected Comp with err, err %0d", name, rs[i].err));
      end else begin
        expect_poison(name, rs[i]);
      end
      tb_info($sformatf("%s: answered %0d cycles after issue", name, took));
      tb_check(took >= Timeout && took <= Timeout + Margin, $sformatf(
               "%s: answered %0d cycles after issue, expected %0d to %0d",
               name,
               took,
               Timeout,
               Timeout + Margin
               ));
      tb_ref_pkg::expect_record(ErrSnpTimeout, a[i], tb_top.agent_keyid(agents[i]),
                                port_idx_t'(agents[i]));
    end
    tb_check(tb_top.u_mem.peek(a[3]) == old_data,
             "to_snoop_credit_held: the timed-out WriteUnique wrote memory");

    tb_info("to_snoop_credit_held: core 1 returns its credits, no timed-out snoop may follow");
    tb_top.gen_core[1].u_bfm.u_link.credit_hold[0] = 0;
    foreach (rs[i])
      wait_done("to_snoop_credit_held: request after the credits return", rs[i], 4000);
    tb_top.wait_cycles(200);
    foreach (a[i]) late += snoops_of(mark, 1, a[i]);
    tb_check(late == 0, $sformatf(
             "to_snoop_credit_held: %0d timed-out snoops sent to core 1 after the timeout", late));
    foreach (a[i])
      tb_top.u_tests.expect_state("to_snoop_credit_held: after the timeouts", 1, a[i], StateM);
    tb_top.check_records();

    tb_info("to_snoop_credit_held: traffic goes on, and a later read gets core 1's data or poison");
    for (int i = 0; i < 4; i++) begin
      request(3, ReqReadShared, a[i], r);
      tb_check(r.done && r.got_data, "to_snoop_credit_held: ReadShared after the credits returned");
      tb_info($sformatf(
              "to_snoop_credit_held: ReadShared %h got %0s",
              a[i],
              r.poison ? "poison" : "the latest data"
              ));
    end
    request(PortDma, ReqReadOnce, b, r);
    tb_check(r.done && !r.poison && r.data == tb_ref_pkg::latest(b),
             "to_snoop_credit_held: ReadOnce B after the credits returned");
    tb_top.quiesce(5000);
    foreach (a[i]) tb_ref_pkg::poison_allowed.delete(a[i]);
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
  endtask

  // Wait until every agent but one and the memory are idle
  task automatic quiet_except(input int unsigned skip, input int unsigned limit);
    int unsigned quiet = 0;
    for (int unsigned i = 0; i < limit && quiet < 20; i++) begin
      bit idle = tb_top.u_mem.idle();
      for (int a = 0; a < NumAgents; a++) if (a != skip) idle &= tb_top.agent_idle(a);
      quiet = idle ? quiet + 1 : 0;
      @(posedge tb_top.clk);
    end
    tb_check(quiet >= 20, $sformatf(
             "traffic of the agents but %0d did not drain within %0d cycles", skip, limit));
  endtask

  // Poll FENCED until it reads a value or a limit passes
  task automatic wait_fenced(input logic [3:0] value, input int unsigned limit,
                             output longint unsigned t);
    logic [31:0] data = '0;
    bit slverr;
    longint unsigned t0 = cycle;
    t = 0;
    while (cycle - t0 < limit) begin
      tb_top.u_apb.access(1'b0, RegFenced, '0, '0, data, slverr);
      if (slverr) begin
        tb_error("FENCED read answered PSLVERR");
        return;
      end
      if (data[3:0] == value) begin
        t = cycle;
        check_count++;
        return;
      end
    end
    tb_error($sformatf(
             "FENCED does not read %h within %0d cycles (reads %h)", value, limit, data[3:0]));
  endtask

  // to_fenced_core: core 2 stops taking snoops before the recovery sequence's SnpFlushAll. The
  // clear then reads the entry that started the sequence, still uncorrectable, while core 2 is
  // fenced, so every region locks down until it is initialized again.
  task automatic test_fenced_core();
    localparam int unsigned Margin = 200;
    localparam int unsigned Fenced = 2;
    sf_set_t set = sf_set_t'(12'h2B0);
    line_addr_t a = set_line(set, 1);
    line_addr_t t = set_line(set, 2);
    line_addr_t w = fresh_line();
    line_addr_t s = fresh_line();
    line_addr_t own[NumCores];
    line_addr_t f[6];
    line_data_t w_old;
    line_data_t own_old;
    int unsigned w_writes;
    int unsigned own_writes;
    int unsigned base_done[NumCores];
    int unsigned mark;
    int unsigned fence_mark;
    int unsigned init_cycles;
    longint unsigned flush_t = 0;
    longint unsigned fenced_t;
    longint unsigned t_start;
    logic [31:0] value;
    hrsp_op_e rsp;
    bit data;
    tb_result_t r;
    tb_result_t rt;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSnpTimeout) | 32'(1 << ErrSfUncorrectable));
    tb_top.u_apb.write(RegFlushTimeout, FlushTimeout);
    tb_top.u_apb.read(RegFlushTimeout, value);
    tb_check(value == FlushTimeout, $sformatf(
             "to_fenced_core: FLUSH_TIMEOUT reads %h after writing %h", value, FlushTimeout));

    tb_info("to_fenced_core: every core holds a dirty line, core 2 also W dirty and S clean");
    for (int c = 0; c < NumCores; c++) begin
      own[c] = fresh_line();
      store(c, own[c], r);
    end
    w_old = tb_top.u_mem.peek(w);
    store(Fenced, w, r);
    load(Fenced, s, r);
    store(0, a, r);
    w_writes = wr_count(w);
    own_old = tb_top.u_mem.peek(own[Fenced]);
    own_writes = wr_count(own[Fenced]);

    tb_info("to_fenced_core: core 2 stops taking snoops, and core 3 meets an uncorrectable entry");
    tb_top.core_snoop_knobs(Fenced, 1, 0, 0);
    for (int c = 0; c < NumCores; c++) base_done[c] = flush_done_count(c);
    mark = snoop_mark();
    tb_top.u_cex_tests.break_set(set);
    t_start = cycle;
    rt.done = 0;
    fork
      request(3, ReqReadShared, t, rt);
    join_none
    wait_fenced(4'(1 << Fenced), SeqLimit, fenced_t);
    tb_top.u_cex_tests.lock_all_regions();
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (tb_top.snoop_log[i].core == Fenced && tb_top.snoop_log[i].op == SnpFlushAll) begin
        flush_t = tb_top.snoop_log[i].t;
        break;
      end
    end
    tb_check(flush_t != 0, "to_fenced_core: no SnpFlushAll to core 2");
    if (flush_t != 0 && fenced_t != 0) begin
      tb_info($sformatf(
              "to_fenced_core: SnpFlushAll to core 2 at %0d, FENCED read set at %0d (%0d cycles)",
              flush_t,
              fenced_t,
              fenced_t - flush_t
              ));
      tb_check(fenced_t - flush_t >= FlushTimeout && fenced_t - flush_t <= FlushTimeout + Margin,
               $sformatf(
               "to_fenced_core: core 2 fenced %0d cycles after its SnpFlushAll, FLUSH_TIMEOUT is %0d",
               fenced_t - flush_t,
               FlushTimeout
               ));
    end

    tb_info("to_fenced_core: the sequence ends without core 2, and the suspended read is refused");
    wait_done("to_fenced_core: suspended ReadShared T", rt, SeqLimit);
    stop_if_stuck(!rt.done, "to_fenced_core: recovery sequence");
    expect_poison("to_fenced_core: suspended ReadShared T in a locked region", rt);
    for (int c = 0; c < NumCores; c++) begin
      if (c == Fenced) continue;
      tb_check(flush_done_count(c) == base_done[c] + 1, $sformatf(
               "to_fenced_core: core %0d sent %0d FlushDone", c, flush_done_count(c) - base_done[c]
               ));
    end
    tb_top.u_cex_tests.expect_clear_lockdown("to_fenced_core", set, tb_top.agent_keyid(3), 3'd3,
                                             Fenced);

    tb_info("to_fenced_core: core 2's requests are refused, and no snoop goes to it");
    fence_mark = snoop_mark();
    for (int i = 0; i < 6; i++) begin
      f[i] = fresh_line();
      tb_ref_pkg::poison_allowed[f[i]] = 1;
    end
    request(Fenced, ReqReadShared, f[0], r);
    expect_poison("to_fenced_core: ReadShared of the fenced core", r);
    request(Fenced, ReqReadUnique, f[1], r);
    expect_poison("to_fenced_core: ReadUnique of the fenced core", r);
    request(Fenced, ReqReadOnce, f[2], r);
    expect_poison("to_fenced_core: ReadOnce of the fenced core", r);
    request_raw(Fenced, ReqCleanUnique, f[3], r);
    expect_err("to_fenced_core: CleanUnique of the fenced core", r);
    write_unique(Fenced, f[4], '1, random_line(), r);
    expect_err("to_fenced_core: WriteUnique of the fenced core", r);
    tb_check(wr_count(f[4]) == 0, "to_fenced_core: WriteUnique of the fenced core wrote memory");
    request_raw(Fenced, ReqEvict, f[5], r);
    tb_check(r.done && r.got_comp && !r.err, "to_fenced_core: Evict of the fenced core: no Comp");

    // The others are refused until region 0 is initialized again, and then keep working on the
    // lines the fenced core asked for
    request(0, ReqReadShared, f[0], r);
    expect_poison("to_fenced_core: ReadShared of core 0 in the locked region", r);
    tb_top.mp_region_init(6'd0, ModePlain, init_cycles);
    tb_info($sformatf("to_fenced_core: region 0 initialized again in %0d cycles", init_cycles));
    tb_top.mp_check_locks();
    store(0, f[0], r);
    tb_check(r.done && !r.poison, "to_fenced_core: store of core 0 after the sequence");
    load(1, f[0], r);
    tb_check(r.done && !r.poison, "to_fenced_core: load of core 1 after the sequence");
    store(3, f[1], r);
    tb_check(r.done && !r.poison, "to_fenced_core: store of core 3 after the sequence");
    request(Fenced, ReqReadShared, f[1], r);
    expect_poison("to_fenced_core: ReadShared of the fenced core of core 3's line", r);
    quiet_except(Fenced, 5000);

    // Core 2 wakes up: its flush WriteBack gets WriteGo and its data is dropped
    tb_info("to_fenced_core: core 2 takes its SnpFlushAll late, writes back W and sends FlushDone");
    tb_top.core_snoop_knobs(Fenced, 0, 0, 0);
    for (int i = 0; i < 2000 && flush_done_count(Fenced) == base_done[Fenced]; i++)
      @(posedge tb_top.clk);
    tb_top.quiesce(5000);
    tb_check(flush_done_count(Fenced) == base_done[Fenced] + 1,
             "to_fenced_core: core 2 did not answer its late SnpFlushAll");
    tb_check(answer_of(Fenced, ReqWriteBack, w, fenced_t, rsp, data) && rsp == HrspWriteGo && !data,
             "to_fenced_core: the fenced core's WriteBack of W not answered WriteGo");
    tb_check(answer_of(Fenced, ReqEvict, s, fenced_t, rsp, data) && rsp == HrspComp && !data,
             "to_fenced_core: the fenced core's Evict of S not answered Comp");
    tb_check(wr_count(w) == w_writes && tb_top.u_mem.peek(w) == w_old,
             "to_fenced_core: the fenced core's WriteData of W reached memory");
    tb_check(wr_count(own[Fenced]) == own_writes && tb_top.u_mem.peek(own[Fenced]) == own_old,
             "to_fenced_core: the fenced core's WriteData of its other dirty line reached memory");
    tb_ref_pkg::rebase(w, tb_top.u_mem.peek(w));
    tb_ref_pkg::rebase(own[Fenced], tb_top.u_mem.peek(own[Fenced]));
    tb_check(snoops_to(fence_mark, Fenced) == 0, $sformatf(
             "to_fenced_core: %0d snoops to the fenced core", snoops_to(fence_mark, Fenced)));
    read_event(EvtRecovery, value);
    tb_check(value == 1, $sformatf("to_fenced_core: RECOVERY reads %0d, expected 1", value));
    tb_top.u_apb.read(RegFenced, value);
    tb_check(value[3:0] == 4'(1 << Fenced), $sformatf(
             "to_fenced_core: FENCED reads %h after the late FlushDone", value[3:0]));
    tb_top.check_records();
    foreach (f[i]) tb_ref_pkg::poison_allowed.delete(f[i]);
    tb_top.u_tests.finish_traffic();
    tb_check(snoops_to(fence_mark, Fenced) == 0, "to_fenced_core: snoops to the fenced core");
  endtask

  // to_same_decision: a protocol error and an ownership error that read a set with an
  // uncorrectable entry
  task automatic test_same_decision();
    sf_set_t set_p = sf_set_t'(12'h2B4);
    sf_set_t set_o = sf_set_t'(12'h2B8);
    line_addr_t zp = set_line(set_p, 1);
    line_addr_t bp = set_line(set_p, 2);
    line_addr_t zo = region_set_line(RegionEnc, set_o, 1);
    line_addr_t lo = region_set_line(RegionEnc, set_o, 2);
    int unsigned base_done[NumCores];
    int unsigned mark;
    tb_result_t r;
    bit ended;

    tb_top.u_mp_tests.mp_start(6'd30);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);
    tb_top.u_apb.write(RegIrqEnable, 32'hFFFE);

    tb_info("to_same_decision: a DMA ReadShared reads a set with an uncorrectable entry");
    store(0, zp, r);
    for (int c = 0; c < NumCores; c++) base_done[c] = flush_done_count(c);
    tb_top.u_cex_tests.break_set(set_p);
    tb_top.agent_req(PortDma, ReqReadShared, bp, '0, '0, 1, r);
    tb_check(r.done && r.got_comp && r.err && !r.got_data,
             "to_same_decision: ReadShared from the DMA port without an error Comp");
    tb_top.u_rcv_tests.wait_end("to_same_decision", base_done, SeqLimit, ended);
    tb_top.quiesce(5000);
    tb_ref_pkg::expect_record(ErrProtocol, bp, tb_top.agent_keyid(PortDma), PortDma);
    tb_ref_pkg::expect_record(ErrSfUncorrectable, set_line(set_p, 0), tb_top.agent_keyid(PortDma),
                              PortDma);
    tb_top.check_records();

    tb_info("to_same_decision: core 1 reads core 0's encrypted line beside an uncorrectable entry");
    tb_top.agent_set_keyid(0, 6'd31);
    tb_top.agent_set_keyid(1, 6'd32);
    load(2, zo, r);
    load(0, lo, r);
    tb_top.u_tests.expect_state("to_same_decision: set-up", 0, lo, StateE);
    for (int c = 0; c < NumCores; c++) base_done[c] = flush_done_count(c);
    mark = snoop_mark();
    tb_top.u_cex_tests.break_set(set_o);
    tb_ref_pkg::poison_allowed[lo] = 1;
    request(1, ReqReadShared, lo, r);
    tb_check(r.done && r.got_data, "to_same_decision: ReadShared of core 1 did not complete");
    tb_info(
        $sformatf(
        "to_same_decision: core 1's ReadShared got %0s", r.poison ? "poison" : "data after replay"
        ));
    tb_top.u_rcv_tests.wait_end("to_same_decision", base_done, SeqLimit, ended);
    tb_top.quiesce(5000);
    // The request is either refused in the decision that found the entry, which must then
    // record both errors, or suspended and served after the clear, which lists no owner
    if (r.poison) tb_ref_pkg::expect_record(ErrOwnership, lo, 6'd32, 3'd1);
    else
      tb_check(r.t_done > tb_top.u_rcv_tests.first_flush_time(mark),
               "to_same_decision: core 1's ReadShared got data before the sequence flushed");
    tb_ref_pkg::expect_record(ErrSfUncorrectable, set_line(set_o, 0), 6'd32, 3'd1);
    tb_top.check_records();
    tb_ref_pkg::poison_allowed.delete(lo);
    tb_top.agent_set_keyid(0, 6'd30);
    tb_top.agent_set_keyid(1, 6'd30);
    tb_top.u_mp_tests.finish_mp();
  endtask

  // Fill a set from core 3 with held CompAcks, put a dirty line of core 1 in the last way, and
  // let core 2 take that line as a victim whose back-invalidation core 1 drops
  task automatic victim_lost(input sf_set_t set, input region_t fill_region,
                             input line_addr_t victim, input bit wait_timeout);
    tb_result_t r;
    line_addr_t fill[$];
    line_addr_t b = region_set_line(fill_region, set, 8);
    tb_top.u_cex_tests.fill_busy(3, set, (int'(fill_region) << (SfTagW - RegionW)) | 16, SfWays - 1,
                                 fill);
    store(1, victim, r);
    tb_ref_pkg::poison_allowed[victim] = 1;
    tb_top.core_snoop_fault(1, 1, 0);
    tb_info($sformatf("core 2 ReadShared %h takes dirty %h of core 1 as a victim", b, victim));
    request(2, ReqReadShared, b, r);
    tb_top.u_tests.expect_result("ReadShared with a victim", r, 1, 0, StateE);
    tb_top.u_cex_tests.release_acks(3);
    if (wait_timeout) tb_top.wait_cycles(4 * Timeout);
    tb_ref_pkg::expect_record(ErrSnpTimeout, victim, '0, '0, 0);
  endtask

  // to_init_poison_table: lines of the table of poisoned lines that still list a core are
  // back-invalidated and cleared by their region's initialization, and a victim of an
  // initializing region that a core leaves unanswered fences that core
  task automatic test_init_poison_table();
    localparam int unsigned LongTimeout = 8000;
    localparam int unsigned FenceLimit = 400;
    sf_set_t set_a = sf_set_t'(12'h1C5);
    sf_set_t set_b = sf_set_t'(SfSets - 1);
    line_addr_t va = region_set_line(RegionInitA, set_a, 1);
    line_addr_t vb = region_set_line(RegionInitB, set_b, 1);
    line_addr_t b2 = region_set_line(RegionFillB, set_b, 8);
    line_addr_t v0 = region_set_line(RegionInitB, sf_set_t'(0), 1);
    line_addr_t fill[$];
    int unsigned writes;
    int unsigned mark;
    int unsigned cycles;
    longint unsigned start_t = 0;
    longint unsigned victim_t = 0;
    longint unsigned end_t;
    longint unsigned mark_t;
    longint unsigned zero_t = 0;
    longint unsigned one_t = 0;
    line_addr_t lines[$];
    logic [31:0] value;
    tb_result_t r;

    short_timeout();
    tb_info("to_init_poison_table: a lost victim back-invalidation puts a line in the table");
    victim_lost(set_a, RegionFillA, va, 1);
    tb_top.quiesce(5000);
    tb_top.check_records();
    tb_top.u_tests.expect_state("to_init_poison_table: before the initialization", 1, va, StateM);
    writes = wr_count(va);

    tb_info($sformatf("to_init_poison_table: initialize region %0d to plaintext", RegionInitA));
    mark = snoop_mark();
    tb_top.mp_region_init(RegionInitA, ModePlain, cycles);
    tb_info($sformatf("to_init_poison_table: initialization took %0d cycles", cycles));
    tb_check(snoops_of(mark, 1, va) != 0,
             "to_init_poison_table: no back-invalidation of the table's line to core 1");
    tb_top.u_tests.expect_state("to_init_poison_table: after the initialization", 1, va, StateI);
    tb_check(wr_count(va) == writes,
             "to_init_poison_table: dirty data of the purged line written to memory");
    tb_ref_pkg::poison_allowed.delete(va);
    request(0, ReqReadShared, va, r);
    tb_top.u_tests.expect_result("to_init_poison_table: ReadShared after the initialization", r, 1,
                                 0, StateE);
    tb_check(r.data == tb_top.u_mem.peek(va),
             "to_init_poison_table: the read does not return what DRAM holds");

    tb_info("to_init_poison_table: a victim times out after the purge has passed its set");
    tb_top.u_apb.write(RegSnpTimeout, LongTimeout);
    load(0, v0, r);
    tb_top.u_cex_tests.fill_busy(3, set_b, (int'(RegionFillB) << (SfTagW - RegionW)) | 16,
                                 SfWays - 1, fill);
    store(1, vb, r);
    tb_ref_pkg::poison_allowed[vb] = 1;
    tb_top.core_snoop_fault(1, 1, 0);
    writes = wr_count(vb);
    mark   = snoop_mark();
    mark_t = cycle;
    fork
      begin
        // Poll the initialization and FENCED by turns until the initialization ends
        logic [31:0] data;
        tb_top.u_fence_tests.init_start(RegionInitB);
        forever begin
          tb_top.u_apb.read(RegRegionInit, data);
          if (!data[31]) break;
          stop_if_stuck(cycle - mark_t > 20000 + LongTimeout + FenceLimit,
                        "to_init_poison_table: initialization with a silent core");
          tb_top.u_apb.read(RegFenced, data);
          if (data[1] && one_t == 0) one_t = tb_top.u_apb.last_done;
          else if (!data[1]) zero_t = tb_top.u_apb.last_done;
        end
        end_t = cycle;
      end
      begin
        // Take the victim once the purge has snooped a line of the region's first set
        while (snoops_of(mark, 0, v0) == 0 && cycle - mark_t < 20000) @(posedge tb_top.clk);
        start_t = cycle;
        request(2, ReqReadShared, b2, r);
        tb_top.u_tests.expect_result("ReadShared with a victim during the purge", r, 1, 0, StateE);
        tb_top.u_cex_tests.release_acks(3);
      end
    join
    tb_ref_pkg::region_lines(RegionInitB, lines);
    tb_top.u_fence_tests.init_done(RegionInitB, lines);
    if (one_t == 0) begin
      tb_top.u_apb.read(RegFenced, value);
      if (value[1]) one_t = tb_top.u_apb.last_done;
    end
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (tb_top.snoop_log[i].core == 1 && tb_top.snoop_log[i].addr == vb) begin
        victim_t = tb_top.snoop_log[i].t;
        break;
      end
    end
    tb_info($sformatf(
            "to_init_poison_table: purge snooped set 0 at %0d, victim snoop at %0d, due to time out at %0d, initialization ended by %0d",
            start_t,
            victim_t,
            victim_t + LongTimeout,
            end_t
            ));
    tb_check(
        start_t != 0 && victim_t > start_t && victim_t < start_t + 100,
        "to_init_poison_table: the victim was not taken at the start of the purge (test set-up)");
    if (cycle < victim_t + LongTimeout + 200)
      tb_top.wait_cycles(victim_t + LongTimeout + 200 - cycle);

    // Core 1 did not answer a back-invalidation of the initializing region, so it is fenced
    // within S + 65 cycles of the victim's snoop, with the initialization as the only work
    tb_info($sformatf(
            "to_init_poison_table: FENCED read 0 at %0d and 1 at %0d, %0d and %0d cycles after the victim snoop",
            zero_t,
            one_t,
            zero_t - victim_t,
            one_t - victim_t
            ));
    tb_check(one_t != 0 && zero_t != 0,
             "to_init_poison_table: core 1 not fenced by the end of the initialization");
    tb_check(zero_t <= victim_t + LongTimeout + 65, $sformatf(
             "to_init_poison_table: FENCED read 0 %0d cycles after the victim snoop, SNP_TIMEOUT is %0d",
             zero_t - victim_t,
             LongTimeout
             ));
    tb_check(one_t >= start_t + LongTimeout + 1, $sformatf(
             "to_init_poison_table: FENCED read 1 %0d cycles after the victim's request, SNP_TIMEOUT is %0d",
             one_t - start_t,
             LongTimeout
             ));
    tb_top.u_apb.read(RegFenced, value);
    tb_check(value[3:0] == 4'b0010, $sformatf(
             "to_init_poison_table: FENCED reads %h, expected 2", value[3:0]));
    tb_ref_pkg::core_fenced[1] = 1;
    tb_ref_pkg::expect_record(ErrSnpTimeout, vb, '0, '0, 0);
    tb_ref_pkg::expect_record(ErrSnpTimeout, '0, '0, 3'd1);
    tb_top.quiesce(5000);
    tb_check(tb_top.irq === 1'b1, "to_init_poison_table: irq_o low with a fence record");

    // The fenced core is never snooped again, so its copy of the victim stays where it was
    tb_check(snoops_of(mark, 1, vb) == 1, $sformatf(
             "to_init_poison_table: %0d snoops of the victim's line to core 1, expected 1",
             snoops_of(
                 mark, 1, vb
             )
             ));
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == 1 && tb_top.snoop_log[i].t >= one_t)
        tb_error($sformatf(
                 "to_init_poison_table: %s %h to core 1 at %0d, after FENCED read 1",
                 snp_name(
                     tb_top.snoop_log[i].op
                 ),
                 tb_top.snoop_log[i].addr,
                 tb_top.snoop_log[i].t
                 ));
    end
    tb_top.u_tests.expect_state("to_init_poison_table: the fenced core's copy of the victim", 1, vb,
                                StateM);
    tb_check(wr_count(vb) == writes,
             "to_init_poison_table: dirty data of the late victim written to memory");
    tb_ref_pkg::poison_allowed.delete(vb);
    tb_ref_pkg::rebase(vb, tb_top.u_mem.peek(vb));
    request(PortDma, ReqReadOnce, vb, r);
    tb_top.u_tests.expect_result("to_init_poison_table: ReadOnce of the late victim's line", r, 1,
                                 0, StateI);
    request(1, ReqReadShared, va, r);
    expect_poison("to_init_poison_table: ReadShared of the fenced core", r);
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.check_records();
    tb_top.u_cex_tests.finish_traffic();
  endtask

  // Cycle of each engine answer to a MAC-only request over a metadata line
  longint unsigned md_check_t[axi_addr_t];

  always @(posedge tb_top.clk) begin
    if (tb_top.cry_req_valid && tb_top.cry_req.op == CryMac && !md_check_t.exists(
            tb_top.cry_req.addr
        ))
      md_check_t[tb_top.cry_req.addr] = cycle + CryptoLatency;
  end

  // to_reenc_cold: page re-encryption after a metadata clean-and-invalidate
  task automatic test_reenc_cold();
    string tag = "to_reenc_cold";
    page_addr_t page = line_page(tb_top.u_mp_tests.page_line(RegionInt, 90, 0));
    line_addr_t x = tb_top.u_mp_tests.page_line(RegionInt, 90, 5);
    axi_addr_t leaf = md_axi_addr(tb_ref_pkg::md_base, md_leaf_line(page));
    int unsigned pages0;
    longint unsigned wdata0;
    longint unsigned t_data;
    longint unsigned t_incr;
    longint unsigned t_done;
    tb_result_t r;

    tb_top.u_mp_tests.mp_start(6'd44);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    leaf = md_axi_addr(tb_ref_pkg::md_base, md_leaf_line(page));
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    tb_info($sformatf("%s: write the 64 lines of page %h and drive %h to minor 127", tag, page, x));
    tb_top.u_mp_tests.fill_lines(PortDebug, tb_top.u_mp_tests.page_line(RegionInt, 90, 0),
                                 LinesPerPage);
    tb_top.u_reenc_tests.drive_minor(PortDma, x, MinorMax);
    tb_top.u_reenc_tests.settle(5000);

    tb_info($sformatf("%s: clean and invalidate the metadata, then overflow %h", tag, x));
    tb_top.mp_md_clean_inv();
    md_check_t.delete();
    pages0 = tb_ref_pkg::reenc_pages_done;
    wdata0 = tb_top.u_reenc_tests.last_wdata_t[PortDma];
    write_unique(PortDma, x, '1, random_line(), r);
    tb_top.u_tests.expect_result({tag, ": overflowing WriteUnique"}, r, 0, 1, StateI);
    tb_top.u_reenc_tests.settle(5000);
    t_data = tb_top.u_reenc_tests.last_wdata_t[PortDma];
    t_done = tb_ref_pkg::reenc_bresp_t;
    t_incr = md_check_t.exists(leaf) ? md_check_t[leaf] : 0;
    tb_check(
        tb_ref_pkg::reenc_pages_done == pages0 + 1 && !tb_ref_pkg::reenc_bresp_armed &&
                 t_data != wdata0,
        {tag, ": no page re-encryption with a write response seen"});
    tb_check(t_incr != 0 && t_incr < t_done, $sformatf(
             "%s: no check of the leaf counter line before the write response (%0d)", tag, t_done));
    tb_info($sformatf(
            "%s: %0d cycles from the last data beat, %0d from the leaf counter line's check to the write response (target %0d)",
            tag,
            t_done - t_data,
            t_done - t_incr,
            ReencTarget
            ));
    tb_check(t_done - t_incr <= ReencTarget, $sformatf(
             "%s: re-encryption took %0d cycles from the overflowing increment, target at most %0d",
             tag,
             t_done - t_incr,
             ReencTarget
             ));
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // Data-line writes accepted by the memory, in order
  bit aw_log_on;
  longint unsigned aw_times[$];

  always @(posedge tb_top.clk) begin
    if (aw_log_on && tb_top.awvalid && tb_top.awready && tb_top.awaddr < tb_ref_pkg::md_base)
      aw_times.push_back(cycle);
  end

  // Make a core's lines of its own page dirty
  task automatic store_lines(input int unsigned c, input region_t r, input int unsigned lines);
    for (int i = 0; i < lines; i++) begin
      tb_result_t res;
      store(c, tb_top.u_mp_tests.page_line(r, 300 + c, i), res);
      tb_check(res.done && !res.poison && !res.err, $sformatf("store of core %0d failed", c));
    end
  endtask

  // One round: every core makes its lines dirty, then all four write them back at once. The
  // rate is taken between the first and the last eighth of the data-line writes.
  task automatic writeback_round(input string tag, input region_t r, output int unsigned lines,
                                 output longint unsigned span);
    localparam int unsigned LinesPerCore = 32;
    localparam int unsigned Total = NumCores * LinesPerCore;
    localparam int unsigned Skip = Total / 8;
    lines = 0;
    span  = 0;
    fork
      store_lines(0, r, LinesPerCore);
      store_lines(1, r, LinesPerCore);
      store_lines(2, r, LinesPerCore);
      store_lines(3, r, LinesPerCore);
    join
    tb_top.u_mp_tests.settle(20000);
    aw_times.delete();
    aw_log_on = 1;
    tb_top.flush_all();
    tb_top.u_mp_tests.settle(20000);
    aw_log_on = 0;
    tb_check(aw_times.size() == Total, $sformatf(
             "%s: %0d data lines written, expected %0d", tag, aw_times.size(), Total));
    if (aw_times.size() < Total) return;
    lines = Total - 2 * Skip;
    span  = aw_times[Total-Skip-1] - aw_times[Skip-1];
    tb_info($sformatf(
            "%s: %0d writes in %0d cycles, %.3f lines per cycle",
            tag,
            lines,
            span,
            real'(lines) / real'(span)
            ));
  endtask

  // to_wb_int_throughput: WriteBacks of encrypted lines from four cores in integrity mode
  task automatic test_wb_int_throughput();
    localparam int unsigned Rounds = 4;
    localparam region_t RegionPlain = 6'd7;
    string tag = "to_wb_int_throughput";
    int unsigned lines_sum = 0;
    longint unsigned cycles_sum = 0;
    int unsigned lines;
    longint unsigned span;
    real rate;

    tb_top.u_mp_tests.mp_start(6'd46);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, MaxOutstanding, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);

    // The same traffic in a plaintext region shows what the agents and memory allow
    writeback_round({tag, " (plaintext, for comparison)"}, RegionPlain, lines, span);
    for (int round = 0; round < Rounds; round++) begin
      writeback_round($sformatf("%s (integrity, round %0d)", tag, round), RegionInt, lines, span);
      lines_sum += lines;
      cycles_sum += span;
    end
    rate = (cycles_sum != 0) ? real'(lines_sum) / real'(cycles_sum) : 0.0;
    tb_info($sformatf(
            "%s: %0d WriteBacks in %0d cycles, %.3f lines per cycle (target %.2f)",
            tag,
            lines_sum,
            cycles_sum,
            rate,
            WriteBackTarget
            ));
    tb_check(rate >= WriteBackTarget, $sformatf(
             "%s: %.3f lines per cycle is below %.2f", tag, rate, WriteBackTarget));
    tb_top.u_mp_tests.finish_mp();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "to_lost_snoops": test_lost_snoops();
      "to_lost_snoops_per_tracker": test_lost_snoops_per_tracker();
      "to_late_dirty": test_late_dirty();
      "to_snoop_credit_held": test_snoop_credit_held();
      "to_fenced_core": test_fenced_core();
      "to_same_decision": test_same_decision();
      "to_init_poison_table": test_init_poison_table();
      "to_reenc_cold": test_reenc_cold();
      "to_wb_int_throughput": test_wb_int_throughput();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
