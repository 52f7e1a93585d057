// Page re-encryptions over lines whose memory data is not valid

module tb_poison_reenc_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned DrainLimit = 20000;

  // Lines of a page that a case uses
  localparam int unsigned LineOverflow = 0;
  localparam int unsigned LineFailed = 9;
  localparam int unsigned LineReadFails = 21;
  localparam int unsigned LineWriteFails = 24;
  localparam int unsigned LineOther = 40;
  localparam int unsigned LineLast = 63;

  localparam keyid_t OtherKey = 6'd12;

  // Tests of this module
  string known[$] = '{
      "poison_reenc_int",
      "poison_reenc_enc",
      "poison_wb_reenc_int",
      "poison_fwd_reenc_int",
      "poison_reenc_lost_lines",
      "poison_reenc_attack"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  function automatic line_addr_t page_line(region_t r, int unsigned page, int unsigned idx);
    return tb_top.u_mp_tests.page_line(r, page, idx);
  endfunction

  // Data a line holds, as the reference model gives it
  function automatic line_data_t latest(line_addr_t a);
    return tb_ref_pkg::latest(a);
  endfunction

  // The overflowing write: the 128th full WriteUnique of a line, which must complete and end
  // one page re-encryption. A poisoned line of the page may be rewritten by the sequence with
  // any data or left as it is.
  task automatic overflow(input string tag, input int unsigned port, input line_addr_t x,
                          input line_addr_t poisoned[$]);
    tb_result_t  r;
    int unsigned pages0 = tb_ref_pkg::reenc_pages_done;
    tb_check(tb_ref_pkg::mp_minor(x) == MinorMax, $sformatf(
             "%s: line %h at minor %0d before the overflow", tag, x, tb_ref_pkg::mp_minor(x)));
    foreach (poisoned[i]) tb_ref_pkg::reenc_mac_fail[poisoned[i]] = 1;
    tb_info($sformatf(
            "%s: the 128th full WriteUnique of %h from the %s port re-encrypts its page",
            tag,
            x,
            tb_top.u_poison_tests.port_name(
                port
            )
            ));
    tb_top.u_tests.write_unique(port, x, '1, random_line(), r);
    tb_check(r.done && r.got_writego && r.got_comp && !r.err, $sformatf(
             "%s: overflowing WriteUnique: WriteGo %0d Comp %0d err %0d",
             tag,
             r.got_writego,
             r.got_comp,
             r.err
             ));
    tb_top.u_mp_tests.settle(DrainLimit);
    void'(tb_top.u_reenc_tests.reenc_time(tag, port, pages0));
    foreach (poisoned[i]) begin
      if (tb_ref_pkg::reenc_left_out.exists(poisoned[i])) begin
        tb_info($sformatf("%s: poisoned line %h was not rewritten by the sequence", tag, poisoned[i]
                ));
        tb_ref_pkg::reenc_left_out.delete(poisoned[i]);
      end
    end
  endtask

  // Write the other line and the line to fail, and drive the overflow line to minor 127
  task automatic page_setup(input string tag, input region_t r, input int unsigned page,
                            input int unsigned writer, input int unsigned driver);
    line_addr_t x = page_line(r, page, LineOverflow);
    tb_info($sformatf("%s: write lines of page %0d, then drive %h to minor 127", tag, page, x));
    tb_top.u_poison_tests.write_full(tag, writer, page_line(r, page, LineOther), random_line());
    tb_top.u_poison_tests.write_full(tag, writer, page_line(r, page, LineFailed), random_line());
    tb_top.u_reenc_tests.drive_minor(driver, x, MinorMax);
    tb_top.u_mp_tests.settle(DrainLimit);
  endtask

  // After the re-encryption: no MAC failure or lock, the failed lines poisoned, the overflow
  // line and the other line served, and a full WriteUnique ending each poison
  task automatic after_reenc(input string tag, input region_t r, input int unsigned page,
                             input line_addr_t poisoned[$]);
    line_addr_t x = page_line(r, page, LineOverflow);
    line_addr_t other = page_line(r, page, LineOther);
    tb_top.u_poison_tests.expect_no_mac_failure(tag);
    tb_info($sformatf("%s: the failed lines read as poison, the others are served", tag));
    foreach (poisoned[i]) tb_top.u_poison_tests.expect_poisoned(tag, PortDma, poisoned[i]);
    tb_top.u_poison_tests.expect_served(tag, PortDebug, x, latest(x));
    tb_top.u_poison_tests.expect_served(tag, PortDma, other, latest(other));
    tb_top.u_poison_tests.expect_no_mac_failure(tag);
    foreach (poisoned[i]) tb_top.u_poison_tests.rewrite(tag, PortDebug, poisoned[i]);
    tb_top.check_records();
  endtask

  // A failed WriteUnique of a line, then the overflow of another line of its page
  task automatic test_reenc(input string name, input region_mode_e mode);
    region_t r = tb_top.u_poison_tests.region_of(mode);
    int unsigned page = 120;
    line_addr_t a = page_line(r, page, LineFailed);
    tb_top.u_poison_tests.start(mode);
    page_setup(name, r, page, PortDma, PortDebug);
    tb_top.u_poison_tests.write_fails(name, PortDma, a);
    tb_top.check_records();
    overflow(name, PortDebug, page_line(r, page, LineOverflow), '{a});
    after_reenc(name, r, page, '{a});
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // A WriteBack whose memory write fails twice, a partial WriteUnique of its line, and the
  // overflow of another line of the page
  task automatic test_wb_reenc();
    string tag = "poison_wb_reenc_int";
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    int unsigned page = 121;
    line_addr_t a = page_line(r, page, LineFailed);
    tb_result_t res;
    tb_top.u_poison_tests.start(ModeIntegrity);
    page_setup(tag, r, page, PortDma, PortDebug);

    // Fail core 0's WriteBack
    tb_info($sformatf("%s: core 0 stores %h and writes it back, SLVERR twice", tag, a));
    tb_top.u_mp_tests.store(0, a, res);
    tb_check(res.done && !res.poison && !res.err, {tag, ": store failed"});
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(1, a, AxiSlvErr, 2);
    tb_top.core_evict(0, a, res);
    tb_check(res.done && res.got_writego, {tag, ": WriteBack got no WriteGo"});
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_check(tb_top.u_mem.rules_left() == 0, {tag, ": injected errors unused"});
    tb_ref_pkg::expect_record(ErrMemWrite, a, tb_top.agent_keyid(0), port_idx_t'(0));
    tb_ref_pkg::write_failed(a);
    tb_top.check_records();

    // Merge into the line from the DMA port
    tb_top.u_poison_tests.write_partial(tag, PortDma, a);
    tb_top.u_poison_tests.expect_no_mac_failure(tag);
    tb_top.u_poison_tests.expect_poisoned(tag, PortDebug, a);

    // Start the re-encryption from no record and no lock, whatever the merge did
    tb_top.u_poison_tests.clean_slate();
    overflow(tag, PortDebug, page_line(r, page, LineOverflow), '{a});
    after_reenc(tag, r, page, '{a});
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // A ReadShared forward of dirty data whose memory write fails twice leaves both cores in S
  // and the poison flag in the line's filter entry. The page is then re-encrypted.
  task automatic test_fwd_reenc();
    string tag = "poison_fwd_reenc_int";
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    int unsigned page = 122;
    line_addr_t a = page_line(r, page, LineFailed);
    line_data_t held;
    tb_result_t res;
    tb_top.u_poison_tests.start(ModeIntegrity);
    page_setup(tag, r, page, PortDma, PortDebug);

    // Forward dirty data and fail its memory write
    tb_info($sformatf(
            "%s: core 1 holds %h dirty, core 2 reads it, SLVERR twice on the write", tag, a));
    tb_top.u_mp_tests.store(1, a, res);
    tb_check(res.done && !res.poison && !res.err, {tag, ": store failed"});
    held = latest(a);
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(1, a, AxiSlvErr, 2);
    tb_top.u_mp_tests.load(2, a, res);
    tb_check(res.done && res.got_data && !res.poison && res.state == StateS && res.data == held,
             $sformatf(
             "%s: forwarded ReadShared: poison %0d state %s, data %0s",
             tag,
             res.poison,
             state_name(
                 res.state
             ),
             (res.data == held) ? "as held" : "not as held"
             ));
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_check(tb_top.u_mem.rules_left() == 0, {tag, ": injected errors unused"});
    tb_top.u_mp_tests.expect_state(tag, 1, a, StateS);
    tb_top.u_mp_tests.expect_state(tag, 2, a, StateS);
    tb_ref_pkg::expect_record(ErrMemWrite, a, tb_top.agent_keyid(2), port_idx_t'(2));
    tb_ref_pkg::write_failed(a);
    tb_top.check_records();
    tb_top.u_poison_tests.expect_poisoned(tag, PortDma, a);

    // Re-encrypt the page while both cores hold the line
    overflow(tag, PortDebug, page_line(r, page, LineOverflow), '{a});
    tb_top.u_mp_tests.expect_state({tag, ": after the re-encryption"}, 1, a, StateS);
    tb_top.u_mp_tests.expect_state({tag, ": after the re-encryption"}, 2, a, StateS);
    tb_top.u_mp_tests.request(3, ReqReadShared, a, res);
    tb_check(res.done && res.got_data && res.poison, $sformatf(
             "%s: ReadShared of %h from core 3: poison %0d, expected poison", tag, a, res.poison));
    after_reenc(tag, r, page, '{a});
    tb_top.u_mp_tests.expect_state({tag, ": after the full WriteUnique"}, 1, a, StateI);
    tb_top.u_mp_tests.expect_state({tag, ": after the full WriteUnique"}, 2, a, StateI);
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // A re-encryption whose read of one line and write of another fail twice leaves both lines
  // poisoned with DRAM under the old major counter. Partial WriteUniques of both and a second
  // re-encryption of the page follow.
  task automatic test_lost_lines();
    string tag = "poison_reenc_lost_lines";
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    int unsigned page = 123;
    line_addr_t x = page_line(r, page, LineOverflow);
    line_addr_t rd = page_line(r, page, LineReadFails);
    line_addr_t wr = page_line(r, page, LineWriteFails);
    line_addr_t lost[2] = '{rd, wr};
    line_addr_t none[$];
    keyid_t key;
    tb_top.u_poison_tests.start(ModeIntegrity);
    key = tb_top.agent_keyid(PortDma);
    tb_top.u_poison_tests.write_full(tag, PortDma, rd, random_line());
    tb_top.u_poison_tests.write_full(tag, PortDma, wr, random_line());
    page_setup(tag, r, page, PortDma, PortDebug);

    // Fail a read and a write of the first re-encryption
    tb_info($sformatf("%s: SLVERR twice on the sequence's read of %h and write of %h", tag, rd, wr
            ));
    tb_top.u_mem.inject(1'b0, rd, AxiSlvErr, 2);
    tb_top.u_mem.inject(1'b1, wr, AxiSlvErr, 2);
    tb_ref_pkg::reenc_not_written[rd] = 1;
    tb_ref_pkg::reenc_not_written[wr] = 1;
    tb_ref_pkg::poison_required[rd] = 1;
    tb_ref_pkg::poison_required[wr] = 1;
    tb_ref_pkg::poison_allowed[rd] = 1;
    tb_ref_pkg::poison_allowed[wr] = 1;
    overflow(tag, PortDebug, x, none);
    tb_check(tb_top.u_mem.rules_left() == 0, {tag, ": injected errors unused"});
    tb_top.u_mem.clear_rules();
    tb_ref_pkg::expect_record(ErrMemRead, rd, key, 3'(PortDebug));
    tb_ref_pkg::expect_record(ErrMemWrite, wr, key, 3'(PortDebug));
    tb_ref_pkg::merge_unknown[rd] = 1;
    tb_ref_pkg::merge_unknown[wr] = 1;
    tb_top.u_poison_tests.expect_no_mac_failure(tag);
    tb_top.u_poison_tests.clean_slate();

    // Merge into each line from no record and no lock
    foreach (lost[i]) begin
      tb_top.u_poison_tests.write_partial(tag, PortDma, lost[i]);
      tb_top.u_poison_tests.expect_no_mac_failure(tag);
      tb_top.u_poison_tests.expect_poisoned(tag, PortDebug, lost[i]);
      tb_top.u_poison_tests.clean_slate();
    end

    // Re-encrypt the page again
    tb_info($sformatf("%s: drive %h to minor 127 again for a second re-encryption", tag, x));
    tb_top.u_reenc_tests.drive_minor(PortDebug, x, MinorMax);
    tb_top.u_mp_tests.settle(DrainLimit);
    overflow(tag, PortDebug, x, '{rd, wr});
    after_reenc(tag, r, page, '{rd, wr});
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // Data of a line that is not poisoned rewritten in DRAM before the overflow, and during the
  // re-encryption, still gives a data MAC record and the lock of its key ID by policy
  task automatic attack_case(input string tag, input int unsigned page, input bit during,
                             input bit policy);
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    line_addr_t x = page_line(r, page, LineOverflow);
    line_addr_t f = page_line(r, page, LineLast);
    line_addr_t good = page_line(r, page, LineOther);
    line_addr_t probe = page_line(r, page + 10, LineOther);
    int unsigned reads_before;
    logic [31:0] fails;
    logic [31:0] locks;
    tb_result_t res;
    // Write the page, with the last line under another key ID
    tb_top.u_apb.write(RegKeyidPolicyLo, policy ? (32'(1) << OtherKey) : 32'h0);
    for (int i = 1; i < LineLast; i++)
      tb_top.u_poison_tests.write_full(tag, PortDma, page_line(r, page, i), random_line());
    tb_top.u_mp_tests.write_line(2, f);
    tb_top.u_reenc_tests.drive_minor(PortDebug, x, MinorMax);
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_top.u_poison_tests.clear_event(EvtDataMacFail);
    tb_ref_pkg::poison_required[f] = 1;
    reads_before = tb_top.u_tests.rd_count(f);

    // Rewrite the last line in DRAM before or during the re-encryption
    if (!during) begin
      tb_info($sformatf("%s: rewrite %h in DRAM, then overflow %h", tag, f, x));
      tb_top.u_mem.attack_rewrite(f, random_line());
      overflow(tag, PortDebug, x, '{f});
    end else begin
      tb_info($sformatf("%s: overflow %h, rewrite %h in DRAM once the sequence reads", tag, x, f));
      fork
        overflow(tag, PortDebug, x, '{f});
        begin
          line_addr_t  first = page_line(r, page, 1);
          int unsigned first_reads = tb_top.u_tests.rd_count(first);
          while (tb_top.u_tests.rd_count(first) == first_reads) @(posedge tb_top.clk);
          tb_check(
              tb_top.u_tests.rd_count(f) == reads_before, $sformatf(
              "%s: the sequence read %h before the rewrite, so the case was not reached", tag, f));
          tb_top.u_mem.attack_rewrite(f, random_line());
          tb_info($sformatf("%s: %h rewritten after the sequence read %h", tag, f, first));
        end
      join
    end
    // Check the record, the count and the lock
    tb_check(tb_top.u_tests.rd_count(f) > reads_before, $sformatf(
             "%s: the sequence did not read %h", tag, f));
    tb_ref_pkg::expect_record(ErrDataMac, f, OtherKey, 3'(PortDebug));
    tb_top.check_records();
    tb_top.u_poison_tests.read_event(EvtDataMacFail, fails);
    tb_check(fails == 1, $sformatf("%s: DATA_MAC_FAIL reads %0d, expected 1", tag, fails));
    tb_top.u_apb.read(RegKeyidLockLo, locks);
    tb_check(locks == (policy ? (32'(1) << OtherKey) : 32'h0), $sformatf(
             "%s: KEYID_LOCK_LO %h with the policy bit %0s", tag, locks, policy ? "set" : "clear"));
    tb_info($sformatf(
            "%s: data MAC record of %h (key ID %0d, port %0d) checked, DATA_MAC_FAIL %0d, KEYID_LOCK_LO %h",
            tag,
            f,
            OtherKey,
            PortDebug,
            fails,
            locks
            ));
    tb_top.u_poison_tests.expect_poisoned(tag, PortDma, f);
    tb_ref_pkg::expect_record(ErrDataMac, f, OtherKey, 3'(PortDebug));
    tb_top.u_poison_tests.expect_served(tag, PortDma, good, latest(good));

    // A line never written reads as zeros without a MAC check, unless its reader's key ID is
    // locked
    if (policy) tb_ref_pkg::poison_allowed[probe] = 1;
    tb_top.u_mp_tests.load(2, probe, res);
    tb_check(res.done && res.got_data && res.poison == policy && res.data == '0, $sformatf(
             "%s: core 2 reads an unwritten line with key ID %0d: poison %0d, expected %0d",
             tag,
             OtherKey,
             res.poison,
             policy
             ));
    if (!res.poison) tb_top.u_mp_tests.evict(2, probe);
    tb_ref_pkg::poison_allowed.delete(probe);
    // Unlock and end the line's poison
    tb_top.u_apb.write(RegKeyidLockLo, '1);
    tb_top.u_poison_tests.rewrite(tag, PortDebug, f);
    tb_top.check_records();
    tb_top.u_poison_tests.clean_slate();
  endtask

  task automatic test_attack();
    string name = "poison_reenc_attack";
    tb_top.u_poison_tests.start(ModeIntegrity);
    tb_top.agent_set_keyid(2, OtherKey);
    attack_case({name, " (rewrite before, policy set)"}, 124, 0, 1);
    attack_case({name, " (rewrite during, policy clear)"}, 125, 1, 0);
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "poison_reenc_int": test_reenc(name, ModeIntegrity);
      "poison_reenc_enc": test_reenc(name, ModeEncrypt);
      "poison_wb_reenc_int": test_wb_reenc();
      "poison_fwd_reenc_int": test_fwd_reenc();
      "poison_reenc_lost_lines": test_lost_lines();
      "poison_reenc_attack": test_attack();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
