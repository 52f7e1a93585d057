// Protocol model counterexample sequences

// Run one statement, or read one value, on the core model that c names
`define CEX_ON_CORE(c, what) \
  case (c) \
    0: tb_top.gen_core[0].u_bfm.what; \
    1: tb_top.gen_core[1].u_bfm.what; \
    2: tb_top.gen_core[2].u_bfm.what; \
    default: tb_top.gen_core[3].u_bfm.what; \
  endcase

`define CEX_FROM_CORE(c, lhs, what) \
  case (c) \
    0: lhs = tb_top.gen_core[0].u_bfm.what; \
    1: lhs = tb_top.gen_core[1].u_bfm.what; \
    2: lhs = tb_top.gen_core[2].u_bfm.what; \
    default: lhs = tb_top.gen_core[3].u_bfm.what; \
  endcase

`ifndef NHN_TB_SF_RAM0
`define NHN_TB_SF_RAM0 tb_top.dut.u_coh_sub.u_sf.g_bank[0].u_ram
`endif

module tb_cex_tests;
  import nhn_pkg::*;
  import tb_pkg::*;

  localparam int None = -1;
  localparam int unsigned Timeout = 64;
  localparam int unsigned CacheSets = 8;
  localparam int unsigned CacheWays = 4;
  localparam int unsigned FlushTimeout = 3000;
  localparam logic [ApbAddrW-1:0] RegFlushTimeout = 12'h038;

  // Tests of this module
  string known[$] = '{
      "cex_victim_late_snoop",
      "cex_slow_forward",
      "cex_victim_timeout",
      "cex_readonce_store",
      "cex_wu_timeout",
      "cex_fwd_resp_lost",
      "cex_recovery_victim_timeout",
      "cex_cleanunique_timeout",
      "cex_readonce_data_lost",
      "cex_wu_data_lost",
      "cex_readonce_wb_buffer",
      "cex_recovery_cleanunique",
      "cex_evict_before_compack",
      "cex_recovery_evict_saturated",
      "cex_recovery_drain_timeout",
      "cex_victims_all_silent",
      "cex_victims_silent_fence",
      "cex_cleanunique_after_drop",
      "cex_poison_removal_order",
      "cex_slow_owner_credits",
      "cex_recovery_late_writedata",
      "cex_snoop_beyond_timeout",
      "cex_recovery_flushdone_order",
      "cex_victim_page_lock",
      "cex_park_retire_same_cycle",
      "cex_woken_waiter_parks",
      "cex_writeback_way_inherit",
      "cex_late_snoop_own_read",
      "cex_flush_fence_dirty_line",
      "cex_clear_lost_fenced_holder",
      "cex_clear_restored_entry",
      "cex_clear_lost_poisoned_entry",
      "cex_clear_poisoned_other_set",
      "cex_clear_lost_beside_poisoned",
      "cex_clear_poison_written_clean"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // Snoops answered here instead of by the core model, and how a flush
  // delays its write data
  bit by_hand[NumCores];
  bit auto_answer[NumCores];
  int unsigned flush_data_delay[NumCores];
  int unsigned flushes_done[NumCores];

  // Short names for the shared helpers
  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 0, r);
  endtask

  task automatic write_unique(input int unsigned a, input line_addr_t addr, input byte_mask_t mask,
                              input line_data_t data, output tb_result_t r);
    tb_top.agent_req(a, ReqWriteUnique, addr, mask, data, 0, r);
  endtask

  function automatic int unsigned snoop_mark();
    return tb_top.snoop_log.size();
  endfunction

  function automatic int unsigned rd_count(line_addr_t a);
    return tb_top.u_mem.rd_count.exists(a) ? tb_top.u_mem.rd_count[a] : 0;
  endfunction

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  function automatic line_data_t core_data(int unsigned c, line_addr_t a);
    line_data_t d;
    `CEX_FROM_CORE(c, d, data_of(a))
    return d;
  endfunction

  // Count the snoops of one kind to one core for a line since a mark
  function automatic int unsigned snoops_of(int unsigned mark, int unsigned core, line_addr_t addr,
                                            snp_op_e op);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].addr == addr &&
          tb_top.snoop_log[i].op == op)
        n++;
    end
    return n;
  endfunction

  function automatic int unsigned set_snoops(int unsigned mark, sf_set_t set, snp_op_e op);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (line_set(tb_top.snoop_log[i].addr) == set && tb_top.snoop_log[i].op == op) n++;
    end
    return n;
  endfunction

  function automatic int unsigned flush_snoops(int unsigned mark, int unsigned core);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].op == SnpFlushAll) n++;
    end
    return n;
  endfunction

  function automatic int unsigned retries_to(int unsigned port, txn_id_t txn, longint unsigned t0);
    int unsigned n = 0;
    foreach (tb_top.grant_log[i]) begin
      if (tb_top.grant_log[i].t >= t0 && tb_top.grant_log[i].port == port &&
          tb_top.grant_log[i].msg.op == HrspRetry && tb_top.grant_log[i].msg.txn_id == txn)
        n++;
    end
    return n;
  endfunction

  // Snoop timeout and interrupt for the timeout cases
  task automatic short_timeout();
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSnpTimeout));
  endtask

  // Switch a core between its own snoop answers and the answers given here
  function automatic void hand_snoops(int unsigned c, bit on);
    by_hand[c] = on;
    tb_top.core_snoop_knobs(c, on, 0, 0);
  endfunction

  // Wait for the next snoop of a core that answers by hand and take it
  task automatic take_snoop(input int unsigned c, input snp_op_e op, input line_addr_t addr,
                            input int unsigned limit, output snp_msg_t sn, output bit ok);
    int unsigned n;
    ok = 0;
    sn = '0;
    for (int unsigned i = 0; i < limit; i++) begin
      `CEX_FROM_CORE(c, n, snoop_jobs.size())
      if (n != 0) begin
        `CEX_FROM_CORE(c, sn, snoop_jobs[0].msg)
        `CEX_ON_CORE(c, snoop_jobs.delete(0))
        ok = 1;
        break;
      end
      @(posedge tb_top.clk);
    end
    tb_check(ok, $sformatf("no snoop reached core %0d within %0d cycles", c, limit));
    if (ok) begin
      tb_check(sn.op == op && sn.addr == addr, $sformatf(
               "core %0d got %s %h, expected %s %h", c, snp_name(sn.op), sn.addr, snp_name(op), addr
               ));
    end
  endtask

  // Answer a snoop as the core model would, leaving out the response or the
  // data where a case loses them on the way back
  function automatic void answer(int unsigned c, snp_msg_t sn, bit send_resp, bit send_data);
    int w;
    int unsigned s;
    bit held = 0;
    bit in_wb = 0;
    bit taken = 1;
    bit dirty;
    bit fwd = 0;
    cache_state_e st;
    cache_state_e final_state = StateI;
    line_data_t d = '0;
    arsp_msg_t r;

    `CEX_FROM_CORE(c, w, find_way(sn.addr))
    `CEX_FROM_CORE(c, s, cache_set(sn.addr))
    st = tb_top.core_state(c, sn.addr);
    if (st != StateI) begin
      held = 1;
      `CEX_FROM_CORE(c, d, data_of(sn.addr))
    end else begin
      `CEX_FROM_CORE(c, in_wb, wb_buf.exists(sn.addr))
      if (in_wb) begin
        `CEX_FROM_CORE(c, taken, wb_buf[sn.addr].taken)
      end
      if (in_wb && !taken) begin
        held = 1;
        st   = StateM;
        `CEX_FROM_CORE(c, d, wb_buf[sn.addr].data)
      end else begin
        in_wb = 0;
      end
    end
    dirty = st == StateM;
    if (held) begin
      case (sn.op)
        SnpShared: begin
          final_state = StateS;
          fwd = 1;
        end
        SnpUnique: fwd = 1;
        SnpOnce: begin
          final_state = st;
          fwd = 1;
        end
        SnpCleanInvalid: fwd = dirty;
        default: ;
      endcase
      if (in_wb) begin
        if (sn.op != SnpOnce) begin
          `CEX_ON_CORE(c, wb_buf[sn.addr].taken = 1)
        end
      end else if (final_state != st) begin
        `CEX_ON_CORE(c, set_state(s, w, final_state))
      end
    end
    tb_info($sformatf(
            "core %0d: %s %h by hand, %s -> %s%0s%0s",
            c,
            snp_name(
                sn.op
            ),
            sn.addr,
            state_name(
                st
            ),
            state_name(
                final_state
            ),
            (fwd && !send_data) ? ", SnpData lost" : "",
            send_resp ? "" : ", SnpResp lost"
            ));
    r = '0;
    r.op = ArspSnpResp;
    r.trk = sn.trk;
    r.gen = sn.gen;
    r.state = held ? final_state : StateI;
    r.fwd = fwd;
    r.dirty = fwd & dirty;
    if (fwd && send_data) begin
      `CEX_ON_CORE(c, u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, final_state, dirty, d))
    end
    if (send_resp) begin
      `CEX_ON_CORE(c, u_link.send_arsp(r))
    end
  endfunction

  // SnpFlushAll: write back dirty lines and evict clean ones, drop a clean
  // line that has the core's own request outstanding, and send FlushDone once
  // every WriteBack's data has gone out and every Evict has its Comp
  task automatic flush_by_hand(input int unsigned c, input snp_msg_t sn);
    txn_id_t ids[$];
    int unsigned saved_credits = 0;
    arsp_msg_t r;
    tb_info($sformatf("core %0d: SnpFlushAll by hand", c));
    if (flush_data_delay[c] != 0) begin
      `CEX_FROM_CORE(c, saved_credits, u_link.adat_cred)
      `CEX_ON_CORE(c, u_link.adat_cred = 0)
    end
    for (int s = 0; s < CacheSets; s++) begin
      for (int w = 0; w < CacheWays; w++) begin
        cache_state_e st;
        bit pend;
        txn_id_t id;
        `CEX_FROM_CORE(c, st, cache[s][w].state)
        `CEX_FROM_CORE(c, pend, cache[s][w].pend)
        if (st == StateI) continue;
        if (pend) begin
          `CEX_ON_CORE(c, set_state(s, w, StateI))
          continue;
        end
        `CEX_FROM_CORE(c, id, give_up(s, w))
        ids.push_back(id);
      end
    end
    forever begin
      bit open = 0;
      foreach (ids[i]) begin
        bit e;
        `CEX_FROM_CORE(c, e, txns.exists(ids[i]))
        open |= e;
      end
      if (!open) break;
      @(posedge tb_top.clk);
    end
    r = '0;
    r.op = ArspFlushDone;
    r.trk = sn.trk;
    r.gen = sn.gen;
    `CEX_ON_CORE(c, u_link.send_arsp(r))
    flushes_done[c]++;
    if (flush_data_delay[c] != 0) begin
      tb_info($sformatf(
              "core %0d: FlushDone sent, write data held for %0d cycles", c, flush_data_delay[c]));
      tb_top.wait_cycles(flush_data_delay[c]);
      `CEX_ON_CORE(c, u_link.adat_cred += saved_credits)
    end
  endtask

  // Answer every snoop of the cores that are set to answer here
  initial begin
    forever begin
      @(posedge tb_top.clk);
      for (int c = 0; c < NumCores; c++) begin
        int unsigned n;
        if (!auto_answer[c]) continue;
        `CEX_FROM_CORE(c, n, snoop_jobs.size())
        while (n != 0) begin
          snp_msg_t sn;
          `CEX_FROM_CORE(c, sn, snoop_jobs[0].msg)
          `CEX_ON_CORE(c, snoop_jobs.delete(0))
          if (sn.op == SnpFlushAll) begin
            automatic int unsigned core = c;
            automatic snp_msg_t flush = sn;
            fork
              flush_by_hand(core, flush);
            join_none
          end else begin
            answer(c, sn, 1, 1);
          end
          n--;
        end
      end
    end
  end

  function automatic void auto_snoops(int unsigned c, bit on);
    hand_snoops(c, on);
    auto_answer[c] = on;
  endfunction

  // Fill count ways of a set from one core and keep their trackers busy by
  // holding the core's CompAcks until release_acks
  task automatic fill_busy(input int unsigned c, input sf_set_t set, input int unsigned first_tag,
                           input int unsigned count, output line_addr_t lines[$]);
    tb_result_t rs[$];
    lines.delete();
    for (int unsigned t = 0; t < count; t++) lines.push_back(set_line(set, first_tag + t));
    tb_top.core_response_hold(c, 1);
    foreach (lines[i]) begin
      tb_result_t r;
      request(c, ReqReadShared, lines[i], r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "fill of %h from core %0d failed", lines[i], c));
    end
    tb_info($sformatf("core %0d holds %0d lines of set %h with CompAck held", c, count, set));
  endtask

  function automatic void release_acks(int unsigned c);
    tb_top.core_response_hold(c, 0);
  endfunction

  // Invert two bits of the first way's code in a set of bank 0
  task automatic flip_first_way(input sf_set_t set);
    tb_check(set_bank(set) == '0, "break_set: the test must use a set of bank 0");
    `NHN_TB_SF_RAM0.flip_bit(set >> SfBankW, 0);
    // The RAM model keeps only the last flip of a time step
    #0;
    `NHN_TB_SF_RAM0.flip_bit(set >> SfBankW, 1);
    #0;
  endtask

  // Make one entry of a set uncorrectable
  task automatic break_set(input sf_set_t set);
    tb_info($sformatf("uncorrectable entry written into set %h", set));
    flip_first_way(set);
  endtask

  // Flip the bits of break_set back, so that the entry reads as it did before
  task automatic mend_set(input sf_set_t set);
    tb_info($sformatf("entry of set %h restored", set));
    flip_first_way(set);
  endtask

  // Check that one record of a class names a line of a set
  task automatic expect_set_record(input err_class_e cls, input sf_set_t set);
    bit found = 0;
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0] || info[7:4] != cls) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      if (line_set({hi[3:0], lo[31:6]}) == set) found = 1;
    end
    tb_check(found, $sformatf("no record of class %0d for set %h", cls, set));
  endtask

  // Wait for a request started in another process
  task automatic wait_done(input string name, ref tb_result_t r, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !r.done; i++) @(posedge tb_top.clk);
    tb_check(r.done, $sformatf("%s: no answer within %0d cycles", name, limit));
  endtask

  task automatic finish_traffic();
    for (int c = 0; c < NumCores; c++) begin
      if (auto_answer[c]) auto_snoops(c, 0);
      else if (by_hand[c]) hand_snoops(c, 0);
    end
    tb_top.u_tests.finish_traffic();
  endtask

  // M1: the back-invalidation of A is taken only after the new owner of the
  // way has its data
  task automatic test_victim_late_snoop();
    tb_result_t r;
    sf_set_t set = sf_set_t'(12'h1A4);
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t fill[$];
    int unsigned mark;
    int unsigned rd0;

    fill_busy(3, set, 16, SfWays - 1, fill);
    request(1, ReqReadShared, a, r);
    tb_top.u_tests.expect_result("M1 core 1 ReadShared A", r, 1, 0, StateE);

    // Let core 1's CompAck leave before the logs start, so that its only logged answer is the one
    // to the snoop below. The request can return before or after the CompAck is on the link,
    // depending on the order in which the simulator runs the processes of one edge.
    for (int i = 0; i < 100 && !tb_top.agent_idle(1); i++) @(posedge tb_top.clk);
    tb_check(tb_top.agent_idle(1), "M1: core 1 did not go idle after its ReadShared A");
    tb_top.wait_cycles(2);
    hand_snoops(1, 1);
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    mark = snoop_mark();
    tb_info("M1: core 2 ReadShared B evicts A, core 1 holds the SnpCleanInvalid");
    request(2, ReqReadShared, b, r);
    tb_top.u_tests.expect_result("M1 core 2 ReadShared B", r, 1, 0, StateE);
    tb_check(snoops_of(mark, 1, a, SnpCleanInvalid) == 1,
             "M1: no SnpCleanInvalid of A to core 1 before core 2 had its data");
    begin
      snp_msg_t sn;
      bit ok;
      take_snoop(1, SnpCleanInvalid, a, 100, sn, ok);
      if (ok) answer(1, sn, 1, 1);
    end
    tb_top.wait_cycles(100);
    begin
      int unsigned answers = 0;
      bit clean_i = 1;
      foreach (tb_top.arsp_log[i]) begin
        if (tb_top.arsp_log[i].port != 1) continue;
        answers++;
        clean_i &= tb_top.arsp_log[i].msg.op == ArspSnpResp &&
            tb_top.arsp_log[i].msg.state == StateI && !tb_top.arsp_log[i].msg.fwd;
      end
      tb_check(answers == 1 && clean_i, "M1: core 1 did not answer SnpResp I");
    end
    tb_top.u_tests.expect_state("M1", 1, a, StateI);
    tb_top.log_enable = 0;
    hand_snoops(1, 0);
    release_acks(3);
    tb_top.quiesce(5000);

    tb_info("M1: a later ReadShared A is served from memory");
    mark = snoop_mark();
    rd0  = rd_count(a);
    request(0, ReqReadShared, a, r);
    tb_top.u_tests.expect_result("M1 core 0 ReadShared A", r, 1, 0, StateE);
    tb_check(snoops_of(mark, 1, a, SnpCleanInvalid) + snoops_of(mark, 1, a, SnpShared) == 0,
             "M1: the later ReadShared A snooped core 1");
    tb_check(rd_count(a) == rd0 + 1, "M1: the later ReadShared A did not read memory");
    tb_top.check_records();
    finish_traffic();
  endtask

  // M2: a forward whose owner is slow to take the SnpUnique
  task automatic test_slow_forward();
    for (int dirty = 0; dirty < 2; dirty++) begin
      tb_result_t  r;
      line_addr_t  a = line_addr_t'(30'h0051_0000 + dirty * 64 + 3);
      line_data_t  d;
      int unsigned mark;
      tb_info($sformatf(
              "M2: core 1 holds A %0s, core 2 ReadUnique A, core 1 slow", dirty ? "dirty" : "clean"
              ));
      tb_top.u_tests.make_unique(a, 1, dirty);
      d = core_data(1, a);
      tb_top.core_snoop_knobs(1, 1, 0, 0);
      mark = snoop_mark();
      fork
        request(2, ReqReadUnique, a, r);
        begin
          tb_top.u_tests.wait_snoop(mark, 1, a, SnpUnique, 2000);
          tb_top.wait_cycles(200);
          tb_top.core_snoop_knobs(1, 0, 0, 0);
        end
      join
      tb_top.u_tests.expect_result("M2 ReadUnique", r, 1, 0, dirty ? StateM : StateE);
      tb_check(r.data == d, "M2: the requester did not get the owner's line");
      tb_top.u_tests.expect_snoops("M2", mark, a, '{None, int'(SnpUnique), None, None});
      tb_top.u_tests.expect_state("M2", 1, a, StateI);
    end
    finish_traffic();
  endtask

  // M3: a back-invalidation whose response is lost, so the line enters the
  // table of poisoned lines with its silent holder listed. The table is not
  // built yet, and this case fails until it is.
  task automatic test_victim_timeout();
    tb_result_t r;
    sf_set_t set = sf_set_t'(12'h2B0);
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t fill[$];
    int unsigned mark;

    short_timeout();
    fill_busy(3, set, 16, SfWays - 1, fill);
    request(1, ReqReadShared, a, r);
    tb_top.u_tests.expect_result("M3 core 1 ReadShared A", r, 1, 0, StateE);
    hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info("M3: core 2 ReadShared B evicts A, core 1's SnpResp is lost");
    fork
      request(2, ReqReadShared, b, r);
      begin
        snp_msg_t sn;
        bit ok;
        take_snoop(1, SnpCleanInvalid, a, 2000, sn, ok);
        if (ok) answer(1, sn, 0, 1);
      end
    join
    tb_top.u_tests.expect_result("M3 core 2 ReadShared B", r, 1, 0, StateE);
    hand_snoops(1, 0);
    tb_top.wait_cycles(4 * Timeout);
    release_acks(3);
    tb_top.quiesce(5000);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, '0, '0, 0);
    tb_top.check_records();

    tb_info("M3: reads of A are poisoned, and A's table entry still lists core 1");
    tb_ref_pkg::poison_required[a] = 1;
    mark = snoop_mark();
    request(0, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && r.poison,
             "M3: ReadShared A after the lost response not poisoned");
    tb_check(snoops_of(mark, 1, a, SnpShared) == 1,
             "M3: ReadShared A did not snoop core 1, which the table lists");
    request(PortDma, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison,
             "M3: ReadOnce A after the lost response not poisoned");

    tb_info("M3: a full-line write of A ends the poison");
    write_unique(PortDebug, a, '1, random_line(), r);
    tb_top.u_tests.expect_result("M3 full WriteUnique A", r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(a);
    tb_ref_pkg::poison_allowed.delete(a);
    request(0, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, "M3: read after the full-line write poisoned");
    finish_traffic();
  endtask

  // M4: the owner stores right after forwarding a SnpOnce
  task automatic test_readonce_store();
    tb_result_t r;
    line_addr_t a = line_addr_t'(30'h0052_0011);
    line_data_t d;
    int unsigned mark;
    snp_msg_t sn;
    bit ok;

    tb_top.u_tests.make_unique(a, 1, 0);
    d = core_data(1, a);
    hand_snoops(1, 1);
    mark = snoop_mark();
    tb_info("M4: core 0 ReadOnce A, core 1 forwards and stores at once");
    r.done = 0;
    fork
      request(0, ReqReadOnce, a, r);
    join_none
    take_snoop(1, SnpOnce, a, 2000, sn, ok);
    if (ok) begin
      tb_result_t rs;
      answer(1, sn, 1, 1);
      tb_top.core_store(1, a, rs);
    end
    wait_done("M4 ReadOnce", r, 2000);
    tb_top.u_tests.expect_result("M4 ReadOnce", r, 1, 0, StateI);
    tb_check(r.data == d, "M4: ReadOnce did not return the owner's line from before its store");
    tb_check(core_data(1, a) != d, "M4: the store did not change the line");
    tb_top.u_tests.expect_snoops("M4", mark, a, '{None, int'(SnpOnce), None, None});
    tb_top.u_tests.expect_state("M4", 1, a, StateM);
    hand_snoops(1, 0);
    finish_traffic();
  endtask

  // M5: a WriteUnique whose SnpCleanInvalid response is lost
  task automatic test_wu_timeout();
    tb_result_t  r;
    line_addr_t  a = line_addr_t'(30'h0053_0021);
    int unsigned wr0;
    int unsigned mark;

    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 0);
    hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    wr0 = wr_count(a);
    tb_info("M5: core 0 WriteUnique A with a partial mask, core 1's SnpResp is lost");
    fork
      write_unique(0, a, 64'h0000_FFFF_0000_00F0, random_line(), r);
      begin
        snp_msg_t sn;
        bit ok;
        take_snoop(1, SnpCleanInvalid, a, 2000, sn, ok);
        if (ok) answer(1, sn, 0, 1);
      end
    join
    tb_check(r.done && r.got_writego, "M5: no WriteGo");
    tb_check(r.got_comp && r.err, "M5: the WriteUnique did not end with Comp and err");
    tb_top.wait_cycles(200);
    tb_check(wr_count(a) == wr0, "M5: the failed WriteUnique wrote memory");
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    hand_snoops(1, 0);

    tb_info("M5: A is poisoned");
    tb_ref_pkg::poison_required[a] = 1;
    request(2, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && r.poison, "M5: a read of A is not poisoned");
    request(PortDma, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison, "M5: a ReadOnce of A is not poisoned");
    write_unique(PortDma, a, '1, random_line(), r);
    tb_top.u_tests.expect_result("M5 full WriteUnique", r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(a);
    tb_ref_pkg::poison_allowed.delete(a);
    mark = snoop_mark();
    request(3, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, "M5: read after the full-line write poisoned");
    tb_top.check_records();
    finish_traffic();
  endtask

  // M6: the owner's SnpData arrives and its SnpResp is lost
  task automatic test_fwd_resp_lost();
    tb_result_t  r;
    line_addr_t  a = line_addr_t'(30'h0054_0031);
    line_data_t  d;
    int unsigned mark;

    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 0);
    d = core_data(1, a);
    hand_snoops(1, 1);
    tb_info("M6: core 0 ReadShared A, core 1 forwards, its SnpResp is lost");
    fork
      request(0, ReqReadShared, a, r);
      begin
        snp_msg_t sn;
        bit ok;
        take_snoop(1, SnpShared, a, 2000, sn, ok);
        if (ok) answer(1, sn, 0, 1);
      end
    join
    tb_top.u_tests.expect_result("M6 ReadShared", r, 1, 0, StateS);
    tb_check(r.data == d, "M6: the requester did not get the owner's line");
    tb_top.wait_cycles(4 * Timeout);
    hand_snoops(1, 0);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    tb_top.quiesce(2000);
    tb_top.check_records();

    tb_info("M6: A is not poisoned, and both sharers stay listed");
    request(PortDma, ReqReadOnce, a, r);
    tb_top.u_tests.expect_result("M6 later ReadOnce", r, 1, 0, StateI);
    mark = snoop_mark();
    write_unique(PortDebug, a, '1, random_line(), r);
    tb_top.u_tests.expect_result("M6 full WriteUnique", r, 0, 1, StateI);
    tb_top.u_tests.expect_snoops("M6 full WriteUnique", mark, a,
                                 '{int'(SnpInvalidate), int'(SnpInvalidate), None, None});
    finish_traffic();
  endtask

  // Recovery from an uncorrectable entry found behind a victim (M7), or
  // with the victim's response lost during the drain (M15)
  task automatic recovery_victim(input string name, input bit lost_in_drain);
    tb_result_t r;
    tb_result_t rb;
    sf_set_t set = sf_set_t'(12'h3C4);
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t fill[$];
    line_data_t d;
    int unsigned mark;
    snp_msg_t sn;
    bit ok;

    // The victim must still wait for core 0 when recovery starts
    tb_top.u_apb.write(RegSnpTimeout, 1000);
    fill_busy(3, set, 16, SfWays - 1, fill);
    tb_top.u_tests.make_unique(a, 0, 0);
    d = core_data(0, a);
    tb_ref_pkg::poison_allowed[a] = 1;
    hand_snoops(0, 1);
    for (int c = 1; c < NumCores; c++) auto_snoops(c, 1);
    mark = snoop_mark();
    tb_info({name, ": core 2 ReadShared B evicts A held by core 0"});
    rb.done = 0;
    fork
      request(2, ReqReadShared, b, rb);
    join_none
    take_snoop(0, SnpCleanInvalid, a, 2000, sn, ok);
    wait_done({name, " ReadShared B"}, rb, 2000);
    release_acks(3);

    tb_info({name, ": core 1 ReadShared A meets an uncorrectable entry of A's set"});
    break_set(set);
    r.done = 0;
    fork
      request(1, ReqReadShared, a, r);
    join_none
    if (lost_in_drain) begin
      tb_top.wait_cycles(100);
      tb_check(!r.done, {name, ": core 1's ReadShared A was not suspended"});
      if (ok) answer(0, sn, 0, 1);
    end else begin
      tb_info({name, ": core 0 never takes the SnpCleanInvalid"});
    end
    auto_snoops(0, 1);
    wait_done({name, " ReadShared A"}, r, 20000);

    // The timed-out victim left A in the table of poisoned lines, and the mark survives the
    // clear, so the replayed read gets poison
    tb_check(r.done && r.got_data && r.poison && r.state == StateI, {
             name, ": core 1's ReadShared A did not replay with poison"});
    for (int c = 0; c < NumCores; c++) begin
      tb_check(flush_snoops(mark, c) == 1, $sformatf(
               "%s: core %0d got %0d SnpFlushAll", name, c, flush_snoops(mark, c)));
    end
    tb_top.quiesce(5000);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, '0, '0, 0);
    expect_set_record(ErrSfUncorrectable, set);
    finish_traffic();
  endtask

  // M8: a CleanUnique whose SnpInvalidate response is lost
  task automatic test_cleanunique_timeout();
    tb_result_t  r;
    line_addr_t  a = line_addr_t'(30'h0055_0041);
    int unsigned mark;

    short_timeout();
    tb_top.u_tests.make_shared(a, '{0, 1});
    hand_snoops(0, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info("M8: core 1 CleanUnique A, core 0's SnpResp is lost");
    fork
      request(1, ReqCleanUnique, a, r);
      begin
        snp_msg_t sn;
        bit ok;
        take_snoop(0, SnpInvalidate, a, 2000, sn, ok);
        if (ok) answer(0, sn, 0, 1);
      end
    join
    tb_check(r.done && r.got_comp && r.err && !r.got_data,
             "M8: the CleanUnique did not end with Comp and err");
    tb_top.u_tests.expect_state("M8", 1, a, StateI);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(1), 1);
    hand_snoops(0, 0);

    tb_info("M8: A is poisoned, core 0 stays listed and core 1 does not");
    tb_ref_pkg::poison_required[a] = 1;
    request(2, ReqReadUnique, a, r);
    tb_check(r.done && r.got_data && r.poison, "M8: a ReadUnique of A is not poisoned");
    mark = snoop_mark();
    write_unique(PortDma, a, '1, random_line(), r);
    tb_top.u_tests.expect_result("M8 full WriteUnique", r, 0, 1, StateI);
    tb_top.u_tests.expect_snoops("M8 full WriteUnique", mark, a,
                                 '{int'(SnpInvalidate), None, None, None});
    tb_ref_pkg::poison_required.delete(a);
    tb_ref_pkg::poison_allowed.delete(a);
    request(3, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, "M8: read after the full-line write poisoned");
    tb_top.check_records();
    finish_traffic();
  endtask

  // M9: SnpResp of a SnpOnce arrives, its SnpData is lost
  task automatic test_readonce_data_lost();
    tb_result_t  r;
    line_addr_t  a = line_addr_t'(30'h0056_0051);
    int unsigned mark;

    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 1);
    hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info("M9: core 0 ReadOnce A, core 1 answers, its SnpData is lost");
    fork
      request(0, ReqReadOnce, a, r);
      begin
        snp_msg_t sn;
        bit ok;
        take_snoop(1, SnpOnce, a, 2000, sn, ok);
        if (ok) answer(1, sn, 1, 0);
      end
    join
    tb_check(r.done && r.got_data && r.poison, "M9: the ReadOnce is not poisoned");
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    tb_top.u_tests.expect_state("M9", 1, a, StateM);
    hand_snoops(1, 0);

    tb_info("M9: core 1 stays the unique holder, so a WriteUnique sends it SnpCleanInvalid");
    mark = snoop_mark();
    write_unique(2, a, 64'h00FF_0000_0000_FF00, random_line(), r);
    tb_check(r.done && r.got_writego && r.got_comp, "M9: the WriteUnique did not complete");
    tb_top.u_tests.expect_snoops("M9 WriteUnique", mark, a,
                                 '{None, int'(SnpCleanInvalid), None, None});
    tb_top.u_tests.expect_state("M9 WriteUnique", 1, a, StateI);
    tb_top.check_records();
    finish_traffic();
  endtask

  // M10: a WriteUnique whose holder's dirty SnpData is lost
  task automatic test_wu_data_lost();
    tb_result_t  r;
    line_addr_t  a = line_addr_t'(30'h0057_0061);
    int unsigned mark;
    int unsigned rd0;

    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 1);
    hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info("M10: core 0 WriteUnique A, core 1 answers, its SnpData is lost");
    fork
      write_unique(0, a, 64'h0000_0000_FFFF_0000, random_line(), r);
      begin
        snp_msg_t sn;
        bit ok;
        take_snoop(1, SnpCleanInvalid, a, 2000, sn, ok);
        if (ok) answer(1, sn, 1, 0);
      end
    join
    tb_check(r.done && r.got_comp && r.err, "M10: the WriteUnique did not end with Comp and err");
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    hand_snoops(1, 0);

    tb_info("M10: a ReadOnce of A is poisoned although A has no filter entry");
    tb_ref_pkg::poison_required[a] = 1;
    mark = snoop_mark();
    rd0 = rd_count(a);
    request(2, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison, "M10: the ReadOnce of A is not poisoned");
    tb_top.u_tests.expect_snoops("M10 ReadOnce", mark, a, '{None, None, None, None});
    write_unique(PortDma, a, '1, random_line(), r);
    tb_top.u_tests.expect_result("M10 full WriteUnique", r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(a);
    tb_ref_pkg::poison_allowed.delete(a);
    request(3, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, "M10: read after the full-line write poisoned");
    tb_top.check_records();
    finish_traffic();
  endtask

  // M11: two SnpOnce hit the owner's writeback buffer before its WriteGo
  task automatic test_readonce_wb_buffer();
    tb_result_t r2;
    tb_result_t r0;
    tb_result_t rw;
    line_addr_t a = line_addr_t'(30'h0058_0071);
    line_data_t d;
    int unsigned mark;
    bit valid_seen = 0;

    tb_top.u_tests.make_unique(a, 1, 1);
    d = core_data(1, a);
    tb_top.core_snoop_knobs(1, 1, 0, 0);
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    mark = snoop_mark();
    tb_info("M11: core 2 and core 0 ReadOnce A, then core 1 WriteBack A");
    r2.done = 0;
    r0.done = 0;
    rw.done = 0;
    fork
      request(2, ReqReadOnce, a, r2);
    join_none
    tb_top.u_tests.wait_snoop(mark, 1, a, SnpOnce, 2000);
    fork
      request(0, ReqReadOnce, a, r0);
    join_none
    tb_top.wait_cycles(40);
    fork
      tb_top.core_evict(1, a, rw);
    join_none
    tb_top.wait_cycles(40);
    tb_top.core_snoop_knobs(1, 0, 0, 0);
    wait_done("M11 core 2 ReadOnce", r2, 3000);
    wait_done("M11 core 0 ReadOnce", r0, 3000);
    wait_done("M11 WriteBack", rw, 3000);
    tb_top.u_tests.expect_result("M11 core 2 ReadOnce", r2, 1, 0, StateI);
    tb_top.u_tests.expect_result("M11 core 0 ReadOnce", r0, 1, 0, StateI);
    tb_check(r2.data == d && r0.data == d, "M11: a ReadOnce did not return core 1's line");
    tb_check(snoops_of(mark, 1, a, SnpOnce) == 2, $sformatf(
             "M11: core 1 got %0d SnpOnce, expected 2", snoops_of(mark, 1, a, SnpOnce)));
    tb_check(rw.got_writego, "M11: the WriteBack did not get WriteGo");
    tb_top.quiesce(2000);
    foreach (tb_top.adat_log[i]) begin
      if (tb_top.adat_log[i].port == 1 && tb_top.adat_log[i].msg.op == AdatWriteData &&
          tb_top.adat_log[i].msg.valid)
        valid_seen = 1;
    end
    tb_check(valid_seen, "M11: core 1's WriteData was not valid");
    tb_check(tb_top.u_mem.peek(a) == d, "M11: memory does not hold core 1's line");
    tb_top.log_enable = 0;
    finish_traffic();
  endtask

  // M12: a CleanUnique waiting on its line when recovery starts
  task automatic test_recovery_cleanunique();
    tb_result_t r;
    tb_result_t ro;
    sf_set_t set = sf_set_t'(12'h4A8);
    line_addr_t a = set_line(set, 3);
    int unsigned mark;
    int unsigned evicts0 = tb_top.gen_core[1].u_bfm.issued[ReqEvict];

    tb_top.u_tests.make_shared(a, '{0, 1});
    for (int c = 0; c < NumCores; c++) auto_snoops(c, 1);
    tb_top.u_mem.set_latency(300, 300, 60, 60);
    mark = snoop_mark();
    tb_info("M12: the DMA ReadOnce A holds the line, core 1 CleanUnique A waits behind it");
    ro.done = 0;
    r.done  = 0;
    fork
      request(PortDma, ReqReadOnce, a, ro);
    join_none
    tb_top.wait_cycles(30);
    fork
      request(1, ReqCleanUnique, a, r);
    join_none
    tb_top.wait_cycles(30);
    break_set(set);
    wait_done("M12 ReadOnce", ro, 5000);
    wait_done("M12 CleanUnique", r, 20000);
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    tb_check(r.done && r.got_data && !r.got_comp && !r.poison && r.state == StateE,
             "M12: the CleanUnique did not end with CompData E after recovery");
    for (int c = 0; c < NumCores; c++) begin
      tb_check(flush_snoops(mark, c) == 1, $sformatf(
               "M12: core %0d got %0d SnpFlushAll", c, flush_snoops(mark, c)));
    end
    tb_check(tb_top.gen_core[1].u_bfm.issued[ReqEvict] == evicts0,
             "M12: core 1 sent an Evict for the line its CleanUnique waits on");
    expect_set_record(ErrSfUncorrectable, set);
    finish_traffic();
  endtask

  // M13: Evict while the CompAck of the same core's read is held, with two
  // readers waiting behind it in a set whose other ways are busy
  task automatic test_evict_before_compack();
    tb_result_t r1;
    tb_result_t re;
    tb_result_t r2;
    tb_result_t r0;
    sf_set_t set = sf_set_t'(12'h5B0);
    line_addr_t a = set_line(set, 1);
    line_addr_t fill[$];
    int unsigned mark;

    fill_busy(3, set, 16, SfWays - 1, fill);
    tb_top.core_response_hold(1, 1);
    request(1, ReqReadShared, a, r1);
    tb_top.u_tests.expect_result("M13 core 1 ReadShared A", r1, 1, 0, StateE);
    mark = snoop_mark();
    tb_info("M13: core 1 Evict A with its CompAck held, then core 2 and core 0 ReadShared A");
    re.done = 0;
    r2.done = 0;
    r0.done = 0;
    fork
      request(1, ReqEvict, a, re);
    join_none
    tb_top.wait_cycles(30);
    fork
      request(2, ReqReadShared, a, r2);
    join_none
    tb_top.wait_cycles(30);
    fork
      request(0, ReqReadShared, a, r0);
    join_none
    tb_top.wait_cycles(60);
    tb_check(!re.done && !r2.done && !r0.done, "M13: a request passed the held CompAck");
    release_acks(1);
    wait_done("M13 Evict", re, 2000);
    wait_done("M13 core 2 ReadShared", r2, 2000);
    wait_done("M13 core 0 ReadShared", r0, 2000);
    tb_check(re.got_comp && re.state == StateI && !re.err, "M13: the Evict did not get Comp I");
    tb_top.u_tests.expect_result("M13 core 2 ReadShared", r2, 1, 0, StateE);
    tb_top.u_tests.expect_result("M13 core 0 ReadShared", r0, 1, 0, StateS);
    tb_check(r2.t_done < r0.t_done, "M13: core 0 was served before core 2");
    tb_check(set_snoops(mark, set, SnpCleanInvalid) == 0,
             "M13: core 2 took a victim instead of the way it inherited");
    tb_top.u_tests.expect_snoops("M13", mark, a, '{None, None, int'(SnpShared), None});
    release_acks(3);
    finish_traffic();
  endtask

  // M14: an Evict while every port tracker is busy and retries wait, then
  // recovery
  task automatic test_recovery_evict_saturated();
    tb_result_t re;
    sf_set_t set = sf_set_t'(12'h6C0);
    line_addr_t a = set_line(set, 1);
    longint unsigned t0;
    bit streams_done = 0;
    int unsigned mark;
    int unsigned weights[7] = '{0, 0, 1, 0, 0, 0, 0};
    txn_id_t evict_txn;

    tb_top.u_tests.make_unique(a, 0, 0);
    for (int c = 0; c < NumCores; c++) auto_snoops(c, 1);
    for (int ag = 1; ag < NumAgents; ag++) tb_top.agent_limits(ag, MaxOutstanding, 0);
    tb_top.u_mem.set_latency(1500, 1500, 60, 60);
    tb_top.clear_logs();
    mark = snoop_mark();
    t0   = cycle;
    tb_info("M14: five agents saturate the trackers with ReadOnce");
    fork
      begin
        fork
          tb_top.core_stream(1, line_addr_t'(30'h0110_0000), 48, ReqReadOnce);
          tb_top.core_stream(2, line_addr_t'(30'h0120_0000), 48, ReqReadOnce);
          tb_top.core_stream(3, line_addr_t'(30'h0130_0000), 48, ReqReadOnce);
          begin
            line_addr_t pool[$];
            for (int n = 0; n < 64; n++) pool.push_back(line_addr_t'(30'h0140_0000 + n));
            tb_top.agent_random(PortDma, 48, pool, 0, weights);
          end
          begin
            line_addr_t pool[$];
            for (int n = 0; n < 64; n++) pool.push_back(line_addr_t'(30'h0150_0000 + n));
            tb_top.agent_random(PortDebug, 48, pool, 0, weights);
          end
        join
        streams_done = 1;
      end
      begin
        int unsigned i = 0;
        while (tb_top.retries_total <= tb_top.grants_total && i < 20000) begin
          @(posedge tb_top.clk);
          i++;
        end
        tb_check(tb_top.retries_total > tb_top.grants_total,
                 "M14: the retry queue never held a port");
        tb_info("M14: retries wait; core 0 Evict A into a set with an uncorrectable entry");
        break_set(set);
        evict_txn = tb_top.gen_core[0].u_bfm.next_txn;
        tb_top.core_evict(0, a, re);
        tb_check(re.done && re.got_comp && !re.err && re.state == StateI,
                 "M14: the Evict did not complete with Comp I");
      end
    join
    tb_top.quiesce(20000);
    tb_check(retries_to(0, evict_txn, t0) == 0, "M14: the Evict was answered Retry");
    tb_check(flush_snoops(mark, 0) == 1, "M14: recovery sent no SnpFlushAll to core 0");
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    for (int ag = 1; ag < NumAgents; ag++) tb_top.agent_limits(ag, 8, 0);
    expect_set_record(ErrSfUncorrectable, set);
    finish_traffic();
  endtask

  // Fill every way of a set from core 0, answer core 0's snoops by hand and
  // hold core 1's CompAcks, so that each miss of core 1 in the set evicts a
  // line of core 0
  task automatic silent_set_up(input sf_set_t set, output line_addr_t lines[$]);
    tb_result_t r;
    lines.delete();
    short_timeout();
    for (int unsigned t = 0; t < SfWays; t++) begin
      lines.push_back(set_line(set, 16 + t));
      request(0, ReqReadShared, lines[t], r);
      tb_check(r.done && r.got_data && !r.poison, "M16: fill failed");
    end
    hand_snoops(0, 1);
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    tb_top.core_response_hold(1, 1);
  endtask

  // Take the next snoop of core 0, which must be a back-invalidation of a
  // line of the set, and leave both its answers out
  task automatic take_silent_victim(input sf_set_t set, output snp_msg_t sn, output bit ok);
    int unsigned n = 0;
    ok = 0;
    sn = '0;
    for (int unsigned k = 0; k < 2000 && n == 0; k++) begin
      `CEX_FROM_CORE(0, n, snoop_jobs.size())
      if (n == 0) @(posedge tb_top.clk);
    end
    tb_check(n != 0, "M16: no back-invalidation reached core 0 within 2000 cycles");
    if (n == 0) return;
    `CEX_FROM_CORE(0, sn, snoop_jobs[0].msg)
    `CEX_ON_CORE(0, snoop_jobs.delete(0))
    tb_check(sn.op == SnpCleanInvalid && line_set(sn.addr) == set, $sformatf(
             "M16: core 0 got %s %h", snp_name(sn.op), sn.addr));
    answer(0, sn, 0, 0);
    ok = 1;
  endtask

  // Cycle in which the block sent a snoop to a core, 0 if never
  function automatic longint unsigned snoop_sent(int unsigned core, snp_msg_t sn);
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].trk == sn.trk &&
          tb_top.snoop_log[i].gen == sn.gen && tb_top.snoop_log[i].addr == sn.addr)
        return tb_top.snoop_log[i].t;
    end
    return 0;
  endfunction

  // M16: every back-invalidation of one core's lines loses its response. The
  // misses are issued together, so their victims are in flight at the same
  // time and each takes a tracker of its own. A victim on a tracker whose
  // earlier back-invalidation core 0 still owes would fence core 0, which
  // cex_victims_silent_fence checks.
  task automatic test_victims_all_silent();
    localparam int unsigned Misses = 2;
    tb_result_t r;
    tb_result_t rm[Misses];
    sf_set_t set = sf_set_t'(12'h7D0);
    line_addr_t lines[$];
    line_addr_t misses[$];
    line_addr_t victims[$];
    snp_msg_t taken[$];
    logic [3:0] fenced;
    int unsigned mark;

    silent_set_up(set, lines);
    for (int unsigned t = 0; t < Misses; t++) misses.push_back(set_line(set, 40 + t));
    mark = snoop_mark();
    tb_info("M16: core 1 misses evict core 0's lines, every response of core 0 is lost");
    for (int unsigned i = 0; i < Misses; i++) begin
      automatic int unsigned k = i;
      rm[k].done = 0;
      fork
        request(1, ReqReadShared, misses[k], rm[k]);
      join_none
    end
    for (int unsigned i = 0; i < Misses; i++) begin
      snp_msg_t sn;
      bit ok;
      take_silent_victim(set, sn, ok);
      if (!ok) break;
      taken.push_back(sn);
      victims.push_back(sn.addr);
      tb_info($sformatf("M16: victim %h on tracker %0d generation %0d", sn.addr, sn.trk, sn.gen));
    end
    for (int unsigned i = 0; i < Misses; i++) begin
      wait_done("M16 miss", rm[i], 2000);
      tb_check(rm[i].got_data && !rm[i].poison, "M16: a miss of core 1 failed");
    end

    // Both victims were in flight together, so they hold two trackers
    tb_check(taken.size() == Misses, $sformatf(
             "M16: %0d back-invalidations taken for %0d misses", taken.size(), Misses));
    if (taken.size() == Misses) begin
      longint unsigned first = snoop_sent(0, taken[0]);
      longint unsigned second = snoop_sent(0, taken[1]);
      tb_check(
          second >= first && second - first < Timeout, $sformatf(
          "M16: victims sent at %0d and %0d, not within SNP_TIMEOUT (test set-up)", first, second));
      tb_check(taken[0].trk != taken[1].trk, $sformatf(
               "M16: two victims in flight together back-invalidated from tracker %0d", taken[0].trk
               ));
      tb_check(taken[0].addr != taken[1].addr, "M16: one line back-invalidated by both misses");
    end
    tb_top.wait_cycles(4 * Timeout);
    release_acks(1);
    hand_snoops(0, 0);
    tb_top.quiesce(5000);
    tb_check(
        set_snoops(mark, set, SnpCleanInvalid) == Misses, $sformatf(
        "M16: %0d back-invalidations for %0d misses", set_snoops(mark, set, SnpCleanInvalid), Misses
        ));
    foreach (victims[i]) tb_ref_pkg::expect_record(ErrSnpTimeout, victims[i], '0, '0, 0);
    tb_top.check_records();

    // Core 0 owes one back-invalidation on each of two trackers, which fences nothing
    read_fenced(fenced);
    tb_check(fenced == '0, $sformatf("M16: FENCED reads %h with one owed snoop per tracker", fenced
             ));

    tb_info("M16: every silent victim's line reads as poisoned");
    foreach (victims[i]) begin
      tb_ref_pkg::poison_required[victims[i]] = 1;
      request(PortDma, ReqReadOnce, victims[i], r);
      tb_check(r.done && r.got_data && r.poison, $sformatf(
               "M16: ReadOnce of silent victim %h not poisoned", victims[i]));
      write_unique(PortDebug, victims[i], '1, random_line(), r);
      tb_ref_pkg::poison_required.delete(victims[i]);
    end
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);
    finish_traffic();
  endtask

  // M16 with the misses one at a time, each after the timeout of the victim
  // before it. A victim that lands on a tracker whose earlier
  // back-invalidation core 0 still owes fences core 0 at its timeout. The
  // tracker is chosen by the block, so the test reads it from each snoop and
  // expects the fence at the first victim on a tracker seen before.
  task automatic test_victims_silent_fence();
    localparam int unsigned MaxMisses = 6;
    localparam int unsigned FenceMargin = 100;
    localparam logic [ApbAddrW-1:0] RegFenced = 12'h03C;
    string tag = "cex_victims_silent_fence";
    sf_set_t set = sf_set_t'(12'h7D0);
    line_addr_t lines[$];
    line_addr_t victims[$];
    line_addr_t held[$];
    trk_idx_t used[$];
    snp_msg_t sn;
    logic [3:0] fenced;
    logic [31:0] value;
    longint unsigned t_sent = 0;
    longint unsigned t_zero = 0;
    longint unsigned t_one = 0;
    bit repeated = 0;
    tb_result_t r;

    silent_set_up(set, lines);
    tb_info({tag, ": core 1 misses evict core 0's lines one at a time, core 0 answers none"});
    for (int unsigned i = 0; i < MaxMisses && !repeated; i++) begin
      line_addr_t miss = set_line(set, 40 + i);
      longint unsigned t_found = 0;
      tb_result_t rm;
      bit ok = 0;
      t_zero  = 0;
      t_one   = 0;

      // Issue the miss and take its victim, polling FENCED from before the request
      rm.done = 0;
      fork
        begin
          fork
            request(1, ReqReadShared, miss, rm);
          join_none
          take_silent_victim(set, sn, ok);
          t_found = cycle;
          wait_done({tag, " miss"}, rm, 2000);
        end
        begin
          while (t_one == 0 && (t_found == 0 || cycle - t_found < Timeout + FenceMargin)) begin
            tb_top.u_apb.read(RegFenced, value);
            if (value[0]) t_one = tb_top.u_apb.last_done;
            else t_zero = tb_top.u_apb.last_done;
          end
        end
      join
      if (!ok) break;
      tb_check(rm.got_data && !rm.poison, $sformatf("%s: miss %0d of core 1 failed", tag, i));
      victims.push_back(sn.addr);
      t_sent   = snoop_sent(0, sn);
      repeated = sn.trk inside {used};
      used.push_back(sn.trk);
      tb_ref_pkg::expect_record(ErrSnpTimeout, sn.addr, '0, '0, 0);
      tb_info($sformatf(
              "%s: victim %h on tracker %0d generation %0d, sent at %0d, FENCED read 0 at %0d and 1 at %0d",
              tag,
              sn.addr,
              sn.trk,
              sn.gen,
              t_sent,
              t_zero,
              t_one
              ));
      if (!repeated) begin
        tb_check(t_one == 0, $sformatf(
                 "%s: core 0 fenced by a victim on tracker %0d, which it owed nothing before",
                 tag,
                 sn.trk
                 ));
        continue;
      end

      // The second abandonment on one tracker fences core 0. The snoop is
      // queued at the decision, between the request and the snoop's
      // departure, and FENCED reads 1 from the second cycle after the timeout.
      if (t_one == 0) begin
        tb_error($sformatf(
                 "%s: core 0 not fenced by a second silent victim on tracker %0d", tag, sn.trk));
        tb_top.finish_test();
      end
      tb_check(t_zero != 0 && t_zero <= t_sent + Timeout + 1, $sformatf(
               "%s: FENCED last read 0 %0d cycles after the snoop was sent, SNP_TIMEOUT is %0d",
               tag,
               t_zero - t_sent,
               Timeout
               ));
      tb_check(t_one >= rm.t_issue + Timeout + 1, $sformatf(
               "%s: FENCED read 1 %0d cycles after the miss was sent, SNP_TIMEOUT is %0d",
               tag,
               t_one - rm.t_issue,
               Timeout
               ));
    end
    if (!repeated) begin
      tb_error($sformatf(
               "%s: no victim of %0d landed on a tracker used before, so the fence was not reached",
               tag,
               victims.size()
               ));
      tb_top.finish_test();
    end

    // The fence: FENCED, one record at line zero with core 0's port, the interrupt
    read_fenced(fenced);
    tb_check(fenced == 4'b0001, $sformatf("%s: FENCED reads %h, expected 1", tag, fenced));
    tb_ref_pkg::core_fenced[0] = 1;
    tb_ref_pkg::expect_record(ErrSnpTimeout, '0, '0, 3'd0);
    release_acks(1);
    hand_snoops(0, 0);
    tb_top.quiesce(5000);
    tb_check(set_snoops(0, set, SnpCleanInvalid) == victims.size(), $sformatf(
             "%s: %0d back-invalidations for %0d misses",
             tag,
             set_snoops(
                 0, set, SnpCleanInvalid
             ),
             victims.size()
             ));
    tb_top.check_records();
    tb_check(tb_top.irq === 1'b1, {tag, ": irq_o low with a fence record"});

    // Victims read as poisoned, and so does every line that lists the fenced
    // core as its Unique holder, without a snoop to it
    foreach (lines[i]) if (!(lines[i] inside {victims})) held.push_back(lines[i]);
    foreach (victims[i]) begin
      tb_ref_pkg::poison_required[victims[i]] = 1;
      request(PortDma, ReqReadOnce, victims[i], r);
      tb_top.u_fence_tests.expect_poison($sformatf("%s: ReadOnce of victim %h", tag, victims[i]),
                                         r);
    end
    tb_ref_pkg::poison_required[held[0]] = 1;
    request(PortDma, ReqReadOnce, held[0], r);
    tb_top.u_fence_tests.expect_poison(
        $sformatf("%s: ReadOnce of %h, held by the fenced core", tag, held[0]), r);

    // Refusals of the fenced core's own requests. Its store to a line it
    // holds never reaches memory, so the line stays poisoned for other readers.
    tb_info({tag, ": requests of the fenced core"});
    tb_ref_pkg::poison_required[held[1]] = 1;
    tb_top.core_store(0, held[1], r);
    tb_top.u_fence_tests.fenced_requests(tag, 0, held[1]);
    request(PortDma, ReqReadOnce, held[1], r);
    tb_top.u_fence_tests.expect_poison(
        $sformatf("%s: ReadOnce of %h after the fenced core's WriteBack", tag, held[1]), r);
    request(0, ReqReadOnce, victims[0], r);
    tb_top.u_fence_tests.expect_poison($sformatf(
                                       "%s: ReadOnce %h of the fenced core", tag, victims[0]), r);
    tb_top.agent_req(0, ReqCleanUnique, victims[0], '0, '0, 1, r);
    tb_top.u_fence_tests.expect_err($sformatf(
                                    "%s: CleanUnique %h of the fenced core", tag, victims[0]), r);
    write_unique(0, victims[0], byte_mask_t'(64'hFF), random_line(), r);
    tb_top.u_fence_tests.expect_err($sformatf(
                                    "%s: WriteUnique %h of the fenced core", tag, victims[0]), r);
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == 0 && tb_top.snoop_log[i].t >= t_one)
        tb_error($sformatf(
                 "%s: %s %h to core 0 at %0d, after FENCED read 1",
                 tag,
                 snp_name(
                     tb_top.snoop_log[i].op
                 ),
                 tb_top.snoop_log[i].addr,
                 tb_top.snoop_log[i].t
                 ));
    end

    // A full-line write ends a victim's poison
    tb_info({tag, ": full-line writes of the victims end their poison"});
    foreach (victims[i]) begin
      write_unique(PortDebug, victims[i], '1, random_line(), r);
      tb_top.u_tests.expect_result($sformatf("%s: full WriteUnique %h", tag, victims[i]), r, 0, 1,
                                   StateI);
      tb_ref_pkg::poison_required.delete(victims[i]);
      tb_ref_pkg::poison_allowed.delete(victims[i]);
      request(PortDma, ReqReadOnce, victims[i], r);
      tb_top.u_fence_tests.expect_data(
          $sformatf("%s: ReadOnce of victim %h after its full write", tag, victims[i]), r);
    end
    tb_top.check_records();
    finish_traffic();
  endtask

  // M17 and M18: the owner's answers to SnpShared are lost and it then sends
  // CleanUnique, which is served as ReadUnique and poisoned
  task automatic cleanunique_after_drop(input string name, input bit check_removal);
    tb_result_t r0;
    tb_result_t r1;
    tb_result_t r2;
    line_addr_t a = line_addr_t'(30'h0059_0081);
    int unsigned mark;
    snp_msg_t sn;
    bit ok;

    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 0);
    hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info({name, ": core 0 ReadShared A, core 1 answers and both answers are lost"});
    r0.done = 0;
    r1.done = 0;
    fork
      request(0, ReqReadShared, a, r0);
    join_none
    take_snoop(1, SnpShared, a, 2000, sn, ok);
    if (ok) answer(1, sn, 0, 0);
    tb_top.u_tests.expect_state(name, 1, a, StateS);
    if (check_removal) tb_top.core_response_hold(1, 1);
    fork
      request(1, ReqCleanUnique, a, r1);
    join_none
    wait_done({name, " ReadShared"}, r0, 2000);
    tb_check(r0.got_data && r0.poison, {name, ": core 0's ReadShared is not poisoned"});
    wait_done({name, " CleanUnique"}, r1, 2000);
    tb_check(r1.got_data && !r1.got_comp && r1.poison, {
             name, ": the CleanUnique was not served as ReadUnique with poison"});
    tb_top.u_tests.expect_state(name, 1, a, StateI);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    hand_snoops(1, 0);

    if (check_removal) begin
      tb_info({name, ": with core 1's CompAck held, core 2 ReadUnique A waits"});
      tb_ref_pkg::poison_required[a] = 1;
      mark = snoop_mark();
      r2.done = 0;
      fork
        request(2, ReqReadUnique, a, r2);
      join_none
      tb_top.wait_cycles(100);
      tb_check(!r2.done, {name, ": core 2's ReadUnique passed the held CompAck"});
      release_acks(1);
      wait_done({name, " ReadUnique"}, r2, 2000);
      tb_check(r2.got_data && r2.poison, {name, ": core 2's ReadUnique is not poisoned"});
      tb_top.u_tests.expect_snoops({name, " ReadUnique"}, mark, a, '{None, None, None, None});
      tb_ref_pkg::poison_required.delete(a);
    end
    tb_top.quiesce(2000);
    tb_top.check_records();
    write_unique(PortDma, a, '1, random_line(), r2);
    tb_ref_pkg::poison_allowed.delete(a);
    finish_traffic();
  endtask

  // Read FENCED
  task automatic read_fenced(output logic [3:0] value);
    logic [31:0] data;
    bit slverr;
    tb_top.u_apb.access(1'b0, 12'h03C, '0, '0, data, slverr);
    tb_check(!slverr, "FENCED read answered PSLVERR");
    value = data[3:0];
  endtask

  // M19: the listed owner stops taking snoops. Its four snoop credits go to
  // the first four reads, whose snoops time out. The fifth read's snoop waits
  // for a credit, and because the wait counts against the timeout it is
  // poisoned and its snoop is never sent. The sixth read, after the owner
  // takes snoops again, gets its line. The first four reads are issued
  // together by four agents and wait on the line one after the other, so
  // that each holds its own tracker. Reads that ran one at a time could reuse
  // a tracker whose earlier snoop the owner still owes, and the owner would
  // then be fenced at the second read's timeout.
  task automatic test_slow_owner_credits();
    localparam int unsigned Reads = 6;
    localparam int unsigned Held = 4;
    localparam int unsigned Margin = 40;
    localparam int unsigned Hold = 4 * Timeout;
    localparam int unsigned HeldLimit = Held * (Timeout + Margin) + 200;
    localparam logic [ApbAddrW-1:0] RegFenced = 12'h03C;
    int unsigned readers[Held] = '{0, 2, 3, PortDma};
    tb_result_t held_results[Held];
    tb_result_t r;
    line_addr_t a = line_addr_t'(30'h005A_0091);
    int unsigned mark;
    int unsigned first = 0;
    trk_idx_t trackers[$];
    logic [31:0] fenced;

    // Core 1 stops taking snoops, so its four snoop credits run out
    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 1);
    tb_top.gen_core[1].u_bfm.u_link.pop_hold[0] = 1;
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info(
        "M19: cores 0, 2 and 3 and the DMA agent ReadOnce A together while core 1 takes no snoop");
    mark = snoop_mark();
    fork
      begin
        fork
          request(readers[0], ReqReadOnce, a, held_results[0]);
          request(readers[1], ReqReadOnce, a, held_results[1]);
          request(readers[2], ReqReadOnce, a, held_results[2]);
          request(readers[3], ReqReadOnce, a, held_results[3]);
        join
      end
      begin
        tb_top.wait_cycles(HeldLimit);
        tb_error($sformatf(
                 "M19: the first %0d reads not answered within %0d cycles", Held, HeldLimit));
      end
    join_any
    disable fork;
    for (int i = 0; i < Held; i++) begin
      tb_check(held_results[i].done && held_results[i].got_data && held_results[i].poison,
               $sformatf("M19: ReadOnce of agent %0d is not poisoned", readers[i]));
      if (held_results[i].t_done < held_results[first].t_done) first = i;
    end

    // The first read to time out writes the record, and the others count in it
    for (int i = 0; i < Held; i++) begin
      int unsigned k = (i == 0) ? first : ((i == first) ? 0 : i);
      tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(readers[k]),
                                port_idx_t'(readers[k]));
    end
    foreach (tb_top.snoop_log[i]) begin
      if (i >= mark && tb_top.snoop_log[i].core == 1 && tb_top.snoop_log[i].addr == a)
        trackers.push_back(tb_top.snoop_log[i].trk);
    end
    tb_check(trackers.size() == Held, $sformatf(
             "M19: %0d snoops sent to core 1 for %0d reads with its %0d credits",
             trackers.size(),
             Held,
             Held
             ));
    for (int i = 0; i < trackers.size(); i++) begin
      for (int j = 0; j < i; j++) begin
        tb_check(trackers[i] != trackers[j], $sformatf(
                 "M19: two reads in flight together snooped core 1 from tracker %0d", trackers[i]));
      end
    end

    // Expect the read with no credit to time out and its snoop never to be sent
    mark   = snoop_mark();
    r.done = 0;
    fork
      request(0, ReqReadOnce, a, r);
    join_none
    wait_done("M19 ReadOnce with no snoop credit", r, Hold);
    tb_check(r.done && r.got_data && r.poison, $sformatf(
             "M19: ReadOnce %0d, whose snoop waited for a credit, is not poisoned", Held));
    if (r.done) begin
      tb_info($sformatf(
              "M19: ReadOnce %0d answered %0d cycles after issue, poison %0d",
              Held,
              r.t_done - r.t_issue,
              r.poison
              ));
      tb_check(r.t_done - r.t_issue >= Timeout && r.t_done - r.t_issue <= Timeout + Margin,
               $sformatf(
               "M19: ReadOnce %0d answered %0d cycles after issue, expected %0d to %0d",
               Held,
               r.t_done - r.t_issue,
               Timeout,
               Timeout + Margin
               ));
      tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 0);
    end
    tb_top.wait_cycles(Hold);
    tb_check(snoops_of(mark, 1, a, SnpOnce) == 0, "M19: snoop sent to core 1 without a credit");

    // Core 1 owes one snoop on each of four trackers and none for the unsent one, so it stays
    tb_top.u_apb.read(RegFenced, fenced);
    tb_check(fenced[3:0] == '0, $sformatf(
             "M19: FENCED reads %h with one owed snoop per tracker", fenced[3:0]));

    // Core 1 takes snoops again and answers the timed-out ones late
    tb_info("M19: core 1 takes snoops again");
    tb_top.gen_core[1].u_bfm.u_link.pop_hold[0] = 0;
    tb_top.wait_cycles(100);
    mark = snoop_mark();
    for (int i = Held + 1; i < Reads; i++) begin
      request(0, ReqReadOnce, a, r);
      tb_check(r.done && r.got_data && (r.poison || r.data == tb_ref_pkg::latest(a)), $sformatf(
               "M19: ReadOnce %0d did not get the owner's line", i));
    end
    tb_check(snoops_of(mark, 1, a, SnpOnce) == Reads - Held - 1, $sformatf(
             "M19: %0d snoops of core 1 for the reads after it took snoops again",
             snoops_of(
                 mark, 1, a, SnpOnce
             )
             ));
    tb_top.quiesce(5000);
    tb_top.u_tests.expect_state("M19", 1, a, StateM);
    tb_top.check_records();
    tb_ref_pkg::poison_allowed.delete(a);
    finish_traffic();
  endtask

  // Recovery with a suspended read of a line that the owner holds dirty:
  // FlushDone ahead of the WriteData on the ports (M20) or after it (M22)
  task automatic recovery_dirty_owner(input string name, input req_op_e op, input bit data_late);
    tb_result_t r;
    sf_set_t set = sf_set_t'(12'h3E8);
    line_addr_t a = set_line(set, 5);
    line_data_t d;
    int unsigned mark;

    tb_top.u_tests.make_unique(a, 1, 1);
    d = core_data(1, a);
    for (int c = 0; c < NumCores; c++) auto_snoops(c, 1);
    if (data_late) flush_data_delay[1] = 100;
    mark = snoop_mark();
    tb_info($sformatf(
            "%s: core 0 %s A meets an uncorrectable entry, core 1 holds A dirty", name, op_name(op)
            ));
    break_set(set);
    request(0, op, a, r);
    tb_check(flushes_done[1] == 1, {name, ": core 1 was not flushed before the read replayed"});
    tb_check(r.done && r.got_data && !r.poison, {name, ": the suspended read did not replay"});
    tb_check(r.data == d, {name, ": the replayed read did not return core 1's line"});
    for (int c = 0; c < NumCores; c++) begin
      tb_check(flush_snoops(mark, c) == 1, $sformatf(
               "%s: core %0d got %0d SnpFlushAll", name, c, flush_snoops(mark, c)));
    end
    tb_check(tb_top.u_mem.peek(a) == d, {name, ": memory does not hold core 1's line"});
    flush_data_delay[1] = 0;
    expect_set_record(ErrSfUncorrectable, set);
    finish_traffic();
  endtask

  // M21: the owner takes a back-invalidation late, around its timeout. Past
  // the timeout the late snoop can take the store's copy, and a later reader
  // must then get poison instead of memory's older data.
  task automatic snoop_late(input string name, input sf_set_t set, input int unsigned late,
                            input bit beyond);
    tb_result_t r;
    tb_result_t rw;
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t fill[$];
    int unsigned mark;

    fill_busy(3, set, 16, SfWays - 1, fill);
    tb_top.u_tests.make_unique(a, 0, 1);
    tb_top.core_snoop_fault(0, 0, late);
    mark = snoop_mark();
    tb_info(
        $sformatf(
        "%s: core 0 ReadShared B evicts its dirty A and takes the snoop %0d cycles late", name, late
        ));
    request(0, ReqReadShared, b, r);
    tb_top.u_tests.expect_result({name, " ReadShared B"}, r, 1, 0, StateE);
    tb_top.u_tests.wait_snoop(mark, 0, a, SnpCleanInvalid, 100);
    tb_top.core_evict(0, a, rw);
    tb_check(rw.done && !rw.err, {name, ": the WriteBack of A did not complete"});
    // Free ways of the set, so that the new read of A takes no victim
    release_acks(3);
    tb_top.core_flush(3);
    request(0, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, {name, ": the new ReadShared A failed"});
    tb_top.core_store(0, a, r);
    tb_top.wait_cycles(late + 100);
    tb_top.quiesce(5000);
    if (beyond) begin
      // Expect the store or poison in a read from another agent, because the
      // late snoop may have taken the new copy and its dirty answer is dropped
      tb_ref_pkg::expect_record(ErrSnpTimeout, a, '0, '0, 0);
      tb_ref_pkg::poison_allowed[a] = 1;
      tb_info($sformatf(
              "%s: core 0 holds A in %s, the store %0s memory",
              name,
              state_name(
                  tb_top.core_state(0, a)
              ),
              (tb_top.u_mem.peek(
                  a
              ) == tb_ref_pkg::latest(
                  a
              )) ? "reached" : "did not reach"
              ));
      request(PortDma, ReqReadOnce, a, r);
      tb_info($sformatf("%s: DMA ReadOnce A after the late snoop, poison %0d", name, r.poison));
      tb_check(r.done && r.got_data && (r.poison || r.data == tb_ref_pkg::latest(a)), {
               name, ": a read after the late snoop got data older than the store"});
      if (tb_top.core_state(0, a) == StateI && tb_top.u_mem.peek(a) != tb_ref_pkg::latest(a))
        tb_check(r.poison, {name, ": the lost store left the line without poison"});

      // Write the whole line, which ends the poison
      write_unique(PortDma, a, '1, random_line(), rw);
      tb_check(rw.done && rw.got_comp && !rw.err, {name, ": the full-line WriteUnique of A failed"
               });
      tb_ref_pkg::poison_allowed.delete(a);
      request(PortDma, ReqReadOnce, a, r);
      tb_check(r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(a), {
               name, ": a read after the full-line write did not get its data"});
    end else begin
      tb_check(rw.got_comp && !rw.got_writego && rw.state == StateI, {
               name, ": the WriteBack that crossed the snoop did not get Comp I"});
      tb_top.u_tests.expect_state(name, 0, a, StateM);
    end
    tb_top.check_records();
  endtask

  task automatic test_snoop_beyond_timeout();
    tb_top.u_apb.write(RegSnpTimeout, 256);
    snoop_late("M21 within the timeout", sf_set_t'(12'h1C8), 150, 0);
    snoop_late("M21 beyond the timeout", sf_set_t'(12'h1D8), 600, 1);
    finish_traffic();
  endtask

  // M23: as M21, but the owner's late SnpResp is held on its link while the
  // owner reads the line again. The read finds the owner still listed as
  // Unique holder and must still get the store or poison.
  task automatic test_late_snoop_own_read();
    localparam int unsigned Late = 600;
    tb_result_t r;
    tb_result_t rw;
    sf_set_t set = sf_set_t'(12'h1E8);
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t fill[$];
    line_data_t stored;
    int unsigned mark;
    int unsigned waited;

    tb_top.u_apb.write(RegSnpTimeout, 256);
    fill_busy(3, set, 16, SfWays - 1, fill);
    tb_top.u_tests.make_unique(a, 0, 1);
    tb_top.core_snoop_fault(0, 0, Late);
    mark = snoop_mark();
    tb_info("M23: core 0 ReadShared B evicts its dirty A and takes the snoop late");
    request(0, ReqReadShared, b, r);
    tb_top.u_tests.expect_result("M23 ReadShared B", r, 1, 0, StateE);
    tb_top.u_tests.wait_snoop(mark, 0, a, SnpCleanInvalid, 100);
    tb_top.core_evict(0, a, rw);
    tb_check(rw.done && !rw.err, "M23: the WriteBack of A did not complete");
    release_acks(3);
    tb_top.core_flush(3);
    request(0, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, "M23: the new ReadShared A failed");
    tb_top.core_store(0, a, r);
    stored = tb_ref_pkg::latest(a);

    // Hold core 0's answers, so that its late dirty SnpResp stays on the link
    tb_top.core_response_hold(0, 1);
    waited = 0;
    while (tb_top.core_state(
        0, a
    ) != StateI && waited < 2 * Late) begin
      tb_top.wait_cycles(1);
      waited++;
    end
    tb_check(tb_top.core_state(0, a) == StateI, "M23: core 0 did not take the late snoop");
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, '0, '0, 0);
    tb_ref_pkg::poison_allowed[a] = 1;

    // Read A again while the late answer is held
    tb_info("M23: core 0 ReadShared A while its late dirty SnpResp is held");
    r.done = 0;
    fork
      request(0, ReqReadShared, a, r);
    join_none
    wait_done("M23 ReadShared A", r, 2000);
    tb_info($sformatf(
            "M23: ReadShared A done %0d, poison %0d, data %0s",
            r.done,
            r.poison,
            (r.data == stored) ? "is the store" : "is not the store"
            ));
    tb_check(r.done && r.got_data && (r.poison || r.data == stored),
             "M23: core 0 read A older than its own store without poison");
    tb_top.core_response_hold(0, 0);
    tb_top.quiesce(5000);

    // Expect poison from memory once the late answer has marked the line
    request(PortDma, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && (r.poison || r.data == stored),
             "M23: a DMA read after the late answer got data older than the store");
    write_unique(PortDma, a, '1, random_line(), rw);
    tb_check(rw.done && rw.got_comp && !rw.err, "M23: the full-line WriteUnique of A failed");
    tb_ref_pkg::poison_allowed.delete(a);
    tb_top.check_records();
    finish_traffic();
  endtask

  // M24: a core that holds a line dirty misses its FlushDone and is fenced.
  // The clear at the end of the sequence drops its entry, so a later reader
  // must get its store or poison, not memory's older line. The clear also
  // finds the entry that started the sequence still uncorrectable while the
  // core is fenced, so every region locks down and the read gets poison.
  task automatic test_flush_fence_dirty_line();
    tb_result_t r;
    tb_result_t rt;
    sf_set_t set = sf_set_t'(12'h3F4);
    line_addr_t t = set_line(set, 2);
    line_addr_t a = line_addr_t'(30'h005B_0123);
    line_data_t stored;
    logic [3:0] fenced;
    longint unsigned t_fenced;

    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSfUncorrectable) | 32'(1 << ErrSnpTimeout));
    tb_top.u_apb.write(RegFlushTimeout, FlushTimeout);
    tb_top.u_tests.make_unique(a, 1, 1);
    stored = core_data(1, a);
    tb_info(
        "M24: core 1 holds A dirty and stops taking snoops, core 3 meets an uncorrectable entry");
    tb_top.core_snoop_knobs(1, 1, 0, 0);
    break_set(set);
    rt.done = 0;
    fork
      request(3, ReqReadShared, t, rt);
    join_none
    tb_top.u_to_tests.wait_fenced(4'b0010, 4 * FlushTimeout, t_fenced);
    lock_all_regions();
    wait_done("M24 suspended ReadShared T", rt, 4 * FlushTimeout);
    tb_check(rt.done && rt.got_data && rt.poison,
             "M24: the suspended read was not refused after every region locked down");
    read_fenced(fenced);
    tb_check(fenced == 4'b0010, $sformatf("M24: FENCED reads %h, expected core 1 only", fenced));
    expect_clear_lockdown("M24", set, tb_top.agent_keyid(3), 3'd3, 1);

    // Read A from the DMA port after the clear
    request(PortDma, ReqReadOnce, a, r);
    tb_info($sformatf(
            "M24: DMA ReadOnce A after the fence: poison %0d, data %0s",
            r.poison,
            (r.data == stored) ? "is core 1's store" : "is not core 1's store"
            ));
    tb_check(r.done && r.got_data && r.poison,
             "M24: a read of a locked region after core 1 was fenced was not refused");

    // Let core 1 take its late SnpFlushAll, whose WriteData is dropped
    tb_ref_pkg::rebase(a, tb_top.u_mem.peek(a));
    tb_top.core_snoop_knobs(1, 0, 0, 0);
    tb_top.quiesce(5000);
    finish_traffic();
    tb_top.check_records();
  endtask

  // Every region locked down in the model, as a clear that reads an
  // uncorrectable entry while a core is fenced leaves it
  function automatic void lock_all_regions();
    for (int r = 0; r < NumRegions; r++) tb_ref_pkg::mp_locked[r] = 1;
  endfunction

  // After such a clear: every region locked, the record that started the
  // sequence counted a second time by the clear, the fence's record and the
  // interrupt
  task automatic expect_clear_lockdown(input string name, input sf_set_t set, input keyid_t keyid,
                                       input port_idx_t port, input int unsigned fenced_core);
    logic [31:0] lo;
    logic [31:0] hi;
    tb_top.u_apb.read(RegRegionLockLo, lo);
    tb_top.u_apb.read(RegRegionLockHi, hi);
    tb_check(lo == '1 && hi == '1, $sformatf(
             "%s: REGION_LOCK reads %h, expected every region locked", name, {hi, lo}));
    tb_ref_pkg::expect_record(ErrSfUncorrectable, set_line(set, 0), keyid, port);
    tb_ref_pkg::expect_record(ErrSfUncorrectable, set_line(set, 0), keyid, port);
    tb_ref_pkg::expect_record(ErrSnpTimeout, '0, '0, port_idx_t'(fenced_core));
    tb_check(tb_top.irq === 1'b1, $sformatf("%s: irq_o low after the lockdown's record", name));
    tb_top.check_records();
  endtask

  // M25: the entry that the clear reads as uncorrectable is that of a line
  // whose Unique holder missed its FlushDone and holds it dirty. The line is
  // unknown, so every region locks down, and no reader can get memory's older
  // data. The holder fills every way of the set, so the broken way is one of
  // its lines whichever way the filter gave it.
  task automatic test_clear_lost_fenced_holder();
    localparam int unsigned Holder = 1;
    localparam region_t RegionEnc = 6'd5;
    localparam region_t RegionFar = 6'd33;
    tb_result_t r;
    tb_result_t rt;
    sf_set_t set = sf_set_t'(12'h3EC);
    line_addr_t held[$];
    line_data_t old[$];
    int unsigned writes[$];
    line_addr_t far = line_addr_t'({RegionFar, 24'h00_0456});
    line_addr_t far_write = far + line_addr_t'(1);
    line_addr_t enc = line_addr_t'({RegionEnc, 24'h00_0789});
    logic [3:0] fenced;
    longint unsigned t_fenced;
    int unsigned cycles;
    int unsigned far_writes;
    int unsigned done_before;
    hrsp_op_e rsp;
    bit data;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSfUncorrectable) | 32'(1 << ErrSnpTimeout));
    tb_top.u_apb.write(RegFlushTimeout, FlushTimeout);

    tb_info("M25: an encrypt-only region with one written line, and a plaintext line far off");
    tb_top.mp_load_keys();
    tb_top.mp_set_md_base(40'h0A_0000_0000);
    tb_top.mp_set_tree_keyid(6'd63);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, 6'd7);
    tb_top.mp_region_init(RegionEnc, ModeEncrypt, cycles);
    write_unique(PortDma, enc, '1, random_line(), r);
    tb_check(r.done && r.got_comp && !r.err, "M25: the write of the encrypted line failed");
    request(PortDma, ReqReadOnce, enc, r);
    tb_top.u_tests.expect_result("M25 encrypted line before the fault", r, 1, 0, StateI);
    request(2, ReqReadShared, far, r);
    tb_top.u_tests.expect_result("M25 far line before the fault", r, 1, 0, StateE);

    tb_info($sformatf("M25: core 1 stores every way of set %h", set));
    for (int w = 0; w < SfWays; w++) begin
      line_addr_t a = set_line(set, w + 1);
      held.push_back(a);
      old.push_back(tb_top.u_mem.peek(a));
      tb_top.u_tests.make_unique(a, Holder, 1);
      tb_check(core_data(Holder, a) != old[w], $sformatf(
               "M25: the store of %h left memory's data, so a stale read could not be seen", a));
    end
    tb_top.quiesce(5000);
    foreach (held[i]) writes.push_back(wr_count(held[i]));

    tb_info("M25: core 1 stops taking snoops, and core 3 meets an uncorrectable way of the set");
    tb_top.core_snoop_knobs(Holder, 1, 0, 0);
    break_set(set);
    done_before = tb_top.u_rcv_tests.flush_done_count(Holder);
    rt.done = 0;
    fork
      request(3, ReqReadShared, held[0], rt);
    join_none
    tb_top.u_to_tests.wait_fenced(4'(1 << Holder), 4 * FlushTimeout, t_fenced);
    lock_all_regions();
    wait_done("M25 suspended ReadShared", rt, 4 * FlushTimeout);
    tb_top.u_to_tests.expect_poison("M25: core 3's suspended ReadShared of a held line", rt);
    read_fenced(fenced);
    tb_check(fenced == 4'(1 << Holder), $sformatf(
             "M25: FENCED reads %h, expected core 1 only", fenced));
    expect_clear_lockdown("M25", set, tb_top.agent_keyid(3), 3'd3, Holder);

    tb_info("M25: every line of the set is refused to the other agents");
    foreach (held[i]) begin
      request(2, ReqReadShared, held[i], r);
      tb_top.u_to_tests.expect_poison($sformatf("M25: core 2 ReadShared %h", held[i]), r);
      request(PortDma, ReqReadOnce, held[i], r);
      tb_top.u_to_tests.expect_poison($sformatf("M25: DMA ReadOnce %h", held[i]), r);
    end

    tb_info("M25: the other regions, plaintext and encrypted, are refused too");
    tb_ref_pkg::poison_allowed[far] = 1;
    tb_ref_pkg::poison_allowed[far_write] = 1;
    request(2, ReqReadShared, far, r);
    tb_top.u_to_tests.expect_poison("M25: core 2 ReadShared of the plaintext far line", r);
    request(0, ReqReadUnique, far, r);
    tb_top.u_to_tests.expect_poison("M25: core 0 ReadUnique of the plaintext far line", r);
    request(PortDma, ReqReadOnce, enc, r);
    tb_top.u_to_tests.expect_poison("M25: DMA ReadOnce of the encrypted line", r);
    tb_top.agent_req(0, ReqCleanUnique, far, '0, '0, 1, r);
    tb_top.u_to_tests.expect_err("M25: core 0 CleanUnique of the plaintext far line", r);
    far_writes = wr_count(far_write);
    write_unique(PortDma, far_write, '1, random_line(), r);
    tb_top.u_to_tests.expect_err("M25: DMA WriteUnique in the plaintext far region", r);
    tb_check(wr_count(far_write) == far_writes,
             "M25: a WriteUnique of a locked plaintext region wrote memory");

    tb_info("M25: core 1 takes its SnpFlushAll late, and its WriteBacks' data is discarded");
    tb_top.core_snoop_knobs(Holder, 0, 0, 0);
    for (int i = 0; i < 4000 && tb_top.u_rcv_tests.flush_done_count(Holder) == done_before; i++)
      @(posedge tb_top.clk);
    tb_top.quiesce(5000);
    tb_check(tb_top.u_rcv_tests.flush_done_count(Holder) == done_before + 1,
             "M25: core 1 did not answer its late SnpFlushAll");
    foreach (held[i]) begin
      tb_check(tb_top.u_to_tests.answer_of(Holder, ReqWriteBack, held[i], t_fenced, rsp, data
               ) && rsp == HrspWriteGo && !data, $sformatf(
               "M25: core 1's WriteBack of %h was not answered WriteGo", held[i]));
      tb_check(wr_count(held[i]) == writes[i] && tb_top.u_mem.peek(held[i]) == old[i], $sformatf(
               "M25: core 1's WriteData of %h reached memory", held[i]));
    end
    tb_top.mp_check_locks();
    tb_top.check_records();

    tb_info("M25: region 0 is initialized again and serves its requests");
    tb_top.mp_region_init(6'd0, ModePlain, cycles);
    tb_info($sformatf("M25: region 0 initialized in %0d cycles", cycles));
    tb_top.mp_check_locks();
    request(2, ReqReadShared, held[0], r);
    tb_top.u_tests.expect_result("M25 core 2 ReadShared after the initialization", r, 1, 0, StateE);
    tb_check(r.data == old[0], "M25: the read after the initialization is not memory's line");
    tb_top.core_store(0, held[1], r);
    tb_check(r.done && !r.poison && !r.err, "M25: core 0's store after the initialization failed");
    request(3, ReqReadShared, held[1], r);
    tb_top.u_tests.expect_result("M25 core 3 ReadShared of core 0's store", r, 1, 0, StateS);
    request(PortDma, ReqReadOnce, far, r);
    tb_top.u_to_tests.expect_poison("M25: DMA ReadOnce of the far line, still locked", r);
    request(PortDma, ReqReadOnce, enc, r);
    tb_top.u_to_tests.expect_poison("M25: DMA ReadOnce of the encrypted line, still locked", r);
    tb_check(tb_top.irq === 1'b1, "M25: irq_o low while the records are valid");

    tb_ref_pkg::poison_allowed.delete(far);
    tb_ref_pkg::poison_allowed.delete(far_write);
    finish_traffic();
    tb_top.check_records();
  endtask

  // The sequence of M24, but a second fault flips the broken bits back once
  // the SnpFlushAlls are out. The entry that started the sequence stays in
  // its way until the clear, which reads it as uncorrectable, so every
  // region still locks down. Region 0 is initialized again, after which the
  // line that the fenced core held dirty takes a full-line write.
  task automatic test_clear_restored_entry();
    tb_result_t r;
    tb_result_t rt;
    sf_set_t set = sf_set_t'(12'h3F8);
    line_addr_t t = set_line(set, 2);
    line_addr_t a = line_addr_t'(30'h005B_0163);
    line_addr_t b = line_addr_t'(30'h0071_0040);
    line_data_t old;
    line_data_t fresh = random_line();
    logic [3:0] fenced;
    longint unsigned t_fenced;
    int unsigned mark;
    int unsigned writes;
    int unsigned waited;
    int unsigned cycles;
    hrsp_op_e rsp;
    bit data;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSfUncorrectable) | 32'(1 << ErrSnpTimeout));
    tb_top.u_apb.write(RegFlushTimeout, FlushTimeout);
    old = tb_top.u_mem.peek(a);
    tb_top.u_tests.make_unique(a, 1, 1);
    tb_top.quiesce(5000);
    writes = wr_count(a);
    tb_info(
        "M24 restored: core 1 holds A dirty and stops taking snoops, core 3 meets a broken entry");
    tb_top.core_snoop_knobs(1, 1, 0, 0);
    mark = snoop_mark();
    break_set(set);
    rt.done = 0;
    fork
      request(3, ReqReadShared, t, rt);
    join_none

    // Restore the bits once the sequence has sent its SnpFlushAll, long before the clear
    waited = 0;
    while (flush_snoops(
        mark, 0
    ) == 0 && waited < 2 * FlushTimeout) begin
      @(posedge tb_top.clk);
      waited++;
    end
    tb_check(flush_snoops(mark, 0) != 0, "M24 restored: the recovery sequence sent no SnpFlushAll");
    mend_set(set);
    tb_top.u_to_tests.wait_fenced(4'b0010, 4 * FlushTimeout, t_fenced);
    lock_all_regions();
    wait_done("M24 restored suspended ReadShared T", rt, 4 * FlushTimeout);
    tb_top.u_to_tests.expect_poison("M24 restored: suspended ReadShared T", rt);
    read_fenced(fenced);
    tb_check(fenced == 4'b0010, $sformatf(
             "M24 restored: FENCED reads %h, expected core 1 only", fenced));
    expect_clear_lockdown("M24 restored", set, tb_top.agent_keyid(3), 3'd3, 1);

    tb_info("M24 restored: A and every other line are refused");
    request(PortDma, ReqReadOnce, a, r);
    tb_top.u_to_tests.expect_poison("M24 restored: DMA ReadOnce A", r);
    request(0, ReqReadShared, b, r);
    tb_top.u_to_tests.expect_poison("M24 restored: core 0 ReadShared of another line", r);

    tb_info("M24 restored: core 1's late WriteBack of A is dropped");
    tb_top.core_snoop_knobs(1, 0, 0, 0);
    tb_top.quiesce(5000);
    tb_check(tb_top.u_to_tests.answer_of(1, ReqWriteBack, a, t_fenced, rsp, data
             ) && rsp == HrspWriteGo && !data,
             "M24 restored: core 1's WriteBack of A was not answered WriteGo");
    tb_check(wr_count(a) == writes && tb_top.u_mem.peek(a) == old,
             "M24 restored: core 1's WriteData of A reached memory");

    tb_info("M24 restored: region 0 is initialized again, and a full-line write of A is read back");
    tb_top.mp_region_init(6'd0, ModePlain, cycles);
    tb_top.mp_check_locks();
    write_unique(PortDma, a, '1, fresh, r);
    tb_check(r.done && r.got_comp && !r.err, "M24 restored: the full-line WriteUnique of A failed");
    request(PortDma, ReqReadOnce, a, r);
    tb_top.u_tests.expect_result("M24 restored: DMA ReadOnce A after the write", r, 1, 0, StateI);
    tb_check(r.data == fresh, "M24 restored: the read of A is not the full-line write");
    request(0, ReqReadShared, b, r);
    tb_top.u_tests.expect_result("M24 restored: core 0 ReadShared of another line", r, 1, 0,
                                 StateE);
    finish_traffic();
    tb_top.check_records();
  endtask

  // Make every way of a set uncorrectable, two bits of each way's code
  task automatic break_every_way(input sf_set_t set);
    tb_check(set_bank(set) == '0, "break_every_way: the test must use a set of bank 0");
    tb_info($sformatf("every way of set %h made uncorrectable", set));
    for (int w = 0; w < SfWays; w++) begin
      `NHN_TB_SF_RAM0.flip_bit(set >> SfBankW, w * SfCodeW);
      #0;
      `NHN_TB_SF_RAM0.flip_bit(set >> SfBankW, w * SfCodeW + 1);
      #0;
    end
  endtask

  // Filter faults of the M26 family
  typedef enum int unsigned {
    LostPoisoned,
    LostBeside,
    OtherSet,
    WrittenClean
  } poison_fault_e;

  // M26: core 1 takes a SnpShared of its dirty line A after the timeout, so A
  // is poisoned and core 1 keeps it shared while memory holds the older data.
  // A filter entry then reads uncorrectable, a read starts a recovery and no
  // core is fenced. LostPoisoned breaks every way of A's set and reads A.
  // LostBeside breaks only A's way, the first of its set, and reads another
  // line of the set, so the failing read writes a lost mark next to valid
  // entries that are not poisoned. Either way the set held A's poisoned entry
  // when it was last written, so the clear must lock every region. OtherSet
  // breaks a set that held no poisoned entry, so the clear locks nothing and
  // keeps A's mark. WrittenClean writes A whole before it breaks A's set, so
  // the set holds no poisoned entry any more and the clear locks nothing.
  task automatic clear_poisoned(input string name, input poison_fault_e kind);
    localparam int unsigned Late = 600;
    localparam region_t RegionFar = 6'd33;
    tb_result_t r;
    tb_result_t rt;
    sf_set_t set = sf_set_t'(12'h3E0);
    sf_set_t other = sf_set_t'(12'h3C0);
    sf_set_t broken = (kind == OtherSet) ? other : set;
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t t = (kind == OtherSet) ? set_line(other, 1) : ((kind == LostPoisoned) ? a : b);
    line_addr_t far = line_addr_t'({RegionFar, 24'h00_0456});
    line_addr_t far_write = far + line_addr_t'(1);
    line_data_t fresh = random_line();
    line_data_t stored;
    line_data_t old;
    logic [3:0] fenced;
    bit locks = kind inside {LostPoisoned, LostBeside};
    string seen = "neither store nor memory's";
    int unsigned waited;
    int unsigned writes;
    int unsigned cycles;

    tb_top.u_apb.write(RegSnpTimeout, 256);
    tb_top.u_apb.write(RegIrqEnable, 32'(1 << ErrSfUncorrectable) | 32'(1 << ErrSnpTimeout));

    // Give the other set one clean entry, written without poison
    if (kind == OtherSet) begin
      request(3, ReqReadShared, t, r);
      tb_top.u_tests.expect_result({name, " core 3 ReadShared T"}, r, 1, 0, StateE);
    end

    // A is the first line of its set, so it takes way 0, which break_set flips.
    // The specification leaves the way free. Were A elsewhere, its entry would
    // stay poisoned and the clear would still lock, without the kept flag.
    old = tb_top.u_mem.peek(a);
    tb_top.u_tests.make_unique(a, 1, 1);
    stored = core_data(1, a);
    tb_check(stored != old, $sformatf(
             "%s: the store left memory's data, so a stale read could not be seen", name));

    tb_info($sformatf("%s: core 0 ReadShared A times out, and core 1 takes the SnpShared late", name
            ));
    tb_top.core_snoop_fault(1, 0, Late);
    tb_ref_pkg::poison_allowed[a] = 1;
    request(0, ReqReadShared, a, r);
    tb_top.u_to_tests.expect_poison($sformatf("%s: core 0 ReadShared A at the timeout", name), r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(0), 3'd0);
    waited = 0;
    while (tb_top.core_state(
        1, a
    ) != StateS && waited < 2 * Late) begin
      tb_top.wait_cycles(1);
      waited++;
    end
    tb_check(tb_top.core_state(1, a) == StateS, $sformatf(
             "%s: core 1 did not take the late SnpShared", name));
    tb_top.quiesce(5000);
    tb_top.core_snoop_fault(1, 0, 0);
    tb_check(tb_top.u_mem.peek(a) == old, $sformatf(
             "%s: core 1's late dirty data reached memory", name));
    // The entry lists core 1 as before the snoop, so a ReadOnce snoops it for its copy
    request(PortDma, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && (r.poison || r.data == stored), $sformatf(
             "%s: DMA ReadOnce A after the late answer got data older than the store", name));

    // End the poison with a full-line write
    if (kind == WrittenClean) begin
      write_unique(PortDma, a, '1, fresh, r);
      tb_check(r.done && r.got_comp && !r.err, $sformatf(
               "%s: the full-line WriteUnique of A failed", name));
      tb_ref_pkg::poison_allowed.delete(a);
    end

    // Share B of A's set
    if (kind inside {LostBeside, WrittenClean}) begin
      request(3, ReqReadShared, b, r);
      tb_top.u_tests.expect_result({name, " core 3 ReadShared B"}, r, 1, 0, StateE);
    end

    tb_info($sformatf(
            "%s: an entry of set %h reads uncorrectable, and core 2 ReadShared %h starts a recovery",
            name,
            broken,
            t
            ));
    case (kind)
      LostPoisoned: break_every_way(set);
      default: break_set(broken);
    endcase
    if (locks) lock_all_regions();
    rt.done = 0;
    fork
      request(2, ReqReadShared, t, rt);
    join_none
    wait_done({name, " suspended ReadShared"}, rt, 20000);
    if (rt.poison) seen = "zero";
    else if (t != a) seen = "another line's";
    else if (rt.data == stored) seen = "core 1's store";
    else if (rt.data == old) seen = "memory's older line";
    tb_info($sformatf("%s: replayed ReadShared %h: poison %0d, data %0s", name, t, rt.poison, seen
            ));

    // Lock, records and interrupt
    read_fenced(fenced);
    tb_check(fenced == 4'b0000, $sformatf("%s: FENCED reads %h, expected no core", name, fenced));
    tb_top.mp_check_locks();
    tb_ref_pkg::expect_record(ErrSfUncorrectable, set_line(broken, 0), tb_top.agent_keyid(2), 3'd2);
    if (locks)
      tb_ref_pkg::expect_record(ErrSfUncorrectable, set_line(broken, 0), tb_top.agent_keyid(2),
                                3'd2);
    tb_check(tb_top.irq === 1'b1, $sformatf("%s: irq_o low with a filter record valid", name));
    tb_top.check_records();

    if (locks) begin
      tb_top.u_to_tests.expect_poison($sformatf("%s: replayed ReadShared %h", name, t), rt);
    end else begin
      tb_top.u_tests.expect_result({name, " replayed ReadShared T"}, rt, 1, 0, StateE);
    end

    if (kind == WrittenClean) begin
      tb_info($sformatf("%s: A reads as written", name));
      request(PortDma, ReqReadOnce, a, r);
      tb_top.u_tests.expect_result({name, " DMA ReadOnce A after the clear"}, r, 1, 0, StateI);
      tb_check(r.data == fresh, $sformatf("%s: the read of A is not the full-line write", name));
    end else begin
      tb_info($sformatf("%s: A still reads as poisoned", name));
      request(PortDma, ReqReadOnce, a, r);
      tb_check(r.done && r.got_data && r.poison, $sformatf(
               "%s: a DMA read of the poisoned line after the clear was not poisoned", name));
      request(0, ReqReadShared, a, r);
      tb_top.u_to_tests.expect_poison($sformatf("%s: core 0 ReadShared A after the clear", name),
                                      r);
    end
    writes = wr_count(a);
    if (locks) begin
      write_unique(PortDma, a, '1, fresh, r);
      tb_top.u_to_tests.expect_err($sformatf("%s: DMA WriteUnique A in a locked region", name), r);
      tb_check(wr_count(a) == writes, $sformatf(
               "%s: a WriteUnique of a locked region wrote memory", name));
    end

    tb_info($sformatf("%s: a plaintext line of region %0d", name, RegionFar));
    if (locks) begin
      tb_ref_pkg::poison_allowed[far_write] = 1;
      request(0, ReqReadShared, far, r);
      tb_top.u_to_tests.expect_poison($sformatf("%s: core 0 ReadShared of the far line", name), r);
      writes = wr_count(far_write);
      write_unique(PortDma, far_write, '1, random_line(), r);
      tb_top.u_to_tests.expect_err($sformatf("%s: DMA WriteUnique in the far region", name), r);
      tb_check(wr_count(far_write) == writes, $sformatf(
               "%s: a WriteUnique of a locked plaintext region wrote memory", name));
    end else begin
      request(0, ReqReadShared, far, r);
      tb_top.u_tests.expect_result({name, " core 0 ReadShared of the far line"}, r, 1, 0, StateE);
      write_unique(PortDma, far_write, '1, random_line(), r);
      tb_check(r.done && r.got_comp && !r.err, $sformatf(
               "%s: DMA WriteUnique in the far region failed", name));
    end

    // Region 0 again, after its initialization where the clear locked it
    if (locks) begin
      tb_top.mp_region_init(6'd0, ModePlain, cycles);
      tb_info($sformatf("%s: region 0 initialized in %0d cycles", name, cycles));
      tb_top.mp_check_locks();
      tb_ref_pkg::poison_allowed.delete(a);
      request(2, ReqReadShared, a, r);
      tb_top.u_tests.expect_result({name, " core 2 ReadShared A after the initialization"}, r, 1, 0,
                                   StateE);
      tb_check(r.data == old, $sformatf(
               "%s: the read after the initialization is not memory's line", name));
      if (kind == LostBeside) begin
        request(3, ReqReadShared, b, r);
        tb_top.u_tests.expect_result({name, " core 3 ReadShared B after the initialization"}, r, 1,
                                     0, StateE);
      end
      request(PortDma, ReqReadOnce, far, r);
      tb_top.u_to_tests.expect_poison($sformatf(
                                      "%s: DMA ReadOnce of the far line, still locked", name), r);
    end

    tb_info($sformatf("%s: a full-line write of A is read back", name));
    write_unique(PortDma, a, '1, fresh, r);
    tb_check(r.done && r.got_comp && !r.err, $sformatf(
             "%s: the full-line WriteUnique of A failed", name));
    tb_ref_pkg::poison_allowed.delete(a);
    request(PortDma, ReqReadOnce, a, r);
    tb_top.u_tests.expect_result({name, " DMA ReadOnce A after the write"}, r, 1, 0, StateI);
    tb_check(r.data == fresh, $sformatf("%s: the read of A is not the full-line write", name));

    tb_ref_pkg::poison_allowed.delete(far_write);
    finish_traffic();
    tb_top.check_records();
  endtask

  task automatic wait_idle(input string name);
    tb_top.quiesce(20000);
    tb_top.mp_wait_status(StatusIdle, 1'b1, name, 20000);
  endtask

  // P1: a victim chosen on a page whose write overflows its minor counter,
  // which locks the page and re-encrypts it
  task automatic test_victim_page_lock();
    tb_result_t r;
    tb_result_t rv;
    localparam region_t Region = 5;
    // Page P holds lines x, v and w of the encrypt-only region
    line_addr_t page_base = line_addr_t'({Region, 24'h0012_40});
    line_addr_t x = page_base + line_addr_t'(7);
    line_addr_t v = page_base + line_addr_t'(20);
    line_addr_t w = page_base + line_addr_t'(33);
    sf_set_t set = line_set(v);
    line_addr_t fill[$];
    line_addr_t m = set_line(set, 99);
    line_data_t w_cipher;
    int unsigned cycles;
    localparam int unsigned MinorWrites = 127;

    tb_top.mp_load_keys();
    tb_top.mp_set_md_base(40'h0A_0000_0000);
    tb_top.mp_set_tree_keyid(6'd63);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, 6'd7);
    tb_top.mp_region_init(Region, ModeEncrypt, cycles);
    tb_info($sformatf("P1: region %0d initialized to encrypt-only in %0d cycles", Region, cycles));

    tb_info("P1: line w written once, line x written 127 times up to the last minor value");
    write_unique(PortDma, w, '1, random_line(), r);
    tb_check(r.done && r.got_comp && !r.err, "P1: the write of w failed");
    for (int i = 0; i < MinorWrites; i++) begin
      write_unique(PortDma, x, '1, random_line(), r);
      tb_check(r.done && r.got_comp && !r.err, $sformatf("P1: write %0d of x failed", i + 1));
    end
    tb_top.u_tests.make_unique(v, 1, 1);
    tb_top.core_flush(1);
    tb_top.u_tests.make_unique(v, 1, 1);
    wait_idle("P1 set-up");
    w_cipher = tb_top.u_mem.peek(w);
    fill_busy(3, set, 16, SfWays - 1, fill);

    tb_info("P1: a miss in v's set takes v as victim while the 128th write of x overflows");
    fork
      request(2, ReqReadShared, m, r);
      write_unique(PortDma, x, '1, random_line(), rv);
    join
    tb_check(r.done && r.got_data && !r.poison, "P1: the miss did not complete");
    tb_check(rv.done && rv.got_comp && !rv.err, "P1: the overflowing write of x did not complete");
    release_acks(3);
    wait_idle("P1 overflow");
    tb_check(tb_top.u_mem.peek(w) != w_cipher,
             "P1: line w was not written again under the page's new counter");
    request(PortDma, ReqReadOnce, x, r);
    tb_check(r.done && r.got_data && !r.poison, "P1: ReadOnce of x after the overflow failed");
    request(PortDma, ReqReadOnce, v, r);
    tb_check(r.done && r.got_data && !r.poison, "P1: ReadOnce of victim v failed");
    request(PortDma, ReqReadOnce, w, r);
    tb_check(r.done && r.got_data && !r.poison, "P1: ReadOnce of w failed");
    tb_top.flush_all();
    wait_idle("P1 end");
    tb_top.check_records();
  endtask

  // P2: the only busy way that could free retires around the cycle in which
  // a miss of its set is in stage C
  task automatic test_park_retire_same_cycle();
    for (int unsigned offset = 0; offset < 8; offset++) begin
      tb_result_t r;
      tb_result_t r1;
      sf_set_t set = sf_set_t'(12'h120 + offset * 16);
      line_addr_t fill[$];
      line_addr_t one = set_line(set, 1);
      line_addr_t m = set_line(set, 2);
      int unsigned mark;
      int unsigned sent0;

      fill_busy(0, set, 16, SfWays - 1, fill);
      tb_top.core_response_hold(1, 1);
      request(1, ReqReadShared, one, r1);
      tb_check(r1.done && r1.got_data, "P2: fill from core 1 failed");
      mark = snoop_mark();
      tb_info($sformatf(
              "P2: core 2 misses in the busy set, core 1's CompAck %0d cycles later", offset));
      r.done = 0;
      sent0  = tb_top.gen_core[2].u_bfm.u_link.requests_sent;
      fork
        request(2, ReqReadShared, m, r);
      join_none
      while (tb_top.gen_core[2].u_bfm.u_link.requests_sent == sent0) @(posedge tb_top.clk);
      tb_top.wait_cycles(offset);
      release_acks(1);
      wait_done($sformatf("P2 offset %0d miss", offset), r, 2000);
      tb_check(r.got_data && !r.poison && r.state == StateE, $sformatf(
               "P2 offset %0d: the parked miss did not take the freed way", offset));
      tb_check(snoops_of(mark, 1, one, SnpCleanInvalid) == 1, $sformatf(
               "P2 offset %0d: the freed way's line was not back-invalidated", offset));
      release_acks(0);
      tb_top.quiesce(5000);
      tb_top.flush_all();
      tb_top.quiesce(5000);
    end
    finish_traffic();
  endtask

  // P3: a woken waiter misses in a set whose ways are all busy, with a
  // second waiter behind it
  task automatic test_woken_waiter_parks();
    tb_result_t ro;
    tb_result_t r2;
    tb_result_t r3;
    tb_result_t r1;
    sf_set_t set = sf_set_t'(12'h2E0);
    line_addr_t fill[$];
    line_addr_t one = set_line(set, 1);
    line_addr_t x = set_line(set, 2);
    int unsigned mark;

    fill_busy(0, set, 16, SfWays - 1, fill);
    tb_top.core_response_hold(1, 1);
    request(1, ReqReadShared, one, r1);
    tb_top.u_mem.set_latency(300, 300, 60, 60);
    mark = snoop_mark();
    tb_info("P3: DMA ReadOnce x holds the line, core 2 and core 3 ReadShared x wait");
    ro.done = 0;
    r2.done = 0;
    r3.done = 0;
    fork
      request(PortDma, ReqReadOnce, x, ro);
    join_none
    tb_top.wait_cycles(20);
    fork
      request(2, ReqReadShared, x, r2);
    join_none
    tb_top.wait_cycles(20);
    fork
      request(3, ReqReadShared, x, r3);
    join_none
    wait_done("P3 ReadOnce", ro, 2000);
    tb_top.wait_cycles(100);
    tb_check(!r2.done && !r3.done, "P3: a ReadShared of x completed in a set with every way busy");
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    release_acks(1);
    wait_done("P3 core 2 ReadShared", r2, 2000);
    wait_done("P3 core 3 ReadShared", r3, 2000);
    tb_top.u_tests.expect_result("P3 core 2", r2, 1, 0, StateE);
    tb_top.u_tests.expect_result("P3 core 3", r3, 1, 0, StateS);
    tb_check(r2.t_done < r3.t_done, "P3: the waiter behind was served first");
    tb_top.u_tests.expect_snoops("P3", mark, x, '{None, None, int'(SnpShared), None});
    release_acks(0);
    finish_traffic();
  endtask

  // P4: the head waiter behind a WriteBack inherits its way in a set whose
  // other ways are busy
  task automatic test_writeback_way_inherit();
    tb_result_t r;
    tb_result_t rw;
    sf_set_t set = sf_set_t'(12'h3F0);
    line_addr_t fill[$];
    line_addr_t a = set_line(set, 1);
    line_data_t d;
    int unsigned mark;

    fill_busy(0, set, 16, SfWays - 1, fill);
    tb_top.u_tests.make_unique(a, 1, 1);
    d = core_data(1, a);
    tb_top.gen_core[1].u_bfm.u_link.pop_hold[1] = 1;
    mark = snoop_mark();
    tb_info("P4: core 1 WriteBack A waits for its WriteGo, core 2 ReadShared A waits behind it");
    rw.done = 0;
    r.done  = 0;
    fork
      tb_top.core_evict(1, a, rw);
    join_none
    tb_top.wait_cycles(40);
    fork
      request(2, ReqReadShared, a, r);
    join_none
    tb_top.wait_cycles(40);
    tb_top.gen_core[1].u_bfm.u_link.pop_hold[1] = 0;
    wait_done("P4 WriteBack", rw, 2000);
    wait_done("P4 ReadShared", r, 2000);
    tb_check(rw.got_writego, "P4: the WriteBack did not get WriteGo");
    tb_top.u_tests.expect_result("P4 ReadShared", r, 1, 0, StateE);
    tb_check(r.data == d, "P4: the ReadShared did not get the written-back line");
    tb_check(set_snoops(mark, set, SnpCleanInvalid) == 0,
             "P4: the ReadShared took a victim instead of the inherited way");
    release_acks(0);
    finish_traffic();
  endtask

  // Each test runs in a process of its own once run() names it
  string selected;
  bit started;
  bit finished;

  task automatic run(input string name);
    tb_top.wait_ready();
    for (int c = 0; c < NumCores; c++) begin
      by_hand[c] = 0;
      auto_answer[c] = 0;
      flush_data_delay[c] = 0;
      flushes_done[c] = 0;
    end
    selected = name;
    started  = 1;
    wait (finished);
  endtask

  initial begin
    wait (started);
    case (selected)
      "cex_victim_late_snoop": test_victim_late_snoop();
      "cex_slow_forward": test_slow_forward();
      "cex_victim_timeout": test_victim_timeout();
      "cex_readonce_store": test_readonce_store();
      "cex_wu_timeout": test_wu_timeout();
      "cex_fwd_resp_lost": test_fwd_resp_lost();
      "cex_recovery_victim_timeout": recovery_victim("M7", 0);
      "cex_cleanunique_timeout": test_cleanunique_timeout();
      "cex_readonce_data_lost": test_readonce_data_lost();
      "cex_wu_data_lost": test_wu_data_lost();
      "cex_readonce_wb_buffer": test_readonce_wb_buffer();
      "cex_recovery_cleanunique": test_recovery_cleanunique();
      "cex_evict_before_compack": test_evict_before_compack();
      "cex_recovery_evict_saturated": test_recovery_evict_saturated();
      "cex_recovery_drain_timeout": recovery_victim("M15", 1);
      "cex_victims_all_silent": test_victims_all_silent();
      "cex_victims_silent_fence": test_victims_silent_fence();
      "cex_cleanunique_after_drop": cleanunique_after_drop("M17", 0);
      "cex_poison_removal_order": cleanunique_after_drop("M18", 1);
      "cex_slow_owner_credits": test_slow_owner_credits();
      "cex_recovery_late_writedata": recovery_dirty_owner("M20", ReqReadOnce, 1);
      "cex_snoop_beyond_timeout": test_snoop_beyond_timeout();
      "cex_recovery_flushdone_order": recovery_dirty_owner("M22", ReqReadShared, 0);
      "cex_victim_page_lock": test_victim_page_lock();
      "cex_park_retire_same_cycle": test_park_retire_same_cycle();
      "cex_woken_waiter_parks": test_woken_waiter_parks();
      "cex_writeback_way_inherit": test_writeback_way_inherit();
      "cex_late_snoop_own_read": test_late_snoop_own_read();
      "cex_flush_fence_dirty_line": test_flush_fence_dirty_line();
      "cex_clear_lost_fenced_holder": test_clear_lost_fenced_holder();
      "cex_clear_restored_entry": test_clear_restored_entry();
      "cex_clear_lost_poisoned_entry": clear_poisoned("M26", LostPoisoned);
      "cex_clear_poisoned_other_set": clear_poisoned("M26 other set", OtherSet);
      "cex_clear_lost_beside_poisoned": clear_poisoned("M26 beside", LostBeside);
      "cex_clear_poison_written_clean": clear_poisoned("M26 written", WrittenClean);
      default: tb_error({"no sequence for test ", selected});
    endcase
    finished = 1;
  end

endmodule

`undef CEX_ON_CORE
`undef CEX_FROM_CORE
