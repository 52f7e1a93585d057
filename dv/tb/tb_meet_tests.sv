// Tests where requests meet

module tb_meet_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionPlain = 6'd7;
  localparam region_t RegionSpare = 6'd8;
  localparam region_t RegionFar = 6'd13;
  localparam int unsigned PortTrackers = NumTrackers - InternalReserve;
  localparam int unsigned PollLimit = 200000;

  // Tests of this module
  string known[$] = '{
      "meet_wb_no_tracker",
      "meet_two_overflows",
      "meet_init_clean_overlap",
      "meet_init_inflight",
      "meet_init_start_ignored",
      "meet_recovery_init_replay",
      "meet_lock_wu_inflight",
      "meet_leaf_shared"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // Data line traffic on AXI while a test watches it
  typedef struct {
    line_addr_t      line;
    longint unsigned t;
  } axi_event_t;

  bit watch_axi;
  axi_event_t ar_log[$];
  axi_event_t b_log[$];
  axi_addr_t aw_addr[int unsigned];
  axi_addr_t md_reads[$];

  always @(posedge tb_top.clk) begin
    if (watch_axi) begin
      if (tb_top.arvalid && tb_top.arready && tb_top.araddr < tb_ref_pkg::md_base)
        ar_log.push_back('{line_addr_t'(tb_top.araddr >> LineOffsetW), cycle});
      if (tb_top.arvalid && tb_top.arready && tb_top.araddr >= tb_ref_pkg::md_base)
        md_reads.push_back(tb_top.araddr);
      if (tb_top.awvalid && tb_top.awready) aw_addr[int'(tb_top.awid)] = tb_top.awaddr;
      if (tb_top.bvalid && tb_top.bready && aw_addr.exists(int'(tb_top.bid))) begin
        if (aw_addr[int'(tb_top.bid)] < tb_ref_pkg::md_base)
          b_log.push_back('{line_addr_t'(aw_addr[int'(tb_top.bid)] >> LineOffsetW), cycle});
      end
    end
  end

  function automatic line_addr_t region_set_line(region_t r, sf_set_t set, int unsigned tag);
    return {r, 24'({sf_tag_t'(tag), set})};
  endfunction

  // Wait for a request started in another process
  task automatic wait_result(input string name, const ref tb_result_t r, input int unsigned limit);
    for (int unsigned i = 0; i < limit && !r.done; i++) @(posedge tb_top.clk);
    tb_check(r.done, $sformatf("%s: no answer within %0d cycles", name, limit));
  endtask

  // First home response of a kind to a port at or after a cycle, 0 for none
  function automatic longint unsigned first_hrsp(int unsigned port, hrsp_op_e op,
                                                 longint unsigned after);
    foreach (tb_top.hrsp_log[i]) begin
      if (tb_top.hrsp_log[i].port == port && tb_top.hrsp_log[i].msg.op == op &&
          tb_top.hrsp_log[i].t >= after)
        return tb_top.hrsp_log[i].t;
    end
    return 0;
  endfunction

  function automatic longint unsigned first_grant(longint unsigned after);
    foreach (tb_top.grant_log[i]) begin
      if (tb_top.grant_log[i].msg.op == HrspCreditGrant && tb_top.grant_log[i].t > after)
        return tb_top.grant_log[i].t;
    end
    return 0;
  endfunction

  // Region initialization written here, so that the model learns of it only when the test says
  task automatic init_begin(input region_t r, input region_mode_e mode);
    if (mode != ModePlain) tb_ref_pkg::mp_crypto_expected = 1;
    tb_ref_pkg::mp_initializing[r] = 1;
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(mode), 2'b00, 6'(r)});
  endtask

  // The model's side of an initialization that has ended, and the new epoch read back
  task automatic init_end(input region_t r, input region_mode_e mode);
    line_addr_t lines[$];
    epoch_t epoch;
    tb_ref_pkg::region_lines(r, lines);
    tb_ref_pkg::mp_region_done(r, mode);
    if (mode == ModePlain)
      foreach (lines[i]) tb_ref_pkg::rebase(lines[i], tb_top.u_mem.peek(lines[i]));
    tb_top.mp_read_epoch(r, epoch);
    tb_check(epoch == tb_ref_pkg::mp_epoch[r], $sformatf(
             "EPOCH_%0d reads %0d after the initialization, expected %0d",
             r,
             epoch,
             tb_ref_pkg::mp_epoch[r]
             ));
  endtask

  // Poll STATUS until neither an initialization nor a clean-and-invalidate runs, and tell
  // whether one read saw both running
  task automatic wait_init_and_clean(input string tag, output bit overlap);
    logic [31:0] data;
    longint unsigned t0 = cycle;
    overlap = 0;
    forever begin
      tb_top.u_apb.read(RegStatus, data);
      if (data[StatusInitBusy] && data[StatusMdCmdBusy]) overlap = 1;
      if (!data[StatusInitBusy] && !data[StatusMdCmdBusy]) break;
      if (cycle - t0 > PollLimit) begin
        tb_error($sformatf(
                 "%s: STATUS reads %h after %0d cycles, the initialization or the clean-and-invalidate did not end",
                 tag,
                 data,
                 PollLimit
                 ));
        return;
      end
    end
    tb_top.u_apb.read(RegRegionInit, data);
    tb_check(!data[31], {tag, ": REGION_INIT bit 31 set after INIT_BUSY cleared"});
    tb_top.u_apb.read(RegMdCmd, data);
    tb_check(!data[0], {tag, ": MD_CMD bit 0 set after MD_CMD_BUSY cleared"});
    tb_info($sformatf("%s: both ended after %0d cycles", tag, cycle - t0));
  endtask

  // Reads of one core that keep their trackers while the core holds its CompAcks
  int unsigned filled[NumCores];
  bit fills_done;

  task automatic fill_reads(input string tag, input int unsigned core);
    for (int n = 0; n < 24; n++) begin
      tb_result_t r;
      tb_top.u_tests.request(core, ReqReadShared,
                             line_addr_t'(30'h0070_0000 + core * 30'h0001_0000) + line_addr_t'(n),
                             r);
      tb_check(r.done && r.got_data && !r.poison, $sformatf(
               "%s: read %0d of core %0d failed", tag, n, core));
      filled[core]++;
    end
  endtask

  // meet_wb_no_tracker: a WriteBack and an Evict that find no tracker free while the retry queue
  // holds ports. Neither is answered Retry, and the one tracker that frees goes to them ahead of
  // every grant.
  task automatic test_wb_no_tracker();
    string tag = "meet_wb_no_tracker";
    line_addr_t forwarded = tb_top.u_tests.fresh_line();
    line_addr_t dirty = tb_top.u_tests.fresh_line();
    line_addr_t clean = tb_top.u_tests.fresh_line();
    tb_result_t r_dma;
    tb_result_t r_wb;
    tb_result_t r_ev;
    tb_result_t r;
    int unsigned filled_total;
    int unsigned stable;
    int unsigned mark;
    longint unsigned t0;
    longint unsigned t_release;
    longint unsigned t_writego;
    longint unsigned t_comp;
    longint unsigned t_grant;
    line_data_t wb_data;

    tb_info({tag, ": core 0 holds three lines, its snoops stall, SNP_TIMEOUT off"});
    tb_top.u_apb.write(RegSnpTimeout, 32'h0);
    tb_top.core_store(0, forwarded, r);
    tb_top.core_store(0, dirty, r);
    tb_top.core_load(0, clean, r);
    tb_top.u_tests.expect_state(tag, 0, dirty, StateM);
    tb_top.u_tests.expect_state(tag, 0, clean, StateE);
    wb_data = tb_ref_pkg::latest(dirty);
    tb_top.core_snoop_knobs(0, 1, 0, 0);
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    t0 = cycle;

    // Take one tracker that frees only when core 0 answers its snoop
    mark = tb_top.u_tests.snoop_mark();
    r_dma.done = 0;
    fork
      tb_top.u_tests.request(PortDma, ReqReadOnce, forwarded, r_dma);
    join_none
    tb_top.u_tests.wait_snoop(mark, 0, forwarded, SnpOnce, 2000);

    // Take every other port tracker with reads whose CompAcks are held
    tb_info($sformatf(
            "%s: cores 1 to 3 take the other %0d port trackers and hold their CompAcks",
            tag,
            PortTrackers - 1
            ));
    foreach (filled[c]) filled[c] = 0;
    fills_done = 0;
    for (int c = 1; c < NumCores; c++) tb_top.core_response_hold(c, 1);
    fork
      begin
        for (int c = 1; c < NumCores; c++) begin
          automatic int unsigned core = c;
          fork
            fill_reads(tag, core);
          join_none
        end
        wait fork;
        fills_done = 1;
      end
    join_none

    // Wait until the fills stop at the tracker limit and a Retry waits for its grant
    stable = 0;
    filled_total = 0;
    for (int i = 0; i < 20000 && stable < 400; i++) begin
      int unsigned now = filled[1] + filled[2] + filled[3];
      if (now == filled_total && tb_top.retries_total > tb_top.grants_total) stable++;
      else stable = 0;
      filled_total = now;
      @(posedge tb_top.clk);
    end
    tb_info($sformatf(
            "%s: %0d reads hold trackers (%0d, %0d, %0d), %0d Retry and %0d CreditGrant so far",
            tag,
            filled_total,
            filled[1],
            filled[2],
            filled[3],
            tb_top.retries_total,
            tb_top.grants_total
            ));
    tb_check(tb_top.retries_total > tb_top.grants_total, {
             tag, ": no retried request waits for its grant (set-up)"});
    tb_check(filled_total == PortTrackers - 1, $sformatf(
             "%s: %0d reads were given trackers beside the DMA's, expected %0d",
             tag,
             filled_total,
             PortTrackers - 1
             ));

    // Send the WriteBack and, behind it on the same port, the Evict
    tb_info({tag, ": core 0 sends a WriteBack and an Evict with every port tracker busy"});
    r_wb.done = 0;
    r_ev.done = 0;
    fork
      tb_top.core_evict(0, dirty, r_wb);
      begin
        tb_top.wait_cycles(2);
        tb_top.core_evict(0, clean, r_ev);
      end
    join_none
    tb_top.wait_cycles(300);
    tb_check(!r_wb.done && !r_ev.done, {
             tag, ": the WriteBack or the Evict completed while no tracker was free"});
    tb_check(first_hrsp(0, HrspWriteGo, t0) == 0 && first_hrsp(0, HrspComp, t0) == 0, {
             tag, ": core 0 got an answer while no tracker was free"});

    // Free the DMA's tracker, the only one that can free now
    tb_info({tag, ": core 0 answers its snoop, which frees one tracker"});
    t_release = cycle;
    tb_top.core_snoop_knobs(0, 0, 0, 0);
    wait_result({tag, ": ReadOnce"}, r_dma, 2000);
    wait_result({tag, ": WriteBack"}, r_wb, 3000);
    wait_result({tag, ": Evict"}, r_ev, 3000);
    for (int i = 0; i < 3000 && first_grant(t_release) == 0; i++) @(posedge tb_top.clk);
    t_writego = first_hrsp(0, HrspWriteGo, t_release);
    t_comp = first_hrsp(0, HrspComp, t_release);
    t_grant = first_grant(t_release);
    tb_info($sformatf(
            "%s: release at %0d, WriteGo at %0d, Evict Comp at %0d, first CreditGrant at %0d",
            tag,
            t_release,
            t_writego,
            t_comp,
            t_grant
            ));
    tb_check(r_dma.done && r_dma.got_data && !r_dma.poison, {tag, ": the DMA's ReadOnce failed"});
    tb_check(r_wb.got_writego && !r_wb.err, {tag, ": the WriteBack got no WriteGo"});
    tb_check(r_ev.got_comp && !r_ev.err && r_ev.state == StateI, {
             tag, ": the Evict did not get Comp with I"});
    foreach (tb_top.grant_log[i]) begin
      tb_check(!(tb_top.grant_log[i].port == 0 && tb_top.grant_log[i].t >= t0), $sformatf(
               "%s: core 0 got %s at %0d, a WriteBack or Evict is never retried",
               tag,
               (tb_top.grant_log[i].msg.op == HrspRetry) ? "Retry" : "CreditGrant",
               tb_top.grant_log[i].t
               ));
    end
    tb_check(t_grant != 0, {tag, ": no CreditGrant after the Evict's tracker retired"});
    tb_check(t_writego != 0 && (t_grant == 0 || t_writego < t_grant), {
             tag, ": a CreditGrant went out before the WriteBack's WriteGo"});
    tb_check(t_comp != 0 && (t_grant == 0 || t_comp <= t_grant), {
             tag, ": a CreditGrant went out before the Evict's Comp"});

    // Release the CompAcks, so that the retried reads get their grants
    tb_info({tag, ": the CompAcks go, and the retried reads are granted"});
    for (int c = 1; c < NumCores; c++) tb_top.core_response_hold(c, 0);
    for (int i = 0; i < 40000 && !fills_done; i++) @(posedge tb_top.clk);
    tb_check(fills_done, {tag, ": the retried reads did not complete"});
    tb_top.quiesce(20000);
    tb_check(tb_top.retries_total == tb_top.grants_total, $sformatf(
             "%s: %0d Retry but %0d CreditGrant", tag, tb_top.retries_total, tb_top.grants_total));
    tb_check(tb_top.u_mem.peek(dirty) == wb_data, {tag, ": the WriteBack's data is not in memory"});
    tb_top.log_enable = 0;
    tb_top.u_apb.write(RegSnpTimeout, 32'h1000);
    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // meet_two_overflows: minor counters of two pages overflow at once. One page is re-encrypted
  // at a time, so the second page's sequence reads nothing until the first page's overflowing
  // write has its write response.
  task automatic test_two_overflows();
    string tag = "meet_two_overflows";
    line_addr_t x[2];
    page_addr_t page[2];
    major_t major[2];
    longint unsigned t_read[2];
    longint unsigned t_bresp[2];
    int unsigned reads[2];
    int unsigned others[$] = '{0, 12, 31, 47, 63};
    tb_result_t res[2];
    int unsigned pages0;
    longint unsigned t0;
    x[0] = tb_top.u_mp_tests.page_line(RegionInt, 70, 5);
    x[1] = tb_top.u_mp_tests.page_line(RegionEnc, 71, 9);
    foreach (x[k]) page[k] = line_page(x[k]);

    tb_top.u_mp_tests.mp_start(6'd21);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);
    tb_info($sformatf(
            "%s: five lines written on pages %h and %h, one line of each driven to minor 127",
            tag,
            page[0],
            page[1]
            ));
    foreach (others[i]) begin
      tb_top.u_mp_tests.write_line(i % NumCores, tb_top.u_mp_tests.page_line(
                                   RegionInt, 70, others[i]));
      tb_top.u_mp_tests.write_line((i + 1) % NumCores, tb_top.u_mp_tests.page_line(
                                   RegionEnc, 71, others[i]));
    end
    fork
      tb_top.u_reenc_tests.drive_minor(PortDma, x[0], MinorMax);
      tb_top.u_reenc_tests.drive_minor(PortDebug, x[1], MinorMax);
    join
    tb_top.u_mp_tests.settle(5000);
    foreach (x[k]) begin
      major[k] = tb_ref_pkg::mp_page_major(page[k]);
      tb_check(tb_ref_pkg::mp_minor(x[k]) == MinorMax, $sformatf(
               "%s: line %h at minor %0d (set-up)", tag, x[k], tb_ref_pkg::mp_minor(x[k])));
    end
    pages0 = tb_ref_pkg::reenc_pages_done;

    // Overflow both pages together
    tb_info({tag, ": the DMA and debug ports write both lines at minor 127 together"});
    ar_log.delete();
    b_log.delete();
    aw_addr.delete();
    watch_axi = 1;
    t0 = cycle;
    fork
      tb_top.u_tests.write_unique(PortDma, x[0], '1, random_line(), res[0]);
      tb_top.u_tests.write_unique(PortDebug, x[1], '1, random_line(), res[1]);
    join
    foreach (x[k])
      tb_top.u_mp_tests.expect_result($sformatf("%s: overflowing WriteUnique of %h", tag, x[k]),
                                      res[k], 0, 1, StateI);
    tb_top.u_mp_tests.settle(10000);
    watch_axi = 0;

    // Each page's window runs from its sequence's first read to its overflowing write's response
    tb_check(tb_ref_pkg::reenc_pages_done == pages0 + 2, $sformatf(
             "%s: %0d page re-encryptions, expected 2", tag, tb_ref_pkg::reenc_pages_done - pages0
             ));
    foreach (x[k]) begin
      t_read[k]  = 0;
      t_bresp[k] = 0;
      reads[k]   = 0;
      foreach (ar_log[i]) begin
        if (line_page(ar_log[i].line) != page[k] || ar_log[i].line == x[k]) continue;
        if (t_read[k] == 0) t_read[k] = ar_log[i].t;
        reads[k]++;
      end
      foreach (b_log[i]) if (b_log[i].line == x[k]) t_bresp[k] = b_log[i].t;
      tb_info($sformatf(
              "%s: page %h: %0d sequence reads from cycle %0d, overflowing write answered at %0d",
              tag,
              page[k],
              reads[k],
              t_read[k],
              t_bresp[k]
              ));
      tb_check(reads[k] == others.size(), $sformatf(
               "%s: page %h: %0d reads of its other lines, expected %0d",
               tag,
               page[k],
               reads[k],
               others.size()
               ));
      tb_check(t_bresp[k] != 0, $sformatf(
               "%s: no write response for the overflowing line %h", tag, x[k]));
      tb_check(tb_ref_pkg::mp_page_major(page[k]) == major[k] + 1, $sformatf(
               "%s: page %h has major %0d in the model, expected %0d",
               tag,
               page[k],
               tb_ref_pkg::mp_page_major(
                   page[k]
               ),
               major[k] + 1
               ));
    end
    if (t_read[0] != 0 && t_read[1] != 0 && t_bresp[0] != 0 && t_bresp[1] != 0) begin
      tb_check(t_bresp[0] < t_read[1] || t_bresp[1] < t_read[0], $sformatf(
               "%s: the two pages were re-encrypted at once (%0d to %0d and %0d to %0d)",
               tag,
               t_read[0],
               t_bresp[0],
               t_read[1],
               t_bresp[1]
               ));
    end

    // Read every written line back, then the counters in DRAM
    tb_info({tag, ": every written line of both pages reads back"});
    foreach (x[k]) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        line_addr_t l = {page[k], page_line_t'(i)};
        tb_result_t rr;
        if (!(i inside {others}) && l != x[k]) continue;
        tb_top.u_tests.request(PortDma, ReqReadOnce, l, rr);
        tb_top.u_mp_tests.expect_result($sformatf("%s: ReadOnce of %h", tag, l), rr, 1, 0, StateI);
      end
    end
    tb_top.u_mp_tests.settle(5000);
    tb_top.mp_md_clean_inv();
    foreach (x[k]) tb_top.u_reenc_tests.check_page_counters(tag, page[k]);
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // meet_init_clean_overlap: a region initialization and a metadata clean-and-invalidate run at
  // the same time, started in either order
  task automatic test_init_clean_overlap();
    string tag = "meet_init_clean_overlap";
    line_addr_t far_lines[$];
    line_addr_t int_lines[$];
    line_addr_t enc_lines[$];
    tb_result_t r;
    bit overlap;

    tb_top.u_mp_tests.mp_start(6'd33);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mp_tests.init_region(RegionEnc, ModeEncrypt);
    tb_top.u_mp_tests.init_region(RegionFar, ModeIntegrity);

    // Dirty metadata in three regions, and dirty lines of the first region in the cores
    tb_info({tag, ": lines written on twelve pages of three regions"});
    for (int p = 0; p < 12; p++) begin
      int_lines.push_back(tb_top.u_mp_tests.page_line(RegionInt, 200 + p, p));
      enc_lines.push_back(tb_top.u_mp_tests.page_line(RegionEnc, 200 + p, p + 1));
      far_lines.push_back(tb_top.u_mp_tests.page_line(RegionFar, 200 + p, p + 2));
    end
    foreach (int_lines[i]) begin
      tb_top.u_mp_tests.write_line(i % NumCores, int_lines[i]);
      tb_top.u_mp_tests.write_line((i + 1) % NumCores, enc_lines[i]);
      tb_top.u_mp_tests.write_line((i + 2) % NumCores, far_lines[i]);
    end
    for (int c = 0; c < NumCores; c++) begin
      line_addr_t a = tb_top.u_mp_tests.page_line(RegionInt, 220 + c, 3);
      tb_top.core_store(c, a, r);
      tb_check(r.done && !r.poison && !r.err, $sformatf("%s: store of %h failed", tag, a));
      int_lines.push_back(a);
    end
    tb_top.u_mp_tests.settle(5000);

    // Clean-and-invalidate first, then the initialization of the integrity region
    tb_info({tag, ": clean-and-invalidate, then region 6 is initialized while it runs"});
    tb_top.u_apb.write(RegMdCmd, 32'h1);
    init_begin(RegionInt, ModeIntegrity);
    wait_init_and_clean({tag, " (clean first)"}, overlap);
    tb_check(
        overlap, {
        tag, ": no STATUS read saw the initialization and the clean-and-invalidate both running"});
    init_end(RegionInt, ModeIntegrity);
    for (int c = 0; c < NumCores; c++) tb_top.u_tests.expect_state(tag, c, int_lines[12+c], StateI);

    // Initialization of the encrypt-only region first, then a clean-and-invalidate
    tb_info({
            tag,
            ": the cores hold dirty lines of region 5, which is initialized, then a clean-and-invalidate"
            });
    for (int c = 0; c < NumCores; c++) begin
      line_addr_t a = tb_top.u_mp_tests.page_line(RegionEnc, 230 + c, 7);
      tb_top.core_store(c, a, r);
      tb_check(r.done && !r.poison && !r.err, $sformatf("%s: store of %h failed", tag, a));
      enc_lines.push_back(a);
    end
    for (int p = 0; p < 6; p++)
      tb_top.u_mp_tests.write_line(p % NumCores, tb_top.u_mp_tests.page_line(RegionFar, 240 + p, p
                                   ));
    tb_top.u_mp_tests.settle(5000);
    init_begin(RegionEnc, ModeEncrypt);
    tb_top.wait_cycles(10);
    tb_top.u_apb.write(RegMdCmd, 32'h1);
    wait_init_and_clean({tag, " (initialization first)"}, overlap);
    tb_check(
        overlap, {
        tag, ": no STATUS read saw the initialization and the clean-and-invalidate both running"});
    init_end(RegionEnc, ModeEncrypt);

    // Initialized lines read zeros, the third region keeps its data
    tb_info({tag, ": the initialized regions read zeros, region 13 its data"});
    foreach (int_lines[i]) begin
      tb_top.u_tests.request(PortDma, ReqReadOnce, int_lines[i], r);
      tb_top.u_mp_tests.expect_result($sformatf("%s: ReadOnce of %h", tag, int_lines[i]), r, 1, 0,
                                      StateI);
      tb_check(r.data == '0, $sformatf("%s: %h does not read as zeros", tag, int_lines[i]));
    end
    foreach (enc_lines[i]) begin
      tb_top.u_tests.request(PortDebug, ReqReadOnce, enc_lines[i], r);
      tb_top.u_mp_tests.expect_result($sformatf("%s: ReadOnce of %h", tag, enc_lines[i]), r, 1, 0,
                                      StateI);
      tb_check(r.data == '0, $sformatf("%s: %h does not read as zeros", tag, enc_lines[i]));
    end
    foreach (far_lines[i]) begin
      tb_top.u_tests.request(i % NumCores, ReqReadShared, far_lines[i], r);
      tb_top.u_mp_tests.expect_result($sformatf("%s: ReadShared of %h", tag, far_lines[i]), r, 1, 0,
                                      StateE);
    end

    // Write the initialized regions again, then check DRAM and the tree
    foreach (int_lines[i]) tb_top.u_mp_tests.write_line(i % NumCores, int_lines[i]);
    foreach (enc_lines[i]) tb_top.u_mp_tests.write_line((i + 1) % NumCores, enc_lines[i]);
    tb_top.u_mp_tests.finish_mp();
  endtask

  // A read of line A that waits for core 1's stalled snoop, ordered before region 7 becomes
  // initializing, and the START of that initialization
  tb_result_t held_read;
  line_data_t held_data;
  longint unsigned held_start;

  task automatic init_behind_read(input string tag, input line_addr_t a, input line_addr_t b);
    tb_result_t  r;
    int unsigned mark;
    tb_info({tag, ": core 1 holds A dirty and stalls its snoops, core 3 holds B"});
    tb_top.core_store(1, a, r);
    tb_top.core_load(3, b, r);
    held_data = tb_ref_pkg::latest(a);
    tb_top.core_snoop_knobs(1, 1, 0, 0);
    mark = tb_top.u_tests.snoop_mark();
    held_read.done = 0;
    fork
      tb_top.u_tests.request(2, ReqReadShared, a, held_read);
    join_none
    tb_top.u_tests.wait_snoop(mark, 1, a, SnpShared, 2000);
    tb_info({tag, ": the SnpShared of A waits in core 1, and region 7 is initialized"});
    held_start = cycle;
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(ModePlain), 2'b00, 6'(RegionPlain)});
  endtask

  // Let core 1 answer, then wait for the end of the initialization
  task automatic release_read(input string tag, input line_addr_t lines[$]);
    longint unsigned t_end;
    longint unsigned t_fenced;
    tb_top.core_snoop_knobs(1, 0, 0, 0);
    wait_result({tag, ": ReadShared of A"}, held_read, 2000);
    tb_ref_pkg::mp_initializing[RegionPlain] = 1;
    tb_top.u_fence_tests.watch_init(RegionPlain, '0, held_start, PollLimit, t_end, t_fenced);
    tb_check(t_end != 0, {tag, ": the initialization did not end"});
    tb_info($sformatf("%s: the initialization ended %0d cycles after START", tag, t_end - held_start
            ));
    init_end(RegionPlain, ModePlain);
  endtask

  // meet_init_inflight: a read ordered before its region became initializing is served in the
  // old mode, and the initialization waits for it
  task automatic test_init_inflight();
    string tag = "meet_init_inflight";
    line_addr_t a = region_set_line(RegionPlain, sf_set_t'(12'h3A4), 5);
    line_addr_t b = region_set_line(RegionPlain, sf_set_t'(12'h3A8), 6);
    line_addr_t lines[$];
    tb_result_t r;
    logic [31:0] data;
    int unsigned mark;
    int unsigned purge_early = 0;
    lines = '{a, b};
    mark  = tb_top.u_tests.snoop_mark();
    init_behind_read(tag, a, b);

    // Hold the read for 400 cycles, while the initialization must wait
    for (int i = 0; i < 8; i++) begin
      tb_top.wait_cycles(50);
      tb_top.u_apb.read(RegStatus, data);
      tb_check(data[StatusInitBusy], {tag, ": INIT_BUSY cleared while a read of the region was open"
               });
      tb_top.u_apb.read(RegRegionInitLo, data);
      tb_check(data[RegionPlain], $sformatf(
               "%s: REGION_INIT_LO reads %h, region 7 is not initializing", tag, data));
    end
    tb_check(!held_read.done, {tag, ": the read of A completed while core 1 stalled its snoop"});
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (tb_top.snoop_log[i].op == SnpCleanInvalid && line_region(
              tb_top.snoop_log[i].addr
          ) == RegionPlain)
        purge_early++;
    end
    tb_check(purge_early == 0, $sformatf(
             "%s: %0d purge snoops sent while a transaction of the region was in flight",
             tag,
             purge_early
             ));

    // Let core 1 answer: the read gets the dirty data, then the initialization ends
    tb_info({tag, ": core 1 answers, the read completes and the initialization goes on"});
    release_read(tag, lines);
    tb_check(held_read.got_data && !held_read.poison && !held_read.err && held_read.state == StateS,
             $sformatf(
             "%s: read ordered before the initialization got poison %0d err %0d state %s",
             tag,
             held_read.poison,
             held_read.err,
             state_name(
                 held_read.state
             )
             ));
    tb_check(held_read.data == held_data, {
             tag, ": read ordered before the initialization got wrong data"});
    for (int c = 0; c < NumCores; c++) begin
      foreach (lines[i]) tb_top.u_tests.expect_state(tag, c, lines[i], StateI);
    end

    // Read the region's lines as DRAM holds them, because whether the dirty data that the read
    // forwarded reaches memory once the region is initializing is left open
    foreach (lines[i]) begin
      tb_top.u_tests.request(PortDma, ReqReadOnce, lines[i], r);
      tb_top.u_mp_tests.expect_result($sformatf("%s: ReadOnce of %h", tag, lines[i]), r, 1, 0,
                                      StateI);
    end
    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // meet_init_start_ignored: a START written while an initialization runs, and a START with
  // mode 3, start nothing and leave REGION_INIT as the last initialization started
  task automatic test_init_start_ignored();
    string tag = "meet_init_start_ignored";
    line_addr_t a = region_set_line(RegionPlain, sf_set_t'(12'h3B4), 5);
    line_addr_t b = region_set_line(RegionPlain, sf_set_t'(12'h3B8), 6);
    line_addr_t lines[$];
    logic [31:0] data;
    epoch_t spare_epoch;
    epoch_t epoch;
    lines = '{a, b};
    tb_top.mp_read_epoch(RegionSpare, spare_epoch);
    init_behind_read(tag, a, b);

    // Start region 8 while region 7 waits for the read
    tb_info({tag, ": START of region 8 in integrity mode while region 7 initializes"});
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(ModeIntegrity), 2'b00, 6'(RegionSpare)});
    for (int i = 0; i < 4; i++) begin
      tb_top.wait_cycles(50);
      tb_top.u_apb.read(RegRegionInitLo, data);
      tb_check(data[RegionPlain] && !data[RegionSpare], $sformatf(
               "%s: REGION_INIT_LO reads %h, expected region 7 alone", tag, data));
      tb_top.u_apb.read(RegRegionInit, data);
      tb_check(data[31] && data[5:0] == RegionPlain && data[9:8] == ModePlain, $sformatf(
               "%s: REGION_INIT reads %h while region 7 initializes, expected %h",
               tag,
               data,
               {
                 1'b1, 21'h0, 2'(ModePlain), 2'b00, 6'(RegionPlain)
               }
               ));
    end
    release_read(tag, lines);
    tb_top.mp_read_epoch(RegionSpare, epoch);
    tb_check(epoch == spare_epoch, {
             tag, ": EPOCH_8 changed by a START written while another initialization ran"});
    tb_top.u_apb.read(RegRegionMode0, data);
    tb_check(data[2*RegionSpare+:2] == ModePlain, {
             tag, ": region 8 changed its mode by a START written while another initialization ran"
             });

    // A START with mode 3 once nothing runs
    tb_info({tag, ": START of region 8 with mode 3"});
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'b11, 2'b00, 6'(RegionSpare)});
    tb_top.u_apb.read(RegStatus, data);
    tb_check(!data[StatusInitBusy], {tag, ": a START with mode 3 started an initialization"});
    tb_top.u_apb.read(RegRegionInit, data);
    tb_check(!data[31] && data[5:0] == RegionPlain && data[9:8] == ModePlain, $sformatf(
             "%s: REGION_INIT reads %h after a START with mode 3, expected %h",
             tag,
             data,
             {
               1'b0, 21'h0, 2'(ModePlain), 2'b00, 6'(RegionPlain)
             }
             ));
    tb_top.mp_read_epoch(RegionSpare, epoch);
    tb_check(epoch == spare_epoch, {tag, ": EPOCH_8 changed by a START with mode 3"});
    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // meet_recovery_init_replay: a request suspended by the recovery sequence replays against a
  // region whose initialization started during the sequence, and is refused as in an
  // initializing region
  task automatic test_recovery_init_replay();
    string tag = "meet_recovery_init_replay";
    sf_set_t set = sf_set_t'(12'h360);
    line_addr_t a = region_set_line(RegionPlain, set, 1);
    line_addr_t t = region_set_line(RegionPlain, set, 2);
    line_addr_t lines[$];
    tb_result_t r;
    tb_result_t r_t;
    int unsigned base_done[NumCores];
    int unsigned mark;
    int unsigned flushes;
    logic [31:0] data;
    longint unsigned t_start;
    longint unsigned t_end;
    longint unsigned t_fenced;
    bit ended;
    lines = '{a, t};

    tb_top.u_rcv_tests.begin_test(tag);
    tb_top.core_load(0, a, r);
    tb_top.u_rcv_tests.hold_flush_done(1, 1);

    // Break A's set and let the DMA read T of that set
    tb_info({tag, ": A's entry becomes uncorrectable, and the DMA's ReadOnce T meets it"});
    tb_top.u_rcv_tests.flush_base(base_done);
    mark = tb_top.u_tests.snoop_mark();
    tb_top.u_rcv_tests.break_set(set);
    r_t.done = 0;
    fork
      tb_top.u_tests.request(PortDma, ReqReadOnce, t, r_t);
    join_none

    // Wait for the flush, with core 1 holding its FlushDone
    flushes = 0;
    for (int i = 0; i < 5000 && flushes < NumCores; i++) begin
      flushes = 0;
      for (int k = mark; k < tb_top.snoop_log.size(); k++)
      if (tb_top.snoop_log[k].op == SnpFlushAll) flushes++;
      @(posedge tb_top.clk);
    end
    tb_check(flushes == NumCores, $sformatf(
             "%s: %0d SnpFlushAll sent, expected %0d", tag, flushes, NumCores));
    tb_top.wait_cycles(50);
    tb_check(!r_t.done, {tag, ": ReadOnce T completed during the sequence"});

    // Start the initialization of T's region while the sequence waits for core 1
    tb_info({tag, ": region 7 is initialized while the sequence waits for core 1's FlushDone"});
    tb_ref_pkg::mp_initializing[RegionPlain] = 1;
    t_start = cycle;
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(ModePlain), 2'b00, 6'(RegionPlain)});
    tb_top.wait_cycles(100);
    tb_top.u_apb.read(RegRegionInitLo, data);
    tb_check(data[RegionPlain], {tag, ": region 7 does not read as initializing"});
    tb_check(!r_t.done, {tag, ": ReadOnce T completed during the sequence"});

    // End the sequence: T replays against the initializing region
    tb_top.u_rcv_tests.hold_flush_done(1, 0);
    tb_top.u_rcv_tests.wait_end(tag, base_done, 20000, ended);
    wait_result({tag, ": ReadOnce T"}, r_t, 5000);
    tb_check(r_t.got_data && r_t.poison && r_t.state == StateI && !r_t.err, $sformatf(
             "%s: replayed ReadOnce T got data %0d poison %0d err %0d, expected poisoned CompData",
             tag,
             r_t.got_data,
             r_t.poison,
             r_t.err
             ));
    tb_top.u_fence_tests.watch_init(RegionPlain, '0, t_start, PollLimit, t_end, t_fenced);
    tb_check(t_end != 0, {tag, ": the initialization did not end after the sequence"});
    init_end(RegionPlain, ModePlain);

    // The region serves again, and the records hold the entry's record alone
    foreach (lines[i]) begin
      tb_top.u_tests.request(PortDma, ReqReadOnce, lines[i], r);
      tb_top.u_mp_tests.expect_result($sformatf("%s: ReadOnce of %h", tag, lines[i]), r, 1, 0,
                                      StateI);
    end
    tb_top.u_rcv_tests.check_recovery_count(tag);
    tb_top.u_rcv_tests.expect_sf_record(tag, set, tb_top.agent_keyid(PortDma), port_idx_t'(PortDma),
                                        1);
    tb_top.u_rcv_tests.finish_traffic();
  endtask

  // WriteUniques of the DMA port that meet a lockdown of their region
  localparam int unsigned LockWrites = 48;
  localparam int unsigned LockChains = 12;
  tb_result_t  lock_res  [LockWrites];
  line_addr_t  lock_line [LockWrites];
  int unsigned lock_done;

  task automatic lock_chain(input int unsigned first);
    for (int unsigned i = first; i < LockWrites; i += LockChains) begin
      tb_result_t r;
      tb_top.u_tests.write_unique(PortDma, lock_line[i], '1, random_line(), r);
      lock_res[i] = r;
      lock_done++;
    end
  endtask

  // meet_lock_wu_inflight: WriteUniques in flight when a tree MAC failure locks their region.
  // Each either completes without err with its data in memory, or gets Comp with err and
  // writes nothing, and every one sent once REGION_LOCK shows the lock is refused.
  task automatic test_lock_wu_inflight();
    string tag = "meet_lock_wu_inflight";
    line_addr_t b = tb_top.u_mp_tests.page_line(RegionInt, 300, 4);
    int unsigned writes[LockWrites];
    tb_result_t r_b;
    logic [31:0] data;
    longint unsigned t_lock = 0;
    int unsigned served = 0;
    int unsigned failed = 0;
    int unsigned late = 0;
    bit burst_done = 0;

    tb_top.u_mp_tests.mp_start(6'd41);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_info(
        $sformatf(
        "%s: line %h and %0d lines on 12 other pages of region 6 written once", tag, b, LockWrites
        ));
    foreach (lock_line[i])
      lock_line[i] = tb_top.u_mp_tests.page_line(RegionInt, 310 + i / 4, (i % 4) * 9);
    tb_top.u_mp_tests.write_line(0, b);
    foreach (lock_line[i]) tb_top.u_mp_tests.write_line(i % NumCores, lock_line[i]);
    tb_top.u_mp_tests.settle(5000);
    tb_top.mp_md_clean_inv();

    // Change the leaf counter line of b's page in DRAM
    tb_info({tag, ": b's minor counter changed in DRAM, then a WriteUnique burst meets its read"});
    tb_top.u_mem.flip_minor(b, 1);
    tb_ref_pkg::poison_required[b] = 1;
    foreach (lock_line[i]) begin
      tb_ref_pkg::poison_allowed[lock_line[i]] = 1;
      writes[i] = tb_top.u_mp_tests.wr_count(lock_line[i]);
    end
    tb_top.agent_limits(PortDma, 16, 0);

    // Send the burst, read b once the first WriteUniques have completed, and poll REGION_LOCK
    lock_done = 0;
    b_log.delete();
    aw_addr.delete();
    watch_axi = 1;
    fork
      begin
        for (int k = 0; k < LockChains; k++) begin
          automatic int unsigned first = k;
          fork
            lock_chain(first);
          join_none
        end
        wait fork;
        burst_done = 1;
      end
      begin
        for (int i = 0; i < 20000 && lock_done < LockChains / 2; i++) @(posedge tb_top.clk);
        tb_top.u_tests.request(1, ReqReadShared, b, r_b);
      end
      while (t_lock == 0 && !burst_done) begin
        tb_top.u_apb.read(RegRegionLockLo, data);
        if (data[RegionInt]) t_lock = cycle;
      end
    join
    tb_top.u_mp_tests.expect_poison({tag, ": read of b with its leaf changed"}, r_b);
    tb_check(t_lock != 0, {tag, ": REGION_LOCK did not show region 6 locked during the burst"});
    tb_top.u_mp_tests.settle(10000);
    watch_axi = 0;

    // Each WriteUnique completed with its data in memory, or failed and wrote nothing
    foreach (lock_line[i]) begin
      int unsigned now = tb_top.u_mp_tests.wr_count(lock_line[i]);
      tb_result_t  r = lock_res[i];
      tb_check(r.done && r.got_comp && !r.got_data, $sformatf(
               "%s: WriteUnique %0d of %h did not complete with Comp", tag, i, lock_line[i]));
      if (r.err) begin
        failed++;
        if (now != writes[i]) begin
          longint unsigned t_bresp = 0;
          foreach (b_log[k]) if (b_log[k].line == lock_line[i]) t_bresp = b_log[k].t;
          tb_error($sformatf(
                   "%s: WriteUnique %0d of %h (sent at %0d) got Comp with err at %0d, but memory took its write (response at %0d)",
                   tag,
                   i,
                   lock_line[i],
                   r.t_issue,
                   r.t_done,
                   t_bresp
                   ));
        end
      end else begin
        served++;
        tb_check(r.got_writego && now == writes[i] + 1, $sformatf(
                 "%s: WriteUnique %0d of %h got Comp without err, WriteGo %0d, %0d memory writes",
                 tag,
                 i,
                 lock_line[i],
                 r.got_writego,
                 now - writes[i]
                 ));
      end
      if (t_lock != 0 && r.t_issue > t_lock) begin
        late++;
        tb_check(r.err && !r.got_writego, $sformatf(
                 "%s: WriteUnique %0d of %h sent after REGION_LOCK showed the lock got err %0d WriteGo %0d",
                 tag,
                 i,
                 lock_line[i],
                 r.err,
                 r.got_writego
                 ));
      end
    end
    tb_info($sformatf(
            "%s: %0d WriteUniques served, %0d failed, %0d sent after the lock showed at %0d (read of b sent at %0d, poisoned at %0d)",
            tag,
            served,
            failed,
            late,
            t_lock,
            r_b.t_issue,
            r_b.t_done
            ));
    tb_check(served != 0 && failed != 0 && late != 0, {
             tag, ": the burst did not straddle the lockdown (set-up)"});

    // Lock the region in the model, then initialize it again
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, tb_top.u_mp_tests.tree_first_line(b, 0), '0, '0);
    tb_ref_pkg::mp_locked[RegionInt] = 1;
    tb_top.mp_check_locks();
    tb_ref_pkg::poison_required.delete(b);
    foreach (lock_line[i]) tb_ref_pkg::poison_allowed.delete(lock_line[i]);
    tb_top.agent_limits(PortDma, 8, 0);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mp_tests.finish_mp();
  endtask

  // Reads of four lines of one page by the four cores in one go, and how often the page's
  // leaf counter line was read from DRAM meanwhile
  task automatic page_reads(input string tag, input line_addr_t lines[$], input axi_addr_t leaf,
                            output tb_result_t res[NumCores], output int unsigned leaf_reads);
    md_reads.delete();
    watch_axi = 1;
    for (int c = 0; c < NumCores; c++) begin
      automatic int unsigned core = c;
      fork
        tb_top.u_tests.request(core, ReqReadShared, lines[core], res[core]);
      join_none
    end
    wait fork;
    tb_top.u_mp_tests.settle(5000);
    watch_axi  = 0;
    leaf_reads = 0;
    foreach (md_reads[i]) if (md_reads[i] == leaf) leaf_reads++;
    tb_info($sformatf(
            "%s: %0d metadata reads, %0d of them of the leaf counter line",
            tag,
            md_reads.size(),
            leaf_reads
            ));
  endtask

  // meet_leaf_shared: four reads that need one leaf counter line missing from the metadata cache
  // share one fetch and its check, and all fail when the line fails its MAC
  task automatic test_leaf_shared();
    string tag = "meet_leaf_shared";
    line_addr_t lines[$];
    page_addr_t page;
    axi_addr_t leaf;
    tb_result_t res[NumCores];
    int unsigned leaf_reads;
    for (int c = 0; c < NumCores; c++)
      lines.push_back(tb_top.u_mp_tests.page_line(RegionInt, 400, 1 + 16 * c));
    page = line_page(lines[0]);
    tb_top.u_mp_tests.mp_start(6'd45);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    leaf = md_axi_addr(tb_ref_pkg::md_base, md_leaf_line(page));
    foreach (lines[i]) tb_top.u_mp_tests.write_line(i, lines[i]);
    tb_top.u_mp_tests.settle(5000);
    tb_top.mp_md_clean_inv();

    // Four reads of the page with its leaf in DRAM
    tb_info($sformatf("%s: the four cores read four lines of page %h together", tag, page));
    page_reads(tag, lines, leaf, res, leaf_reads);
    foreach (res[c])
      tb_top.u_mp_tests.expect_result($sformatf("%s: ReadShared of %h", tag, lines[c]), res[c], 1,
                                      0, StateE);
    tb_check(leaf_reads == 1, $sformatf(
             "%s: the leaf counter line was read %0d times for four reads", tag, leaf_reads));

    // The same reads with the leaf changed in DRAM
    tb_info({tag, ": the leaf's first minor counter is changed in DRAM, and the reads run again"});
    tb_top.flush_all();
    tb_top.u_mp_tests.settle(5000);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.flip_minor(lines[0], 1);
    foreach (lines[i]) tb_ref_pkg::poison_required[lines[i]] = 1;
    page_reads(tag, lines, leaf, res, leaf_reads);
    foreach (res[c]) begin
      tb_top.u_mp_tests.expect_poison($sformatf("%s: ReadShared of %h", tag, lines[c]), res[c]);
      tb_check(res[c].got_data && res[c].poison && res[c].state == StateI, $sformatf(
               "%s: ReadShared of %h: data %0d poison %0d state %s, expected poisoned CompData",
               tag,
               lines[c],
               res[c].got_data,
               res[c].poison,
               state_name(
                   res[c].state
               )
               ));
    end
    tb_check(leaf_reads == 1, $sformatf(
             "%s: the failing leaf counter line was read %0d times for four reads", tag, leaf_reads
             ));
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, tb_top.u_mp_tests.tree_first_line(lines[0], 0),
                                       '0, '0);
    tb_ref_pkg::mp_locked[RegionInt] = 1;
    tb_top.mp_check_locks();
    foreach (lines[i]) tb_ref_pkg::poison_required.delete(lines[i]);
    tb_top.u_mp_tests.init_region(RegionInt, ModeIntegrity);
    tb_top.u_mp_tests.finish_mp();
  endtask

  // Run under the plain test module's dispatch, which learns these names at the start
  initial begin
    foreach (known[i]) tb_top.u_tests.known.push_back(known[i]);
    wait (tb_top.u_tests.started);
    if (has(tb_top.u_tests.selected)) begin
      case (tb_top.u_tests.selected)
        "meet_wb_no_tracker": test_wb_no_tracker();
        "meet_two_overflows": test_two_overflows();
        "meet_init_clean_overlap": test_init_clean_overlap();
        "meet_init_inflight": test_init_inflight();
        "meet_init_start_ignored": test_init_start_ignored();
        "meet_recovery_init_replay": test_recovery_init_replay();
        "meet_lock_wu_inflight": test_lock_wu_inflight();
        "meet_leaf_shared": test_leaf_shared();
        default: ;
      endcase
      tb_top.u_tests.finished = 1;
    end
  end

endmodule
