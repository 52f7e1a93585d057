// Poisoned lines that meet a page re-encryption

module tb_poison_order_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned ArrivalLimit = 4000;
  localparam int unsigned DecisionCycles = 20;
  localparam int unsigned AgentOutstanding = 24;

  // Lines of the page: L fails, M must still be served, X overflows
  localparam int unsigned PageNumber = 140;
  localparam int unsigned LineFailed = 0;
  localparam int unsigned LineServed = 21;
  localparam int unsigned LineOverflow = 63;

  // Plaintext lines of the busy filter set, and of L's set in the victim case, start at these
  // tag offsets in their region
  localparam int unsigned SetTagOffset = 256;
  localparam int unsigned HeldTagOffset = 32;
  localparam int unsigned VictimTagOffset = 64;

  // Ranges drawn per seed. The busy set takes about as many failing writes as the table of
  // poisoned lines, the set's ways and the 32 AXI write IDs allow, and reads are answered
  // fast, so that many marks queue while the re-encryption reads L early.
  localparam int unsigned WritesMin = 14;
  localparam int unsigned WritesMax = 15;
  localparam int unsigned HeldMin = 15;
  localparam int unsigned HeldMax = 16;
  localparam int unsigned OverflowDelayMin = 1;
  localparam int unsigned OverflowDelayMax = 12;
  localparam int unsigned ReleaseDelayMin = 30;
  localparam int unsigned ReleaseDelayMax = 50;
  localparam int unsigned RetryLatencyMin = 1;
  localparam int unsigned RetryLatencyMax = 6;
  localparam int unsigned ReadLatencyMin = 10;
  localparam int unsigned ReadLatencyMax = 14;
  localparam int unsigned MemLatency = 60;

  // Cycles from X's request to the request that rewrites L. With the metadata cache emptied
  // first, X's increment fetches the page's leaf from DRAM before the page is locked, so the
  // lock comes hundreds of cycles later and L's request can be sent later too.
  localparam int unsigned WarmOffsetMax = 20;
  localparam int unsigned ColdOffsetMax = 320;
  localparam int unsigned ColdPercent = 50;

  // Cores that hold and read L, and the core whose clean lines fill L's set in the victim case
  localparam int unsigned HolderOfL = 0;
  localparam int unsigned ReaderOfL = 1;
  localparam int unsigned SetHolder = 3;
  localparam int unsigned SetLines = SfWays - 1;

  typedef enum int unsigned {
    KindWriteUnique,
    KindWriteBack,
    KindForward,
    KindVictim
  } kind_e;

  // Port and key ID that a failed line's record must carry
  typedef struct {
    int unsigned port;
    keyid_t      keyid;
  } owner_t;

  // Tests of this module
  string known[$] = '{
      "poison_order_wu_int",
      "poison_order_wb_int",
      "poison_order_fwd_int",
      "poison_order_victim_int",
      "poison_rewrite_wu_int",
      "poison_rewrite_wb_int"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  function automatic line_addr_t page_line(region_t r, int unsigned idx);
    return tb_top.u_mp_tests.page_line(r, PageNumber, idx);
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KindWriteUnique: return "WriteUnique from the DMA port";
      KindWriteBack: return $sformatf("WriteBack from core %0d", HolderOfL);
      KindForward:
      return $sformatf("ReadShared forward from core %0d to core %0d", HolderOfL, ReaderOfL);
      default: return $sformatf("victim write-back from core %0d", HolderOfL);
    endcase
  endfunction

  // One plaintext line of a filter set
  function automatic line_addr_t set_member(sf_set_t set, int unsigned offset);
    line_addr_t base = line_addr_t'({tb_top.u_poison_tests.region_of(ModePlain), 24'(0)});
    return set_line(set, int'(base >> SfSetW) + SetTagOffset + offset);
  endfunction

  // A filter set that none of the lines given uses
  function automatic sf_set_t busy_set(line_addr_t lines[$]);
    sf_set_t set;
    bit used;
    do begin
      set  = sf_set_t'($urandom_range(0, SfSets - 1));
      used = 0;
      foreach (lines[i]) used |= line_set(lines[i]) == set;
    end while (used);
    return set;
  endfunction

  // Lines whose writes fail twice, with the owner of each record
  owner_t failing[line_addr_t];

  // Traffic of the race while a case runs
  bit watching;
  line_addr_t line_l;
  line_addr_t line_m;
  line_addr_t line_x;
  line_addr_t line_trigger;
  line_addr_t write_line[axi_id_t];
  int unsigned errors_seen[line_addr_t];
  longint unsigned failed_at[line_addr_t];
  bit set_reads_seen[line_addr_t];
  longint unsigned l_request;
  longint unsigned l_snoop_data;
  longint unsigned l_bresp[$];
  logic [1:0] l_bresp_code[$];
  longint unsigned l_reads[$];
  longint unsigned m_reads[$];
  longint unsigned x_request;

  always @(posedge tb_top.clk) begin
    if (watching) begin
      line_addr_t line;

      // Map write IDs to data lines
      if (tb_top.awvalid && tb_top.awready) begin
        if (tb_ref_pkg::data_line(tb_top.awaddr, line)) write_line[tb_top.awid] = line;
        else write_line.delete(tb_top.awid);
      end

      // Second error of a failing line: the model follows the counter that the write took
      if (tb_top.bvalid && tb_top.bready && write_line.exists(tb_top.bid)) begin
        line = write_line[tb_top.bid];
        if (line == line_l) begin
          l_bresp.push_back(cycle);
          l_bresp_code.push_back(tb_top.bresp);
        end
        if (failing.exists(line) && tb_top.bresp != AxiOkay) begin
          if (!errors_seen.exists(line)) errors_seen[line] = 0;
          errors_seen[line]++;
          if (errors_seen[line] == 2) begin
            failed_at[line] = cycle;
            tb_ref_pkg::write_failed(line);
          end
        end
      end

      // Reads of L and M, which only the re-encryption issues in this window
      if (tb_top.arvalid && tb_top.arready && tb_ref_pkg::data_line(tb_top.araddr, line)) begin
        if (line == line_l) l_reads.push_back(cycle);
        if (line == line_m) m_reads.push_back(cycle);
      end

      // Requests that start L's write, X and the reads of L's set, and the holder's data for L
      for (int p = 0; p < NumPorts; p++) begin
        if (!tb_top.req_valid[p]) continue;
        line = tb_top.req_msg[p].addr;
        if (line == line_trigger && l_request == 0) l_request = cycle;
        if (line == line_x && x_request == 0) x_request = cycle;
        if (set_reads_seen.exists(line)) set_reads_seen[line] = 1;
      end
      if (l_request != 0 && l_snoop_data == 0 && tb_top.adat_valid[HolderOfL] &&
          tb_top.adat_msg[HolderOfL].op == AdatSnpData && tb_top.adat_msg[HolderOfL].beat)
        l_snoop_data = cycle;
    end
  end

  task automatic watch(input line_addr_t l, input line_addr_t trigger, input line_addr_t m,
                       input line_addr_t x);
    line_l = l;
    line_trigger = trigger;
    line_m = m;
    line_x = x;
    write_line.delete();
    errors_seen.delete();
    failed_at.delete();
    l_bresp.delete();
    l_bresp_code.delete();
    l_reads.delete();
    m_reads.delete();
    l_request = 0;
    l_snoop_data = 0;
    x_request = 0;
    watching = 1;
  endtask

  // WriteGo of the request that rewrites L, on the port that sent it
  int unsigned rewrite_port;
  longint unsigned l_writego;

  always @(posedge tb_top.clk) begin
    if (watching && l_request != 0 && l_writego == 0 && tb_top.hrsp_valid[rewrite_port] &&
        tb_top.hrsp_msg[rewrite_port].op == HrspWriteGo)
      l_writego = cycle;
  end

  // Fail a line's write and its retry, and name the record it must make
  function automatic void arm_failure(line_addr_t a, int unsigned port);
    owner_t o;
    o.port = port;
    o.keyid = tb_top.agent_keyid(port);
    failing[a] = o;
    tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.u_mem.inject(1'b1, a, AxiSlvErr, 2);
  endfunction

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    tb_top.u_apb.read(addr, data);
  endtask

  // Every valid record is one memory write record of a failed line, with its request's port
  // and key ID. Which lines find a free record is free, so only the number of records and of
  // overflows comes from the model.
  task automatic check_records(input string tag, input line_addr_t l);
    bit recorded[line_addr_t];
    int unsigned valid = 0;
    logic [31:0] overflow;
    logic [31:0] irq_status;
    string l_record;
    foreach (failing[a])
      tb_ref_pkg::expect_record(ErrMemWrite, a, failing[a].keyid, port_idx_t'(failing[a].port));
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      line_addr_t addr;
      apb_read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      valid++;
      apb_read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      apb_read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      apb_read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      addr = {hi[3:0], lo[31:6]};
      tb_check(info[7:4] == ErrMemWrite && failing.exists(addr) && !recorded.exists(addr),
               $sformatf(
               "%s: record %0d is class %0d of line %h, expected one memory write record per failed line",
               tag,
               n,
               info[7:4],
               addr
               ));
      if (failing.exists(addr))
        tb_check(
            count[15:0] == 1 && info[10:8] == failing[addr].port &&
                     info[21:16] == failing[addr].keyid,
            $sformatf(
            "%s: record %0d of line %h: count %0d port %0d key ID %0d, expected 1, %0d and %0d",
            tag,
            n,
            addr,
            count[15:0],
            info[10:8],
            info[21:16],
            failing[addr].port,
            failing[addr].keyid
            ));
      recorded[addr] = 1;
    end
    tb_check(valid == tb_ref_pkg::records.size(), $sformatf(
             "%s: %0d valid records, expected %0d", tag, valid, tb_ref_pkg::records.size()));
    apb_read(RegErrOverflow, overflow);
    tb_check(overflow[15:0] == tb_ref_pkg::record_overflow, $sformatf(
             "%s: ERR_OVERFLOW %0d, expected %0d", tag, overflow[15:0], tb_ref_pkg::record_overflow
             ));
    apb_read(RegIrqStatus, irq_status);
    l_record = recorded.exists(l) ? "present" : "overflowed";
    tb_check(irq_status[15:0] == 16'(1 << ErrMemWrite), $sformatf(
             "%s: IRQ_STATUS %h, expected memory write records only", tag, irq_status[15:0]));
    tb_info($sformatf(
            "%s: %0d records for %0d failed lines, ERR_OVERFLOW %0d, L's record %0s",
            tag,
            valid,
            failing.size(),
            overflow[15:0],
            l_record
            ));
  endtask

  task automatic check_keyid_locks(input string tag, input keyid_t key);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [63:0] locks;
    apb_read(RegKeyidLockLo, lo);
    apb_read(RegKeyidLockHi, hi);
    locks = {hi, lo};
    tb_check(locks == '0, $sformatf(
             "%s: KEYID_LOCK reads %h, expected no key ID locked (bit of key ID %0d is %0d)",
             tag,
             locks,
             key,
             locks[key]
             ));
  endtask

  // Clear records, the overflow count and key ID locks in the block and the model
  task automatic clear_errors();
    tb_top.u_poison_tests.clean_slate();
    tb_top.u_apb.write(RegErrOverflow, 32'h0);
    tb_ref_pkg::record_overflow = 0;
  endtask

  // Wait until the first write of every line of the busy set has reached memory
  task automatic wait_writes(input string name, input line_addr_t lines[$], inout bit reached);
    int unsigned waited = 0;
    forever begin
      int unsigned arrived = 0;
      foreach (lines[i]) if (tb_top.u_tests.wr_count(lines[i]) != 0) arrived++;
      if (arrived == lines.size()) return;
      if (waited >= ArrivalLimit) begin
        reached = 0;
        tb_error($sformatf(
                 "%s: set-up: %0d of %0d writes of the filter set reached memory within %0d cycles",
                 name,
                 arrived,
                 lines.size(),
                 ArrivalLimit
                 ));
        return;
      end
      @(posedge tb_top.clk);
      waited++;
    end
  endtask

  task automatic wait_line_write(input line_addr_t a, input int unsigned writes_before,
                                 inout bit reached);
    int unsigned waited = 0;
    int unsigned writes = writes_before;
    while (writes == writes_before) begin
      if (waited >= ArrivalLimit) begin
        reached = 0;
        return;
      end
      @(posedge tb_top.clk);
      waited++;
      writes = tb_top.u_tests.wr_count(a);
    end
  endtask

  // Wait until every read of L's set has reached the block, and its decision is made
  task automatic wait_set_reads(input string name, inout bit reached);
    int unsigned waited = 0;
    forever begin
      int unsigned seen = 0;
      foreach (set_reads_seen[a]) if (set_reads_seen[a]) seen++;
      if (seen == set_reads_seen.size()) break;
      if (waited >= ArrivalLimit) begin
        reached = 0;
        tb_error($sformatf(
                 "%s: set-up: %0d of %0d reads of L's set reached the block within %0d cycles",
                 name,
                 seen,
                 set_reads_seen.size(),
                 ArrivalLimit
                 ));
        return;
      end
      @(posedge tb_top.clk);
      waited++;
    end
    repeat (DecisionCycles) @(posedge tb_top.clk);
  endtask

  function automatic bit read_after(longint unsigned reads[$], longint unsigned t);
    foreach (reads[i]) if (reads[i] > t) return 1;
    return 0;
  endfunction

  function automatic longint unsigned first_after(longint unsigned reads[$], longint unsigned t);
    foreach (reads[i]) if (reads[i] > t) return reads[i];
    return 0;
  endfunction

  function automatic string join_times(longint unsigned t[$]);
    string s = "";
    foreach (t[i]) s = {s, (i == 0) ? "" : " ", $sformatf("%0d", t[i])};
    return (s == "") ? "none" : s;
  endfunction

  // Second errors of the other failed lines, in cycles from L's
  function automatic string join_offsets(longint unsigned t0);
    longint offsets[$];
    string  s = "";
    foreach (failed_at[a])
    if (a != line_l) offsets.push_back(longint'(failed_at[a]) - longint'(t0));
    offsets.sort();
    foreach (offsets[i]) s = {s, (i == 0) ? "" : " ", $sformatf("%0d", offsets[i])};
    return s;
  endfunction

  function automatic void report_race(string name, longint unsigned l_comp);
    tb_info($sformatf(
            "%s: L's request at %0d, X's at %0d; L's write responses at %s; L's Comp at %0d",
            name,
            l_request,
            x_request,
            join_times(
                l_bresp
            ),
            l_comp
            ));
    tb_info($sformatf(
            "%s: reads of L at %s, of M at %s", name, join_times(l_reads), join_times(m_reads)));
    tb_info($sformatf(
            "%s: second errors of the other failed lines, in cycles from L's: %s",
            name,
            join_offsets(
                l_bresp.size() > 1 ? l_bresp[1] : 0
            )
            ));
  endfunction

  // A request that must get CompData without poison and with the data given
  function automatic void expect_data(string what, tb_result_t r, cache_state_e state,
                                      line_data_t data);
    tb_check(r.done && r.got_data && !r.poison && r.state == state && r.data == data, $sformatf(
             "%s: poison %0d state %s, data %0s, expected %s and the data held",
             what,
             r.poison,
             state_name(
                 r.state
             ),
             (r.data == data) ? "as held" : "not as held",
             state_name(
                 state
             )
             ));
  endfunction

  // Set-up of the page: M and L written once each under the tenant key ID, X at minor 127
  task automatic page_setup(input string name, input line_addr_t l, input line_addr_t m,
                            input line_addr_t x);
    tb_info($sformatf("%s: the DMA port writes M %h and L %h, then X %h to minor 127", name, m, l, x
            ));
    tb_top.u_poison_tests.write_full(name, PortDma, m, random_line());
    tb_top.u_poison_tests.write_full(name, PortDma, l, random_line());
    tb_top.u_reenc_tests.drive_minor(PortDma, x, MinorMax);
    tb_top.u_mp_tests.settle(DrainLimit);
  endtask

  // Failing writes of one filter set S1 are held, then L's write starts and X overflows.
  // Every held response is then released, each write and its retry fail, and the marks of
  // S1 queue in front of L's while the re-encryption of the page checks L.
  task automatic order_case(input string name, input kind_e kind);
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    line_addr_t l = page_line(r, LineFailed);
    line_addr_t m = page_line(r, LineServed);
    line_addr_t x = page_line(r, LineOverflow);
    int unsigned writes = $urandom_range(WritesMin, WritesMax);
    int unsigned held = $urandom_range(HeldMin, HeldMax);
    int unsigned overflow_delay = $urandom_range(OverflowDelayMin, OverflowDelayMax);
    int unsigned release_delay = $urandom_range(ReleaseDelayMin, ReleaseDelayMax);
    int unsigned read_latency = $urandom_range(ReadLatencyMin, ReadLatencyMax);
    int unsigned cores = (kind == KindVictim) ? NumCores - 1 : NumCores;
    int unsigned set_reads = (kind == KindVictim) ? SetLines : 0;
    sf_set_t set;
    line_addr_t set_lines[$];
    line_addr_t w_lines[WritesMax];
    int unsigned w_port[WritesMax];
    tb_result_t w_res[WritesMax];
    line_addr_t c_lines[HeldMax];
    int unsigned c_holder[HeldMax];
    int unsigned c_reader[HeldMax];
    line_data_t c_data[HeldMax];
    tb_result_t c_res[HeldMax];
    line_addr_t v_lines[SetLines];
    line_data_t v_data[SetLines];
    tb_result_t v_res[SetLines];
    line_addr_t z;
    line_addr_t trigger;
    int unsigned l_port;
    line_data_t l_held;
    tb_result_t rl;
    tb_result_t rx;
    tb_result_t res;
    int unsigned launched = 0;
    int unsigned finished = 0;
    int unsigned pages0;
    int unsigned l_writes;
    bit reached = 1;
    logic [31:0] mac_fails;
    keyid_t key;

    // Region, policy and the page
    tb_top.u_poison_tests.start(ModeIntegrity);
    key = tb_top.agent_keyid(PortDma);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, AgentOutstanding, 0);
    page_setup(name, l, m, x);

    // Choose S1 away from the sets of the page's lines
    set = busy_set('{l, m, x});
    tb_info($sformatf(
            "%s: L %h by %s; filter set %h takes %0d failing WriteUniques and %0d failing dirty captures; X follows after %0d cycles, responses held until %0d cycles after L's write",
            name,
            l,
            kind_name(
                kind
            ),
            set,
            writes,
            held,
            overflow_delay,
            release_delay
            ));

    // Make the lines of S1 Modified in their holders
    for (int i = 0; i < held; i++) begin
      c_lines[i]  = set_member(set, HeldTagOffset + i);
      c_holder[i] = i % cores;
      c_reader[i] = (c_holder[i] + 1 + (i / cores) % (cores - 1)) % cores;
      tb_top.u_mp_tests.store(c_holder[i], c_lines[i], res);
      tb_check(res.done && !res.poison && !res.err, $sformatf(
               "%s: store of %h by core %0d failed", name, c_lines[i], c_holder[i]));
      set_lines.push_back(c_lines[i]);
    end
    for (int j = 0; j < writes; j++) begin
      w_lines[j] = set_member(set, j);
      w_port[j]  = j % NumCores;
      set_lines.push_back(w_lines[j]);
    end

    // Make L Modified in its holder, and in the victim case fill L's set with clean lines
    if (kind != KindWriteUnique) begin
      tb_top.u_mp_tests.store(HolderOfL, l, res);
      tb_check(res.done && !res.poison && !res.err, $sformatf(
               "%s: store of L %h by core %0d failed", name, l, HolderOfL));
    end
    set_reads_seen.delete();
    for (int v = 0; v < set_reads; v++) begin
      v_lines[v] = set_member(line_set(l), VictimTagOffset + v);
      tb_top.u_mp_tests.load(SetHolder, v_lines[v], res);
      tb_check(res.done && res.got_data && !res.poison && res.state == StateE, $sformatf(
               "%s: ReadShared of %h by core %0d failed", name, v_lines[v], SetHolder));
      set_reads_seen[v_lines[v]] = 0;
    end
    z = set_member(line_set(l), VictimTagOffset + SetLines);
    tb_top.u_mp_tests.settle(DrainLimit);
    for (int i = 0; i < held; i++) c_data[i] = tb_ref_pkg::latest(c_lines[i]);
    for (int v = 0; v < set_reads; v++) v_data[v] = tb_ref_pkg::latest(v_lines[v]);
    l_held = tb_ref_pkg::latest(l);

    // Fail every write of L and of S1 twice, and hold every write response
    case (kind)
      KindWriteUnique: l_port = PortDma;
      KindForward: l_port = ReaderOfL;
      default: l_port = HolderOfL;
    endcase
    failing.delete();
    for (int j = 0; j < writes; j++) arm_failure(w_lines[j], w_port[j]);
    for (int i = 0; i < held; i++) arm_failure(c_lines[i], c_reader[i]);
    arm_failure(l, l_port);
    tb_ref_pkg::reenc_mac_fail[l] = 1;
    tb_top.u_poison_tests.clear_event(EvtDataMacFail);
    pages0   = tb_ref_pkg::reenc_pages_done;
    l_writes = tb_top.u_tests.wr_count(l);
    trigger  = (kind == KindVictim) ? z : l;
    watch(l, trigger, m, x);
    tb_top.u_mem.hold_bresp = 1;

    // Send the WriteUniques and ReadShareds of S1
    tb_info($sformatf(
            "%s: cores send %0d WriteUniques and %0d ReadShareds to filter set %h",
            name,
            writes,
            held,
            set
            ));
    for (int j = 0; j < writes; j++) begin
      automatic int unsigned k = j;
      launched++;
      fork
        begin
          tb_top.u_tests.write_unique(w_port[k], w_lines[k], '1, random_line(), w_res[k]);
          finished++;
        end
      join_none
    end
    for (int i = 0; i < held; i++) begin
      automatic int unsigned k = i;
      launched++;
      fork
        begin
          tb_top.core_load(c_reader[k], c_lines[k], c_res[k]);
          finished++;
        end
      join_none
    end
    wait_writes(name, set_lines, reached);

    // Keep every other way of L's set busy with a read whose snoop waits in its holder
    if (reached && kind == KindVictim) begin
      tb_info($sformatf(
              "%s: core %0d holds its snoops while the DMA and debug ports read %0d lines of L's set",
              name,
              SetHolder,
              set_reads
              ));
      tb_top.core_snoop_knobs(SetHolder, 1, 0, 0);
      for (int v = 0; v < set_reads; v++) begin
        automatic int unsigned k = v;
        launched++;
        fork
          begin
            tb_top.u_tests.request((k % 2 == 0) ? PortDma : PortDebug, ReqReadOnce, v_lines[k],
                                   v_res[k]);
            finished++;
          end
        join_none
      end
      wait_set_reads(name, reached);
    end

    // Start L's write and, after the delay, the overflowing WriteUnique of X
    if (reached) begin
      tb_info($sformatf(
              "%s: every write of S1 waits for its response; L's %s", name, kind_name(kind)));
      launched += 2;
      fork
        begin
          case (kind)
            KindWriteUnique: tb_top.u_tests.write_unique(PortDma, l, '1, random_line(), rl);
            KindWriteBack: tb_top.core_evict(HolderOfL, l, rl);
            KindForward: tb_top.core_load(ReaderOfL, l, rl);
            default: tb_top.core_load(SetHolder, z, rl);
          endcase
          finished++;
        end
        begin
          bit snooped = kind inside {KindForward, KindVictim};
          int unsigned waited = 0;
          while ((snooped ? l_snoop_data : l_request) == 0 && waited < ArrivalLimit) begin
            @(posedge tb_top.clk);
            waited++;
          end
          repeat (overflow_delay) @(posedge tb_top.clk);
          tb_info($sformatf("%s: the debug port sends the 128th WriteUnique of X %h", name, x));
          tb_top.u_tests.write_unique(PortDebug, x, '1, random_line(), rx);
          finished++;
        end
      join_none

      // Release the responses once L's write waits for its own
      wait_line_write(l, l_writes, reached);
      if (!reached)
        tb_error($sformatf(
                 "%s: set-up: L's write did not reach memory within %0d cycles, so it did not take its counter ahead of X's overflow",
                 name,
                 ArrivalLimit
                 ));
      else repeat (release_delay) @(posedge tb_top.clk);
    end
    tb_info($sformatf(
            "%s: release the held write responses in any order, reads answered after %0d cycles, retries after %0d to %0d",
            name,
            read_latency,
            RetryLatencyMin,
            RetryLatencyMax
            ));
    tb_top.u_mem.set_latency(read_latency, read_latency, RetryLatencyMin, RetryLatencyMax);
    tb_top.u_mem.reorder = 1;
    tb_top.u_mem.hold_bresp = 0;
    tb_top.core_snoop_knobs(SetHolder, 0, 0, 0);
    while (finished < launched) @(posedge tb_top.clk);
    tb_top.u_mp_tests.settle(DrainLimit);
    tb_top.u_mem.set_latency(MemLatency, MemLatency, MemLatency, MemLatency);
    tb_top.u_mem.reorder = 0;
    watching = 0;
    if (!reached) tb_top.finish_test();

    // Show the race and check that the case was reached
    report_race(name, (kind == KindWriteUnique) ? rl.t_done : 0);
    if (l_bresp.size() < 2 || l_bresp_code[0] == AxiOkay || l_bresp_code[1] == AxiOkay) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: L's write and its retry were not both answered with an error", name));
    end else if (m_reads.size() == 0 || !read_after(l_reads, l_bresp[1])) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: the re-encryption did not read L after L's write had failed twice", name
               ));
    end
    if (!reached) tb_top.finish_test();
    check_count++;
    tb_info($sformatf(
            "%s: the re-encryption read L %0d cycles after L's second error",
            name,
            first_after(
                l_reads, l_bresp[1]
            ) - l_bresp[1]
            ));

    // Outcomes of the requests
    for (int j = 0; j < writes; j++) begin
      tb_check(w_res[j].done && w_res[j].got_comp && w_res[j].err, $sformatf(
               "%s: failed WriteUnique of %h: Comp %0d err %0d, expected Comp with err",
               name,
               w_lines[j],
               w_res[j].got_comp,
               w_res[j].err
               ));
    end
    for (int i = 0; i < held; i++)
      expect_data($sformatf("%s: forwarded ReadShared of %h", name, c_lines[i]), c_res[i], StateS,
                  c_data[i]);
    for (int v = 0; v < set_reads; v++)
      expect_data($sformatf("%s: ReadOnce of %h", name, v_lines[v]), v_res[v], StateI, v_data[v]);
    case (kind)
      KindWriteUnique:
      tb_check(rl.done && rl.got_comp && rl.err, $sformatf(
               "%s: WriteUnique of L: Comp %0d err %0d, expected Comp with err",
               name,
               rl.got_comp,
               rl.err
               ));
      KindWriteBack:
      tb_check(rl.done && rl.got_writego, $sformatf(
               "%s: WriteBack of L: WriteGo %0d, expected WriteGo", name, rl.got_writego));
      KindForward: expect_data({name, ": forwarded ReadShared of L"}, rl, StateS, l_held);
      default: begin
        expect_data($sformatf("%s: ReadShared of %h", name, z), rl, StateE, tb_ref_pkg::latest(z));
        tb_top.u_mp_tests.expect_state(name, HolderOfL, l, StateI);
      end
    endcase
    tb_check(rx.done && rx.got_writego && rx.got_comp && !rx.err, $sformatf(
             "%s: overflowing WriteUnique of X: WriteGo %0d Comp %0d err %0d",
             name,
             rx.got_writego,
             rx.got_comp,
             rx.err
             ));
    void'(tb_top.u_reenc_tests.reenc_time(name, PortDebug, pages0));
    tb_check(tb_top.u_mem.rules_left() == 0, $sformatf(
             "%s: %0d injected errors unused", name, tb_top.u_mem.rules_left()));
    foreach (failing[a])
      tb_check(errors_seen.exists(a) && errors_seen[a] == 2, $sformatf(
               "%s: line %h saw %0d write errors, expected 2",
               name,
               a,
               errors_seen.exists(
                   a
               ) ? errors_seen[a] : 0
               ));

    // Memory write records only, no data MAC failure and no lock
    check_records(name, l);
    tb_top.u_poison_tests.read_event(EvtDataMacFail, mac_fails);
    tb_check(mac_fails == 0, $sformatf("%s: DATA_MAC_FAIL reads %0d, expected 0", name, mac_fails));
    check_keyid_locks(name, key);
    tb_top.mp_check_locks();
    if (error_count != 0) tb_top.u_poison_tests.show_records(name);

    // M is served under the key ID, and L and every failed line of S1 read as poison
    tb_info($sformatf("%s: M %h is served under key ID %0d, L %h reads as poison", name, m, key, l
            ));
    tb_top.u_poison_tests.expect_served(name, PortDma, m, tb_ref_pkg::latest(m));
    tb_top.u_poison_tests.expect_poisoned(name, PortDma, l);
    tb_top.u_poison_tests.expect_poisoned(name, PortDebug, l);
    foreach (failing[a]) if (a != l) tb_top.u_poison_tests.expect_poisoned(name, PortDebug, a);

    // Clear records and locks, then end the poison of every failed line
    clear_errors();
    tb_info($sformatf("%s: full WriteUniques end the poison of %0d lines", name, failing.size()));
    foreach (failing[a]) begin
      if (a == l) continue;
      tb_top.u_poison_tests.write_full(name, PortDebug, a, random_line());
      tb_ref_pkg::poison_allowed.delete(a);
    end
    tb_top.u_poison_tests.rewrite(name, PortDebug, l);
    tb_top.u_poison_tests.expect_no_mac_failure(name);
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  // Poison L while core 0 holds it Modified: the re-encryption's write of L fails twice, which
  // sets the poison flag of L's entry and leaves core 0 its Unique holder. X is then driven to
  // minor 127 again.
  task automatic poison_held(input string name, input line_addr_t l, input line_addr_t x,
                             input int unsigned x_port, input keyid_t key);
    tb_result_t res;
    line_addr_t none[$];
    tb_info($sformatf("%s: core %0d stores L %h and holds it Modified", name, HolderOfL, l));
    tb_top.u_mp_tests.store(HolderOfL, l, res);
    tb_check(res.done && !res.poison && !res.err, $sformatf(
             "%s: store of L %h by core %0d failed", name, l, HolderOfL));
    tb_info($sformatf("%s: SLVERR twice on the re-encryption's write of L", name));
    tb_top.u_mem.inject(1'b1, l, AxiSlvErr, 2);
    tb_ref_pkg::reenc_not_written[l] = 1;
    tb_ref_pkg::poison_required[l] = 1;
    tb_ref_pkg::poison_allowed[l] = 1;
    tb_ref_pkg::merge_unknown[l] = 1;
    tb_top.u_poison_reenc_tests.overflow(name, x_port, x, none);
    tb_check(tb_top.u_mem.rules_left() == 0, $sformatf(
             "%s: %0d injected errors unused", name, tb_top.u_mem.rules_left()));
    tb_top.u_mem.clear_rules();
    tb_ref_pkg::expect_record(ErrMemWrite, l, key, port_idx_t'(x_port));
    tb_top.u_poison_tests.expect_no_mac_failure(name);
    tb_top.u_mp_tests.expect_state(name, HolderOfL, l, StateM);
    tb_top.u_poison_tests.clean_slate();
    tb_top.u_reenc_tests.drive_minor(x_port, x, MinorMax);
    tb_top.u_mp_tests.settle(DrainLimit);
  endtask

  // L's data write fails twice and its mark completes. A full-mask WriteUnique or a WriteBack of
  // L follows the 128th WriteUnique of X within a few cycles, so that it is decided on L's
  // poisoned entry before the page lock and waits for its counter behind the overflow while the
  // re-encryption reads L's old data, which fails its MAC.
  task automatic rewrite_case(input string name, input kind_e kind);
    region_t r = tb_top.u_poison_tests.region_of(ModeIntegrity);
    line_addr_t l = page_line(r, LineFailed);
    line_addr_t m = page_line(r, LineServed);
    line_addr_t x = page_line(r, LineOverflow);
    page_addr_t page = line_page(l);
    bit from_dma = 1'($urandom_range(0, 1));
    int unsigned x_port = from_dma ? PortDebug : PortDma;
    int unsigned l_port = (kind == KindWriteBack) ? HolderOfL : (from_dma ? PortDma : PortDebug);
    bit cold = $urandom_range(0, 99) < ColdPercent;
    int offset = $urandom_range(0, cold ? ColdOffsetMax : WarmOffsetMax);
    line_data_t l_data = random_line();
    longint unsigned last_line;
    major_t major0;
    major_t major1;
    minor_t l_minor;
    int unsigned pages0;
    tb_result_t rx;
    tb_result_t rl;
    bit reached = 1;
    keyid_t key;

    // Take the timing from plusargs where given. A negative offset sends L's request first,
    // which probes the set-up checks.
    void'($value$plusargs("rewrite_offset=%d", offset));
    void'($value$plusargs("rewrite_cold=%d", cold));

    // Region, policy and the page
    tb_top.u_poison_tests.start(ModeIntegrity);
    key = tb_top.agent_keyid(PortDma);
    page_setup(name, l, m, x);

    // Poison L by a write that fails twice
    if (kind == KindWriteUnique) begin
      tb_top.u_poison_tests.write_fails(name, x_port, l);
      tb_top.u_mp_tests.settle(DrainLimit);
      tb_top.check_records();
      tb_top.u_poison_tests.expect_poisoned(name, PortDma, l);
      tb_top.u_poison_tests.expect_poisoned(name, PortDebug, l);
      tb_top.u_poison_tests.clean_slate();
    end else begin
      poison_held(name, l, x, x_port, key);
    end

    // Empty the metadata cache for some seeds
    if (cold) begin
      tb_info($sformatf("%s: clean and invalidate the metadata cache", name));
      tb_top.mp_md_clean_inv();
      tb_top.u_mp_tests.settle(DrainLimit);
    end

    // Send X's overflowing write, then the write of L
    tb_info($sformatf(
            "%s: the %s port sends the 128th WriteUnique of X %h, and %0d cycles after it %s rewrites L %h",
            name,
            tb_top.u_poison_tests.port_name(
                x_port
            ),
            x,
            offset,
            (kind == KindWriteBack) ? kind_name(
                kind
            ) : $sformatf(
                "a full-mask WriteUnique from the %s port", tb_top.u_poison_tests.port_name(l_port)
            ),
            l
            ));
    tb_ref_pkg::reenc_mac_fail[l] = 1;
    tb_top.u_poison_tests.clear_event(EvtDataMacFail);
    pages0 = tb_ref_pkg::reenc_pages_done;
    major0 = tb_ref_pkg::mp_page_major(page);
    failing.delete();
    rewrite_port = l_port;
    l_writego = 0;
    watch(l, l, m, x);
    fork
      begin
        int unsigned waited = 0;
        while (offset < 0 && l_request == 0 && waited < ArrivalLimit) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (offset < 0) repeat (-offset) @(posedge tb_top.clk);
        tb_top.u_tests.write_unique(x_port, x, '1, random_line(), rx);
      end
      begin
        int unsigned waited = 0;
        while (offset >= 0 && x_request == 0 && waited < ArrivalLimit) begin
          @(posedge tb_top.clk);
          waited++;
        end
        if (offset >= 0) repeat (offset) @(posedge tb_top.clk);
        if (kind == KindWriteBack) tb_top.core_evict(HolderOfL, l, rl);
        else tb_top.u_tests.write_unique(l_port, l, '1, l_data, rl);
      end
    join
    tb_top.u_mp_tests.settle(DrainLimit);
    watching = 0;

    // Show the race
    last_line = tb_ref_pkg::reenc_line_t;
    major1 = tb_ref_pkg::mp_page_major(page);
    l_minor = tb_ref_pkg::mp_minor(l);
    tb_info($sformatf(
            "%s: X's request at %0d, L's at %0d, L's WriteGo at %0d; reads of L at %s, of M at %s",
            name,
            x_request,
            l_request,
            l_writego,
            join_times(
                l_reads
            ),
            join_times(
                m_reads
            )
            ));
    tb_info($sformatf(
            "%s: last line written by the re-encryption at %0d, X's write response at %0d, L's write responses at %s, L's request done at %0d",
            name,
            last_line,
            tb_ref_pkg::reenc_bresp_t,
            join_times(
                l_bresp
            ),
            rl.t_done
            ));

    // The write of L must be decided before the lock, wait for its counter behind X's, and meet
    // the re-encryption's read of L
    if (l_writego == 0 || last_line == 0 || l_writego >= last_line) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: L's WriteGo at %0d is not before the re-encryption's last line write at %0d, so L's write was ordered after the page lock",
               name,
               l_writego,
               last_line
               ));
    end else if (!read_after(l_reads, x_request)) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: the re-encryption did not read L, so no check met L's old data", name));
    end else if (major1 != major0 + major_t'(1) || l_minor != minor_t'(2)) begin
      reached = 0;
      tb_error($sformatf(
               "%s: set-up: L's write left major %0d minor %0d, expected %0d and 2, so it took its counter before the lock",
               name,
               major1,
               l_minor,
               major0 + major_t'(1)
               ));
    end
    if (!reached) tb_top.finish_test();
    check_count++;
    tb_info($sformatf(
            "%s: L's write was decided before the lock, the re-encryption read L %0d cycles after X's request, and L's write took (major + 1, 2)",
            name,
            first_after(
                l_reads, x_request
            ) - x_request
            ));

    // Outcomes of both requests
    tb_check(rx.done && rx.got_writego && rx.got_comp && !rx.err, $sformatf(
             "%s: overflowing WriteUnique of X: WriteGo %0d Comp %0d err %0d",
             name,
             rx.got_writego,
             rx.got_comp,
             rx.err
             ));
    if (kind == KindWriteBack) begin
      tb_check(rl.done && rl.got_writego, $sformatf(
               "%s: WriteBack of L: WriteGo %0d, expected WriteGo", name, rl.got_writego));
      tb_top.u_mp_tests.expect_state(name, HolderOfL, l, StateI);
      tb_ref_pkg::poison_required.delete(l);
      tb_ref_pkg::merge_unknown.delete(l);
    end else begin
      tb_check(rl.done && rl.got_writego && rl.got_comp && !rl.err && rl.t_done > last_line,
               $sformatf(
               "%s: WriteUnique of L: WriteGo %0d Comp %0d err %0d at %0d, expected Comp without err after %0d",
               name,
               rl.got_writego,
               rl.got_comp,
               rl.err,
               rl.t_done,
               last_line
               ));
      tb_check(tb_ref_pkg::latest(l) == l_data, $sformatf(
               "%s: the model does not hold the WriteUnique's data as L's latest", name));
    end
    tb_ref_pkg::poison_allowed.delete(l);
    void'(tb_top.u_reenc_tests.reenc_time(name, x_port, pages0));

    // No record, no data MAC failure and no lock
    tb_top.u_poison_tests.expect_no_mac_failure(name);
    check_keyid_locks(name, key);

    // L reads back its new data, and M is served
    tb_info($sformatf("%s: L %h reads back its new data and M %h is served", name, l, m));
    tb_top.u_poison_tests.expect_served(name, PortDma, l, tb_ref_pkg::latest(l));
    tb_top.u_poison_tests.expect_served(name, PortDebug, m, tb_ref_pkg::latest(m));
    tb_top.u_poison_tests.expect_no_mac_failure(name);
    tb_top.u_reenc_tests.finish_reenc();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "poison_order_wu_int": order_case(name, KindWriteUnique);
      "poison_order_wb_int": order_case(name, KindWriteBack);
      "poison_order_fwd_int": order_case(name, KindForward);
      "poison_order_victim_int": order_case(name, KindVictim);
      "poison_rewrite_wu_int": rewrite_case(name, KindWriteUnique);
      "poison_rewrite_wb_int": rewrite_case(name, KindWriteBack);
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
