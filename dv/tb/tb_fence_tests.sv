// Fenced core and late answer test sequences

module tb_fence_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned Timeout = 256;
  localparam int unsigned FenceMargin = 200;
  localparam int unsigned PollSlack = 8;
  localparam region_t RegionBase = 6'd10;
  localparam region_t RegionInit = 6'd9;
  localparam region_t RegionTable = 6'd3;
  localparam region_t RegionPurge = 6'd4;
  localparam region_t RegionVictim = 6'd13;
  localparam region_t RegionFill = 6'd14;

  localparam logic [ApbAddrW-1:0] RegFenced = 12'h03C;

  // Tests of this module
  string known[$] = '{
      "fence_init_silent_core",
      "fence_table_full_victim",
      "fence_late_wrapped",
      "fence_order",
      "fence_shared_entry"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  int unsigned fresh_count;

  // Plaintext lines of region 0, spread over sets
  function automatic line_addr_t fresh_line();
    fresh_count++;
    return line_addr_t'(30'h00D0_0000) + line_addr_t'(fresh_count * 41);
  endfunction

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

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  // Snoops to a core, or to a core for one line, sent after a cycle
  function automatic int unsigned snoops_after(longint unsigned t, int unsigned core);
    int unsigned n = 0;
    foreach (tb_top.snoop_log[i])
    if (tb_top.snoop_log[i].t > t && tb_top.snoop_log[i].core == core) n++;
    return n;
  endfunction

  function automatic int unsigned line_snoops_after(longint unsigned t, int unsigned core,
                                                    line_addr_t addr);
    int unsigned n = 0;
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].t > t && tb_top.snoop_log[i].core == core &&
          tb_top.snoop_log[i].addr == addr)
        n++;
    end
    return n;
  endfunction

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

  function automatic void expect_data(string name, tb_result_t r);
    tb_check(r.done && r.got_data && !r.poison && !r.err, $sformatf(
             "%s: expected data, done %0d data %0d poison %0d err %0d",
             name,
             r.done,
             r.got_data,
             r.poison,
             r.err
             ));
  endfunction

  task automatic set_timeout(input int unsigned cycles);
    tb_top.u_apb.write(RegSnpTimeout, cycles);
    tb_top.u_apb.write(RegIrqEnable, 32'hFFFE);
  endtask

  function automatic void stall_snoops(int unsigned c, bit on);
    tb_top.core_snoop_knobs(c, on, 0, 0);
  endfunction

  // A core holds lines of a region in several sets, every second one dirty
  task automatic hold_region_lines(input int unsigned c, input region_t region,
                                   input int unsigned count, output line_addr_t lines[$]);
    lines.delete();
    for (int unsigned i = 0; i < count; i++) begin
      tb_result_t r;
      line_addr_t a = region_set_line(region, sf_set_t'(12'h300 + 5 * i), 1);
      if (i % 2 == 0) store(c, a, r);
      else load(c, a, r);
      tb_check(r.done && !r.poison && !r.err, $sformatf(
               "set-up: core %0d could not take line %h", c, a));
      lines.push_back(a);
    end
    tb_info($sformatf("core %0d holds %0d lines of region %0d, half of them dirty", c, count, region
            ));
  endtask

  // Region initialization started here and followed by polling, so that the wait can be bounded
  task automatic init_start(input region_t r);
    tb_ref_pkg::mp_initializing[r] = 1;
    tb_top.u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(ModePlain), 2'b00, 6'(r)});
  endtask

  // Poll REGION_INIT and FENCED until the initialization ends or a limit passes. The end and
  // the first read of FENCED that holds every bit of the mask are returned as cycles, 0 for
  // never.
  task automatic watch_init(input region_t r, input logic [3:0] mask, input longint unsigned t0,
                            input int unsigned limit, output longint unsigned t_end,
                            output longint unsigned t_fenced);
    logic [31:0] data;
    t_end = 0;
    t_fenced = 0;
    while (cycle - t0 < limit) begin
      if (t_fenced == 0) begin
        tb_top.u_apb.read(RegFenced, data);
        if ((data[3:0] & mask) == mask) t_fenced = cycle;
      end
      tb_top.u_apb.read(RegRegionInit, data);
      if (!data[31]) begin
        t_end = cycle;
        break;
      end
    end
    if (t_fenced == 0 && mask != '0) begin
      tb_top.u_apb.read(RegFenced, data);
      if ((data[3:0] & mask) == mask) t_fenced = cycle;
    end
  endtask

  // The model's side of an initialization that has ended: new epoch, and the region's lines
  // read what DRAM holds
  task automatic init_done(input region_t r, input line_addr_t lines[$]);
    epoch_t epoch;
    tb_ref_pkg::mp_region_done(r, ModePlain);
    foreach (lines[i]) tb_ref_pkg::rebase(lines[i], tb_top.u_mem.peek(lines[i]));
    tb_top.mp_read_epoch(r, epoch);
    tb_check(epoch == tb_ref_pkg::mp_epoch[r], $sformatf(
             "EPOCH_%0d reads %0d after the initialization, expected %0d",
             r,
             epoch,
             tb_ref_pkg::mp_epoch[r]
             ));
  endtask

  // Poll FENCED until it holds every bit of a mask
  task automatic poll_fenced(input logic [3:0] mask, input int unsigned limit,
                             output longint unsigned t);
    logic [31:0] data;
    longint unsigned t0 = cycle;
    t = 0;
    while (cycle - t0 < limit) begin
      tb_top.u_apb.read(RegFenced, data);
      if ((data[3:0] & mask) == mask) begin
        t = cycle;
        return;
      end
    end
  endtask

  // A core that should be fenced is not: nothing after this can be judged, so the test ends
  task automatic stop_unless_fenced(input string name, input int unsigned core,
                                    input longint unsigned t);
    if (t != 0) return;
    tb_error($sformatf("%s: core %0d is not fenced (FENCED bit %0d never read 1)", name, core, core
             ));
    tb_top.finish_test();
  endtask

  // The core's bit in FENCED reads 1 and the model treats it as fenced
  task automatic note_fenced(input string name, input int unsigned core,
                             input logic [3:0] expected);
    logic [31:0] data;
    tb_top.u_apb.read(RegFenced, data);
    tb_check(data[3:0] == expected, $sformatf(
             "%s: FENCED reads %h, expected %h", name, data[3:0], expected));
    tb_ref_pkg::core_fenced[core] = 1;
    tb_ref_pkg::expect_record(ErrSnpTimeout, '0, '0, port_idx_t'(core));
  endtask

  // Take the snoop timeout records of back-invalidations of the given lines, which a test cannot
  // predict one by one, into the model; return how many there are
  task automatic take_line_records(input string name, input line_addr_t lines[$],
                                   output int unsigned found);
    found = 0;
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      line_addr_t addr;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0] || info[7:4] != ErrSnpTimeout) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      addr = {hi[3:0], lo[31:6]};
      if (!(addr inside {lines})) continue;
      found++;
      tb_check(count[15:0] == 1, $sformatf(
               "%s: back-invalidation of %h timed out %0d times", name, addr, count[15:0]));
      tb_ref_pkg::expect_record(ErrSnpTimeout, addr, '0, '0, 0);
    end
    tb_info($sformatf("%s: %0d back-invalidations timed out", name, found));
  endtask

  function automatic bit has_record(err_class_e cls, line_addr_t addr);
    foreach (tb_ref_pkg::records[i])
    if (tb_ref_pkg::records[i].cls == cls && tb_ref_pkg::records[i].addr == addr) return 1;
    return 0;
  endfunction

  // Wait until no agent has a request open and the memory is idle. Unlike the testbench's own
  // quiesce this ignores snoops that a silent core keeps queued.
  task automatic settle(input int unsigned limit);
    int unsigned quiet = 0;
    for (int unsigned i = 0; i < limit && quiet < 20; i++) begin
      bit idle = tb_top.u_mem.idle();
      for (int a = 0; a < NumAgents; a++) idle &= tb_top.agent_outstanding(a) == 0;
      quiet = idle ? quiet + 1 : 0;
      @(posedge tb_top.clk);
    end
    tb_check(quiet >= 20, $sformatf("requests still open after %0d cycles", limit));
  endtask

  // Clear every record, so that later ones have room
  task automatic clear_all_records();
    tb_record_t copy[$] = tb_ref_pkg::records;
    foreach (copy[i]) tb_top.clear_record(copy[i].cls, copy[i].addr);
    tb_top.check_records();
  endtask

  // Random traffic of cores 0 and 3 and the DMA agent over a pool of lines
  task automatic other_traffic(input line_addr_t pool[$], input int unsigned ops);
    int unsigned core_weights[7] = '{30, 28, 8, 6, 10, 6, 12};
    int unsigned io_weights  [7] = '{0, 0, 6, 4, 0, 0, 0};
    fork
      tb_top.agent_random(0, ops, pool, 6, core_weights);
      tb_top.agent_random(3, ops, pool, 6, core_weights);
      tb_top.agent_random(PortDma, ops / 2, pool, 10, io_weights);
    join
  endtask

  // First snoop to a core after a cycle, 0 if none
  function automatic longint unsigned first_snoop(longint unsigned t, int unsigned core);
    foreach (tb_top.snoop_log[i])
    if (tb_top.snoop_log[i].t > t && tb_top.snoop_log[i].core == core) return tb_top.snoop_log[i].t;
    return 0;
  endfunction

  // Let the fenced cores answer what they still hold, then drain and compare DRAM
  task automatic finish();
    for (int c = 0; c < NumCores; c++) begin
      tb_top.u_cex_tests.hand_snoops(c, 0);
      stall_snoops(c, 0);
    end
    tb_top.quiesce(20000);
    tb_top.check_records();
    tb_top.u_tests.finish_traffic();
    tb_top.check_records();
  endtask

  // fence_init_silent_core: a core that answers no back-invalidation during an initialization of
  // a region it holds lines of is fenced, and the initialization ends within the specification's
  // bound T(1) = T(0) + 2 S + 129. A second silent core is fenced while other cores run traffic.
  task automatic test_init_silent_core();
    localparam int unsigned InitTimeout = 512;
    localparam int unsigned Lines = 10;
    localparam int unsigned Silent = 2;
    localparam int unsigned SilentBusy = 1;
    localparam region_t RegionBusy = 6'd11;
    string tag = "fence_init_silent_core";
    line_addr_t base_lines[$];
    line_addr_t lines[$];
    line_addr_t busy_lines[$];
    line_addr_t pool[$];
    int unsigned writes[$];
    int unsigned normal;
    int unsigned bound;
    int unsigned found;
    longint unsigned t0;
    longint unsigned t_snoop;
    longint unsigned t_end;
    longint unsigned t_fenced;
    longint unsigned t_fenced_busy;
    tb_result_t r;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    set_timeout(InitTimeout);
    for (int i = 0; i < 24; i++) pool.push_back(fresh_line());

    // T(0): the same initialization with every core answering
    tb_info($sformatf("%s: T(0), core 1 answers for %0d lines of region %0d", tag, Lines, RegionBase
            ));
    hold_region_lines(1, RegionBase, Lines, base_lines);
    tb_top.mp_region_init(RegionBase, ModePlain, normal);
    bound = normal + 2 * InitTimeout + 129;
    tb_info($sformatf(
            "%s: T(0) is %0d cycles, so T(1) is at most %0d with SNP_TIMEOUT %0d",
            tag,
            normal,
            bound,
            InitTimeout
            ));

    // The initialization alone, with one silent core
    tb_info($sformatf(
            "%s: core %0d holds %0d lines of region %0d and stops answering snoops",
            tag,
            Silent,
            Lines,
            RegionInit
            ));
    hold_region_lines(Silent, RegionInit, Lines, lines);
    foreach (lines[i]) writes.push_back(wr_count(lines[i]));
    stall_snoops(Silent, 1);
    t0 = cycle;
    init_start(RegionInit);
    watch_init(RegionInit, 4'(1 << Silent), t0, bound + 4 * InitTimeout, t_end, t_fenced);
    if (t_end == 0) begin
      tb_error($sformatf(
               "%s: initialization of region %0d still running %0d cycles after its start (bound %0d)",
               tag,
               RegionInit,
               cycle - t0,
               bound
               ));
      stall_snoops(Silent, 0);
      tb_top.finish_test();
    end
    t_snoop = first_snoop(t0, Silent);
    tb_info($sformatf(
            "%s: first back-invalidation to core %0d after %0d cycles, FENCED read 1 after %0d, initialization ended after %0d",
            tag,
            Silent,
            t_snoop - t0,
            t_fenced - t0,
            t_end - t0
            ));
    // The polls add up to PollSlack cycles to each time seen
    tb_check(t_end - t0 <= bound + PollSlack, $sformatf(
             "%s: initialization took %0d cycles, T(1) is at most %0d", tag, t_end - t0, bound));
    stop_unless_fenced(tag, Silent, t_fenced);
    tb_check(t_fenced <= t_snoop + InitTimeout + 65 + PollSlack, $sformatf(
             "%s: FENCED read 1 %0d cycles after the first back-invalidation, at most S + 65 = %0d",
             tag,
             t_fenced - t_snoop,
             InitTimeout + 65
             ));
    note_fenced(tag, Silent, 4'(1 << Silent));
    init_done(RegionInit, lines);
    take_line_records(tag, lines, found);
    tb_check(found != 0, {tag, ": no snoop timeout record of a back-invalidation"});
    tb_check(tb_top.irq === 1'b1, {tag, ": irq_o low with snoop timeout records"});
    tb_top.check_records();
    clear_all_records();
    foreach (lines[i])
      tb_check(wr_count(lines[i]) == writes[i], $sformatf(
               "%s: dirty data of purged line %h written to memory", tag, lines[i]));
    tb_check(snoops_after(t_fenced, Silent) == 0, $sformatf(
             "%s: %0d snoops to core %0d after FENCED read 1",
             tag,
             snoops_after(
                 t_fenced, Silent
             ),
             Silent
             ));

    // A second silent core while cores 0 and 3 and the DMA agent work in region 0
    tb_info($sformatf(
            "%s: core %0d is silent during the initialization of region %0d under traffic",
            tag,
            SilentBusy,
            RegionBusy
            ));
    hold_region_lines(SilentBusy, RegionBusy, Lines, busy_lines);
    stall_snoops(SilentBusy, 1);
    t0 = cycle;
    init_start(RegionBusy);
    fork
      watch_init(RegionBusy, 4'(1 << SilentBusy), t0, bound + 20000, t_end, t_fenced_busy);
      other_traffic(pool, 80);
    join
    tb_check(t_end != 0, $sformatf(
             "%s: initialization of region %0d did not end under traffic", tag, RegionBusy));
    if (t_end == 0) begin
      stall_snoops(SilentBusy, 0);
      tb_top.finish_test();
    end
    tb_info($sformatf(
            "%s: under traffic the initialization took %0d cycles (T(1) %0d without other work)",
            tag,
            t_end - t0,
            bound
            ));
    stop_unless_fenced(tag, SilentBusy, t_fenced_busy);
    note_fenced(tag, SilentBusy, 4'((1 << Silent) | (1 << SilentBusy)));
    init_done(RegionBusy, busy_lines);
    take_line_records(tag, busy_lines, found);
    tb_check(found != 0, {tag, ": no snoop timeout record of a back-invalidation under traffic"});
    tb_top.check_records();

    tb_info($sformatf("%s: traffic goes on, the fenced cores are refused and never snooped", tag));
    fork
      other_traffic(pool, 80);
      begin
        line_addr_t a = fresh_line();
        tb_ref_pkg::poison_allowed[a] = 1;
        request(Silent, ReqReadShared, a, r);
        expect_poison({tag, ": ReadShared of the fenced core"}, r);
        write_unique(SilentBusy, a, '1, random_line(), r);
        expect_err({tag, ": WriteUnique of the fenced core"}, r);
        tb_check(wr_count(a) == 0, {tag, ": WriteUnique of the fenced core wrote memory"});
      end
    join
    for (int i = 0; i < 2; i++) begin
      load(0, lines[i], r);
      expect_data($sformatf("%s: core 0 reads purged line %h", tag, lines[i]), r);
      load(3, busy_lines[i], r);
      expect_data($sformatf("%s: core 3 reads purged line %h", tag, busy_lines[i]), r);
    end
    tb_check(snoops_after(t_fenced, Silent) == 0 && snoops_after(t_fenced_busy, SilentBusy) == 0,
             $sformatf("%s: snoops to a core after its FENCED bit read 1", tag));
    finish();
  endtask

  // Fill the table of poisoned lines with lines whose WriteUnique failed twice on AXI
  task automatic fill_poison_table(input string tag, output line_addr_t table_lines[$]);
    table_lines.delete();
    for (int i = 0; i < 16; i++) begin
      tb_result_t r;
      line_addr_t a = region_set_line(RegionTable, sf_set_t'(12'h100 + 3 * i), 1);
      tb_ref_pkg::poison_allowed[a] = 1;
      tb_top.u_mem.inject(1, a, AxiDecErr, 2);
      write_unique(PortDma, a, '1, random_line(), r);
      tb_check(r.done && r.got_comp && r.err, $sformatf(
               "%s: WriteUnique %h with two DECERR: expected an error Comp", tag, a));
      tb_ref_pkg::poison_required[a] = 1;
      tb_ref_pkg::expect_record(ErrMemWrite, a, tb_top.agent_keyid(PortDma), PortDma);
      table_lines.push_back(a);
    end
    tb_top.quiesce(5000);
    tb_top.check_records();
    foreach (table_lines[i]) tb_top.clear_record(ErrMemWrite, table_lines[i]);
    tb_top.check_records();
    tb_info($sformatf("%s: 16 lines of region %0d poisoned without a filter entry", tag, RegionTable
            ));
  endtask

  // The fenced core's own requests for a line it held dirty get the answers of the Fenced
  // cores table
  task automatic fenced_requests(input string tag, input int unsigned c, input line_addr_t a);
    tb_result_t  r;
    int unsigned writes = wr_count(a);
    tb_top.core_evict(c, a, r);
    tb_check(r.done && r.got_writego && !r.got_comp, $sformatf(
             "%s: WriteBack %h of the fenced core: WriteGo %0d Comp %0d",
             tag,
             a,
             r.got_writego,
             r.got_comp
             ));
    settle(2000);
    tb_check(wr_count(a) == writes, $sformatf(
             "%s: WriteData of the fenced core's WriteBack %h reached memory", tag, a));
    request(c, ReqReadShared, a, r);
    expect_poison($sformatf("%s: ReadShared %h of the fenced core", tag, a), r);
    request(c, ReqReadUnique, a, r);
    expect_poison($sformatf("%s: ReadUnique %h of the fenced core", tag, a), r);
    request_raw(c, ReqEvict, a, r);
    tb_check(r.done && r.got_comp && !r.err && !r.got_writego, $sformatf(
             "%s: Evict %h of the fenced core: no Comp", tag, a));
  endtask

  // fence_table_full_victim: with the table of poisoned lines full, a silent core of a purge and
  // a silent core of a victim outside an initialization are fenced
  task automatic test_table_full_victim();
    localparam int unsigned PurgeSilent = 1;
    localparam int unsigned VictimSilent = 2;
    string tag = "fence_table_full_victim";
    sf_set_t set = sf_set_t'(12'h0E4);
    line_addr_t table_lines[$];
    line_addr_t purge_lines[$];
    line_addr_t fill[$];
    line_addr_t v = region_set_line(RegionVictim, set, 1);
    line_addr_t b = region_set_line(RegionFill, set, 8);
    line_addr_t p;
    logic [31:0] lo;
    logic [31:0] hi;
    int unsigned found;
    int unsigned writes;
    longint unsigned t0;
    longint unsigned t_end;
    longint unsigned t_fenced;
    tb_result_t r;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    set_timeout(Timeout);
    fill_poison_table(tag, table_lines);
    request(PortDebug, ReqReadOnce, table_lines[15], r);
    expect_poison({tag, ": ReadOnce of a line of the full table"}, r);

    // A purge back-invalidation that times out
    tb_info($sformatf(
            "%s: core %0d stops answering, then region %0d is initialized",
            tag,
            PurgeSilent,
            RegionPurge
            ));
    hold_region_lines(PurgeSilent, RegionPurge, 2, purge_lines);
    p = purge_lines[0];
    writes = wr_count(p);
    stall_snoops(PurgeSilent, 1);
    t0 = cycle;
    init_start(RegionPurge);
    watch_init(RegionPurge, 4'(1 << PurgeSilent), t0, 4 * Timeout + 4000, t_end, t_fenced);
    if (t_end == 0) begin
      tb_error($sformatf(
               "%s: initialization of region %0d still running %0d cycles after its start",
               tag,
               RegionPurge,
               cycle - t0
               ));
      stall_snoops(PurgeSilent, 0);
      tb_top.finish_test();
    end
    tb_info($sformatf("%s: initialization ended after %0d cycles", tag, t_end - t0));
    stop_unless_fenced(tag, PurgeSilent, t_fenced);
    note_fenced(tag, PurgeSilent, 4'(1 << PurgeSilent));
    init_done(RegionPurge, purge_lines);
    take_line_records(tag, purge_lines, found);
    tb_check(found != 0, {tag, ": no snoop timeout record of a purge back-invalidation"});
    tb_top.check_records();
    tb_top.u_apb.read(RegRegionLockLo, lo);
    tb_check(!lo[RegionPurge], $sformatf(
             "%s: region %0d locked after its initialization", tag, RegionPurge));
    tb_check(wr_count(p) == writes, {tag, ": dirty data of the purged line written"});

    // Readers of the purged line get what DRAM holds, and no snoop goes to the fenced core
    request(PortDma, ReqReadOnce, p, r);
    expect_data({tag, ": ReadOnce of the purged line"}, r);
    load(0, p, r);
    expect_data({tag, ": core 0 reads the purged line"}, r);
    tb_check(snoops_after(t_fenced, PurgeSilent) == 0, $sformatf(
             "%s: snoops to core %0d after FENCED read 1", tag, PurgeSilent));
    t0 = cycle;
    fenced_requests(tag, PurgeSilent, p);
    tb_check(line_snoops_after(t0, 0, p) == 0, $sformatf(
             "%s: a request of the fenced core snooped core 0's copy of %h", tag, p));
    tb_top.clear_record(ErrSnpTimeout, '0);
    foreach (purge_lines[i])
      if (has_record(ErrSnpTimeout, purge_lines[i]))
        tb_top.clear_record(ErrSnpTimeout, purge_lines[i]);
    tb_top.check_records();

    // A victim outside an initialization that times out and cannot enter the full table
    tb_info($sformatf("%s: core %0d holds victim %h dirty and stops answering", tag, VictimSilent, v
            ));
    tb_top.u_cex_tests.fill_busy(3, set, (int'(RegionFill) << (SfTagW - RegionW)) | 16, SfWays - 1,
                                 fill);
    store(VictimSilent, v, r);
    writes = wr_count(v);
    tb_ref_pkg::poison_allowed[v] = 1;
    stall_snoops(VictimSilent, 1);
    request(0, ReqReadShared, b, r);
    tb_top.u_tests.expect_result({tag, ": ReadShared with a victim"}, r, 1, 0, StateE);
    tb_top.u_cex_tests.release_acks(3);
    poll_fenced(4'(1 << VictimSilent), Timeout + 2000, t_fenced);
    stop_unless_fenced(tag, VictimSilent, t_fenced);
    note_fenced(tag, VictimSilent, 4'((1 << PurgeSilent) | (1 << VictimSilent)));
    tb_ref_pkg::expect_record(ErrSnpTimeout, v, '0, '0, 0);
    tb_ref_pkg::mp_locked[RegionVictim] = 1;
    tb_ref_pkg::poison_required[v] = 1;
    settle(5000);
    tb_top.check_records();
    tb_top.mp_check_locks();

    // The latest data of the victim is lost: readers get poison, never older data
    request(PortDma, ReqReadOnce, v, r);
    expect_poison({tag, ": ReadOnce of the lost victim"}, r);
    request(3, ReqReadShared, v, r);
    expect_poison({tag, ": core 3 reads the lost victim"}, r);
    fenced_requests(tag, VictimSilent, v);
    tb_check(wr_count(v) == writes, {tag, ": data of the lost victim written to memory"});
    tb_check(snoops_after(t_fenced, VictimSilent) == 0, $sformatf(
             "%s: snoops to core %0d after FENCED read 1", tag, VictimSilent));

    // Initializations unlock the victim's region and clear the table's marks
    tb_info($sformatf("%s: regions %0d and %0d are initialized", tag, RegionVictim, RegionTable));
    tb_top.mp_region_init(RegionVictim, ModePlain, found);
    tb_ref_pkg::rebase(v, tb_top.u_mem.peek(v));
    tb_ref_pkg::poison_required.delete(v);
    tb_ref_pkg::poison_allowed.delete(v);
    tb_top.mp_region_init(RegionTable, ModePlain, found);
    foreach (table_lines[i]) begin
      tb_ref_pkg::poison_required.delete(table_lines[i]);
      tb_ref_pkg::poison_allowed.delete(table_lines[i]);
      tb_ref_pkg::rebase(table_lines[i], tb_top.u_mem.peek(table_lines[i]));
    end
    tb_top.mp_check_locks();
    request(PortDma, ReqReadOnce, v, r);
    expect_data({tag, ": ReadOnce of the victim after its region's initialization"}, r);
    request(PortDebug, ReqReadOnce, table_lines[0], r);
    expect_data({tag, ": ReadOnce of a table line after its region's initialization"}, r);
    finish();
  endtask

  // Take snoops of a line at a core by hand until one comes from a tracker; others are answered
  task automatic snoop_on_tracker(input string tag, input int unsigned reader, input int unsigned c,
                                  input snp_op_e op, input line_addr_t a, input trk_idx_t trk,
                                  input int unsigned max_tries, output snp_msg_t held,
                                  output bit found, output tb_result_t r);
    found = 0;
    held  = '0;
    for (int unsigned i = 0; i < max_tries && !found; i++) begin
      fork
        request(reader, (op == SnpOnce) ? ReqReadOnce : ReqReadUnique, a, r);
        begin
          snp_msg_t sn;
          bit ok;
          tb_top.u_cex_tests.take_snoop(c, op, a, 2000, sn, ok);
          if (ok && sn.trk == trk) begin
            held  = sn;
            found = 1;
          end else if (ok) begin
            tb_top.u_cex_tests.answer(c, sn, 1, 1);
          end
        end
      join
    end
    tb_check(found, $sformatf(
             "%s: tracker %0d did not snoop core %0d within %0d requests", tag, trk, c, max_tries));
  endtask

  // fence_late_wrapped: late answers that wait until their tracker's generation has come round
  // are dropped, and a core silent twice on one tracker is fenced
  task automatic test_late_wrapped();
    localparam int unsigned ShortTimeout = 64;
    localparam int unsigned MaxUses = 1200;
    localparam int unsigned MaxTries = 200;
    localparam int unsigned CoreA = 1;
    localparam int unsigned CoreB = 2;
    localparam int unsigned Owner = CoreA;
    string tag = "fence_late_wrapped";
    line_addr_t x = fresh_line();
    line_addr_t y = fresh_line();
    line_addr_t y2 = fresh_line();
    line_addr_t z = fresh_line();
    snp_msg_t stale_a;
    snp_msg_t stale_b;
    snp_msg_t stale_b2;
    trk_idx_t trk;
    trk_gen_t prev;
    bit ok;
    bit passed = 0;
    bit late_sent = 0;
    int unsigned uses = 0;
    int unsigned writes_x;
    int unsigned writes_y;
    longint unsigned t_fenced;
    longint unsigned t_snoop = 0;
    longint unsigned t_req = 0;
    longint unsigned t_found = 0;
    longint unsigned t_zero = 0;
    longint unsigned t_one = 0;
    tb_result_t r;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    set_timeout(ShortTimeout);
    tb_top.u_tests.make_unique(x, CoreA, 1);
    tb_top.u_tests.make_unique(y, CoreB, 1);
    tb_top.u_tests.make_unique(y2, CoreB, 1);
    tb_top.u_tests.make_unique(z, Owner, 1);
    writes_x = wr_count(x);
    writes_y = wr_count(y) + wr_count(y2);

    // Core A leaves a SnpUnique of X unanswered
    tb_info($sformatf("%s: core 0 ReadUnique X, core %0d keeps its answer", tag, CoreA));
    tb_ref_pkg::poison_allowed[x]  = 1;
    tb_ref_pkg::poison_allowed[y]  = 1;
    tb_ref_pkg::poison_allowed[y2] = 1;
    tb_top.u_cex_tests.hand_snoops(CoreA, 1);
    tb_top.u_cex_tests.hand_snoops(CoreB, 1);
    fork
      request(0, ReqReadUnique, x, r);
      tb_top.u_cex_tests.take_snoop(CoreA, SnpUnique, x, 2000, stale_a, ok);
    join
    if (!ok) tb_top.finish_test();
    expect_poison({tag, ": ReadUnique X past the timeout"}, r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, x, tb_top.agent_keyid(0), 3'd0);
    trk = stale_a.trk;
    tb_info($sformatf("%s: core %0d owes tracker %0d generation %0d", tag, CoreA, trk, stale_a.gen
            ));

    // Core B leaves a snoop of the same tracker unanswered
    snoop_on_tracker(tag, PortDma, CoreB, SnpOnce, y, trk, MaxTries, stale_b, ok, r);
    if (!ok) tb_top.finish_test();
    expect_poison({tag, ": ReadOnce Y past the timeout"}, r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, y, tb_top.agent_keyid(PortDma), PortDma);
    tb_info($sformatf("%s: core %0d owes tracker %0d generation %0d", tag, CoreB, trk, stale_b.gen
            ));
    tb_top.check_records();

    // Use the tracker until its generation has come round past A's. Core A owns Z, so the
    // tracker's current transaction waits for an answer of core A when the late one arrives.
    tb_info($sformatf(
            "%s: DMA ReadOnce Z, owned by core %0d, until tracker %0d passes generation %0d",
            tag,
            Owner,
            trk,
            stale_a.gen
            ));
    prev = stale_b.gen;
    for (int unsigned i = 0; i < MaxUses && !passed; i++) begin
      tb_result_t rz;
      fork
        request(PortDma, ReqReadOnce, z, rz);
        begin
          snp_msg_t sn;
          bit got;
          tb_top.u_cex_tests.take_snoop(Owner, SnpOnce, z, 2000, sn, got);
          if (got && sn.trk == trk) begin
            int unsigned to_a = 8'(stale_a.gen - prev);
            int unsigned to_now = 8'(sn.gen - prev);
            uses++;
            tb_check(sn.gen != stale_a.gen, $sformatf(
                     "%s: tracker %0d started generation %0d, which core %0d still owes",
                     tag,
                     trk,
                     sn.gen,
                     CoreA
                     ));
            tb_check(sn.gen != stale_b.gen, $sformatf(
                     "%s: tracker %0d started generation %0d, which core %0d still owes",
                     tag,
                     trk,
                     sn.gen,
                     CoreB
                     ));
            if (to_a != 0 && to_now >= to_a) begin
              // The late answer meets the tracker's current transaction
              tb_info($sformatf(
                      "%s: tracker %0d at generation %0d after %0d uses, core %0d answers generation %0d",
                      tag,
                      trk,
                      sn.gen,
                      uses,
                      CoreA,
                      stale_a.gen
                      ));
              tb_top.u_cex_tests.answer(CoreA, stale_a, 1, 1);
              late_sent = 1;
              passed = 1;
              tb_top.wait_cycles(30);
            end
            prev = sn.gen;
          end
          if (got) tb_top.u_cex_tests.answer(Owner, sn, 1, 1);
        end
      join
      tb_check(rz.done && rz.got_data && !rz.poison && rz.data == tb_ref_pkg::latest(z), $sformatf(
               "%s: ReadOnce Z %0d is not the owner's line (poison %0d)", tag, i, rz.poison));
    end
    tb_check(passed, $sformatf(
             "%s: tracker %0d did not pass generation %0d in %0d uses", tag, trk, stale_a.gen, uses
             ));
    if (!late_sent) tb_top.u_cex_tests.answer(CoreA, stale_a, 1, 1);
    tb_top.u_cex_tests.hand_snoops(CoreA, 0);
    tb_top.quiesce(5000);
    tb_check(wr_count(x) == writes_x, {tag, ": late dirty data of X written to memory"});
    tb_top.u_tests.expect_state({tag, ": core A after its late answer"}, CoreA, x, StateI);
    tb_ref_pkg::poison_required[x] = 1;
    request(0, ReqReadShared, x, r);
    expect_poison({tag, ": ReadShared X after the late answer"}, r);

    // Core B is silent a second time on the same tracker, so it is fenced. FENCED is polled from
    // before the second snoop, because the poisoned answer to the read can come after the fence.
    tb_info($sformatf(
            "%s: core %0d leaves a second snoop of tracker %0d unanswered", tag, CoreB, trk));
    fork
      begin
        snoop_on_tracker(tag, PortDma, CoreB, SnpOnce, y2, trk, MaxTries, stale_b2, ok, r);
        t_found = cycle;
      end
      begin
        logic [31:0] data;
        while (t_one == 0 && (t_found == 0 || cycle - t_found < ShortTimeout + FenceMargin)) begin
          tb_top.u_apb.read(RegFenced, data);
          if (data[CoreB]) t_one = tb_top.u_apb.last_done;
          else t_zero = tb_top.u_apb.last_done;
        end
      end
    join
    if (!ok) tb_top.finish_test();
    expect_poison({tag, ": ReadOnce Y2 past the timeout"}, r);
    tb_ref_pkg::expect_record(ErrSnpTimeout, y2, tb_top.agent_keyid(PortDma), PortDma);
    foreach (tb_top.snoop_log[i]) begin
      if (tb_top.snoop_log[i].core == CoreB && tb_top.snoop_log[i].trk == trk &&
          tb_top.snoop_log[i].gen == stale_b2.gen)
        t_snoop = tb_top.snoop_log[i].t;
    end
    foreach (tb_top.req_log[i]) begin
      if (tb_top.req_log[i].port == PortDma && tb_top.req_log[i].msg.op == ReqReadOnce &&
          tb_top.req_log[i].msg.addr == y2 && tb_top.req_log[i].t <= t_snoop)
        t_req = tb_top.req_log[i].t;
    end
    tb_info($sformatf(
            "%s: ReadOnce Y2 at %0d, snoop sent at %0d, poison at %0d, FENCED read 0 at %0d and 1 at %0d",
            tag,
            t_req,
            t_snoop,
            r.t_done,
            t_zero,
            t_one
            ));
    stop_unless_fenced(tag, CoreB, t_one);
    tb_check(t_snoop != 0 && t_req != 0 && t_zero != 0, {
             tag, ": the second snoop, its request or a read of FENCED before the fence not seen"});

    // The snoop is queued at the decision, between the request's arrival and the snoop's
    // departure, and FENCED reads 1 from the cycle after the timeout. A read takes PRDATA at the
    // end of its access phase, from that cycle or the setup cycle before it.
    tb_check(t_zero <= t_snoop + ShortTimeout + 1, $sformatf(
             "%s: FENCED read 0 %0d cycles after the snoop was sent, SNP_TIMEOUT is %0d",
             tag,
             t_zero - t_snoop,
             ShortTimeout
             ));
    tb_check(t_one >= t_req + ShortTimeout + 1, $sformatf(
             "%s: FENCED read 1 %0d cycles after the request arrived, SNP_TIMEOUT is %0d",
             tag,
             t_one - t_req,
             ShortTimeout
             ));
    t_fenced = t_one;
    note_fenced(tag, CoreB, 4'(1 << CoreB));
    tb_top.quiesce(2000);
    tb_top.check_records();

    // Its dirty lines are lost with it, and its late answers are dropped
    tb_ref_pkg::poison_required[y]  = 1;
    tb_ref_pkg::poison_required[y2] = 1;
    tb_top.u_cex_tests.answer(CoreB, stale_b, 1, 1);
    tb_top.u_cex_tests.answer(CoreB, stale_b2, 1, 1);
    tb_top.quiesce(2000);
    tb_check(wr_count(y) + wr_count(y2) == writes_y, {
             tag, ": late answers of the fenced core written to memory"});
    request(PortDma, ReqReadOnce, y, r);
    expect_poison({tag, ": ReadOnce Y of the fenced core's line"}, r);
    request(3, ReqReadShared, y2, r);
    expect_poison({tag, ": ReadShared Y2 of the fenced core's line"}, r);
    tb_check(snoops_after(t_fenced, CoreB) == 0, $sformatf(
             "%s: snoops to core %0d after FENCED read 1", tag, CoreB));
    finish();
  endtask

  // Answer that a request got, as served or as refused for a fenced core
  typedef enum int unsigned {
    AnswerServed,
    AnswerRefused,
    AnswerOther
  } answer_e;

  function automatic answer_e judge(req_op_e op, tb_result_t r);
    if (!r.done) return AnswerOther;
    case (op)
      ReqReadShared, ReqReadUnique, ReqReadOnce: begin
        if (r.got_data && r.poison) return AnswerRefused;
        if (r.got_data && !r.poison && !r.err) return AnswerServed;
      end
      ReqCleanUnique: begin
        if (r.got_comp && r.err && !r.got_data) return AnswerRefused;
        if (r.got_data && !r.poison && !r.err) return AnswerServed;
      end
      ReqWriteUnique: begin
        if (r.got_comp && r.err && !r.got_writego) return AnswerRefused;
        if (r.got_comp && r.got_writego && !r.err) return AnswerServed;
      end
      ReqWriteBack: begin
        if (r.got_writego && !r.got_comp) return AnswerRefused;
        if (r.got_comp && !r.got_writego && !r.err) return AnswerServed;
      end
      default: ;
    endcase
    return AnswerOther;
  endfunction

  // Cycle in which a request of a port for a line appeared at req_i, 0 if never
  function automatic longint unsigned sent_at(int unsigned port, req_op_e op, line_addr_t a);
    foreach (tb_top.req_log[i]) begin
      if (tb_top.req_log[i].port == port && tb_top.req_log[i].msg.op == op &&
          tb_top.req_log[i].msg.addr == a)
        return tb_top.req_log[i].t;
    end
    return 0;
  endfunction

  // fence_order: requests of a core on the cycles around its fence are served or refused, and
  // each one sent after FENCED reads 1 is refused
  task automatic test_order();
    localparam int unsigned OrderTimeout = 200;
    localparam int unsigned Before = 24;
    localparam int unsigned After = 90;
    localparam int unsigned Step = 3;
    localparam int unsigned Requests = (Before + After) / Step + 1;
    localparam int unsigned Silent = 2;
    localparam int unsigned Holder = 1;
    string tag = "fence_order";
    req_op_e ops[6] = '{
        ReqReadShared,
        ReqReadUnique,
        ReqReadOnce,
        ReqWriteUnique,
        ReqCleanUnique,
        ReqWriteBack
    };
    line_addr_t lines[$];
    line_addr_t q = fresh_line();
    line_addr_t a[Requests];
    req_op_e op[Requests];
    tb_result_t rs[Requests];
    longint unsigned t_req[Requests];
    tb_result_t rq;
    tb_result_t rw;
    snp_msg_t snq;
    bit okq;
    int unsigned phase = $urandom_range(0, Step - 1);
    int unsigned first = $urandom_range(0, 5);
    int unsigned mark;
    int unsigned order[$];
    int unsigned served = 0;
    int unsigned refused = 0;
    int unsigned found;
    longint unsigned t_snoop = 0;
    longint unsigned t_fenced = 0;
    longint unsigned t0;
    longint unsigned t_end;
    longint unsigned t_wait;
    longint unsigned t;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    set_timeout(OrderTimeout);
    tb_top.agent_limits(Silent, 3 * Requests, 0);
    for (int i = 0; i < Requests; i++) begin
      a[i] = fresh_line();
      op[i] = ops[(first+i)%6];
      tb_ref_pkg::poison_allowed[a[i]] = 1;
      rs[i] = empty_result(op[i], a[i]);
    end
    tb_ref_pkg::poison_allowed[q] = 1;
    tb_top.u_tests.make_unique(q, Holder, 1);
    hold_region_lines(Silent, RegionInit, 2, lines);
    stall_snoops(Silent, 1);
    tb_top.u_cex_tests.hand_snoops(Holder, 1);

    tb_info($sformatf(
            "%s: core %0d is silent while region %0d is initialized, requests from %0d cycles before to %0d after the snoop timeout, phase %0d, first %s",
            tag,
            Silent,
            RegionInit,
            Before,
            After,
            phase,
            op_name(
                ops[first]
            )
            ));
    mark = tb_top.snoop_log.size();
    t0   = cycle;
    init_start(RegionInit);
    while (t_snoop == 0 && cycle - t0 < 5000) begin
      for (int i = mark; i < tb_top.snoop_log.size(); i++)
      if (tb_top.snoop_log[i].core == Silent) t_snoop = tb_top.snoop_log[i].t;
      @(posedge tb_top.clk);
    end
    tb_check(t_snoop != 0, {tag, ": no purge snoop reached the silent core (test set-up)"});
    if (t_snoop == 0) tb_top.finish_test();

    for (int i = 0; i < Requests; i++) begin
      automatic int k = i;
      fork
        begin
          longint unsigned at = t_snoop + OrderTimeout - Before + phase + k * Step;
          while (cycle < at) @(posedge tb_top.clk);
          case (op[k])
            ReqWriteUnique: write_unique(Silent, a[k], '1, random_line(), rs[k]);
            default: request_raw(Silent, op[k], a[k], rs[k]);
          endcase
        end
      join_none
    end
    fork
      // A ReadShared of the silent core waits in a line's wait list across the fence. The held
      // snoop times out after the fence, which comes at most 65 cycles after the silent core's.
      begin
        tb_top.wait_cycles(100);
        request(3, ReqReadUnique, q, rq);
      end
      begin
        tb_top.wait_cycles(100);
        tb_top.u_cex_tests.take_snoop(Holder, SnpUnique, q, 200, snq, okq);
        tb_top.wait_cycles(20);
        t_wait = cycle;
        request_raw(Silent, ReqReadShared, q, rw);
      end
      begin
        while (t_fenced == 0 && cycle - t0 < 4000) begin
          logic [31:0] data;
          tb_top.u_apb.read(RegFenced, data);
          if (data[Silent]) t_fenced = cycle;
        end
        if (okq) tb_top.u_cex_tests.answer(Holder, snq, 1, 1);
      end
    join
    for (int i = 0; i < 5000; i++) begin
      bit all = 1;
      foreach (rs[k]) all &= rs[k].done;
      if (all) break;
      @(posedge tb_top.clk);
    end
    stop_unless_fenced(tag, Silent, t_fenced);
    tb_info($sformatf(
            "%s: purge snoop at %0d, FENCED read 1 at %0d (%0d cycles later)",
            tag,
            t_snoop,
            t_fenced,
            t_fenced - t_snoop
            ));

    // Each request is served or refused, those after FENCED read 1 are refused, and once one is
    // refused every later one is too
    for (int i = 0; i < Requests; i++) begin
      int n = order.size();
      t_req[i] = sent_at(Silent, op[i], a[i]);
      while (n > 0 && t_req[order[n-1]] > t_req[i]) n--;
      order.insert(n, i);
    end
    foreach (order[n]) begin
      int k = order[n];
      answer_e answer = judge(op[k], rs[k]);
      string name = $sformatf(
          "%s: %s %h sent at %0d (%0d from FENCED)",
          tag,
          op_name(
              op[k]
          ),
          a[k],
          t_req[k],
          longint'(t_req[k]) - longint'(t_fenced)
      );
      tb_check(t_req[k] != 0, {name, ": not seen at the request port"});
      tb_info($sformatf(
              "%s: %0s",
              name,
              answer == AnswerServed ? "served" : answer == AnswerRefused ? "refused" : "neither"
              ));
      tb_check(answer != AnswerOther, $sformatf(
               "%s: neither served nor refused (done %0d data %0d poison %0d comp %0d err %0d WriteGo %0d)",
               name,
               rs[k].done,
               rs[k].got_data,
               rs[k].poison,
               rs[k].got_comp,
               rs[k].err,
               rs[k].got_writego
               ));
      if (t_req[k] >= t_fenced)
        tb_check(answer == AnswerRefused, {name, ": served after FENCED read 1"});
      if (answer == AnswerRefused) begin
        refused++;
        if (op[k] == ReqWriteUnique)
          tb_check(wr_count(a[k]) == 0, {name, ": refused WriteUnique wrote memory"});
      end else if (answer == AnswerServed) begin
        served++;
      end
    end
    tb_info($sformatf("%s: %0d requests served, %0d refused", tag, served, refused));
    tb_check(served != 0 && refused != 0, $sformatf(
             "%s: the requests do not straddle the fence (test set-up)", tag));
    expect_data({tag, ": core 3 ReadUnique of the held line"}, rq);
    expect_poison($sformatf(
                  "%s: ReadShared sent at %0d, waiting on the line across the fence", tag, t_wait),
                  rw);

    // The initialization ends, the core is fenced
    watch_init(RegionInit, '0, t0, 20000, t_end, t);
    tb_check(t_end != 0, {tag, ": initialization did not end"});
    if (t_end == 0) tb_top.finish_test();
    note_fenced(tag, Silent, 4'(1 << Silent));
    init_done(RegionInit, lines);
    take_line_records(tag, lines, found);
    tb_check(found != 0, {tag, ": no snoop timeout record of a purge back-invalidation"});
    settle(5000);
    tb_top.check_records();
    finish();
  endtask

  // fence_shared_entry: filter entries that still list a fenced core
  task automatic test_shared_entry();
    localparam int unsigned Silent = 2;
    string tag = "fence_shared_entry";
    line_addr_t s = fresh_line();
    line_addr_t u = fresh_line();
    line_addr_t e = fresh_line();
    line_addr_t lines[$];
    line_data_t new_u = random_line();
    line_data_t new_e = random_line();
    int unsigned writes_u;
    int unsigned found;
    longint unsigned t0;
    longint unsigned t_end;
    longint unsigned t_fenced;
    longint unsigned t;
    tb_result_t r;

    tb_top.clear_logs();
    tb_top.log_enable = 1;
    set_timeout(Timeout);
    tb_info($sformatf("%s: core %0d shares S with core 0, holds U dirty and E clean", tag, Silent));
    load(0, s, r);
    load(Silent, s, r);
    tb_top.u_tests.expect_state({tag, ": set-up"}, 0, s, StateS);
    tb_top.u_tests.expect_state({tag, ": set-up"}, Silent, s, StateS);
    tb_top.u_tests.make_unique(u, Silent, 1);
    tb_top.u_tests.make_unique(e, Silent, 0);
    writes_u = wr_count(u);
    hold_region_lines(Silent, RegionInit, 3, lines);
    tb_top.u_tests.expect_state({tag, ": set-up S"}, Silent, s, StateS);
    tb_top.u_tests.expect_state({tag, ": set-up U"}, Silent, u, StateM);
    tb_top.u_tests.expect_state({tag, ": set-up E"}, Silent, e, StateE);

    tb_info($sformatf(
            "%s: core %0d is fenced by a silent purge of region %0d", tag, Silent, RegionInit));
    stall_snoops(Silent, 1);
    t0 = cycle;
    init_start(RegionInit);
    watch_init(RegionInit, 4'(1 << Silent), t0, 4 * Timeout + 4000, t_end, t_fenced);
    if (t_end == 0) begin
      tb_error($sformatf(
               "%s: initialization of region %0d still running %0d cycles after its start",
               tag,
               RegionInit,
               cycle - t0
               ));
      stall_snoops(Silent, 0);
      tb_top.finish_test();
    end
    stop_unless_fenced(tag, Silent, t_fenced);
    note_fenced(tag, Silent, 4'(1 << Silent));
    init_done(RegionInit, lines);
    take_line_records(tag, lines, found);
    tb_top.check_records();

    // The Shared line is served from memory and loses the fenced core
    tb_info($sformatf("%s: other cores read and write S", tag));
    request(1, ReqReadShared, s, r);
    expect_data({tag, ": core 1 ReadShared S"}, r);
    tb_check(r.state == StateS, $sformatf(
             "%s: core 1 ReadShared S granted %s", tag, state_name(r.state)));
    t = cycle;
    store(3, s, r);
    tb_check(r.done && !r.poison && !r.err, {tag, ": core 3 stores S"});
    tb_check(line_snoops_after(t, 0, s) == 1 && line_snoops_after(t, 1, s) == 1, $sformatf(
             "%s: core 3 ReadUnique S sent %0d and %0d snoops to cores 0 and 1, expected one each",
             tag,
             line_snoops_after(
                 t, 0, s
             ),
             line_snoops_after(
                 t, 1, s
             )
             ));
    load(1, s, r);
    expect_data({tag, ": core 1 reads S after core 3's store"}, r);

    // The Unique lines give poison until a full write
    tb_info($sformatf("%s: other agents read U and E, then write them whole", tag));
    tb_ref_pkg::poison_required[u] = 1;
    tb_ref_pkg::poison_required[e] = 1;
    request(0, ReqReadShared, u, r);
    expect_poison({tag, ": core 0 ReadShared U"}, r);
    request(PortDma, ReqReadOnce, u, r);
    expect_poison({tag, ": DMA ReadOnce U"}, r);
    request(1, ReqReadUnique, e, r);
    expect_poison({tag, ": core 1 ReadUnique E"}, r);
    request(PortDebug, ReqReadOnce, e, r);
    expect_poison({tag, ": debug ReadOnce E"}, r);
    tb_check(wr_count(u) == writes_u, {tag, ": the fenced core's dirty data of U reached memory"});
    write_unique(PortDma, u, '1, new_u, r);
    tb_top.u_tests.expect_result({tag, ": full WriteUnique U"}, r, 0, 1, StateI);
    write_unique(3, e, '1, new_e, r);
    tb_top.u_tests.expect_result({tag, ": full WriteUnique E"}, r, 0, 1, StateI);
    tb_ref_pkg::poison_required.delete(u);
    tb_ref_pkg::poison_required.delete(e);
    request(0, ReqReadShared, u, r);
    tb_top.u_tests.expect_result({tag, ": core 0 ReadShared U after the write"}, r, 1, 0, StateE);
    tb_check(r.data == new_u, {tag, ": core 0 ReadShared U does not return the written data"});
    request(PortDma, ReqReadOnce, e, r);
    tb_top.u_tests.expect_result({tag, ": DMA ReadOnce E after the write"}, r, 1, 0, StateI);
    tb_check(r.data == new_e, {tag, ": DMA ReadOnce E does not return the written data"});

    // The fenced core's own requests for these lines are refused
    request_raw(Silent, ReqReadShared, s, r);
    expect_poison({tag, ": ReadShared S of the fenced core"}, r);
    request_raw(Silent, ReqReadUnique, u, r);
    expect_poison({tag, ": ReadUnique U of the fenced core"}, r);
    tb_check(snoops_after(t_fenced, Silent) == 0, $sformatf(
             "%s: %0d snoops to core %0d after FENCED read 1",
             tag,
             snoops_after(
                 t_fenced, Silent
             ),
             Silent
             ));
    finish();
    tb_check(snoops_after(t_fenced, Silent) == 0, {tag, ": snoops to the fenced core at the end"});
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "fence_init_silent_core": test_init_silent_core();
      "fence_table_full_victim": test_table_full_victim();
      "fence_late_wrapped": test_late_wrapped();
      "fence_order": test_order();
      "fence_shared_entry": test_shared_entry();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
