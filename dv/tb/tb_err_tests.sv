// Error handling test sequences

`ifndef NHN_TB_SF_RAM0
`define NHN_TB_SF_RAM0 tb_top.dut.u_coh_sub.u_sf.g_bank[0].u_ram
`endif

module tb_err_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned Timeout = 64;
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionRefused = 6'd9;
  localparam int unsigned CryLatency = 16;
  localparam int unsigned EvtRecovery = 28;
  localparam logic [ApbAddrW-1:0] RegFenced = 12'h03C;

  // Tests of this module
  string known[$] = '{
      "err_same_cycle_reports",
      "err_wfail_records_full",
      "err_victim_timeout_readback",
      "err_late_snoop_response",
      "err_snoop_credit_backpressure",
      "err_sf_uncorrectable_recovery",
      "err_evt_record_counts"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  int unsigned fresh_count;

  // Plaintext lines spread over sets and banks
  function automatic line_addr_t fresh_line();
    fresh_count++;
    return line_addr_t'(30'h0060_0000) + line_addr_t'(fresh_count * 37);
  endfunction

  // Requests
  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 0, r);
  endtask

  task automatic store(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_store(c, a, r);
  endtask

  task automatic evict(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_evict(c, a, r);
  endtask

  function automatic int unsigned snoop_mark();
    return tb_top.snoop_log.size();
  endfunction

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

  function automatic int unsigned flush_snoops(int unsigned mark, int unsigned core);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
    if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].op == SnpFlushAll) n++;
    return n;
  endfunction

  function automatic int unsigned rd_count(line_addr_t a);
    return tb_top.u_mem.rd_count.exists(a) ? tb_top.u_mem.rd_count[a] : 0;
  endfunction

  task automatic wait_done(input string name, ref tb_result_t r, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !r.done; i++) @(posedge tb_top.clk);
    tb_check(r.done, $sformatf("%s: no answer within %0d cycles", name, limit));
  endtask

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  task automatic short_timeout();
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_apb.write(RegIrqEnable, 32'hFFFE);
  endtask

  // Expect the record of a class that names a line of a set, at the line the record gives,
  // because an uncorrectable entry's tag cannot be trusted
  task automatic expect_set_line(input err_class_e cls, input sf_set_t set, input keyid_t keyid,
                                 input port_idx_t port);
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      line_addr_t addr;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0] || info[7:4] != cls) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      addr = {hi[3:0], lo[31:6]};
      if (line_set(addr) != set) continue;
      tb_info($sformatf("class %0d record names line %h of set %h", cls, addr, set));
      tb_ref_pkg::expect_record(cls, addr, keyid, port);
      return;
    end
  endtask

  // Port-level times of error responses and engine answers, by line
  axi_addr_t ar_addr[axi_id_t];
  axi_addr_t aw_addr[axi_id_t];
  longint unsigned rd_err_t[line_addr_t];
  longint unsigned wr_err_t[line_addr_t];
  longint unsigned decrypt_t[line_addr_t];

  always @(posedge tb_top.clk) begin
    if (tb_top.arvalid && tb_top.arready) ar_addr[tb_top.arid] = tb_top.araddr;
    if (tb_top.awvalid && tb_top.awready) aw_addr[tb_top.awid] = tb_top.awaddr;
    if (tb_top.rvalid && tb_top.rready && tb_top.rlast && tb_top.rresp != AxiOkay && ar_addr.exists(
            tb_top.rid
        ))
      rd_err_t[ar_addr[tb_top.rid][PhysAddrW-1:LineOffsetW]] = cycle;
    if (tb_top.bvalid && tb_top.bready && tb_top.bresp != AxiOkay && aw_addr.exists(tb_top.bid))
      wr_err_t[aw_addr[tb_top.bid][PhysAddrW-1:LineOffsetW]] = cycle;
    if (tb_top.cry_req_valid && tb_top.cry_req.op == CryDecrypt)
      decrypt_t[tb_top.cry_req.addr[PhysAddrW-1:LineOffsetW]] = cycle + CryLatency;
  end

  // Data MAC failure and memory read error, then snoop timeout and memory write failure, swept
  // across each other so that their reports meet in one cycle
  task automatic mac_vs_read(input line_addr_t b, input int signed offset,
                             output int signed distance);
    tb_result_t ra;
    tb_result_t rb;
    line_addr_t a = fresh_line();
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(0, a, AxiSlvErr, 2);
    fork
      begin
        if (offset < 0) tb_top.wait_cycles(-offset);
        request(2, ReqReadShared, a, ra);
      end
      begin
        if (offset > 0) tb_top.wait_cycles(offset);
        request(1, ReqReadShared, b, rb);
      end
    join
    tb_check(ra.done && ra.poison, $sformatf("read of %h after two SLVERR not poisoned", a));
    tb_check(rb.done && rb.poison, $sformatf("read of %h under another key ID not poisoned", b));
    distance = int'(decrypt_t[b]) - int'(rd_err_t[a]);
    tb_info($sformatf(
            "offset %0d: second SLVERR of %h at %0d, engine answer for %h at %0d (%0d apart), poisoned CompData %0d apart",
            offset,
            a,
            rd_err_t[a],
            b,
            decrypt_t[b],
            distance,
            int'(rb.t_done) - int'(ra.t_done)
            ));
    tb_ref_pkg::expect_record(ErrMemRead, a, tb_top.agent_keyid(2), 3'd2);
    tb_ref_pkg::expect_record(ErrDataMac, b, tb_top.agent_keyid(1), 3'd1);
    tb_top.wait_cycles(20);
    tb_top.check_records();
    tb_top.clear_record(ErrMemRead, a);
    tb_top.clear_record(ErrDataMac, b);
    tb_ref_pkg::poison_allowed.delete(a);
  endtask

  // Keep trackers busy: core 2 reads fresh lines and holds its CompAcks
  task automatic hold_trackers(input int unsigned count, output line_addr_t held[$]);
    held.delete();
    if (count == 0) return;
    tb_top.core_response_hold(2, 1);
    for (int unsigned i = 0; i < count; i++) begin
      tb_result_t r;
      held.push_back(fresh_line());
      request(2, ReqReadShared, held[i], r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "core 2 could not read %h to hold its tracker", held[i]));
    end
  endtask

  task automatic release_trackers(input line_addr_t held[$]);
    tb_result_t r;
    tb_top.core_response_hold(2, 0);
    tb_top.quiesce(5000);
    foreach (held[i]) evict(2, held[i], r);
  endtask

  // Core 1 loses the snoop of each step for good, but never a second one of the same tracker,
  // because that would fence it. Trackers held by core 2 move the read to a tracker that core 1
  // has not lost an answer of yet.
  task automatic timeout_vs_write(input int signed offset, input int unsigned hold,
                                  output int signed distance);
    tb_result_t rc;
    tb_result_t rd;
    line_addr_t held[$];
    snp_msg_t lost;
    int unsigned lost_before = tb_top.gen_core[1].u_bfm.snoops_dropped;
    line_addr_t c = fresh_line();
    line_addr_t d = fresh_line();
    hold_trackers(hold, held);
    tb_top.u_tests.make_unique(c, 1, 1);
    tb_top.u_tests.make_unique(d, 3, 1);
    tb_ref_pkg::poison_allowed[c] = 1;
    tb_ref_pkg::poison_allowed[d] = 1;
    tb_top.gen_core[1].u_bfm.drop_percent = 100;
    tb_top.gen_core[1].u_bfm.drop_once_per_tracker = 1;
    tb_top.u_mem.inject(1, d, AxiSlvErr, 2);
    fork
      begin
        if (offset < 0) tb_top.wait_cycles(-offset);
        request(0, ReqReadShared, c, rc);
      end
      begin
        if (offset > 0) tb_top.wait_cycles(offset);
        evict(3, d, rd);
      end
    join
    tb_top.gen_core[1].u_bfm.drop_percent = 0;
    tb_top.gen_core[1].u_bfm.drop_once_per_tracker = 0;
    release_trackers(held);
    tb_top.quiesce(5000);

    // Check that core 1 lost exactly the snoop of the read
    tb_check(tb_top.gen_core[1].u_bfm.snoops_dropped == lost_before + 1, $sformatf(
             "core 1 lost %0d snoops with %0d trackers held, expected the one of %h (test set-up)",
             tb_top.gen_core[1].u_bfm.snoops_dropped - lost_before,
             hold,
             c
             ));
    lost.addr = '0;
    lost.trk  = '0;
    if (tb_top.gen_core[1].u_bfm.snoops_dropped != lost_before)
      lost = tb_top.gen_core[1].u_bfm.dropped_snoops[$];
    tb_check(lost.addr == c, $sformatf(
             "core 1 lost a snoop of %h, expected the one of %h", lost.addr, c));
    tb_check(rc.done && rc.poison, $sformatf("read of %h with a dropped snoop not poisoned", c));
    tb_check(rd.done && rd.got_writego, $sformatf("WriteBack of %h without WriteGo", d));
    distance = int'(rc.t_issue + Timeout) - int'(wr_err_t[d]);
    tb_info($sformatf(
            "offset %0d: timeout of %h on tracker %0d due at %0d, second SLVERR of %h at %0d (%0d apart)",
            offset,
            c,
            lost.trk,
            rc.t_issue + Timeout,
            d,
            wr_err_t[d],
            distance
            ));
    tb_ref_pkg::expect_record(ErrSnpTimeout, c, tb_top.agent_keyid(0), 3'd0);
    tb_ref_pkg::expect_record(ErrMemWrite, d, tb_top.agent_keyid(3), 3'd3);
    tb_ref_pkg::poison_required[d] = 1;
    tb_top.check_records();
    tb_top.clear_record(ErrSnpTimeout, c);
    tb_top.clear_record(ErrMemWrite, d);
    tb_ref_pkg::poison_required.delete(d);
    tb_ref_pkg::poison_allowed.delete(d);
    tb_ref_pkg::rebase(d, tb_top.u_mem.peek(d));
  endtask

  task automatic test_same_cycle_reports();
    tb_result_t r;
    line_addr_t b = {RegionInt, 24'h01_0125};
    int signed distance;
    int signed centre;
    int signed closest = 1000;
    logic [31:0] value;
    int unsigned mac_fails = 0;

    tb_top.u_mp_tests.mp_start(6'd40);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mem.set_latency(30, 30, 30, 30);
    store(0, b, r);
    evict(0, b, r);
    tb_top.u_mp_tests.settle(5000);
    tb_top.agent_set_keyid(1, 6'd59);

    tb_info("err_same_cycle_reports: data MAC failure of one line against a read error of another");
    mac_vs_read(b, 0, distance);
    mac_fails++;
    centre = -distance;
    for (int signed k = -8; k <= 8; k++) begin
      mac_vs_read(b, centre + k, distance);
      mac_fails++;
      if ((distance < 0 ? -distance : distance) < (closest < 0 ? -closest : closest))
        closest = distance;
    end
    tb_info(
        $sformatf(
        "err_same_cycle_reports: closest port events of the two failures %0d cycles apart", closest
        ));
    tb_check(closest == 0,
             "err_same_cycle_reports: the sweep never put the two failures in one cycle");
    read_event(25, value);
    tb_check(value == mac_fails, $sformatf(
             "DATA_MAC_FAIL reads %0d after %0d failed reads", value, mac_fails));

    tb_info("err_same_cycle_reports: snoop timeout of one line against a write failure of another");
    short_timeout();
    closest = 1000;
    timeout_vs_write(0, 0, distance);
    centre = distance;
    for (int signed k = -6; k <= 6; k++) begin
      timeout_vs_write(centre + k, 7 + k, distance);
      if ((distance < 0 ? -distance : distance) < (closest < 0 ? -closest : closest))
        closest = distance;
    end
    tb_info($sformatf(
            "err_same_cycle_reports: closest timeout and write failure %0d cycles apart", closest));
    tb_check(closest == 0,
             "err_same_cycle_reports: the sweep never put the timeout and the write failure in one cycle");
    tb_top.u_apb.read(RegFenced, value);
    tb_check(value[NumCores-1:0] == '0, $sformatf(
             "err_same_cycle_reports: FENCED reads %h after one lost answer per tracker",
             value[NumCores-1:0]
             ));
    tb_top.u_mem.set_latency(10, 10, 10, 10);
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.agent_set_keyid(1, 6'd40);
    tb_top.u_mp_tests.finish_mp();
  endtask

  // Write failure that finds every record valid: the later read must still be poisoned
  task automatic test_wfail_records_full();
    tb_result_t r;
    line_addr_t w = fresh_line();
    line_data_t old_data;
    logic [31:0] overflow;
    tb_info("err_wfail_records_full: fill the 16 records with protocol errors");
    for (int n = 0; n < NumErrRecords; n++) begin
      line_addr_t a = fresh_line();
      tb_top.agent_req(PortDma, ReqReadShared, a, '0, '0, 1, r);
      tb_check(r.done && r.err, $sformatf("protocol error %0d without an error Comp", n));
      tb_ref_pkg::expect_record(ErrProtocol, a, tb_top.agent_keyid(PortDma), PortDma);
    end
    tb_top.check_records();

    tb_info("err_wfail_records_full: a WriteBack whose memory write fails twice");
    old_data = tb_top.u_mem.peek(w);
    tb_top.u_tests.make_unique(w, 0, 1);
    tb_ref_pkg::poison_allowed[w] = 1;
    tb_top.u_mem.inject(1, w, AxiSlvErr, 2);
    evict(0, w, r);
    tb_check(r.done && r.got_writego, "WriteBack with two SLVERR: no WriteGo");
    tb_top.quiesce(5000);
    tb_ref_pkg::expect_record(ErrMemWrite, w, tb_top.agent_keyid(0), 3'd0);
    tb_check(tb_ref_pkg::record_overflow == 1, "the model did not count the failure as overflow");
    tb_top.check_records();
    tb_check(tb_top.u_mem.peek(w) == old_data, "memory changed by a write that failed twice");

    tb_info("err_wfail_records_full: reads of the line must be poisoned");
    tb_ref_pkg::poison_required[w] = 1;
    request(1, ReqReadShared, w, r);
    tb_info($sformatf(
            "err_wfail_records_full: ReadShared got %0s",
            r.poison ? "poison" : (r.data == old_data ? "the stale memory line" : "other data")
            ));
    tb_check(r.done && r.poison, "ReadShared after a write failure lost to overflow not poisoned");
    request(PortDebug, ReqReadOnce, w, r);
    tb_check(r.done && r.poison, "ReadOnce after a write failure lost to overflow not poisoned");
    tb_top.u_apb.read(RegErrOverflow, overflow);
    tb_info($sformatf("err_wfail_records_full: ERR_OVERFLOW %0d", overflow[15:0]));

    // Take the line from memory again so that the final image check holds
    tb_ref_pkg::poison_required.delete(w);
    tb_ref_pkg::poison_allowed.delete(w);
    tb_top.core_flush(1);
    tb_ref_pkg::rebase(w, tb_top.u_mem.peek(w));
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
  endtask

  // A victim whose back-invalidation answer is lost on the way back
  task automatic test_victim_timeout_readback();
    tb_result_t r;
    sf_set_t set = sf_set_t'(12'h2C4);
    line_addr_t a = set_line(set, 1);
    line_addr_t b = set_line(set, 2);
    line_addr_t fill[$];
    snp_msg_t sn;
    bit ok;

    short_timeout();
    tb_top.u_cex_tests.fill_busy(3, set, 16, SfWays - 1, fill);
    tb_top.u_tests.make_unique(a, 1, 1);
    tb_top.u_cex_tests.hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info(
        "err_victim_timeout_readback: core 2 ReadShared B evicts dirty A, core 1's answer is lost");
    fork
      request(2, ReqReadShared, b, r);
      begin
        tb_top.u_cex_tests.take_snoop(1, SnpCleanInvalid, a, 2000, sn, ok);
        if (ok) tb_top.u_cex_tests.answer(1, sn, 0, 0);
      end
    join
    tb_top.u_tests.expect_result("ReadShared B", r, 1, 0, StateE);
    tb_top.u_cex_tests.hand_snoops(1, 0);
    tb_top.wait_cycles(4 * Timeout);
    tb_top.u_cex_tests.release_acks(3);
    tb_top.quiesce(5000);
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, '0, '0, 0);
    tb_top.check_records();

    tb_info("err_victim_timeout_readback: core 1's dirty data is lost, so reads of A are poisoned");
    tb_ref_pkg::poison_required[a] = 1;
    request(0, ReqReadShared, a, r);
    tb_info($sformatf(
            "err_victim_timeout_readback: ReadShared A got %0s", r.poison ? "poison" : "data"));
    tb_check(r.done && r.got_data && r.poison, "ReadShared A after the lost victim not poisoned");
    request(PortDma, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && r.poison, "ReadOnce A after the lost victim not poisoned");

    tb_info("err_victim_timeout_readback: a full-line write ends the poison");
    tb_top.agent_req(PortDebug, ReqWriteUnique, a, '1, random_line(), 0, r);
    tb_top.u_tests.expect_result("full WriteUnique A", r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(a);
    tb_ref_pkg::poison_allowed.delete(a);
    request(0, ReqReadShared, a, r);
    tb_check(r.done && r.got_data && !r.poison, "read after the full-line write poisoned");
    tb_top.u_cex_tests.finish_traffic();
  endtask

  // A snoop answer held back past its timeout: the tracker returns to the pool
  // when its transaction completes, and the late answer, delivered while the
  // tracker serves a new transaction, is dropped
  task automatic test_late_snoop_response();
    localparam int unsigned MaxTries = 200;
    tb_result_t r;
    line_addr_t x = line_addr_t'(30'h0071_0013);
    line_addr_t y = line_addr_t'(30'h0071_0457);
    line_data_t memory_x;
    snp_msg_t stale;
    snp_msg_t sn;
    bit ok;
    bit back = 0;
    int unsigned tries = 0;

    short_timeout();
    tb_top.u_tests.make_unique(x, 1, 1);
    tb_top.u_tests.make_unique(y, 1, 1);
    tb_top.u_cex_tests.hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[x] = 1;
    memory_x = tb_top.u_mem.peek(x);
    tb_info("err_late_snoop_response: DMA ReadOnce X, core 1 keeps the SnpOnce unanswered");
    fork
      request(PortDma, ReqReadOnce, x, r);
      tb_top.u_cex_tests.take_snoop(1, SnpOnce, x, 2000, stale, ok);
    join
    tb_check(r.done && r.poison, "ReadOnce X with an unanswered snoop not poisoned");
    tb_ref_pkg::expect_record(ErrSnpTimeout, x, tb_top.agent_keyid(PortDma), PortDma);
    tb_info($sformatf(
            "err_late_snoop_response: the held snoop has tracker %0d generation %0d",
            stale.trk,
            stale.gen
            ));

    // Read Y until the timed-out tracker serves it, then send the late answer
    tb_info("err_late_snoop_response: debug ReadOnces of Y while the answer is held");
    while (ok && !back && tries < MaxTries) begin
      tb_result_t ry;
      tries++;
      fork
        request(PortDebug, ReqReadOnce, y, ry);
        begin
          bit got;
          tb_top.u_cex_tests.take_snoop(1, SnpOnce, y, 2000, sn, got);
          if (got && sn.trk == stale.trk) begin
            back = 1;
            tb_check(sn.gen != stale.gen, $sformatf(
                     "tracker %0d serves ReadOnce Y with generation %0d, the held answer's",
                     sn.trk,
                     sn.gen
                     ));
            tb_info($sformatf(
                    "err_late_snoop_response: tracker %0d serves ReadOnce Y %0d with generation %0d, core 1 sends the held answer",
                    sn.trk,
                    tries,
                    sn.gen
                    ));
            tb_top.u_cex_tests.answer(1, stale, 1, 1);
            tb_top.wait_cycles(30);
          end
          if (got) tb_top.u_cex_tests.answer(1, sn, 1, 1);
        end
      join
      tb_check(ry.done && ry.got_data && !ry.poison && ry.data == tb_ref_pkg::latest(y), $sformatf(
               "ReadOnce Y %0d: not the owner's line (poison %0d)", tries, ry.poison));
    end
    tb_check(back, $sformatf(
             "tracker %0d not given to a new transaction within %0d requests while its answer was held",
             stale.trk,
             tries
             ));

    // Expect the late answer dropped
    tb_top.wait_cycles(30);
    tb_top.u_tests.expect_state("after the late answer", 1, x, StateM);
    tb_top.u_tests.expect_state("after the late answer", 1, y, StateM);
    tb_check(tb_top.u_mem.peek(x) == memory_x, "the late dirty SnpData of X reached memory");
    tb_top.check_records();

    // Read both lines again with core 1 answering on its own
    tb_top.u_cex_tests.hand_snoops(1, 0);
    request(PortDebug, ReqReadOnce, y, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(y), $sformatf(
             "ReadOnce Y after the late answer: not the owner's line (poison %0d)", r.poison));
    request(PortDma, ReqReadOnce, x, r);
    tb_check(r.done && r.got_data && (r.poison || r.data == tb_ref_pkg::latest(x)),
             "ReadOnce X after the late answer got older data");
    tb_top.quiesce(5000);
    tb_top.u_tests.expect_state("after the late answer", 1, x, StateM);
    tb_top.u_tests.expect_state("after the late answer", 1, y, StateM);
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
  endtask

  // Snoops that wait for a credit are timed out and never sent, then a snoop
  // taken and never answered times out as well
  task automatic test_snoop_credit_backpressure();
    localparam int unsigned Reads = 5;
    localparam int unsigned Margin = 40;
    localparam int unsigned Hold = Reads * (Timeout + Margin);
    int unsigned readers[Reads] = '{0, 2, 3, PortDma, PortDebug};
    tb_result_t r;
    tb_result_t rs[Reads];
    line_addr_t a = fresh_line();
    line_addr_t b = fresh_line();
    int unsigned mark;
    int unsigned first;
    longint unsigned issued;
    snp_msg_t sn;
    bit ok;

    short_timeout();
    tb_top.u_tests.make_unique(a, 1, 1);

    // Use up core 1's snoop credits with answered snoops
    tb_info("err_snoop_credit_backpressure: core 1 answers its snoops but returns no snoop credit");
    tb_top.gen_core[1].u_bfm.u_link.credit_hold[0] = 1;
    for (int i = 0; i < 8 && tb_top.gen_core[1].u_bfm.u_link.in_home[0] != 0; i++) begin
      request(0, ReqReadOnce, a, r);
      tb_check(
          r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(a), $sformatf(
          "ReadOnce %0d with snoop credits left: not the owner's line (poison %0d)", i, r.poison));
    end
    tb_check(tb_top.gen_core[1].u_bfm.u_link.in_home[0] == 0,
             "the home node still holds snoop credits of core 1");

    // Hold the credits while the reads queue their snoops, which time out unsent
    mark = snoop_mark();
    foreach (rs[i]) rs[i].done = 0;
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_info(
        $sformatf(
        "err_snoop_credit_backpressure: %0d ReadOnces queue snoops of core 1 with no credit", Reads
        ));
    issued = cycle;
    for (int i = 0; i < Reads; i++) begin
      automatic int k = i;
      fork
        request(readers[k], ReqReadOnce, a, rs[k]);
      join_none
    end
    for (int unsigned t = 0; t < Hold; t++) begin
      bit all_done = 1;
      foreach (rs[i]) all_done &= rs[i].done;
      if (all_done) break;
      @(posedge tb_top.clk);
    end
    first = 0;
    foreach (rs[i]) begin
      tb_check(
          rs[i].done, $sformatf(
          "ReadOnce %0d not answered within %0d cycles while core 1 had no snoop credit", i, Hold));
      if (!rs[i].done) continue;
      tb_info($sformatf(
              "err_snoop_credit_backpressure: ReadOnce %0d answered %0d cycles after issue, poison %0d",
              i,
              rs[i].t_done - rs[i].t_issue,
              rs[i].poison
              ));
      tb_check(rs[i].got_data && rs[i].poison, $sformatf(
               "ReadOnce %0d whose snoop waited for a credit is not poisoned", i));
      tb_check(rs[i].t_done - rs[i].t_issue >= Timeout, $sformatf(
               "ReadOnce %0d answered %0d cycles after issue, before the timeout",
               i,
               rs[i].t_done - rs[i].t_issue
               ));
      if (rs[i].t_done < rs[first].t_done || !rs[first].done) first = i;
    end
    if (rs[first].done)
      tb_check(rs[first].t_done <= issued + Timeout + Margin, $sformatf(
               "first ReadOnce answered %0d cycles after issue, expected at most %0d",
               rs[first].t_done - issued,
               Timeout + Margin
               ));
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(readers[first]),
                              port_idx_t'(readers[first]));
    foreach (rs[i])
      if (i != first)
        tb_ref_pkg::expect_record(ErrSnpTimeout, a, tb_top.agent_keyid(readers[i]),
                                  port_idx_t'(readers[i]));
    tb_check(snoops_of(mark, 1, a, SnpOnce) == 0, "snoop sent to core 1 without a credit");

    // Release the credits and expect none of the timed-out snoops to follow
    tb_top.gen_core[1].u_bfm.u_link.credit_hold[0] = 0;
    tb_top.wait_cycles(4 * Timeout);
    tb_check(snoops_of(mark, 1, a, SnpOnce) == 0, $sformatf(
             "%0d timed-out snoops sent to core 1 after the credits returned",
             snoops_of(
                 mark, 1, a, SnpOnce
             )
             ));
    tb_top.u_tests.expect_state("after the credits return", 1, a, StateM);

    // Expect the owner, still listed after the repair, to serve the next read
    request(0, ReqReadOnce, a, r);
    tb_check(r.done && r.got_data && !r.poison && r.data == tb_ref_pkg::latest(a), $sformatf(
             "ReadOnce after the credits return: not the owner's line (poison %0d)", r.poison));
    tb_check(
        snoops_of(mark, 1, a, SnpOnce) == 1, $sformatf(
        "%0d snoops of core 1 for one read after the credits return", snoops_of(mark, 1, a, SnpOnce)
        ));
    tb_top.check_records();
    tb_top.u_tests.expect_state("after the credits return", 1, a, StateM);
    tb_ref_pkg::poison_allowed.delete(a);

    // A snoop taken and never answered still times out
    tb_info("err_snoop_credit_backpressure: core 1 takes a SnpOnce and does not answer it");
    tb_top.u_tests.make_unique(b, 1, 1);
    tb_top.u_cex_tests.hand_snoops(1, 1);
    tb_ref_pkg::poison_allowed[b] = 1;
    mark = snoop_mark();
    fork
      request(0, ReqReadOnce, b, r);
      tb_top.u_cex_tests.take_snoop(1, SnpOnce, b, 2000, sn, ok);
    join
    tb_check(snoops_of(mark, 1, b, SnpOnce) == 1, "no SnpOnce of the line to core 1 in the log");
    if (ok && snoops_of(mark, 1, b, SnpOnce) == 1) begin
      longint unsigned taken = 0;
      for (int i = mark; i < tb_top.snoop_log.size(); i++)
      if (tb_top.snoop_log[i].core == 1 && tb_top.snoop_log[i].addr == b)
        taken = tb_top.snoop_log[i].t;
      tb_info($sformatf(
              "err_snoop_credit_backpressure: ReadOnce poisoned %0d cycles after its snoop was issued",
              r.t_done - taken
              ));
      tb_check(r.done && r.got_data && r.poison,
               "ReadOnce with an unanswered snoop is not poisoned");
      tb_check(r.t_done >= r.t_issue + Timeout && r.t_done <= taken + Timeout + Margin, $sformatf(
               "ReadOnce answered %0d cycles after issue and %0d after its snoop was issued, expected at least %0d and at most %0d",
               r.t_done - r.t_issue,
               r.t_done - taken,
               Timeout,
               Timeout + Margin
               ));
      tb_ref_pkg::expect_record(ErrSnpTimeout, b, tb_top.agent_keyid(0), 3'd0);

      // Answer late, the answer is dropped
      tb_top.u_cex_tests.answer(1, sn, 1, 1);
    end
    tb_top.u_cex_tests.hand_snoops(1, 0);
    tb_top.quiesce(5000);
    tb_top.u_tests.expect_state("after the late answer", 1, b, StateM);
    tb_top.check_records();
    tb_ref_pkg::poison_allowed.delete(b);
    tb_top.u_cex_tests.finish_traffic();
  endtask

  // Uncorrectable filter entry with a waiter, writebacks in flight and dirty lines everywhere
  task automatic test_sf_uncorrectable_recovery();
    tb_result_t r;
    tb_result_t rw;
    tb_result_t rt;
    tb_result_t wbs[NumCores];
    sf_set_t set = sf_set_t'(12'h3D0);
    line_addr_t held[NumCores];
    line_addr_t other[NumCores];
    line_addr_t t = set_line(set, 9);
    int unsigned mark;
    logic [31:0] value;
    bit all_flushed = 1;

    tb_top.u_apb.write(RegCtrl, 32'h0);
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_info("err_sf_uncorrectable_recovery: every core holds dirty lines of the set and elsewhere");
    for (int c = 0; c < NumCores; c++) begin
      held[c]  = set_line(set, c + 1);
      other[c] = fresh_line();
      store(c, held[c], r);
      store(c, other[c], r);
    end

    tb_info(
        "err_sf_uncorrectable_recovery: core 2 ReadUnique of core 0's line waits on a slow snoop, core 3 waits behind it");
    tb_top.u_mem.set_latency(10, 10, 300, 300);
    tb_top.core_snoop_knobs(0, 1, 0, 0);
    rw.done = 0;
    rt.done = 0;
    r.done  = 0;
    for (int c = 0; c < NumCores; c++) wbs[c].done = 0;
    fork
      request(2, ReqReadUnique, held[0], rw);
    join_none
    tb_top.wait_cycles(20);
    fork
      request(3, ReqReadShared, held[0], rt);
    join_none
    for (int c = 0; c < NumCores; c++) begin
      automatic int unsigned core = c;
      fork
        evict(core, other[core], wbs[core]);
      join_none
    end
    tb_top.wait_cycles(20);

    mark = snoop_mark();
    tb_top.u_cex_tests.break_set(set);
    tb_info("err_sf_uncorrectable_recovery: core 1 ReadShared T of the set meets the entry");
    fork
      request(1, ReqReadShared, t, r);
    join_none
    tb_top.wait_cycles(50);
    tb_top.core_snoop_knobs(0, 0, 0, 0);
    wait_done("ReadShared T", r, 20000);
    wait_done("ReadUnique of core 0's line", rw, 20000);
    wait_done("waiting ReadShared", rt, 20000);
    for (int c = 0; c < NumCores; c++)
      wait_done($sformatf("WriteBack of core %0d", c), wbs[c], 20000);
    tb_top.quiesce(20000);
    for (int c = 0; c < NumCores; c++) begin
      tb_info(
          $sformatf(
          "err_sf_uncorrectable_recovery: core %0d got %0d SnpFlushAll", c, flush_snoops(mark, c)));
      all_flushed &= flush_snoops(mark, c) == 1;
      tb_check(flush_snoops(mark, c) == 1, $sformatf(
               "core %0d got %0d SnpFlushAll, the recovery sequence flushes every core",
               c,
               flush_snoops(
                   mark, c
               )
               ));
    end
    tb_check(r.got_data && !r.poison, "the suspended ReadShared T did not replay cleanly");
    tb_check(rw.got_data && !rw.poison, "ReadUnique of core 0's line did not complete cleanly");
    tb_check(rt.got_data && !rt.poison, "the waiting ReadShared did not complete cleanly");
    tb_top.u_cex_tests.expect_set_record(ErrSfUncorrectable, set);
    read_event(EvtRecovery, value);
    tb_check(value == 1, $sformatf("RECOVERY reads %0d after one uncorrectable entry", value));
    tb_info($sformatf(
            "err_sf_uncorrectable_recovery: %0s",
            all_flushed ?
                      "the recovery sequence ran" :
                      "no recovery sequence, the entry was recorded and dropped"
            ));
    tb_top.u_mem.set_latency(10, 10, 10, 10);
    tb_top.u_tests.finish_traffic();
  endtask

  // Every error class this release records, with the counters of failures and poison
  task automatic test_evt_record_counts();
    tb_result_t r;
    sf_set_t ce_set = sf_set_t'(12'h1F0);
    sf_set_t ue_set = sf_set_t'(12'h2F4);
    line_addr_t ce_line = set_line(ce_set, 5);
    line_addr_t ue_line = set_line(ue_set, 5);
    line_addr_t mac_line = {RegionInt, 24'h02_0207};
    line_addr_t own_line = {RegionInt, 24'h02_0411};
    line_addr_t tree_line = {RegionEnc, 24'h03_0609};
    line_addr_t rd_line = fresh_line();
    line_addr_t wr_line = fresh_line();
    line_addr_t to_line = fresh_line();
    line_addr_t pr_line = fresh_line();
    line_addr_t lines[$];
    logic [31:0] value;
    bit at_least;
    int unsigned n;
    int unsigned tree_fails;

    tb_top.u_mp_tests.mp_start(6'd40);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);
    tb_top.u_apb.write(RegCtrl, 32'h0);
    short_timeout();

    tb_info(
        "err_evt_record_counts: class 1, one flipped bit of a filter entry, counted but not recorded");
    tb_top.u_tests.make_unique(ce_line, 0, 0);
    `NHN_TB_SF_RAM0.flip_bit(ce_set >> SfBankW, 0);
    request(PortDma, ReqReadOnce, ce_line, r);
    tb_check(r.done && r.got_data && !r.poison, "ReadOnce over a correctable entry failed");
    tb_top.u_apb.read(RegCeCount, value);
    tb_check(value[15:0] == 1, $sformatf("CE_COUNT %0d, expected 1", value[15:0]));

    tb_info("err_evt_record_counts: class 2, two flipped bits of a filter entry");
    tb_top.u_tests.make_unique(ue_line, 1, 0);
    tb_top.u_cex_tests.break_set(ue_set);
    request(PortDma, ReqReadOnce, ue_line, r);
    tb_check(r.done && r.got_data && !r.poison,
             "ReadOnce over an uncorrectable clean entry failed");
    tb_top.u_cex_tests.expect_set_record(ErrSfUncorrectable, ue_set);
    expect_set_line(ErrSfUncorrectable, ue_set, tb_top.agent_keyid(PortDma), PortDma);
    read_event(EvtRecovery, value);
    tb_check(value == 1, $sformatf("RECOVERY reads %0d after one uncorrectable entry", value));

    tb_info(
        "err_evt_record_counts: class 3 needs a fault in the metadata cache RAM, not reachable here");

    tb_info("err_evt_record_counts: class 4, a read under another key ID fails its data MAC");
    tb_top.u_mp_tests.write_line(0, mac_line);
    tb_top.u_mp_tests.settle(5000);
    tb_top.agent_set_keyid(1, 6'd59);
    request(1, ReqReadShared, mac_line, r);
    tb_top.u_mp_tests.expect_poison("read under another key ID", r);
    tb_ref_pkg::expect_record(ErrDataMac, mac_line, 6'd59, 3'd1);

    tb_info("err_evt_record_counts: class 6, a request under another key ID than the owner's");
    tb_top.u_mp_tests.write_line(0, own_line);
    request(0, ReqReadShared, own_line, r);
    tb_ref_pkg::poison_allowed[own_line] = 1;
    request(1, ReqReadShared, own_line, r);
    tb_top.u_mp_tests.expect_poison("ReadShared under another key ID", r);
    tb_ref_pkg::expect_record(ErrOwnership, own_line, 6'd59, 3'd1);
    tb_ref_pkg::poison_allowed.delete(own_line);
    tb_top.agent_set_keyid(1, 6'd40);

    tb_info("err_evt_record_counts: class 7, a data read that fails twice");
    tb_ref_pkg::poison_allowed[rd_line] = 1;
    tb_top.u_mem.inject(0, rd_line, AxiSlvErr, 2);
    request(2, ReqReadShared, rd_line, r);
    tb_check(r.done && r.poison, "read after two SLVERR not poisoned");
    tb_ref_pkg::expect_record(ErrMemRead, rd_line, tb_top.agent_keyid(2), 3'd2);

    tb_info("err_evt_record_counts: class 8, a data write that fails twice, then a poisoned read");
    tb_top.u_tests.make_unique(wr_line, 3, 1);
    tb_ref_pkg::poison_allowed[wr_line] = 1;
    tb_top.u_mem.inject(1, wr_line, AxiDecErr, 2);
    evict(3, wr_line, r);
    tb_top.quiesce(5000);
    tb_ref_pkg::expect_record(ErrMemWrite, wr_line, tb_top.agent_keyid(3), 3'd3);
    // A read of the poisoned line is poisoned without a record of its own
    tb_ref_pkg::poison_required[wr_line] = 1;
    request(PortDebug, ReqReadOnce, wr_line, r);
    tb_check(r.done && r.poison, "ReadOnce of a line whose write failed not poisoned");

    tb_info("err_evt_record_counts: class 9, an owner that drops its snoop");
    tb_top.u_tests.make_unique(to_line, 1, 1);
    tb_ref_pkg::poison_allowed[to_line] = 1;
    tb_top.core_snoop_fault(1, 1, 0);
    request(0, ReqReadShared, to_line, r);
    tb_check(r.done && r.poison, "read with a dropped snoop not poisoned");
    tb_ref_pkg::expect_record(ErrSnpTimeout, to_line, tb_top.agent_keyid(0), 3'd0);

    tb_info("err_evt_record_counts: class 10, a ReadShared from the DMA port");
    tb_top.agent_req(PortDma, ReqReadShared, pr_line, '0, '0, 1, r);
    tb_check(r.done && r.err, "ReadShared from the DMA port without an error Comp");
    tb_ref_pkg::expect_record(ErrProtocol, pr_line, tb_top.agent_keyid(PortDma), PortDma);

    tb_info("err_evt_record_counts: class 11, an initialization of a region at epoch 0xFFFF");
    tb_top.mp_preset_epoch(RegionRefused, EpochMax);
    tb_ref_pkg::mp_epoch[RegionRefused] = EpochMax;
    tb_top.u_mp_tests.init_region(RegionRefused, ModeIntegrity);

    tb_info("err_evt_record_counts: class 5, a changed counter locks the encrypt-only region");
    tb_top.u_mp_tests.write_line(2, tree_line);
    tb_top.u_mp_tests.settle(5000);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.flip_minor(tree_line, 2);
    tb_ref_pkg::poison_required[tree_line] = 1;
    request(3, ReqReadShared, tree_line, r);
    tb_top.u_mp_tests.expect_poison("read with a changed counter", r);
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, {line_page(tree_line), PageLineW'(0)}, '0, '0);
    tb_ref_pkg::mp_locked[RegionEnc] = 1;
    tb_ref_pkg::region_lines(RegionEnc, lines);
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    tb_top.u_mp_tests.settle(5000);

    tb_info("err_evt_record_counts: records, overflow, interrupt status and lock");
    tb_top.check_records();
    tb_top.mp_check_locks();
    tb_check(tb_ref_pkg::records.size() == 9, $sformatf(
             "%0d records expected, the test should make 9", tb_ref_pkg::records.size()));

    tb_info("err_evt_record_counts: DATA_MAC_FAIL, TREE_MAC_FAIL and POISON");
    read_event(25, value);
    n = tb_top.u_mp_tests.expected_errors(ErrDataMac, at_least);
    tb_check(value == n, $sformatf("DATA_MAC_FAIL reads %0d, expected %0d", value, n));
    read_event(26, value);
    tree_fails = tb_top.u_mp_tests.expected_errors(ErrTreeMac, at_least);
    tb_check(
        value == tree_fails || (at_least && value > tree_fails), $sformatf(
        "TREE_MAC_FAIL reads %0d, expected %0s%0d", value, at_least ? "at least " : "", tree_fails
        ));
    read_event(27, value);
    tb_check(
        value == tb_top.evt_seen[EvtPoison], $sformatf(
        "POISON reads %0d, %0d poisoned lines seen at the ports", value, tb_top.evt_seen[EvtPoison]
        ));
    tb_info($sformatf("err_evt_record_counts: %0d poisoned lines seen", tb_top.evt_seen[EvtPoison]
            ));

    tb_top.agent_set_keyid(1, 6'd40);
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.u_mp_tests.finish_mp();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "err_same_cycle_reports": test_same_cycle_reports();
      "err_wfail_records_full": test_wfail_records_full();
      "err_victim_timeout_readback": test_victim_timeout_readback();
      "err_late_snoop_response": test_late_snoop_response();
      "err_snoop_credit_backpressure": test_snoop_credit_backpressure();
      "err_sf_uncorrectable_recovery": test_sf_uncorrectable_recovery();
      "err_evt_record_counts": test_evt_record_counts();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
