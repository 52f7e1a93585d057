// Page re-encryption test sequences

module tb_reenc_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionPlain = 6'd7;
  localparam region_t RegionFar = 6'd13;
  localparam int unsigned MaxDriveWrites = 200;
  localparam int unsigned ReencTimeTarget = 900;
  localparam real ThroughputTarget = 0.70;

  // Tests of this module
  string known[$] = '{
      "reenc_basic",
      "reenc_tenants",
      "reenc_writeback_during",
      "reenc_row1",
      "reenc_row16",
      "reenc_mac_fail",
      "reenc_axi_err",
      "reenc_reset",
      "reenc_region_init",
      "locked_discard",
      "reenc_perf",
      "reenc_random"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // What a line of a page held before its re-encryption
  typedef struct {
    line_addr_t addr;
    keyid_t     keyid;
    line_data_t plain;
    minor_t     minor;
  } snap_t;

  // Last WriteData beat of each port
  longint unsigned last_wdata_t[NumPorts];

  always @(posedge tb_top.clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (tb_top.adat_valid[p] && tb_top.adat_msg[p].op == AdatWriteData && tb_top.adat_msg[p].beat)
        last_wdata_t[p] = cycle;
    end
  end

  // Requests through the memory protection tests' helpers
  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.u_mp_tests.request(a, op, addr, r);
  endtask

  task automatic write_unique(input int unsigned a, input line_addr_t addr, input byte_mask_t mask,
                              input line_data_t data, output tb_result_t r);
    tb_top.u_mp_tests.write_unique(a, addr, mask, data, r);
  endtask

  task automatic store(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.u_mp_tests.store(c, a, r);
  endtask

  task automatic evict(input int unsigned c, input line_addr_t a);
    tb_top.u_mp_tests.evict(c, a);
  endtask

  task automatic write_line(input int unsigned c, input line_addr_t a);
    tb_top.u_mp_tests.write_line(c, a);
  endtask

  task automatic settle(input int unsigned limit);
    tb_top.u_mp_tests.settle(limit);
  endtask

  task automatic init_region(input region_t r, input region_mode_e mode);
    tb_top.u_mp_tests.init_region(r, mode);
  endtask

  function automatic line_addr_t page_line(region_t r, int unsigned page, int unsigned idx);
    return {r, 18'(page), 6'(idx)};
  endfunction

  function automatic string mode_name(region_mode_e mode);
    return tb_top.u_mp_tests.mode_name(mode);
  endfunction

  function automatic void expect_result(string name, tb_result_t r, bit data, bit comp,
                                        cache_state_e state);
    tb_top.u_mp_tests.expect_result(name, r, data, comp, state);
  endfunction

  function automatic void expect_poison(string name, tb_result_t r);
    tb_top.u_mp_tests.expect_poison(name, r);
  endfunction

  function automatic void expect_state(string name, int unsigned c, line_addr_t a,
                                       cache_state_e state);
    tb_top.u_mp_tests.expect_state(name, c, a, state);
  endfunction

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mp_tests.wr_count(a);
  endfunction

  function automatic int unsigned rd_count(line_addr_t a);
    return tb_top.u_mp_tests.rd_count(a);
  endfunction

  function automatic int unsigned enc_count(line_addr_t a);
    axi_addr_t addr = tb_ref_pkg::mp_data_addr(a);
    return tb_ref_pkg::enc_log.exists(addr) ? tb_ref_pkg::enc_log[addr].size() : 0;
  endfunction

  // Write a line with full WriteUniques until its minor counter reaches the target
  task automatic drive_minor(input int unsigned port, input line_addr_t a, input minor_t target);
    tb_result_t  res;
    int unsigned n = 0;
    while (tb_ref_pkg::mp_minor(
        a
    ) < target) begin
      write_unique(port, a, '1, random_line(), res);
      tb_check(res.done && res.got_comp && !res.err && !res.poison, $sformatf(
               "drive: WriteUnique %0d of %h from port %0d failed", n + 1, a, port));
      n++;
      if (n >= MaxDriveWrites) begin
        tb_error($sformatf(
                 "drive: line %h at minor %0d after %0d writes", a, tb_ref_pkg::mp_minor(a), n));
        return;
      end
    end
    tb_info(
        $sformatf(
        "line %h at minor %0d after %0d writes from port %0d", a, tb_ref_pkg::mp_minor(a), n, port
        ));
  endtask

  // Lines of a page with a minor counter above 0, except one
  function automatic void snapshot_page(page_addr_t page, line_addr_t skip, output snap_t s[$]);
    s.delete();
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l = {page, page_line_t'(i)};
      snap_t n;
      if (l == skip || !tb_ref_pkg::mp_lines.exists(l) || tb_ref_pkg::mp_lines[l].minor == '0)
        continue;
      n.addr  = l;
      n.keyid = tb_ref_pkg::mp_lines[l].keyid;
      n.plain = tb_ref_pkg::mp_lines[l].plain;
      n.minor = tb_ref_pkg::mp_lines[l].minor;
      s.push_back(n);
    end
  endfunction

  // Ciphertext a line must hold after re-encryption under the given major counter
  function automatic line_data_t reenc_cipher(snap_t n, major_t major);
    cry_ctr_t ctr = data_ctr(tb_ref_pkg::mp_epoch[line_region(n.addr)], major, minor_t'(1));
    return n.plain ^ cipher_keystream(tb_ref_pkg::mp_keys[n.keyid], line_axi_addr(n.addr), ctr);
  endfunction

  // DRAM of every snapshot line holds its plaintext encrypted with (epoch, major, 1)
  function automatic void check_reenc_data(string tag, snap_t s[$], major_t major);
    int unsigned good = 0;
    int unsigned later = 0;
    foreach (s[i]) begin
      if (tb_ref_pkg::poison_required.exists(s[i].addr)) continue;
      // A line written again after the sequence holds that write, which the model checked
      if (tb_ref_pkg::mp_minor(s[i].addr) > minor_t'(1)) begin
        later++;
        continue;
      end
      if (tb_top.u_mem.peek(s[i].addr) == reenc_cipher(s[i], major)) good++;
      else
        tb_error($sformatf(
                 "%s: line %h (minor %0d, key ID %0d) does not hold its encryption with major %0d minor 1",
                 tag,
                 s[i].addr,
                 s[i].minor,
                 s[i].keyid,
                 major
                 ));
      check_count++;
    end
    tb_info($sformatf(
            "%s: %0d re-encrypted lines hold the model's ciphertext, %0d written since",
            tag,
            good,
            later
            ));
  endfunction

  // After a clean-and-invalidate: the data MAC words of the re-encrypted lines
  function automatic void check_reenc_macs(string tag, snap_t s[$], major_t major);
    int unsigned good = 0;
    foreach (s[i]) begin
      line_data_t c;
      cry_ctr_t   ctr;
      if (tb_ref_pkg::poison_required.exists(s[i].addr)) continue;
      if (!tb_ref_pkg::mp_integrity(s[i].addr)) continue;
      if (tb_ref_pkg::mp_minor(s[i].addr) > minor_t'(1)) continue;
      ctr = data_ctr(tb_ref_pkg::mp_epoch[line_region(s[i].addr)], major, minor_t'(1));
      c   = reenc_cipher(s[i], major);
      if (tb_top.u_mem.dram_dmac(
              s[i].addr
          ) == cipher_tag(
              tb_ref_pkg::mp_keys[s[i].keyid], line_axi_addr(s[i].addr), ctr, c
          ))
        good++;
      else
        tb_error($sformatf("%s: data MAC of re-encrypted line %h is not the model's", tag, s[i].addr
                 ));
      check_count++;
    end
    tb_info($sformatf("%s: %0d data MACs of re-encrypted lines match", tag, good));
  endfunction

  // After a clean-and-invalidate: the leaf counter line of a page as the writes give it
  function automatic void check_page_counters(string tag, page_addr_t page);
    int unsigned bad = 0;
    line_addr_t first = {page, page_line_t'(0)};
    major_t major = tb_ref_pkg::mp_page_major(page);
    tb_check(tb_top.u_mem.dram_major(first) == major, $sformatf(
             "%s: page %h has major counter %0d in DRAM, expected %0d",
             tag,
             page,
             tb_top.u_mem.dram_major(
                 first
             ),
             major
             ));
    for (int i = 0; i < LinesPerPage; i++) begin
      line_addr_t l = {page, page_line_t'(i)};
      minor_t expected = tb_ref_pkg::mp_minor(l);
      if (tb_top.u_mem.dram_minor(l) != expected) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf(
                   "%s: line %h has minor counter %0d in DRAM, expected %0d",
                   tag,
                   l,
                   tb_top.u_mem.dram_minor(
                       l
                   ),
                   expected
                   ));
      end
      check_count++;
    end
    tb_info($sformatf(
            "%s: leaf of page %h: major %0d, %0d of 64 minors differ", tag, page, major, bad));
  endfunction

  // After a clean-and-invalidate: counters, key IDs and MACs of every written line
  function automatic void check_md_image();
    int unsigned n = 0;
    int unsigned bad = 0;
    foreach (tb_ref_pkg::mp_lines[addr]) begin
      tb_ref_pkg::mp_line_t m = tb_ref_pkg::mp_lines[addr];
      major_t major = tb_ref_pkg::mp_page_major(line_page(addr));
      string why = "";
      if (tb_ref_pkg::mp_locked[line_region(addr)]) continue;
      n++;
      if (tb_top.u_mem.dram_minor(addr) != m.minor)
        why = $sformatf("minor counter %0d, expected %0d", tb_top.u_mem.dram_minor(addr), m.minor);
      else if (tb_top.u_mem.dram_major(addr) != major)
        why = $sformatf("major counter %0d, expected %0d", tb_top.u_mem.dram_major(addr), major);
      else if (tb_top.u_mem.dram_keyid(addr) != m.keyid)
        why = $sformatf(
            "key ID line holds %0d, expected %0d", tb_top.u_mem.dram_keyid(addr), m.keyid
        );
      else if (tb_ref_pkg::mp_integrity(
              addr
          ) && !tb_ref_pkg::poison_required.exists(
              addr
          ) && tb_top.u_mem.dram_dmac(
              addr
          ) != m.mac)
        why = $sformatf("data MAC %h, expected %h", tb_top.u_mem.dram_dmac(addr), m.mac);
      if (why != "") begin
        bad++;
        if (bad <= 8) tb_error($sformatf("metadata image: line %h: %s", addr, why));
      end
    end
    check_count++;
    tb_info($sformatf("metadata image: %0d written lines compared, %0d differ", n, bad));
  endfunction

  function automatic void report_model();
    tb_info($sformatf(
            "model: %0d pages re-encrypted, %0d lines re-encrypted, %0d encryptions with distinct triples",
            tb_ref_pkg::reenc_pages_done,
            tb_ref_pkg::reenc_lines_written,
            tb_ref_pkg::triples_checked
            ));
  endfunction

  // End of a test: caches and metadata to DRAM, then DRAM, the tree, records and locks
  task automatic finish_reenc();
    logic [31:0] reencryptions;
    logic [31:0] increments;
    tb_top.u_mp_tests.finish_traffic();
    tb_top.mp_md_clean_inv();
    settle(20000);
    check_md_image();
    tb_top.mp_check_tree();
    tb_top.check_records();
    tb_top.mp_check_locks();
    void'(tb_ref_pkg::reenc_left_out_open());
    check_count++;
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * 24), reencryptions);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * 23), increments);
    tb_info($sformatf(
            "EVT_24 (page re-encryptions) reads %0d; EVT_23 (counter increments) reads %0d for %0d encryptions, %0d of them re-encryptions",
            reencryptions,
            increments,
            tb_top.u_crypto.op_count[CryEncrypt],
            tb_ref_pkg::reenc_lines_written
            ));
    report_model();
  endtask

  // Time from the overflowing write's last data beat to its write response
  function automatic int unsigned reenc_time(string tag, int unsigned port, int unsigned pages0);
    int unsigned t;
    if (tb_ref_pkg::reenc_pages_done != pages0 + 1) begin
      tb_error(
          $sformatf(
          "%s: %0d page re-encryptions seen, expected 1", tag, tb_ref_pkg::reenc_pages_done - pages0
          ));
      return 0;
    end
    if (tb_ref_pkg::reenc_bresp_armed || tb_ref_pkg::reenc_bresp_t < last_wdata_t[port]) begin
      tb_error($sformatf("%s: no write response of the overflowing line after its data", tag));
      return 0;
    end
    t = int'(tb_ref_pkg::reenc_bresp_t - last_wdata_t[port]);
    tb_info(
        $sformatf(
        "%s: re-encryption took %0d cycles from the last data beat to the write response", tag, t));
    return t;
  endfunction

  // reenc_basic: one page in each encrypted mode, one line driven to minor 127
  task automatic basic_page(input region_mode_e mode, input bit by_writeback);
    string tag = $sformatf("reenc_basic (%s)", mode_name(mode));
    region_t r = (mode == ModeEncrypt) ? RegionEnc : RegionInt;
    page_addr_t page = line_page(page_line(r, 30, 0));
    line_addr_t x = page_line(r, 30, 7);
    int unsigned written[$] = '{0, 1, 20, 33, 63};
    int unsigned zeros[$] = '{2, 40};
    line_data_t zero_mem[$];
    int unsigned zero_writes[$];
    snap_t s[$];
    tb_result_t res;
    int unsigned pages0;
    int unsigned port = by_writeback ? 1 : PortDma;
    line_data_t x_data;
    major_t major;

    tb_info($sformatf(
            "%s: write five lines of page %h, then drive line %h to minor 127", tag, page, x));
    foreach (written[i]) begin
      for (int k = 0; k <= i % 3; k++) write_line(i % NumCores, page_line(r, 30, written[i]));
    end
    drive_minor(PortDma, x, MinorMax - 1);
    write_line(2, x);
    settle(5000);
    tb_check(tb_ref_pkg::mp_minor(x) == MinorMax, $sformatf(
             "%s: line %h at minor %0d", tag, x, tb_ref_pkg::mp_minor(x)));
    snapshot_page(page, x, s);
    major = tb_ref_pkg::mp_page_major(page);
    foreach (zeros[i]) begin
      zero_mem.push_back(tb_top.u_mem.peek(page_line(r, 30, zeros[i])));
      zero_writes.push_back(wr_count(page_line(r, 30, zeros[i])));
    end
    pages0 = tb_ref_pkg::reenc_pages_done;

    if (by_writeback) begin
      tb_info($sformatf("%s: the 128th write of %h is a WriteBack from core 1", tag, x));
      store(1, x, res);
      tb_check(res.done && !res.poison && !res.err, {tag, ": store at minor 127 failed"});
      tb_top.core_evict(1, x, res);
      tb_check(res.done && res.got_writego && !res.err, {
               tag, ": overflowing WriteBack did not complete"});
    end else begin
      tb_info($sformatf("%s: the 128th write of %h is a WriteUnique from the DMA port", tag, x));
      x_data = random_line();
      write_unique(PortDma, x, '1, x_data, res);
      expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
    end
    settle(5000);
    void'(reenc_time(tag, port, pages0));

    tb_info($sformatf("%s: DRAM holds every line encrypted with major %0d minor 1", tag, major + 1
            ));
    tb_check(tb_ref_pkg::mp_page_major(page) == major + 1, $sformatf(
             "%s: model major %0d", tag, tb_ref_pkg::mp_page_major(page)));
    check_reenc_data(tag, s, major + 1);
    begin
      snap_t n;
      n.addr  = x;
      n.keyid = tb_ref_pkg::latest_version(x).keyid;
      n.plain = tb_ref_pkg::latest(x);
      n.minor = MinorMax;
      tb_check(
          tb_top.u_mem.peek(x) == reenc_cipher(n, major + 1), $sformatf(
          "%s: overflowing line %h is not its encryption with major %0d minor 1", tag, x, major + 1
          ));
    end
    foreach (zeros[i]) begin
      line_addr_t l = page_line(r, 30, zeros[i]);
      tb_check(tb_top.u_mem.peek(l) == zero_mem[i] && wr_count(l) == zero_writes[i], $sformatf(
               "%s: line %h at minor 0 was written", tag, l));
    end

    tb_info($sformatf("%s: every line reads back through a core and the DMA port", tag));
    for (int i = 0; i < LinesPerPage; i += 1) begin
      line_addr_t l = page_line(r, 30, i);
      if (!(i inside {written, zeros}) && l != x) continue;
      request(3, ReqReadShared, l, res);
      expect_result($sformatf("%s: ReadShared of %h", tag, l), res, 1, 0, StateE);
      if (i inside {zeros}) tb_check(res.data == '0, $sformatf("%s: %h is not zero", tag, l));
      evict(3, l);
      request(PortDebug, ReqReadOnce, l, res);
      expect_result($sformatf("%s: ReadOnce of %h", tag, l), res, 1, 0, StateI);
    end

    tb_info($sformatf("%s: leaf counters after a clean-and-invalidate", tag));
    settle(5000);
    tb_top.mp_md_clean_inv();
    check_page_counters(tag, page);
    check_reenc_macs(tag, s, major + 1);

    tb_info($sformatf("%s: later writes use major %0d", tag, major + 1));
    write_line(0, x);
    write_line(1, page_line(r, 30, zeros[0]));
    write_unique(PortDebug, page_line(r, 30, written[0]), random_mask(), random_line(), res);
    expect_result({tag, ": partial WriteUnique after the re-encryption"}, res, 0, 1, StateI);
    settle(5000);
    tb_check(tb_ref_pkg::mp_minor(x) == 2 && tb_ref_pkg::mp_minor(page_line(r, 30, zeros[0])) == 1,
             {tag, ": minor counters after the later writes"});
  endtask

  task automatic test_basic();
    tb_top.u_mp_tests.mp_start(6'd9);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    basic_page(ModeEncrypt, 0);
    basic_page(ModeIntegrity, 1);
    finish_reenc();
  endtask

  // reenc_tenants: lines of one page written under six key IDs
  task automatic tenants_page(input region_mode_e mode);
    string tag = $sformatf("reenc_tenants (%s)", mode_name(mode));
    region_t r = (mode == ModeEncrypt) ? RegionEnc : RegionInt;
    page_addr_t page = line_page(page_line(r, 31, 0));
    line_addr_t x = page_line(r, 31, 10);
    line_addr_t dbg_line = page_line(r, 31, 20);
    snap_t s[$];
    tb_result_t res;
    int unsigned pages0;

    tb_info($sformatf("%s: each core writes two lines of page %h under its own key ID", tag, page));
    for (int c = 0; c < NumCores; c++) begin
      write_line(c, page_line(r, 31, 2 * c));
      write_line(c, page_line(r, 31, 2 * c + 1));
    end
    write_unique(PortDebug, dbg_line, '1, random_line(), res);
    expect_result({tag, ": WriteUnique from the debug port"}, res, 0, 1, StateI);
    drive_minor(PortDma, x, MinorMax);
    settle(5000);
    snapshot_page(page, x, s);
    pages0 = tb_ref_pkg::reenc_pages_done;
    tb_info($sformatf("%s: the DMA port's key ID overflows line %h", tag, x));
    write_unique(PortDma, x, '1, random_line(), res);
    expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
    settle(5000);
    void'(reenc_time(tag, PortDma, pages0));
    check_reenc_data(tag, s, major_t'(1));

    tb_info($sformatf("%s: each tenant reads its own lines back", tag));
    for (int c = 0; c < NumCores; c++) begin
      for (int k = 0; k < 2; k++) begin
        line_addr_t l = page_line(r, 31, 2 * c + k);
        request(c, ReqReadShared, l, res);
        expect_result($sformatf("%s: core %0d reads %h", tag, c, l), res, 1, 0, StateE);
        tb_check(res.data == tb_ref_pkg::latest(l), $sformatf(
                 "%s: core %0d reads wrong data from %h", tag, c, l));
        evict(c, l);
      end
    end
    request(PortDebug, ReqReadOnce, dbg_line, res);
    expect_result({tag, ": debug port reads its line"}, res, 1, 0, StateI);
    tb_check(res.data == tb_ref_pkg::latest(dbg_line), {tag, ": debug port reads wrong data"});

    tb_info($sformatf("%s: a wrong tenant reads another's line", tag));
    if (mode == ModeIntegrity) begin
      request(1, ReqReadShared, page_line(r, 31, 0), res);
      expect_poison({tag, ": core 1 reads core 0's line"}, res);
      tb_ref_pkg::expect_record(ErrDataMac, page_line(r, 31, 0), tb_top.agent_keyid(1), 3'd1);
      request(PortDma, ReqReadOnce, dbg_line, res);
      expect_poison({tag, ": the DMA port reads the debug port's line"}, res);
      tb_ref_pkg::expect_record(ErrDataMac, dbg_line, tb_top.agent_keyid(PortDma), 3'(PortDma));
    end else begin
      request(1, ReqReadShared, page_line(r, 31, 0), res);
      expect_result({tag, ": core 1 reads core 0's line"}, res, 1, 0, StateE);
      tb_check(res.data == tb_ref_pkg::mp_cross_data(page_line(r, 31, 0), tb_top.agent_keyid(1)
               ) && res.data != tb_ref_pkg::latest(page_line(r, 31, 0)), {
               tag, ": core 1's read is not its key's decryption of the new ciphertext"});
      evict(1, page_line(r, 31, 0));
      request(PortDma, ReqReadOnce, dbg_line, res);
      expect_result({tag, ": the DMA port reads the debug port's line"}, res, 1, 0, StateI);
      tb_check(res.data == tb_ref_pkg::mp_cross_data(dbg_line, tb_top.agent_keyid(PortDma)), {
               tag, ": the DMA port's read is not its key's decryption"});
    end
    settle(5000);
    tb_top.check_records();

    tb_info($sformatf("%s: key IDs and counters in DRAM", tag));
    tb_top.mp_md_clean_inv();
    check_page_counters(tag, page);
    check_reenc_macs(tag, s, major_t'(1));
    foreach (s[i])
      tb_check(tb_top.u_mem.dram_keyid(s[i].addr) == s[i].keyid, $sformatf(
               "%s: key ID line holds %0d for %h, expected %0d",
               tag,
               tb_top.u_mem.dram_keyid(
                   s[i].addr
               ),
               s[i].addr,
               s[i].keyid
               ));
  endtask

  task automatic test_tenants();
    keyid_t keys[NumAgents] = '{6'd3, 6'd7, 6'd12, 6'd40, 6'd21, 6'd33};
    tb_top.u_mp_tests.mp_start(6'd0);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, keys[a]);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    tenants_page(ModeIntegrity);
    tenants_page(ModeEncrypt);
    finish_reenc();
  endtask

  // reenc_writeback_during: requests to the page before, during and just after the sequence
  typedef enum int unsigned {
    PhaseBefore,
    PhaseDuring,
    PhaseLoad,
    PhaseDone,
    PhaseAfter
  } phase_e;

  function automatic string phase_name(phase_e p);
    case (p)
      PhaseBefore: return "before";
      PhaseDuring: return "during";
      PhaseLoad: return "load";
      PhaseDone: return "leaf update";
      default: return "just after";
    endcase
  endfunction

  // States of the re-encryption sequencer that the page lock spans, as the cover points read them
  localparam int unsigned SeqStepLoad = 1;
  localparam int unsigned SeqStepDone = 3;

  function automatic int unsigned seq_step();
    return int'(tb_top.dut.u_mp_sub.u_ctr_ser.u_lock.u_seq.state_q);
  endfunction

  task automatic page_requests(input string tag, input region_t r, input int unsigned pg);
    line_addr_t y = page_line(r, pg, 12);
    line_addr_t z = page_line(r, pg, 19);
    line_addr_t w = page_line(r, pg, 26);
    line_addr_t u = page_line(r, pg, 33);
    line_addr_t v = page_line(r, pg, 40);
    fork
      begin
        tb_result_t res;
        tb_top.core_evict(0, y, res);
        tb_check(res.done && res.got_writego && !res.err && !res.poison, $sformatf(
                 "%s: WriteBack of %h: WriteGo %0d err %0d", tag, y, res.got_writego, res.err));
      end
      begin
        tb_result_t res;
        request(2, ReqReadShared, z, res);
        expect_result({tag, ": forwarded ReadShared of dirty data"}, res, 1, 0, StateS);
      end
      begin
        tb_result_t res;
        request(3, ReqReadShared, w, res);
        expect_result({tag, ": ReadShared"}, res, 1, 0, StateE);
      end
      begin
        tb_result_t res;
        write_unique(PortDebug, u, random_mask(), random_line(), res);
        expect_result({tag, ": partial WriteUnique"}, res, 0, 1, StateI);
      end
      begin
        tb_result_t res;
        request(1, ReqReadOnce, v, res);
        expect_result({tag, ": ReadOnce"}, res, 1, 0, StateI);
      end
    join
  endtask

  task automatic during_page(input phase_e phase, input int unsigned pg);
    string tag = $sformatf("reenc_writeback_during (%s)", phase_name(phase));
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, pg, 0));
    line_addr_t x = page_line(r, pg, 5);
    int unsigned others[5] = '{12, 19, 26, 33, 40};
    snap_t s[$];
    int unsigned retries0;
    int unsigned pages0;
    int unsigned poisons0;
    tb_result_t res;

    tb_info($sformatf(
            "%s: page %h with line %h at minor 127, y and z dirty in cores 0 and 1", tag, page, x));
    foreach (others[i]) write_line(i % NumCores, page_line(r, pg, others[i]));
    store(0, page_line(r, pg, 12), res);
    store(1, page_line(r, pg, 19), res);
    settle(5000);
    tb_check(tb_ref_pkg::mp_minor(x) == MinorMax, $sformatf(
             "%s: line %h at minor %0d", tag, x, tb_ref_pkg::mp_minor(x)));
    snapshot_page(page, x, s);
    retries0 = tb_top.retries_total;
    pages0   = tb_ref_pkg::reenc_pages_done;
    poisons0 = tb_top.evt_seen[EvtPoison];

    case (phase)
      PhaseBefore: begin
        tb_info($sformatf("%s: requests to the page two cycles before the overflowing write", tag));
        fork
          page_requests(tag, r, pg);
          begin
            tb_top.wait_cycles(2);
            write_unique(PortDma, x, '1, random_line(), res);
            expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
          end
        join
      end
      PhaseDuring: begin
        tb_info($sformatf("%s: requests to the page once the sequence writes its lines", tag));
        fork
          begin
            write_unique(PortDma, x, '1, random_line(), res);
            expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
          end
          begin
            longint unsigned t0 = cycle;
            while (!tb_ref_pkg::reenc_busy.exists(page) && cycle - t0 < 2000) @(posedge tb_top.clk);
            tb_check(tb_ref_pkg::reenc_busy.exists(page), {
                     tag, ": the sequence wrote no line within 2000 cycles"});
            tb_info($sformatf(
                    "%s: first line re-encrypted %0d cycles after the overflowing request",
                    tag,
                    cycle - t0
                    ));
            page_requests(tag, r, pg);
          end
        join
      end
      PhaseLoad, PhaseDone: begin
        int unsigned step = (phase == PhaseLoad) ? SeqStepLoad : SeqStepDone;
        tb_info($sformatf(
                "%s: requests to the page while the sequencer is in its %s step",
                tag,
                (phase == PhaseLoad) ? "leaf and key ID load" : "leaf update"
                ));
        fork
          begin
            write_unique(PortDma, x, '1, random_line(), res);
            expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
          end
          begin
            longint unsigned t0 = cycle;
            while (seq_step() != step && cycle - t0 < 3000) @(posedge tb_top.clk);
            tb_check(seq_step() == step, $sformatf(
                     "%s: the sequencer did not reach the step within 3000 cycles", tag));
            fork
              page_requests(tag, r, pg);
              begin
                // The requests leave their agents within two cycles, and the step lasts longer
                tb_top.wait_cycles(4);
                tb_check(seq_step() == step, $sformatf(
                         "%s: the step ended before the requests reached the block", tag));
              end
            join
          end
        join
      end
      default: begin
        tb_info($sformatf("%s: requests to the page right after the overflowing write's Comp", tag
                ));
        write_unique(PortDma, x, '1, random_line(), res);
        expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
        page_requests(tag, r, pg);
      end
    endcase
    settle(5000);
    void'(reenc_time(tag, PortDma, pages0));
    tb_check(tb_top.retries_total == retries0, $sformatf(
             "%s: %0d Retry answers", tag, tb_top.retries_total - retries0));
    tb_check(tb_top.evt_seen[EvtPoison] == poisons0, $sformatf(
             "%s: %0d poisoned lines delivered", tag, tb_top.evt_seen[EvtPoison] - poisons0));
    tb_top.flush_all();
    settle(5000);
    tb_top.check_memory_image();
  endtask

  task automatic test_writeback_during();
    int unsigned pages[5] = '{40, 41, 42, 43, 44};
    tb_top.u_mp_tests.mp_start(6'd14);
    init_region(RegionInt, ModeIntegrity);
    tb_info("reenc_writeback_during: drive one line of each of five pages to minor 127");
    fork
      drive_minor(PortDma, page_line(RegionInt, pages[0], 5), MinorMax);
      drive_minor(PortDebug, page_line(RegionInt, pages[1], 5), MinorMax);
    join
    fork
      drive_minor(PortDma, page_line(RegionInt, pages[2], 5), MinorMax);
      drive_minor(PortDebug, page_line(RegionInt, pages[3], 5), MinorMax);
    join
    drive_minor(PortDma, page_line(RegionInt, pages[4], 5), MinorMax);
    during_page(PhaseBefore, pages[0]);
    during_page(PhaseDuring, pages[1]);
    during_page(PhaseLoad, pages[3]);
    during_page(PhaseDone, pages[4]);
    during_page(PhaseAfter, pages[2]);
    finish_reenc();
  endtask

  // reenc_row1: same-cycle WriteBacks under one counter line, one at minor 127, with a read and a
  // WriteUnique queued on the page
  task automatic test_row1();
    string tag = "reenc_row1";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 50, 0));
    line_addr_t a = page_line(r, 50, 3);
    line_addr_t b = page_line(r, 50, 41);
    line_addr_t c = page_line(r, 50, 9);
    line_addr_t d = page_line(r, 50, 60);
    line_addr_t four[4] = '{a, b, c, d};
    longint unsigned t_a = 0;
    longint unsigned t_b = 0;
    int unsigned pages0;
    int unsigned triples0;
    snap_t s[$];
    tb_result_t res;
    tb_top.u_mp_tests.mp_start(6'd15);
    init_region(r, ModeIntegrity);
    write_line(1, b);
    write_line(2, c);
    write_line(3, d);
    drive_minor(PortDma, a, MinorMax);
    store(0, a, res);
    tb_check(res.done && !res.poison && !res.err, {tag, ": store of a at minor 127"});
    store(1, b, res);
    tb_check(res.done && !res.poison && !res.err, {tag, ": store of b"});
    settle(5000);
    snapshot_page(page, a, s);
    pages0   = tb_ref_pkg::reenc_pages_done;
    triples0 = tb_ref_pkg::triples_checked;

    tb_info($sformatf(
            "%s: WriteBacks of %h (minor 127) and %h in one cycle, then a read and a WriteUnique",
            tag,
            a,
            b
            ));
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    fork
      evict(0, a);
      evict(1, b);
      begin
        tb_top.wait_cycles(1);
        request(2, ReqReadShared, c, res);
        expect_result({tag, ": ReadShared queued on the page"}, res, 1, 0, StateE);
      end
      begin
        tb_result_t res2;
        tb_top.wait_cycles(1);
        write_unique(PortDebug, d, random_mask(), random_line(), res2);
        expect_result({tag, ": WriteUnique queued on the page"}, res2, 0, 1, StateI);
      end
    join
    tb_top.log_enable = 0;
    foreach (tb_top.req_log[i]) begin
      if (tb_top.req_log[i].msg.op != ReqWriteBack) continue;
      if (tb_top.req_log[i].msg.addr == a) t_a = tb_top.req_log[i].t;
      if (tb_top.req_log[i].msg.addr == b) t_b = tb_top.req_log[i].t;
    end
    tb_info($sformatf("%s: WriteBacks arrived at cycles %0d and %0d", tag, t_a, t_b));
    tb_check(t_a == t_b && t_a != 0, {tag, ": the two WriteBacks did not arrive in one cycle"});
    settle(5000);
    void'(reenc_time(tag, 0, pages0));
    check_reenc_data(tag, s, major_t'(1));
    tb_info($sformatf(
            "%s: %0d encryptions since the WriteBacks, every triple distinct",
            tag,
            tb_ref_pkg::triples_checked - triples0
            ));

    tb_info($sformatf("%s: the four lines read back", tag));
    foreach (four[i]) begin
      request(PortDma, ReqReadOnce, four[i], res);
      expect_result($sformatf("%s: ReadOnce of %h", tag, four[i]), res, 1, 0, StateI);
    end
    tb_top.flush_all();
    settle(5000);
    tb_top.mp_md_clean_inv();
    check_page_counters(tag, page);
    finish_reenc();
  endtask

  // reenc_row16: a core floods the page under re-encryption while a miss of another core finds
  // only a line of that page free in its full filter set
  task automatic test_row16();
    string tag = "reenc_row16";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 60, 0));
    line_addr_t x = page_line(r, 60, 8);
    line_addr_t v = page_line(r, 60, 20);
    sf_set_t set = line_set(v);
    line_addr_t m = set_line(set, 99);
    line_addr_t fill[$];
    int unsigned pages0;
    int unsigned flood_ids[$];
    int unsigned flood_done = 0;
    int unsigned mark;
    bit ended = 0;
    longint unsigned t_overflow;
    tb_result_t res;
    tb_result_t rm;
    tb_top.u_mp_tests.mp_start(6'd16);
    init_region(r, ModeIntegrity);
    for (int i = 0; i < LinesPerPage; i += 3) begin
      line_addr_t l = page_line(r, 60, i);
      if (l == x || l == v) continue;
      write_unique(PortDebug, l, '1, random_line(), res);
    end
    write_line(1, v);
    drive_minor(PortDma, x, MinorMax);
    store(1, v, res);
    tb_check(res.done && !res.poison && !res.err, {tag, ": store of v"});
    settle(5000);
    tb_top.u_cex_tests.fill_busy(3, set, 16, SfWays - 1, fill);
    pages0 = tb_ref_pkg::reenc_pages_done;
    tb_top.agent_limits(0, MaxOutstanding, 0);
    mark = tb_top.snoop_log.size();

    tb_info($sformatf(
            "%s: overflow of %h; core 0 floods page %h, core 2 misses in set %h", tag, x, page, set
            ));
    fork
      begin
        fork
          begin
            write_unique(PortDma, x, '1, random_line(), res);
            expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
          end
          begin
            longint unsigned t0 = cycle;
            while (!tb_ref_pkg::reenc_busy.exists(page) && cycle - t0 < 2000) @(posedge tb_top.clk);
            request(2, ReqReadShared, m, rm);
            expect_result({tag, ": miss in the full set"}, rm, 1, 0, StateE);
          end
          begin
            tb_top.wait_cycles(20);
            for (int i = 0; i < LinesPerPage; i++) begin
              line_addr_t l = page_line(r, 60, i);
              tb_cmd_t c;
              if (l == x || l == v) continue;
              case (i % 3)
                0: c = make_cmd(CmdReq, ReqReadOnce, l);
                1: begin
                  c = make_cmd(CmdReq, ReqWriteUnique, l);
                  c.mask = random_mask();
                  c.data = random_line();
                end
                default: c = make_cmd(CmdLoad, ReqReadShared, l);
              endcase
              flood_ids.push_back(tb_top.post_cmd(0, c));
            end
            foreach (flood_ids[i]) begin
              while (!tb_top.cmd_finished(0, flood_ids[i])) @(posedge tb_top.clk);
              res = tb_top.cmd_result(0, flood_ids[i]);
              tb_check(res.done && !res.poison && !res.err, $sformatf(
                       "%s: flood request %0d to %h failed (poison %0d err %0d)",
                       tag,
                       i,
                       res.addr,
                       res.poison,
                       res.err
                       ));
              flood_done++;
            end
          end
        join
        ended = 1;
      end
      begin
        tb_top.wait_cycles(30000);
        if (!ended) begin
          tb_error($sformatf(
                   "%s: no progress within 30000 cycles (%0d of %0d flood requests done)",
                   tag,
                   flood_done,
                   flood_ids.size()
                   ));
          tb_top.report_outstanding();
        end
      end
    join_any
    disable fork;
    tb_top.u_cex_tests.release_acks(3);
    settle(10000);
    void'(reenc_time(tag, PortDma, pages0));
    tb_info($sformatf("%s: %0d flood requests done", tag, flood_done));

    // The victim of the miss is never a line of the locked page, which stays locked at least
    // until the last re-encrypted line reached memory
    t_overflow = tb_ref_pkg::reenc_line_t;
    for (int i = mark; i < tb_top.snoop_log.size(); i++) begin
      if (tb_top.snoop_log[i].addr != v) continue;
      tb_info($sformatf(
              "%s: %s to core %0d for %h at cycle %0d (last re-encrypted line at %0d)",
              tag,
              snp_name(
                  tb_top.snoop_log[i].op
              ),
              tb_top.snoop_log[i].core,
              v,
              tb_top.snoop_log[i].t,
              t_overflow
              ));
      tb_check(tb_top.snoop_log[i].t > t_overflow, $sformatf(
               "%s: line %h of the locked page snooped at cycle %0d during the re-encryption",
               tag,
               v,
               tb_top.snoop_log[i].t
               ));
    end
    finish_reenc();
  endtask

  // reenc_mac_fail: a data line changed in DRAM before the sequence reads it
  task automatic test_mac_fail();
    string tag = "reenc_mac_fail";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 70, 0));
    line_addr_t x = page_line(r, 70, 0);
    line_addr_t f = page_line(r, 70, 11);
    line_addr_t g = page_line(r, 70, 12);
    line_addr_t h = page_line(r, 70, 13);
    line_addr_t e = page_line(RegionEnc, 70, 14);
    line_addr_t ex = page_line(RegionEnc, 70, 1);
    keyid_t bad_key = 6'd12;
    logic [31:0] locks;
    snap_t s[$];
    tb_result_t res;
    int unsigned pages0;
    line_data_t cipher;
    tb_top.u_mp_tests.mp_start(6'd45);
    tb_top.agent_set_keyid(2, bad_key);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    write_line(2, f);
    write_line(0, g);
    write_line(1, h);
    fork
      drive_minor(PortDma, x, MinorMax);
      drive_minor(PortDebug, ex, MinorMax);
    join
    write_line(0, e);
    settle(5000);

    tb_info($sformatf("%s: integrity, flip a data bit of %h in DRAM, then overflow %h", tag, f, x));
    tb_top.u_apb.write(RegKeyidPolicyLo, 32'(1) << bad_key);
    tb_top.u_mem.flip_data(f, 301);
    tb_ref_pkg::reenc_mac_fail[f]  = 1;
    tb_ref_pkg::poison_required[f] = 1;
    snapshot_page(page, x, s);
    pages0 = tb_ref_pkg::reenc_pages_done;
    write_unique(PortDma, x, '1, random_line(), res);
    expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
    settle(5000);
    void'(reenc_time(tag, PortDma, pages0));
    tb_ref_pkg::expect_record(ErrDataMac, f, bad_key, 3'(PortDma));
    check_reenc_data(tag, s, major_t'(1));
    tb_top.check_records();
    tb_top.u_apb.read(RegKeyidLockLo, locks);
    tb_check(locks == (32'(1) << bad_key), $sformatf(
             "%s: KEYID_LOCK_LO %h, expected key ID %0d locked", tag, locks, bad_key));

    tb_info($sformatf("%s: the other lines read back, the failed line is poisoned", tag));
    request(3, ReqReadShared, g, res);
    expect_result({tag, ": read of a good line"}, res, 1, 0, StateE);
    request(3, ReqReadShared, h, res);
    expect_result({tag, ": read of a good line"}, res, 1, 0, StateE);
    request(3, ReqReadShared, x, res);
    expect_result({tag, ": read of the overflowing line"}, res, 1, 0, StateE);
    tb_top.u_apb.write(RegKeyidLockLo, 32'(1) << bad_key);
    tb_top.u_apb.write(RegKeyidPolicyLo, 32'h0);
    request(2, ReqReadShared, f, res);
    expect_poison({tag, ": writer's read of the failed line"}, res);
    tb_ref_pkg::expect_record(ErrDataMac, f, bad_key, 3'(PortDma));
    request(PortDebug, ReqReadOnce, f, res);
    expect_poison({tag, ": ReadOnce of the failed line"}, res);
    tb_ref_pkg::expect_record(ErrDataMac, f, bad_key, 3'(PortDma));
    settle(5000);
    tb_top.check_records();

    tb_info($sformatf("%s: the failed line holds a MAC that cannot match", tag));
    tb_top.flush_all();
    settle(5000);
    tb_top.mp_md_clean_inv();
    check_page_counters(tag, page);
    check_reenc_macs(tag, s, major_t'(1));
    cipher = tb_top.u_mem.peek(f);
    tb_check(tb_top.u_mem.dram_dmac(f) != cipher_tag(
             tb_ref_pkg::mp_keys[bad_key],
             line_axi_addr(
                 f
             ),
             data_ctr(
                 tb_ref_pkg::mp_epoch[r], major_t'(1), minor_t'(1)
             ),
             cipher
             ), {tag, ": the failed line's data MAC matches its DRAM data"});
    write_unique(PortDebug, f, '1, random_line(), res);
    expect_result({tag, ": full WriteUnique of the failed line"}, res, 0, 1, StateI);
    request(0, ReqReadShared, f, res);
    expect_result({tag, ": read after the full WriteUnique"}, res, 1, 0, StateE);
    evict(0, f);

    tb_info($sformatf("%s: encrypt-only, a flipped line is re-encrypted as it decrypts", tag));
    tb_top.u_mem.flip_data(e, 77);
    tb_top.u_mp_tests.model_rewritten(e);
    snapshot_page(line_page(ex), ex, s);
    pages0 = tb_ref_pkg::reenc_pages_done;
    write_unique(PortDebug, ex, '1, random_line(), res);
    expect_result({tag, ": overflowing WriteUnique in encrypt-only mode"}, res, 0, 1, StateI);
    settle(5000);
    void'(reenc_time({tag, " (encrypt-only)"}, PortDebug, pages0));
    check_reenc_data({tag, " (encrypt-only)"}, s, major_t'(1));
    request(1, ReqReadShared, e, res);
    expect_result({tag, ": read of the flipped encrypt-only line"}, res, 1, 0, StateE);
    finish_reenc();
  endtask

  // reenc_axi_err: AXI errors once and twice on the sequence's reads and writes
  task automatic test_axi_err();
    string tag = "reenc_axi_err";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 80, 0));
    line_addr_t x = page_line(r, 80, 1);
    line_addr_t r1 = page_line(r, 80, 21);
    line_addr_t r2 = page_line(r, 80, 22);
    line_addr_t w1 = page_line(r, 80, 23);
    line_addr_t w2 = page_line(r, 80, 24);
    line_addr_t ok = page_line(r, 80, 25);
    keyid_t key = 6'd46;
    line_addr_t five[5] = '{r1, r2, w1, w2, ok};
    line_addr_t good[4] = '{r1, w1, ok, x};
    snap_t s[$];
    tb_result_t res;
    int unsigned pages0;
    tb_top.u_mp_tests.mp_start(key);
    init_region(r, ModeIntegrity);
    foreach (five[i]) write_line(i % NumCores, five[i]);
    drive_minor(PortDma, x, MinorMax);
    settle(5000);
    snapshot_page(page, x, s);

    tb_info($sformatf(
            "%s: SLVERR once on the read of %h, twice on %h; once on the write of %h, DECERR twice on %h",
            tag,
            r1,
            r2,
            w1,
            w2
            ));
    tb_top.u_mem.inject(1'b0, r1, AxiSlvErr, 1);
    tb_top.u_mem.inject(1'b0, r2, AxiSlvErr, 2);
    tb_top.u_mem.inject(1'b1, w1, AxiSlvErr, 1);
    tb_top.u_mem.inject(1'b1, w2, AxiDecErr, 2);
    tb_ref_pkg::reenc_not_written[r2] = 1;
    tb_ref_pkg::reenc_not_written[w2] = 1;
    tb_ref_pkg::poison_required[r2] = 1;
    tb_ref_pkg::poison_required[w2] = 1;
    pages0 = tb_ref_pkg::reenc_pages_done;
    write_unique(PortDma, x, '1, random_line(), res);
    expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
    settle(5000);
    void'(reenc_time(tag, PortDma, pages0));
    tb_check(tb_top.u_mem.rules_left() == 0, $sformatf(
             "%s: %0d injected errors were not used by the sequence", tag, tb_top.u_mem.rules_left()
             ));
    tb_top.u_mem.clear_rules();
    tb_ref_pkg::expect_record(ErrMemRead, r2, key, 3'(PortDma));
    tb_ref_pkg::expect_record(ErrMemWrite, w2, key, 3'(PortDma));
    check_reenc_data(tag, s, major_t'(1));
    tb_top.check_records();

    tb_info($sformatf("%s: lines whose access failed twice read as poison", tag));
    request(2, ReqReadShared, r2, res);
    expect_poison({tag, ": read of the line whose read failed twice"}, res);
    request(PortDebug, ReqReadOnce, w2, res);
    expect_poison({tag, ": read of the line whose write failed twice"}, res);
    foreach (good[i]) begin
      request(3, ReqReadShared, good[i], res);
      expect_result($sformatf("%s: read of %h", tag, good[i]), res, 1, 0, StateE);
      evict(3, good[i]);
    end
    settle(5000);
    tb_top.check_records();

    tb_info($sformatf("%s: records cleared, full WriteUniques write the poisoned lines again", tag
            ));
    tb_top.clear_record(ErrMemRead, r2);
    tb_top.clear_record(ErrMemWrite, w2);
    write_unique(PortDma, r2, '1, random_line(), res);
    expect_result({tag, ": full WriteUnique of the failed read line"}, res, 0, 1, StateI);
    write_unique(PortDma, w2, '1, random_line(), res);
    expect_result({tag, ": full WriteUnique of the failed write line"}, res, 0, 1, StateI);
    request(1, ReqReadShared, r2, res);
    expect_result({tag, ": read after the WriteUnique"}, res, 1, 0, StateE);
    request(1, ReqReadShared, w2, res);
    expect_result({tag, ": read after the WriteUnique"}, res, 1, 0, StateE);
    tb_top.flush_all();
    settle(5000);
    tb_top.mp_md_clean_inv();
    check_page_counters(tag, page);
    finish_reenc();
  endtask

  // reenc_reset: reset while the sequence writes its lines
  task automatic test_reset();
    string tag = "reenc_reset";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 90, 0));
    line_addr_t x = page_line(r, 90, 2);
    line_addr_t lines[$];
    logic [31:0] modes;
    epoch_t epoch;
    tb_result_t res;
    tb_result_t first;
    int unsigned reset_lines = 3;
    tb_top.u_mp_tests.mp_start(6'd47);
    init_region(r, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    for (int i = 4; i < LinesPerPage; i += 2) begin
      lines.push_back(page_line(r, 90, i));
      write_unique(PortDebug, page_line(r, 90, i), '1, random_line(), res);
    end
    drive_minor(PortDma, x, MinorMax);
    settle(5000);

    void'($value$plusargs("reset_lines=%d", reset_lines));
    tb_info(
        $sformatf(
        "%s: overflow of %h, reset after the sequence has written %0d lines", tag, x, reset_lines));
    fork
      write_unique(PortDma, x, '1, random_line(), res);
    join_none
    begin
      longint unsigned t0 = cycle;
      int unsigned n0 = tb_ref_pkg::reenc_lines_written;

      // With no line to wait for, reset once the overflowing write's data is in
      if (reset_lines == 0) begin
        longint unsigned wdata0 = last_wdata_t[PortDma];
        while (last_wdata_t[PortDma] == wdata0 && cycle - t0 < 3000) @(posedge tb_top.clk);
        tb_top.wait_cycles(20);
        tb_check(tb_ref_pkg::reenc_lines_written == n0, {
                 tag, ": a line was re-encrypted within 20 cycles of the overflowing data"});
      end
      while (tb_ref_pkg::reenc_lines_written < n0 + reset_lines && cycle - t0 < 3000)
      @(posedge tb_top.clk);
      tb_check(tb_ref_pkg::reenc_lines_written >= n0 + reset_lines, $sformatf(
               "%s: the sequence did not write %0d lines within 3000 cycles", tag, reset_lines));
      tb_info($sformatf(
              "%s: reset %0d cycles after the overflow, %0d lines re-encrypted",
              tag,
              cycle - t0,
              tb_ref_pkg::reenc_lines_written - n0
              ));
    end
    // Stop the overflowing write's process before the reset. A disable fork in the time step of
    // the reset's release can drop the release itself in the coverage build's simulator.
    disable fork;
    tb_top.reset_dut(8);
    tb_top.wait_ready();
    tb_top.u_mp_tests.request(0, ReqReadShared, page_line(RegionPlain, 1, 1), first);
    expect_result({tag, ": plaintext read right after the reset"}, first, 1, 0, StateE);

    tb_info($sformatf("%s: after reset every region is plaintext with epoch 0", tag));
    tb_top.u_apb.read(RegRegionMode0, modes);
    tb_check(modes == 0, $sformatf("%s: REGION_MODE_0 %h after reset", tag, modes));
    tb_top.mp_read_epoch(r, epoch);
    tb_check(epoch == 0, $sformatf("%s: EPOCH of region %0d is %0d after reset", tag, r, epoch));
    tb_top.mp_check_locks();

    tb_info($sformatf("%s: new keys, the region initialized again, its lines read as zeros", tag));
    tb_top.u_mp_tests.mp_setup_block();
    init_region(r, ModeIntegrity);
    lines.push_back(x);
    foreach (lines[i]) begin
      request(PortDma, ReqReadOnce, lines[i], res);
      expect_result({tag, ": read after the re-initialization"}, res, 1, 0, StateI);
      tb_check(res.data == '0, $sformatf("%s: %h does not read as zeros", tag, lines[i]));
    end

    tb_info($sformatf("%s: the page is written and read again", tag));
    for (int i = 0; i < 8; i++) write_line(i % NumCores, lines[i]);
    write_line(1, x);
    for (int i = 0; i < 8; i++) begin
      request(2, ReqReadShared, lines[i], res);
      expect_result({tag, ": read back"}, res, 1, 0, StateE);
      evict(2, lines[i]);
    end
    finish_reenc();
  endtask

  // reenc_region_init: the page's region is initialized during the sequence
  task automatic test_region_init();
    string tag = "reenc_region_init";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 95, 0));
    line_addr_t x = page_line(r, 95, 4);
    line_addr_t a = page_line(r, 95, 10);
    line_addr_t b = page_line(r, 95, 11);
    line_addr_t lines[$];
    int unsigned writes[$];
    int unsigned x_writes = 0;
    longint unsigned t_start = 0;
    longint unsigned t_reads = 0;
    longint unsigned t_init = 0;
    int unsigned cycles;
    tb_result_t res;
    tb_result_t ra;
    tb_result_t rb;
    tb_top.u_mp_tests.mp_start(6'd48);
    init_region(r, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    for (int i = 8; i < LinesPerPage; i += 2) begin
      lines.push_back(page_line(r, 95, i));
      write_line(i % NumCores, page_line(r, 95, i));
    end
    drive_minor(PortDma, x, MinorMax);
    store(1, x, res);
    tb_check(res.done && !res.poison && !res.err, {tag, ": store at minor 127"});
    settle(5000);

    tb_info($sformatf(
            "%s: WriteBack of %h overflows; reads wait on the page; then the region is initialized",
            tag,
            x
            ));
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    tb_ref_pkg::poison_allowed[x] = 1;
    fork
      begin
        tb_top.core_evict(1, x, res);
        tb_check(res.done && res.got_writego && !res.err, {
                 tag, ": overflowing WriteBack did not complete its handshake"});
      end
      begin
        longint unsigned t0 = cycle;
        while (!tb_ref_pkg::reenc_busy.exists(page) && cycle - t0 < 2000) @(posedge tb_top.clk);
        tb_check(tb_ref_pkg::reenc_busy.exists(page), {
                 tag, ": the sequence wrote no line within 2000 cycles"});
        fork
          begin
            request(2, ReqReadShared, a, ra);
            t_reads = cycle;
          end
          request(PortDma, ReqReadOnce, b, rb);
          begin
            tb_top.wait_cycles(4);
            t_start = cycle;
            fork
              tb_top.mp_region_init(r, ModeIntegrity, cycles);
              begin
                tb_top.wait_cycles(32);
                foreach (lines[i]) writes.push_back(wr_count(lines[i]));
                x_writes = wr_count(x);
              end
            join
            t_init = cycle;
          end
        join
      end
    join
    tb_info($sformatf(
            "%s: initialization from %0d to %0d, waiting reads done at %0d",
            tag,
            t_start,
            t_init,
            t_reads
            ));
    expect_poison({tag, ": ReadShared that waited on the page"}, ra);
    expect_poison({tag, ": ReadOnce that waited on the page"}, rb);
    tb_check(t_init >= t_reads, {tag, ": the initialization ended before the page was unlocked"});
    foreach (lines[i])
      tb_check(wr_count(lines[i]) == writes[i], $sformatf(
               "%s: line %h written after the initialization started", tag, lines[i]));
    tb_check(
        wr_count(x) == x_writes, $sformatf(
        "%s: the overflowing write of %h reached memory after the initialization started", tag, x));
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);
    tb_ref_pkg::poison_allowed.delete(x);

    tb_info($sformatf("%s: every line of the page reads as zeros", tag));
    lines.push_back(x);
    foreach (lines[i]) begin
      request(3, ReqReadShared, lines[i], res);
      expect_result({tag, ": read after the initialization"}, res, 1, 0, StateE);
      tb_check(res.data == '0, $sformatf("%s: %h does not read as zeros", tag, lines[i]));
      evict(3, lines[i]);
    end
    write_line(0, x);
    write_line(0, a);
    settle(5000);
    tb_top.mp_md_clean_inv();
    check_page_counters(tag, page);
    finish_reenc();
  endtask

  // locked_discard: a region locked by a tree MAC mismatch writes nothing
  task automatic test_locked_discard();
    string tag = "locked_discard";
    region_t r = RegionInt;
    line_addr_t bad = page_line(r, 20, 5);
    line_addr_t wb = page_line(r, 21, 9);
    line_addr_t fwd = page_line(r, 22, 3);
    line_addr_t refused = page_line(r, 23, 17);
    sf_set_t set = sf_set_t'({5'd29, 6'd13});
    line_addr_t dirty[$];
    line_addr_t other[$];
    line_addr_t watched[$];
    line_addr_t lines[$];
    int unsigned data_writes[$];
    int unsigned encs[$];
    longint unsigned zero[NumEvents];
    logic [31:0] incr0;
    logic [31:0] incr1;
    logic [31:0] wr0;
    logic [31:0] wr1;
    int unsigned poisons0;
    int unsigned poisons_seen = 0;
    int unsigned mark;
    longint unsigned t_lock = 0;
    longint unsigned t_fwd = 0;
    tb_result_t res;
    tb_result_t rf;
    foreach (zero[e]) zero[e] = 0;
    tb_top.u_mp_tests.mp_start(6'd49);
    init_region(r, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    for (int c = 0; c < NumCores; c++) begin
      for (int j = 0; j < 4; j++) begin
        dirty.push_back({r, 24'({sf_tag_t'(64 + c + 8 * j), set})});
        other.push_back({RegionEnc, 24'({sf_tag_t'(128 + c + 8 * j), set})});
      end
    end

    tb_info($sformatf("%s: lines of the region dirty in the cores", tag));
    write_line(0, bad);
    write_line(1, wb);
    write_line(0, fwd);
    write_line(3, refused);
    foreach (dirty[i]) write_line(i / 4, dirty[i]);
    settle(5000);
    tb_top.mp_md_clean_inv();
    store(1, wb, res);
    store(0, fwd, res);
    foreach (dirty[i]) begin
      store(i / 4, dirty[i], res);
      tb_check(res.done && !res.poison && !res.err, $sformatf("%s: store of %h", tag, dirty[i]));
    end
    settle(5000);
    watched = {wb, fwd, dirty};
    foreach (watched[i]) begin
      data_writes.push_back(wr_count(watched[i]));
      encs.push_back(enc_count(watched[i]));
    end
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * 23), incr0);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * 16), wr0);
    poisons0 = tb_top.evt_seen[EvtPoison];

    tb_info($sformatf(
            "%s: a changed leaf locks the region while a forward of dirty %h is in flight", tag, fwd
            ));
    tb_top.u_mem.flip_minor(bad, 2);
    tb_ref_pkg::poison_required[bad] = 1;
    tb_top.core_snoop_fault(0, 0, 400);
    fork
      begin
        request(3, ReqReadShared, bad, res);
        t_lock = cycle;
        expect_poison({tag, ": read with a changed counter"}, res);
      end
      begin
        request(2, ReqReadShared, fwd, rf);
        t_fwd = cycle;
      end
    join
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, {line_page(bad), PageLineW'(0)}, '0, '0);
    tb_ref_pkg::mp_locked[r] = 1;
    tb_ref_pkg::region_lines(r, lines);
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    tb_info($sformatf(
            "%s: lockdown read done at %0d, forwarded read done at %0d", tag, t_lock, t_fwd));
    tb_check(t_fwd > t_lock, {tag, ": the forward finished before the lockdown (test set-up)"});
    expect_result({tag, ": forwarded read ordered before the lockdown"}, rf, 1, 0, StateS);
    settle(5000);
    tb_top.mp_check_locks();

    tb_info($sformatf("%s: WriteBack of %h completes its handshake", tag, wb));
    tb_top.core_evict(1, wb, res);
    tb_check(res.done && res.got_writego && !res.err && !res.poison, $sformatf(
             "%s: WriteBack done %0d WriteGo %0d err %0d", tag, res.done, res.got_writego, res.err
             ));

    tb_info($sformatf("%s: misses of another region take dirty lines as victims", tag));
    mark = tb_top.snoop_log.size();
    fork
      for (int j = 0; j < 4; j++) begin
        tb_result_t rr;
        tb_top.core_load(0, other[j], rr);
      end
      for (int j = 4; j < 8; j++) begin
        tb_result_t rr;
        tb_top.core_load(1, other[j], rr);
      end
      for (int j = 8; j < 12; j++) begin
        tb_result_t rr;
        tb_top.core_load(2, other[j], rr);
      end
      for (int j = 12; j < 16; j++) begin
        tb_result_t rr;
        tb_top.core_load(3, other[j], rr);
      end
    join
    begin
      int unsigned snooped = 0;
      for (int i = mark; i < tb_top.snoop_log.size(); i++)
      if (tb_top.snoop_log[i].addr inside {dirty}) snooped++;
      tb_info($sformatf("%s: %0d snoops to the dirty lines of the region", tag, snooped));
      tb_check(snooped != 0, {tag, ": no dirty line of the region became a victim (test set-up)"});
    end

    tb_info($sformatf("%s: other requests to the region are refused", tag));
    request(2, ReqReadShared, refused, res);
    expect_poison({tag, ": ReadShared"}, res);
    tb_check(res.got_data, {tag, ": ReadShared got no poisoned CompData"});
    request(1, ReqReadUnique, refused, res);
    expect_poison({tag, ": ReadUnique"}, res);
    request(PortDma, ReqReadOnce, refused, res);
    expect_poison({tag, ": ReadOnce"}, res);
    poisons_seen = 4;
    store(2, fwd, res);
    tb_check(
        res.done && res.err && !res.got_data, $sformatf(
        "%s: CleanUnique err %0d CompData %0d, expected an error Comp", tag, res.err, res.got_data
        ));
    write_unique(PortDebug, refused, '1, random_line(), res);
    tb_check(res.done && res.err && !res.got_writego, $sformatf(
             "%s: WriteUnique err %0d WriteGo %0d, expected an error Comp alone",
             tag,
             res.err,
             res.got_writego
             ));
    tb_top.flush_all();
    settle(5000);

    tb_info($sformatf("%s: nothing written, no counter taken, counted in the event counters", tag));
    foreach (watched[i]) begin
      tb_check(wr_count(watched[i]) == data_writes[i] && enc_count(watched[i]) == encs[i],
               $sformatf(
               "%s: line %h written or encrypted while its region was locked", tag, watched[i]));
    end
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * 23), incr1);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * 16), wr1);
    tb_check(incr1 == incr0, $sformatf("%s: CTR_INCR rose by %0d", tag, incr1 - incr0));
    tb_check(wr1 == wr0, $sformatf("%s: MEM_WRITE rose by %0d", tag, wr1 - wr0));
    tb_check(tb_top.evt_seen[EvtPoison] - poisons0 == poisons_seen, $sformatf(
             "%s: %0d poisoned lines delivered, expected %0d",
             tag,
             tb_top.evt_seen[EvtPoison] - poisons0,
             poisons_seen
             ));
    tb_top.u_mp_tests.check_events(tag, zero);
    tb_top.check_records();

    tb_info($sformatf("%s: the region works again after its initialization", tag));
    tb_ref_pkg::poison_required.delete(bad);
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);
    init_region(r, ModeIntegrity);
    tb_top.mp_check_locks();
    write_line(1, wb);
    request(3, ReqReadShared, wb, res);
    expect_result({tag, ": read back after the initialization"}, res, 1, 0, StateE);
    finish_reenc();
  endtask

  // reenc_perf: re-encryption time and the throughput of other pages while it runs
  task automatic fill_page_lines(input int unsigned a, input line_addr_t base,
                                 input int unsigned lines);
    tb_top.u_mp_tests.fill_lines(a, base, lines);
  endtask

  task automatic stream_all(input line_addr_t base[NumCores], input int unsigned lines);
    fork
      tb_top.core_stream(0, base[0], lines, ReqReadShared);
      tb_top.core_stream(1, base[1], lines, ReqReadShared);
      tb_top.core_stream(2, base[2], lines, ReqReadShared);
      tb_top.core_stream(3, base[3], lines, ReqReadShared);
    join
  endtask

  task automatic test_perf();
    localparam int unsigned LinesPerCore = 512;
    localparam int unsigned Total = NumCores * LinesPerCore;
    localparam int unsigned Skip = Total / 8;
    string tag = "reenc_perf";
    region_t r = RegionInt;
    page_addr_t page = line_page(page_line(r, 200, 0));
    line_addr_t x = page_line(r, 200, 33);
    line_addr_t base[NumCores];
    longint unsigned t0 = 0;
    longint unsigned t1 = 0;
    longint unsigned t_start = 0;
    longint unsigned t_end = 0;
    int unsigned count0;
    int unsigned during = 0;
    int unsigned pages0;
    int unsigned time_taken;
    real normal;
    real with_reenc;
    string profile = "";
    tb_result_t res;
    tb_top.u_mp_tests.mp_start(6'd52);
    init_region(r, ModeIntegrity);
    for (int c = 0; c < NumCores; c++) base[c] = page_line(r, 64 + 16 * c, 0);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);

    tb_info($sformatf(
            "%s: write %0d lines for the stream and the 64 lines of page %h", tag, Total, page));
    fork
      fill_page_lines(0, base[0], LinesPerCore);
      fill_page_lines(1, base[1], LinesPerCore);
      fill_page_lines(2, base[2], LinesPerCore);
      fill_page_lines(3, base[3], LinesPerCore);
      fill_page_lines(PortDebug, page_line(r, 200, 0), LinesPerPage);
    join
    drive_minor(PortDma, x, MinorMax);
    settle(5000);
    for (int c = 0; c < NumCores; c++) begin
      for (int p = 0; p < LinesPerCore / LinesPerPage; p++)
      request(PortDma, ReqReadOnce, base[c] + line_addr_t'(p * LinesPerPage + 63), res);
    end
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, MaxOutstanding, 0);

    tb_info($sformatf("%s: four cores stream ReadShared without a re-encryption", tag));
    count0 = tb_top.lines_delivered;
    fork
      stream_all(base, LinesPerCore);
      begin
        while (tb_top.lines_delivered - count0 < Skip) @(posedge tb_top.clk);
        t0 = cycle;
        while (tb_top.lines_delivered - count0 < Total - Skip) @(posedge tb_top.clk);
        t1 = cycle;
      end
    join
    normal = real'(Total - 2 * Skip) / real'(t1 - t0);
    tb_info($sformatf("%s: %.3f lines per cycle without a re-encryption", tag, normal));
    tb_top.flush_all();
    settle(5000);

    tb_info($sformatf("%s: the same stream with a re-encryption of page %h", tag, page));
    pages0 = tb_ref_pkg::reenc_pages_done;
    count0 = tb_top.lines_delivered;
    fork
      stream_all(base, LinesPerCore);
      begin
        while (tb_top.lines_delivered - count0 < Skip) @(posedge tb_top.clk);
        write_unique(PortDma, x, '1, random_line(), res);
        expect_result({tag, ": overflowing WriteUnique"}, res, 0, 1, StateI);
      end
      begin
        longint unsigned wdata0 = last_wdata_t[PortDma];
        int unsigned lines_start;
        while (last_wdata_t[PortDma] == wdata0) @(posedge tb_top.clk);
        lines_start = tb_top.lines_delivered;
        while (tb_ref_pkg::reenc_pages_done == pages0 || tb_ref_pkg::reenc_bresp_armed) begin
          @(posedge tb_top.clk);
          if ((cycle - last_wdata_t[PortDma]) % 100 == 0)
            profile = {profile, $sformatf(" %0d", tb_top.lines_delivered - lines_start)};
        end
        during = tb_top.lines_delivered - lines_start;
        t_end  = cycle;
        tb_check(tb_top.lines_delivered - count0 < Total - Skip, {
                 tag, ": the stream ended before the re-encryption (test set-up)"});
      end
    join
    time_taken = reenc_time(tag, PortDma, pages0);
    t_start = last_wdata_t[PortDma];
    tb_info($sformatf(
            "%s: lines delivered after every 100 cycles of the re-encryption:%s", tag, profile));
    with_reenc = (t_end > t_start) ? real'(during) / real'(t_end - t_start) : 0.0;
    tb_info($sformatf(
            "%s: %0d lines in the %0d cycles of the re-encryption, %.3f lines per cycle, %.0f%% of %.3f (target 70%%)",
            tag,
            during,
            t_end - t_start,
            with_reenc,
            100.0 * with_reenc / normal,
            normal
            ));
    tb_check(
        time_taken != 0 && time_taken <= ReencTimeTarget, $sformatf(
        "%s: re-encryption took %0d cycles, target at most %0d", tag, time_taken, ReencTimeTarget));
    tb_check(with_reenc >= ThroughputTarget * normal, $sformatf(
             "%s: %.3f lines per cycle during the re-encryption is below 70%% of %.3f",
             tag,
             with_reenc,
             normal
             ));
    settle(5000);
    finish_reenc();
  endtask

  // reenc_random: random traffic of every agent over two pages whose lines start near the last
  // minor, so that overflows meet reads, writes, forwards and evictions at random times
  task automatic test_random();
    string tag = "reenc_random";
    int unsigned core_weights[7] = '{20, 34, 6, 8, 22, 6, 4};
    int unsigned io_weights[7] = '{0, 0, 6, 6, 0, 0, 0};
    int unsigned ops = 250;
    line_addr_t pool[$];
    line_addr_t hot[$];
    int unsigned pages0;
    bit done = 0;
    void'($value$plusargs("ops=%d", ops));
    tb_top.u_mp_tests.mp_start(6'd27);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    for (int i = 0; i < 12; i++) begin
      pool.push_back(page_line(RegionInt, 120, 5 * i));
      pool.push_back(page_line(RegionEnc, 121, 5 * i + 2));
    end
    hot = '{pool[0], pool[2], pool[1], pool[3]};

    tb_info($sformatf(
            "%s: drive four lines of pages %h and %h to minor 122",
            tag,
            line_page(
                pool[0]
            ),
            line_page(
                pool[1]
            )
            ));
    fork
      begin
        drive_minor(PortDma, hot[0], 7'd122);
        drive_minor(PortDma, hot[1], 7'd122);
      end
      begin
        drive_minor(PortDebug, hot[2], 7'd122);
        drive_minor(PortDebug, hot[3], 7'd122);
      end
    join
    settle(5000);
    pages0 = tb_ref_pkg::reenc_pages_done;
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, $urandom_range(4, 12), 0);
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, $urandom_range(0, 8), 0);
    tb_top.u_mem.set_latency(40, 90, 40, 90);
    tb_top.u_mem.reorder = 1;

    tb_info($sformatf("%s: %0d random operations per core over %0d lines", tag, ops, pool.size()));
    fork
      begin
        fork
          tb_top.agent_random(0, ops, pool, 4, core_weights);
          tb_top.agent_random(1, ops, pool, 4, core_weights);
          tb_top.agent_random(2, ops, pool, 4, core_weights);
          tb_top.agent_random(3, ops, pool, 4, core_weights);
          tb_top.agent_random(PortDma, ops / 2, pool, 6, io_weights);
          tb_top.agent_random(PortDebug, ops / 2, pool, 6, io_weights);
        join
        done = 1;
      end
      while (!done) begin
        tb_top.wait_cycles(2000);
        tb_info($sformatf(
                "%s: %0d encrypted writes, %0d pages re-encrypted, %0d reads checked",
                tag,
                tb_ref_pkg::enc_writes_seen,
                tb_ref_pkg::reenc_pages_done - pages0,
                tb_ref_pkg::reads_checked
                ));
      end
    join
    settle(20000);
    tb_info(
        $sformatf(
        "%s: %0d page re-encryptions during the traffic", tag, tb_ref_pkg::reenc_pages_done - pages0
        ));
    tb_check(tb_ref_pkg::reenc_pages_done - pages0 >= 2, $sformatf(
             "%s: only %0d page re-encryptions, the traffic did not reach the overflows (test set-up)",
             tag,
             tb_ref_pkg::reenc_pages_done - pages0
             ));
    finish_reenc();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "reenc_basic": test_basic();
      "reenc_tenants": test_tenants();
      "reenc_writeback_during": test_writeback_during();
      "reenc_row1": test_row1();
      "reenc_row16": test_row16();
      "reenc_mac_fail": test_mac_fail();
      "reenc_axi_err": test_axi_err();
      "reenc_reset": test_reset();
      "reenc_region_init": test_region_init();
      "locked_discard": test_locked_discard();
      "reenc_perf": test_perf();
      "reenc_random": test_random();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
