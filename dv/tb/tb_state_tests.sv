// Poisoned line, crypto answer and idle state test sequences

module tb_state_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned Timeout = 200;
  localparam int unsigned MaxTries = 200;
  localparam int unsigned FenceMargin = 200;
  localparam int unsigned QuietCycles = 2700;
  localparam int unsigned Holder = 0;
  localparam int unsigned LateCore = 1;
  localparam int unsigned Helper = 2;
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam keyid_t DataKey = 6'd9;
  localparam int unsigned StatusReads = 200;
  localparam int unsigned IdleWait = 2000;
  localparam logic [31:0] ScrubIntervalReset = 32'h400;
  localparam int unsigned Reader = 3;
  localparam int unsigned Filler = 3;
  localparam sf_set_t VictimSet = sf_set_t'(12'h5A3);
  localparam int unsigned MarkWait = 20;
  localparam int unsigned SlowMemory = 400;
  localparam int unsigned IdleBusyCycles = 600;
  localparam int unsigned MemoryWait = 2000;
  localparam int unsigned BusyLimit = 200000;
  localparam int unsigned ClearLast = SyncCycles + SfClearCycles;

  // Tests of this module
  string known[$] = '{
      "state_poison_table_fence",
      "state_poison_table_snoop",
      "state_cry_stray_clear",
      "state_cry_stray_burst",
      "state_cry_stray_after_clear",
      "state_idle_scrub_1",
      "state_idle_scrub_8",
      "state_idle_scrub_reset",
      "state_poison_late_ru",
      "state_poison_late_ru_timeout",
      "state_poison_late_victim",
      "state_poison_late_victim_timeout",
      "state_poison_evict",
      "state_poison_wb_late",
      "state_cry_stray_edges",
      "state_cry_stray_spread",
      "state_idle_scrub_traffic",
      "state_idle_scrub_mp"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // Send core 1's answer to a snoop long after its line left the core: SnpResp with fwd and
  // dirty, then the dirty data
  function automatic void late_dirty_answer(snp_msg_t sn, line_data_t data);
    arsp_msg_t r = '0;
    r.op = ArspSnpResp;
    r.trk = sn.trk;
    r.gen = sn.gen;
    r.state = StateI;
    r.fwd = 1'b1;
    r.dirty = 1'b1;
    tb_info($sformatf(
            "core 1: late dirty answer to %s %h of tracker %0d generation %0d",
            snp_name(
                sn.op
            ),
            sn.addr,
            sn.trk,
            sn.gen
            ));
    tb_top.gen_core[1].u_bfm.u_link.send_arsp(r);
    tb_top.gen_core[1].u_bfm.u_link.send_line(AdatSnpData, sn.trk, sn.gen, 1'b1, StateI, 1'b1,
                                              data);
  endfunction

  // Start a new transaction on a tracker, which makes it keep what a core still owes its last
  // one: DMA ReadOnce of a line that the helper core holds, until the helper's snoop of that
  // line carries the tracker
  task automatic restart_tracker(input string tag, input trk_idx_t trk, input line_addr_t probe,
                                 output bit ok);
    ok = 0;
    for (int unsigned i = 0; i < MaxTries && !ok; i++) begin
      int unsigned mark = tb_top.snoop_log.size();
      tb_result_t  r;
      tb_top.u_tests.request(PortDma, ReqReadOnce, probe, r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "%s: ReadOnce of the helper's line %h failed (poison %0d)", tag, probe, r.poison));
      for (int j = mark; j < tb_top.snoop_log.size(); j++) begin
        if (tb_top.snoop_log[j].core == Helper && tb_top.snoop_log[j].addr == probe &&
            tb_top.snoop_log[j].trk == trk) begin
          ok = 1;
          tb_info($sformatf(
                  "%s: tracker %0d started generation %0d after %0d requests",
                  tag,
                  trk,
                  tb_top.snoop_log[j].gen,
                  i + 1
                  ));
        end
      end
    end
    tb_check(ok, $sformatf("%s: tracker %0d was not used within %0d requests", tag, trk, MaxTries));
  endtask

  // Leave core 1 owing a dirty answer for line L, with core 0 as L's Unique holder:
  //   1. core 1 holds L in M and keeps its answer to core 0's ReadUnique past the timeout
  //   2. core 0 takes L from core 1 (and with clean_holder writes it back and reads it again,
  //      so that it holds L clean)
  task automatic owe_late_answer(input string tag, input line_addr_t a, input line_addr_t probe,
                                 input bit clean_holder, output snp_msg_t held_first,
                                 output line_data_t old_data, output bit ok);
    snp_msg_t sn;
    tb_result_t r;
    bit got;

    ok = 0;
    held_first = '0;
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_tests.make_unique(probe, Helper, 1);
    tb_ref_pkg::poison_allowed[a] = 1;

    // Abandon a snoop of L to core 1, with its dirty answer still to come
    tb_info($sformatf(
            "%s: core %0d holds L=%h in M and keeps its answer to core %0d's ReadUnique",
            tag,
            LateCore,
            a,
            Holder
            ));
    tb_top.u_tests.make_unique(a, LateCore, 1);
    old_data = tb_ref_pkg::latest(a);
    tb_top.u_cex_tests.hand_snoops(LateCore, 1);
    fork
      tb_top.u_tests.request(Holder, ReqReadUnique, a, r);
      tb_top.u_cex_tests.take_snoop(LateCore, SnpUnique, a, 2000, held_first, got);
    join
    if (!got) return;
    tb_top.u_fence_tests.expect_poison({tag, ": ReadUnique of L past the timeout"}, r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(Holder), port_idx_t'(Holder));
    tb_info($sformatf(
            "%s: core %0d owes tracker %0d generation %0d",
            tag,
            LateCore,
            held_first.trk,
            held_first.gen
            ));
    restart_tracker(tag, held_first.trk, probe, got);
    if (!got) return;

    // Core 0 becomes L's Unique holder
    tb_info($sformatf("%s: core %0d takes L from core %0d", tag, Holder, LateCore));
    fork
      tb_top.u_tests.request(Holder, ReqReadUnique, a, r);
      begin
        tb_top.u_cex_tests.take_snoop(LateCore, SnpUnique, a, 2000, sn, got);
        if (got) tb_top.u_cex_tests.answer(LateCore, sn, 1, 1);
      end
    join
    tb_top.u_cex_tests.hand_snoops(LateCore, 0);
    if (!got) return;
    tb_check(r.done && r.got_data && !r.poison && r.state == StateM && r.data == old_data,
             $sformatf(
             "%s: forwarded ReadUnique of L: data %0d poison %0d state %s, expected core %0d's line in M",
             tag,
             r.got_data,
             r.poison,
             state_name(
                 r.state
             ),
             LateCore
             ));
    if (!(r.got_data && r.state == StateM)) return;
    if (clean_holder) begin
      tb_top.core_evict(Holder, a, r);
      tb_check(r.done && r.got_writego && !r.err, {tag, ": WriteBack of L got no WriteGo"});
      tb_top.core_load(Holder, a, r);
      tb_check(r.done && r.got_data && !r.poison && r.state == StateE && r.data == old_data,
               $sformatf(
               "%s: ReadShared of L after the WriteBack: data %0d poison %0d state %s",
               tag,
               r.got_data,
               r.poison,
               state_name(
                   r.state
               )
               ));
      if (r.poison) return;
    end

    ok = 1;
  endtask

  // Bring line L to a state where its entry is in a filter way and a late dirty answer has
  // poisoned it while no entry was there:
  //   1. and 2. as in owe_late_answer
  //   3. a DMA WriteUnique W1 removes the entry and snoops core 0, which keeps the snoop
  //   4. core 1's late dirty answer arrives while W1 waits
  //   5. W1 times out, and its repair lists core 0 as Unique holder again
  task automatic reach_double_state(input string tag, input line_addr_t a, input line_addr_t probe,
                                    input bit clean_holder, output snp_msg_t held_wu,
                                    output bit ok);
    snp_msg_t held_first;
    line_data_t old_data;
    tb_result_t r_wu;
    longint unsigned t_late = 0;
    bit got;

    ok = 0;
    held_wu = '0;
    owe_late_answer(tag, a, probe, clean_holder, held_first, old_data, got);
    if (!got) return;

    // W1 snoops core 0, which keeps the snoop, and core 1's late dirty answer arrives meanwhile
    tb_info($sformatf(
            "%s: DMA WriteUnique W1 of L, core %0d keeps its SnpCleanInvalid, core %0d answers late",
            tag,
            Holder,
            LateCore
            ));
    tb_top.u_cex_tests.hand_snoops(Holder, 1);
    fork
      tb_top.u_tests.write_unique(PortDma, a, '1, random_line(), r_wu);
      begin
        tb_top.u_cex_tests.take_snoop(Holder, SnpCleanInvalid, a, 2000, held_wu, got);
        if (got) begin
          late_dirty_answer(held_first, old_data);
          t_late = cycle;
        end
      end
    join
    if (!got) return;
    tb_check(r_wu.done && r_wu.got_comp && r_wu.err, $sformatf(
             "%s: W1 past the timeout: done %0d Comp %0d err %0d, expected Comp with err",
             tag,
             r_wu.done,
             r_wu.got_comp,
             r_wu.err
             ));
    tb_check(r_wu.t_done > t_late + 20, $sformatf(
             "%s: W1 completed at %0d, before core %0d's late answer of %0d could count",
             tag,
             r_wu.t_done,
             LateCore,
             t_late
             ));
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(PortDma), PortDma);
    tb_info($sformatf(
            "%s: W1 got Comp with err at %0d; core %0d owes tracker %0d generation %0d",
            tag,
            r_wu.t_done,
            Holder,
            held_wu.trk,
            held_wu.gen
            ));
    ok = 1;
  endtask

  // A full-mask WriteUnique of L gets WriteGo, writes L and gets Comp without err, and after a
  // quiet time two reads of L return its data without poison
  task automatic write_and_read_back(input string tag, input line_addr_t a);
    line_data_t  data = random_line();
    int unsigned writes = tb_top.u_tests.wr_count(a);
    int unsigned reads;
    bit          stored;
    tb_result_t  r;

    tb_info($sformatf("%s: full-mask DMA WriteUnique W2 of L", tag));
    tb_top.u_tests.write_unique(PortDma, a, '1, data, r);
    tb_check(r.done && r.got_writego && r.got_comp && !r.err, $sformatf(
             "%s: W2: WriteGo %0d Comp %0d err %0d, expected WriteGo and Comp without err",
             tag,
             r.got_writego,
             r.got_comp,
             r.err
             ));
    writes = tb_top.u_tests.wr_count(a) - writes;
    stored = tb_top.u_mem.peek(a) == data;
    tb_check(writes == 1 && stored, $sformatf(
             "%s: W2 made %0d memory writes of L, memory holds its data %0d", tag, writes, stored));

    // The line holds W2's data now, so poison is an error from here on
    tb_ref_pkg::poison_allowed.delete(a);
    tb_info($sformatf("%s: %0d quiet cycles, then ReadOnce of L", tag, QuietCycles));
    tb_top.wait_cycles(QuietCycles);
    reads = tb_top.u_tests.rd_count(a);
    tb_top.u_tests.request(PortDma, ReqReadOnce, a, r);
    reads = tb_top.u_tests.rd_count(a) - reads;
    tb_check(r.done && r.got_data && !r.poison && r.data == data && reads == 1, $sformatf(
             "%s: ReadOnce of L after W2: poison %0d, data is W2's %0d, memory reads %0d; expected W2's data from one memory read",
             tag,
             r.poison,
             r.data == data,
             reads
             ));
    tb_top.u_tests.request(3, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == data && r.state == StateE, $sformatf(
             "%s: ReadShared of L after W2: poison %0d, data is W2's %0d, state %s",
             tag,
             r.poison,
             r.data == data,
             state_name(
                 r.state
             )
             ));
  endtask

  // state_poison_table_fence: the sequence of a random run, with the holder fenced by a second
  // abandoned snoop on W1's tracker before the full-mask WriteUnique
  task automatic test_poison_table_fence();
    string tag = "state_poison_table_fence";
    line_addr_t a = tb_top.u_tests.fresh_line();
    line_addr_t probe = tb_top.u_tests.fresh_line();
    line_addr_t y = tb_top.u_tests.fresh_line();
    snp_msg_t held_wu;
    snp_msg_t held_y;
    tb_result_t r;
    longint unsigned t_fenced;
    bit ok;

    tb_top.u_tests.make_unique(y, Holder, 1);
    reach_double_state(tag, a, probe, 0, held_wu, ok);
    if (!ok) tb_top.finish_test();

    // Core 0 leaves a second snoop of W1's tracker unanswered and is fenced
    tb_info($sformatf(
            "%s: core %0d leaves a snoop of tracker %0d unanswered a second time",
            tag,
            Holder,
            held_wu.trk
            ));
    tb_ref_pkg::poison_allowed[y] = 1;
    tb_top.u_fence_tests.snoop_on_tracker(tag, PortDebug, Holder, SnpOnce, y, held_wu.trk, MaxTries,
                                          held_y, ok, r);
    if (!ok) tb_top.finish_test();
    tb_top.u_fence_tests.expect_poison({tag, ": ReadOnce of Y past the timeout"}, r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, y, tb_top.agent_keyid(PortDebug), PortDebug);
    tb_top.u_fence_tests.poll_fenced(4'(1 << Holder), Timeout + FenceMargin, t_fenced);
    tb_top.u_fence_tests.stop_unless_fenced(tag, Holder, t_fenced);
    tb_top.u_fence_tests.note_fenced(tag, Holder, 4'(1 << Holder));
    tb_info($sformatf(
            "%s: snoop of Y on tracker %0d generation %0d timed out, FENCED read 1 at %0d",
            tag,
            held_y.trk,
            held_y.gen,
            t_fenced
            ));
    tb_ref_pkg::poison_required[y] = 1;

    write_and_read_back(tag, a);

    // The fenced core gets round to its snoops, and its answers are dropped
    tb_top.u_cex_tests.answer(Holder, held_wu, 1, 1);
    tb_top.u_cex_tests.answer(Holder, held_y, 1, 1);
    tb_top.u_fence_tests.finish();
  endtask

  // state_poison_table_snoop: the same state without a fence. Core 0 holds L clean, answers W1's
  // snoop late without data, and the full-mask WriteUnique snoops it again.
  task automatic test_poison_table_snoop();
    string tag = "state_poison_table_snoop";
    line_addr_t a = tb_top.u_tests.fresh_line();
    line_addr_t probe = tb_top.u_tests.fresh_line();
    snp_msg_t held_wu;
    int unsigned mark;
    bit ok;

    reach_double_state(tag, a, probe, 1, held_wu, ok);
    if (!ok) tb_top.finish_test();
    tb_info($sformatf("%s: core %0d answers W1's snoop late, clean", tag, Holder));
    tb_top.u_cex_tests.answer(Holder, held_wu, 1, 1);
    tb_top.u_cex_tests.hand_snoops(Holder, 0);
    tb_top.wait_cycles(20);
    tb_top.u_tests.expect_state(tag, Holder, a, StateI);

    // The repair listed core 0 as Unique holder, so W2 snoops it
    mark = tb_top.snoop_log.size();
    write_and_read_back(tag, a);
    tb_top.u_tests.expect_snoops({tag, ": W2"}, mark, a, '{int'(SnpCleanInvalid), -1, -1, -1});
    tb_top.u_fence_tests.finish();
  endtask

  // Writes and reads of an integrity and an encrypt-only region, checked against the model
  task automatic encrypted_traffic(input string tag);
    region_t regions[2] = '{RegionInt, RegionEnc};
    tb_top.u_mp_tests.mp_start(DataKey);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);
    foreach (regions[i]) begin
      line_addr_t a = tb_top.u_mp_tests.fresh_line(regions[i]);
      line_addr_t b = tb_top.u_mp_tests.fresh_line(regions[i]);
      tb_result_t r;
      tb_info($sformatf("%s: writes and reads in region %0d", tag, regions[i]));
      tb_top.u_mp_tests.write_line(0, a);
      tb_top.u_mp_tests.settle(5000);
      tb_top.u_mp_tests.expect_ciphertext({tag, ": WriteBack"}, a);
      tb_top.u_tests.request(2, ReqReadShared, a, r);
      tb_check(r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(a), $sformatf(
               "%s: ReadShared of a written line: poison %0d, data is the latest %0d",
               tag,
               r.poison,
               r.data == tb_ref_pkg::latest(
                   a
               )
               ));
      tb_top.u_tests.write_unique(PortDma, b, random_mask(), random_line(), r);
      tb_check(r.done && r.got_comp && !r.err, {tag, ": partial WriteUnique got Comp with err"});
      tb_top.u_tests.request(PortDebug, ReqReadOnce, b, r);
      tb_check(r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(b), $sformatf(
               "%s: ReadOnce after the WriteUnique: poison %0d, data is the latest %0d",
               tag,
               r.poison,
               r.data == tb_ref_pkg::latest(
                   b
               )
               ));
      tb_top.u_tests.store(1, b, r);
      tb_check(r.done && !r.poison && !r.err, {tag, ": store after the WriteUnique failed"});
    end
    tb_top.u_mp_tests.finish_mp();
  endtask

  // state_cry_stray_*: crypto engine answers with no request behind them, during the post-reset
  // clear or in the cycle after it ends, are dropped
  task automatic test_cry_stray(input string tag, input int unsigned answers,
                                input bit after_clear);
    longint unsigned at;
    int unsigned sent0;

    tb_info($sformatf("%s: reset, then %0d crypto answers with no request", tag, answers));
    tb_top.reset_dut(8);
    if (after_clear) begin
      for (int i = 0; i < SyncCycles + SfClearCycles + 200 && tb_top.first_credit == 0; i++)
      @(posedge tb_top.clk);
      tb_check(tb_top.first_credit != 0, {tag, ": no credit after the clear (set-up)"});
    end else begin
      at = tb_top.release_cycle + 1 + SyncCycles + SfClearCycles / 2;
      while (cycle < at) @(posedge tb_top.clk);
      tb_check(tb_top.first_credit == 0, {
               tag, ": a credit came before the answers, so they do not fall in the clear (set-up)"
               });
    end
    tb_top.u_crypto.stray_answers = answers;
    at = cycle;
    while (tb_top.u_crypto.stray_answers != 0) @(posedge tb_top.clk);
    tb_top.wait_cycles(2);
    tb_info($sformatf(
            "%s: answers driven from cycle %0d, %0d cycles after reset release",
            tag,
            at,
            at - tb_top.release_cycle
            ));
    tb_check(tb_top.u_crypto.stray_sent - sent0 == answers, $sformatf(
             "%s: %0d answers driven, expected %0d (set-up)",
             tag,
             tb_top.u_crypto.stray_sent - sent0,
             answers
             ));
    tb_check(
        tb_top.u_crypto.requests == 0, $sformatf(
        "%s: %0d crypto requests sent since reset, expected none", tag, tb_top.u_crypto.requests));
    tb_top.wait_ready();
    tb_top.check_records();
    encrypted_traffic(tag);
  endtask

  // state_idle_scrub_*: with only the scrubber running, every read of STATUS shows IDLE
  task automatic test_idle_scrub(input string tag, input int interval);
    logic [31:0] data;
    logic [31:0] expected = (interval < 0) ? ScrubIntervalReset : 32'(interval);
    int unsigned busy = 0;
    longint unsigned first_busy = 0;
    logic [31:0] first_value = '0;
    tb_result_t r;

    if (interval >= 0) tb_top.u_apb.write(RegScrubInterval, 32'(interval));
    tb_top.u_apb.read(RegScrubInterval, data);
    tb_check(data == expected, $sformatf(
             "%s: SCRUB_INTERVAL reads %h, expected %h (set-up)", tag, data, expected));
    tb_top.u_apb.read(RegCtrl, data);
    tb_check(data[0], $sformatf("%s: CTRL reads %h, the scrubber is off (set-up)", tag, data));

    tb_info($sformatf("%s: eight reads, then every cache flushed", tag));
    for (int c = 0; c < NumCores; c++) begin
      for (int n = 0; n < 2; n++) begin
        tb_top.u_tests.request(c, ReqReadShared, tb_top.u_tests.fresh_line(), r);
        tb_check(r.done && r.got_data && !r.poison && r.state == StateE, $sformatf(
                 "%s: read %0d of core %0d failed", tag, n, c));
      end
    end
    tb_top.flush_all();
    tb_top.quiesce(20000);
    tb_top.wait_cycles(IdleWait);

    tb_info($sformatf("%s: %0d reads of STATUS with no traffic", tag, StatusReads));
    for (int i = 0; i < StatusReads; i++) begin
      tb_top.u_apb.read(RegStatus, data);
      if (!data[StatusIdle] || !data[0]) begin
        busy++;
        if (first_busy == 0) begin
          first_busy  = tb_top.u_apb.last_done;
          first_value = data;
        end
      end
    end
    tb_check(busy == 0, $sformatf(
             "%s: STATUS read without IDLE or INIT_DONE in %0d of %0d reads (first %h at %0d), with only the scrubber running",
             tag,
             busy,
             StatusReads,
             first_value,
             first_busy
             ));

    // Stop the scrubber: nothing is in flight then, so IDLE must read 1 whatever the above
    tb_top.u_apb.write(RegScrubInterval, 32'h0);
    tb_top.wait_cycles(100);
    busy = 0;
    for (int i = 0; i < StatusReads / 10; i++) begin
      tb_top.u_apb.read(RegStatus, data);
      if (!data[StatusIdle] || !data[0]) busy++;
    end
    tb_check(busy == 0, $sformatf(
             "%s: STATUS read without IDLE or INIT_DONE in %0d of %0d reads with the scrubber stopped",
             tag,
             busy,
             StatusReads / 10
             ));
    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // Send a request that snoops core 0 for L, which keeps the snoop while core 1's late dirty
  // answer arrives. With in_time core 0 answers MarkWait cycles later, else not before the
  // timeout.
  task automatic late_mark_during(
      input string tag, input string what, input int unsigned port, input req_op_e op,
      input line_addr_t addr, input snp_op_e snoop, input line_addr_t a, input snp_msg_t held_first,
      input line_data_t old_data, input bit in_time, output snp_msg_t sn, output tb_result_t r,
      output longint unsigned t_late, output bit ok);
    tb_info($sformatf(
            "%s: %s from port %0d, core %0d keeps its %s of L, core %0d answers late",
            tag,
            what,
            port,
            Holder,
            snp_name(
                snoop
            ),
            LateCore
            ));
    t_late = 0;
    tb_top.u_cex_tests.hand_snoops(Holder, 1);
    fork
      tb_top.u_tests.request(port, op, addr, r);
      begin
        tb_top.u_cex_tests.take_snoop(Holder, snoop, a, 2000, sn, ok);
        if (ok) begin
          late_dirty_answer(held_first, old_data);
          t_late = cycle;
          tb_top.wait_cycles(MarkWait);
          if (in_time) begin
            if (addr == a) begin
              tb_check(!r.done, $sformatf(
                       "%s: %s completed before core %0d answered (set-up)", tag, what, Holder));
            end
            tb_top.u_cex_tests.answer(Holder, sn, 1, 1);
          end
        end
      end
    join
  endtask

  // state_poison_late_ru*: core 1's late dirty mark of L arrives while another core's ReadUnique
  // of L waits for core 0, which answers in time or lets the ReadUnique time out
  task automatic test_poison_late_ru(input string tag, input bit timed_out);
    line_addr_t a = tb_top.u_tests.fresh_line();
    line_addr_t probe = tb_top.u_tests.fresh_line();
    snp_msg_t held_first;
    snp_msg_t sn;
    line_data_t old_data;
    tb_result_t r_ru;
    longint unsigned t_late = 0;
    bit ok;

    owe_late_answer(tag, a, probe, 1, held_first, old_data, ok);
    if (!ok) tb_top.finish_test();
    late_mark_during(tag, "ReadUnique", Reader, ReqReadUnique, a, SnpUnique, a, held_first,
                     old_data, !timed_out, sn, r_ru, t_late, ok);
    if (!ok) tb_top.finish_test();
    tb_check(r_ru.done && r_ru.t_done > t_late + MarkWait, $sformatf(
             "%s: ReadUnique done %0d at %0d, expected after the late answer of %0d had counted",
             tag,
             r_ru.done,
             r_ru.t_done,
             t_late
             ));
    if (timed_out) begin
      tb_top.u_fence_tests.expect_poison({tag, ": ReadUnique of L past the timeout"}, r_ru);
      tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(Reader), port_idx_t'(Reader));
      tb_info($sformatf("%s: core %0d answers the ReadUnique's snoop late, clean", tag, Holder));
      tb_top.u_cex_tests.answer(Holder, sn, 1, 1);
    end
    tb_top.u_cex_tests.hand_snoops(Holder, 0);
    tb_top.wait_cycles(MarkWait);

    write_and_read_back(tag, a);
    tb_top.u_fence_tests.finish();
  endtask

  // state_poison_late_victim*: core 1's late dirty mark of L arrives while L's back-invalidation
  // as a victim waits for core 0, which answers in time or lets it time out, so that the
  // victim's repair meets L's new table line
  task automatic test_poison_late_victim(input string tag, input bit timed_out);
    line_addr_t a = set_line(VictimSet, 1);
    line_addr_t b = set_line(VictimSet, 2);
    line_addr_t probe = tb_top.u_tests.fresh_line();
    line_addr_t fill[$];
    snp_msg_t held_first;
    snp_msg_t sn;
    line_data_t old_data;
    tb_result_t r;
    longint unsigned t_late;
    bit ok;

    owe_late_answer(tag, a, probe, 1, held_first, old_data, ok);
    if (!ok) tb_top.finish_test();
    tb_top.u_cex_tests.fill_busy(Filler, VictimSet, 16, SfWays - 1, fill);
    late_mark_during(tag, "ReadShared of B, which evicts L,", Helper, ReqReadShared, b,
                     SnpCleanInvalid, a, held_first, old_data, !timed_out, sn, r, t_late, ok);
    if (!ok) tb_top.finish_test();
    tb_top.u_tests.expect_result({tag, ": ReadShared of B"}, r, 1, 0, StateE);
    if (timed_out) begin
      tb_top.wait_cycles(4 * Timeout);
      tb_ref_pkg::expect_record(ErrSnpTimeout, a, '0, '0, 0);
      tb_info($sformatf("%s: core %0d answers the back-invalidation late, clean", tag, Holder));
      tb_top.u_cex_tests.answer(Holder, sn, 1, 1);
    end
    tb_top.u_cex_tests.hand_snoops(Holder, 0);
    tb_top.u_cex_tests.release_acks(Filler);
    tb_top.quiesce(5000);

    write_and_read_back(tag, a);
    tb_top.u_fence_tests.finish();
  endtask

  // state_poison_evict and state_poison_wb_late: core 1 keeps its answer to core 0's ReadShared of
  // L past the timeout, so the repair leaves L poisoned and listing core 1. Core 1 then removes
  // the entry, with an Evict of its clean copy or a WriteBack of its dirty one, and the WriteBack
  // is followed by the late dirty answer, which marks L again.
  task automatic test_poison_removed(input string tag, input bit dirty);
    line_addr_t a = tb_top.u_tests.fresh_line();
    line_addr_t probe = tb_top.u_tests.fresh_line();
    snp_msg_t held;
    tb_result_t r;
    bit ok;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_tests.make_unique(probe, Helper, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_tests.make_unique(a, LateCore, dirty);
    tb_info($sformatf(
            "%s: core %0d holds L=%h in %s and keeps its answer to core %0d's ReadShared",
            tag,
            LateCore,
            a,
            dirty ? "M" : "E",
            Holder
            ));
    tb_top.u_cex_tests.hand_snoops(LateCore, 1);
    fork
      tb_top.u_tests.request(Holder, ReqReadShared, a, r);
      tb_top.u_cex_tests.take_snoop(LateCore, SnpShared, a, 2000, held, ok);
    join
    tb_top.u_cex_tests.hand_snoops(LateCore, 0);
    if (!ok) tb_top.finish_test();
    tb_top.u_fence_tests.expect_poison({tag, ": ReadShared of L past the timeout"}, r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(Holder), port_idx_t'(Holder));
    restart_tracker(tag, held.trk, probe, ok);
    if (!ok) tb_top.finish_test();

    tb_top.core_evict(LateCore, a, r);
    if (dirty) begin
      tb_check(r.done && r.got_writego && !r.err, $sformatf(
               "%s: WriteBack of L: done %0d WriteGo %0d err %0d, expected WriteGo",
               tag,
               r.done,
               r.got_writego,
               r.err
               ));
      tb_top.u_tests.request(PortDebug, ReqReadOnce, a, r);
      tb_check(r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(a), $sformatf(
               "%s: ReadOnce after the WriteBack: poison %0d, data is the written %0d",
               tag,
               r.poison,
               r.data == tb_ref_pkg::latest(
                   a
               )
               ));
      late_dirty_answer(held, tb_ref_pkg::latest(a));
      tb_top.wait_cycles(MarkWait);
    end else begin
      tb_check(r.done && r.got_comp && !r.got_writego && !r.err, $sformatf(
               "%s: Evict of L: done %0d Comp %0d WriteGo %0d err %0d, expected Comp",
               tag,
               r.done,
               r.got_comp,
               r.got_writego,
               r.err
               ));
    end

    // The mark outlives the entry: reads of L are poisoned until a full-mask write
    tb_ref_pkg::poison_required[a] = 1;
    tb_top.u_tests.request(PortDebug, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison, $sformatf(
             "%s: ReadOnce of the marked line without an entry: poison %0d, expected poison",
             tag,
             r.poison
             ));
    tb_ref_pkg::poison_required.delete(a);
    if (!dirty) tb_top.u_cex_tests.answer(LateCore, held, 1, 1);
    tb_top.wait_cycles(MarkWait);

    write_and_read_back(tag, a);
    tb_top.u_fence_tests.finish();
  endtask

  // Cycles in which the block sees a crypto engine answer
  bit watch_answers;
  longint unsigned answer_cycles[$];

  always @(posedge tb_top.clk) begin
    if (watch_answers && tb_top.cry_rsp_valid === 1'b1) answer_cycles.push_back(cycle);
  end

  // state_cry_stray_edges and state_cry_stray_spread: stray crypto engine answers in chosen
  // cycles counted from the reset release, all before the first credit
  task automatic test_cry_stray_cycles(input string tag, input int unsigned offsets[$]);
    int unsigned missed = 0;
    string seen = "";

    tb_info($sformatf("%s: reset, then %0d crypto answers with no request", tag, offsets.size()));
    tb_top.reset_dut(8);
    answer_cycles.delete();
    watch_answers = 1;

    // Raise the engine's response valid for each chosen cycle. The engine model is reset with
    // the block and registers its answers, so it cannot answer in the first cycle after the
    // release. At a falling edge, cycle already names the cycle of the next rising edge.
    @(negedge tb_top.clk);
    foreach (offsets[i]) begin
      while (cycle < tb_top.release_cycle + offsets[i]) @(negedge tb_top.clk);
      tb_top.u_crypto.stray_now = 1'b1;
      @(negedge tb_top.clk);
      tb_top.u_crypto.stray_now = 1'b0;
    end
    tb_top.wait_cycles(2);
    watch_answers = 0;
    foreach (offsets[i]) begin
      if (!(tb_top.release_cycle + offsets[i] inside {answer_cycles})) missed++;
    end
    foreach (answer_cycles[i])
      seen = {seen, $sformatf(" %0d", answer_cycles[i] - tb_top.release_cycle)};
    tb_info($sformatf(
            "%s: answers at%s cycles after reset release, the clear's last cycle is %0d",
            tag,
            seen,
            ClearLast
            ));
    tb_check(missed == 0 && answer_cycles.size() == offsets.size(), $sformatf(
             "%s: %0d of %0d answers not in their cycle, %0d seen (set-up)",
             tag,
             missed,
             offsets.size(),
             answer_cycles.size()
             ));
    tb_check(
        tb_top.u_crypto.requests == 0, $sformatf(
        "%s: %0d crypto requests sent since reset, expected none", tag, tb_top.u_crypto.requests));
    tb_top.wait_ready();
    tb_check(answer_cycles.size() != 0 && answer_cycles[$] < tb_top.first_credit, $sformatf(
             "%s: last answer %0d cycles after release, first credit after %0d (set-up)",
             tag,
             answer_cycles.size() != 0 ? answer_cycles[$] - tb_top.release_cycle : 0,
             tb_top.first_credit - tb_top.release_cycle
             ));
    tb_top.check_records();
    encrypted_traffic(tag);
  endtask

  // Read STATUS a number of times and count the reads with IDLE at a value
  task automatic count_idle(input int unsigned reads, input bit value, output int unsigned seen,
                            output logic [31:0] last);
    seen = 0;
    for (int unsigned i = 0; i < reads; i++) begin
      tb_top.u_apb.read(RegStatus, last);
      if (last[StatusIdle] == value) seen++;
    end
  endtask

  // With only the scrubber running every read of STATUS shows IDLE
  task automatic expect_idle(input string tag, input string after);
    int unsigned idle;
    logic [31:0] last;
    tb_top.quiesce(20000);
    tb_top.wait_cycles(IdleWait);
    count_idle(StatusReads / 4, 1'b1, idle, last);
    tb_check(idle == StatusReads / 4, $sformatf(
             "%s: after %s, IDLE read 1 in %0d of %0d reads of STATUS (last %h), expected all, with only the scrubber running",
             tag,
             after,
             idle,
             StatusReads / 4,
             last
             ));
  endtask

  // Read STATUS until finished is set: IDLE must read 0 in every read that ends while running is
  // set
  task automatic expect_busy(input string tag, input string what, const ref bit running,
                             const ref bit finished, input int unsigned min_reads);
    int unsigned reads = 0;
    int unsigned all = 0;
    int unsigned idle = 0;
    longint unsigned t0 = cycle;
    logic [31:0] data;
    logic [31:0] first = '0;
    while (!finished) begin
      bit counted;
      tb_top.u_apb.read(RegStatus, data);
      counted = running;
      all++;

      // Leave the bus free for a cycle, so that another process can start its own transfer
      repeat (2) @(negedge tb_top.clk);
      if (!counted) continue;
      reads++;
      if (data[StatusIdle]) begin
        if (idle == 0) first = data;
        idle++;
      end
    end
    tb_info(
        $sformatf(
        "%s: %0d of %0d reads of STATUS in %0d cycles during %s", tag, reads, all, cycle - t0, what
        ));
    tb_check(
        reads >= min_reads, $sformatf(
        "%s: only %0d reads of STATUS during %s, expected %0d (set-up)", tag, reads, what, min_reads
        ));
    tb_check(idle == 0, $sformatf(
             "%s: IDLE read 1 in %0d of %0d reads of STATUS (first %h) during %s, expected 0",
             tag,
             idle,
             reads,
             first,
             what
             ));
  endtask

  // Read STATUS until its bit busy_bit reads 0: IDLE must read 0 in every read before
  task automatic expect_busy_bit(input string tag, input string what, input int unsigned busy_bit);
    int unsigned reads = 0;
    int unsigned idle = 0;
    longint unsigned t0 = cycle;
    logic [31:0] data;
    logic [31:0] first = '0;
    forever begin
      tb_top.u_apb.read(RegStatus, data);
      if (!data[busy_bit] || cycle - t0 > BusyLimit) break;
      reads++;
      if (data[StatusIdle]) begin
        if (idle == 0) first = data;
        idle++;
      end
    end
    tb_info($sformatf(
            "%s: %0d reads of STATUS in %0d cycles during %s", tag, reads, cycle - t0, what));
    tb_check(!data[busy_bit] && reads >= 2, $sformatf(
             "%s: STATUS bit %0d read 1 in %0d reads in %0d cycles, expected an end (set-up)",
             tag,
             busy_bit,
             reads,
             cycle - t0
             ));
    tb_check(idle == 0, $sformatf(
             "%s: IDLE read 1 in %0d of %0d reads of STATUS (first %h) during %s, expected 0",
             tag,
             idle,
             reads,
             first,
             what
             ));
  endtask

  // Set running while the memory model holds an access, once, and then finished
  task automatic watch_memory(ref bit running, ref bit finished);
    for (int unsigned i = 0; i < MemoryWait && tb_top.u_mem.idle(); i++) @(posedge tb_top.clk);
    tb_check(!tb_top.u_mem.idle(), $sformatf(
             "no memory access within %0d cycles (set-up)", MemoryWait));
    running = 1;
    while (!tb_top.u_mem.idle()) @(posedge tb_top.clk);
    running  = 0;
    finished = 1;
  endtask

  // state_idle_scrub_traffic: the scrubber at interval 1 with a request whose snoop waits, a
  // read and a write whose memory answers are slow, each then gone quiet
  task automatic test_idle_scrub_traffic(input string tag);
    line_addr_t a = tb_top.u_tests.fresh_line();
    line_addr_t b = tb_top.u_tests.fresh_line();
    line_addr_t c = tb_top.u_tests.fresh_line();
    int unsigned latency[4];
    snp_msg_t sn;
    tb_result_t r;
    bit running;
    bit finished;
    bit ok;

    tb_top.u_apb.write(RegScrubInterval, 32'h1);
    expect_idle(tag, "reset");

    // Snoop in flight
    tb_top.u_tests.make_unique(a, LateCore, 1);
    expect_idle(tag, "a store");
    tb_top.u_cex_tests.hand_snoops(LateCore, 1);
    running  = 0;
    finished = 0;
    fork
      tb_top.u_tests.request(Holder, ReqReadShared, a, r);
      begin
        tb_top.u_cex_tests.take_snoop(LateCore, SnpShared, a, 2000, sn, ok);
        running = ok;
        tb_top.wait_cycles(IdleBusyCycles);
        running  = 0;
        finished = 1;
        if (ok) tb_top.u_cex_tests.answer(LateCore, sn, 1, 1);
      end
      expect_busy(tag, "a held snoop", running, finished, 20);
    join
    tb_top.u_cex_tests.hand_snoops(LateCore, 0);
    tb_top.u_tests.expect_result({tag, ": forwarded ReadShared"}, r, 1, 0, StateS);
    expect_idle(tag, "the forwarded read");

    // Memory read and write in flight
    latency = '{
        tb_top.u_mem.rd_lat_min,
        tb_top.u_mem.rd_lat_max,
        tb_top.u_mem.wr_lat_min,
        tb_top.u_mem.wr_lat_max
    };
    tb_top.u_mem.set_latency(SlowMemory, SlowMemory, SlowMemory, SlowMemory);
    running  = 0;
    finished = 0;
    fork
      tb_top.u_tests.request(PortDma, ReqReadOnce, b, r);
      watch_memory(running, finished);
      expect_busy(tag, "a slow memory read", running, finished, 20);
    join
    tb_check(r.done && r.got_data && !r.poison, {tag, ": slow ReadOnce failed"});
    expect_idle(tag, "the slow read");
    running  = 0;
    finished = 0;
    fork
      tb_top.u_tests.write_unique(PortDma, c, '1, random_line(), r);
      watch_memory(running, finished);
      expect_busy(tag, "a slow memory write", running, finished, 20);
    join
    tb_check(r.done && r.got_comp && !r.err, {tag, ": slow WriteUnique failed"});
    tb_top.u_mem.set_latency(latency[0], latency[1], latency[2], latency[3]);
    expect_idle(tag, "the slow write");

    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // state_idle_scrub_mp: the scrubber at interval 1 with a region initialization, a metadata
  // clean-and-invalidate and a read of an integrity region that walks the tree, each then gone
  // quiet
  task automatic test_idle_scrub_mp(input string tag);
    line_addr_t written[$];
    md_line_t leaf;
    int unsigned leaf_reads;
    tb_result_t r;
    bit running;
    bit finished;

    tb_top.u_apb.write(RegScrubInterval, 32'h1);
    tb_top.u_mp_tests.mp_start(DataKey);
    expect_idle(tag, "the key set-up");

    // Region initialization in flight, seen by STATUS.INIT_BUSY
    tb_ref_pkg::mp_crypto_expected = 1;
    tb_ref_pkg::mp_initializing[RegionInt] = 1;
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(ModeIntegrity), 2'b00, 6'(RegionInt)});
    expect_busy_bit(tag, "a region initialization", StatusInitBusy);
    tb_ref_pkg::mp_region_done(RegionInt, ModeIntegrity);
    expect_idle(tag, "the initialization");

    // Writes that leave dirty metadata
    for (int i = 0; i < 8; i++) begin
      written.push_back(tb_top.u_mp_tests.page_line(RegionInt, 40 + 9 * i, i));
      tb_top.u_mp_tests.write_line(i % NumCores, written[i]);
    end
    tb_top.u_mp_tests.settle(20000);
    expect_idle(tag, "encrypted writes");

    // Metadata clean-and-invalidate in flight, seen by STATUS.MD_CMD_BUSY
    tb_top.u_apb.write(RegMdCmd, 32'h1);
    expect_busy_bit(tag, "a metadata clean-and-invalidate", StatusMdCmdBusy);
    expect_idle(tag, "the clean-and-invalidate");

    // A read of a written line finds no metadata cached and walks the tree
    leaf = tb_top.u_mem.leaf_line_of(written[0]);
    leaf_reads = tb_top.u_mem.md_reads(leaf);
    running = 0;
    finished = 0;
    fork
      tb_top.u_tests.request(PortDma, ReqReadOnce, written[0], r);
      watch_memory(running, finished);
      expect_busy(tag, "a read with a tree walk", running, finished, 3);
    join
    tb_check(r.done && r.got_data && !r.poison, {tag, ": ReadOnce in the integrity region failed"});
    tb_check(tb_top.u_mem.md_reads(leaf) > leaf_reads, $sformatf(
             "%s: the ReadOnce read no leaf counter line, so it walked nothing (set-up)", tag));
    expect_idle(tag, "the read with a walk");

    tb_top.u_mp_tests.finish_mp();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "state_poison_table_fence": test_poison_table_fence();
      "state_poison_table_snoop": test_poison_table_snoop();
      "state_cry_stray_clear": test_cry_stray(name, 1, 0);
      "state_cry_stray_burst": test_cry_stray(name, 6, 0);
      "state_cry_stray_after_clear": test_cry_stray(name, 1, 1);
      "state_idle_scrub_1": test_idle_scrub(name, 1);
      "state_idle_scrub_8": test_idle_scrub(name, 8);
      "state_idle_scrub_reset": test_idle_scrub(name, -1);
      "state_poison_late_ru": test_poison_late_ru(name, 0);
      "state_poison_late_ru_timeout": test_poison_late_ru(name, 1);
      "state_poison_late_victim": test_poison_late_victim(name, 0);
      "state_poison_late_victim_timeout": test_poison_late_victim(name, 1);
      "state_poison_evict": test_poison_removed(name, 0);
      "state_poison_wb_late": test_poison_removed(name, 1);
      "state_cry_stray_edges":
      test_cry_stray_cycles(
          name, '{1, 2, 3, ClearLast - 2, ClearLast - 1, ClearLast, ClearLast + 1, ClearLast + 2});
      "state_cry_stray_spread":
      test_cry_stray_cycles(name,
                            '{4, 5, 6, 7, 40, 41, 150, 257, 258, 259, 260, 261, 400, ClearLast});
      "state_idle_scrub_traffic": test_idle_scrub_traffic(name);
      "state_idle_scrub_mp": test_idle_scrub_mp(name);
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
