// Metadata cache bit flip tests

`ifndef NHN_TB_MD_TAG_RAM
`define NHN_TB_MD_TAG_RAM tb_top.dut.u_mp_sub.u_md.u_pipe.u_tag_ram
`endif
`ifndef NHN_TB_MD_DATA_RAM
`define NHN_TB_MD_DATA_RAM tb_top.dut.u_mp_sub.u_md.u_pipe.u_data_ram
`endif

module tb_mdflip_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  // Regions in three level-7 subtrees, so that a level-7 node covers only one of them
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionFar = 6'd13;
  localparam region_t RegionPlain = 6'd20;
  localparam keyid_t TreeKey = 6'd63;
  localparam int unsigned MaxInFlight = 8;

  // Tests of this module
  string known[$] = '{
      "mp_md_flip_single",
      "mp_md_flip_data_double",
      "mp_md_flip_data_dirty",
      "mp_md_flip_tag_double"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // First data lines that a metadata line of the lines used can cover
  bit covered_first[line_addr_t];

  // Record totals and correctable errors counted since the last scan
  int unsigned class_total[NumErrClasses];
  int unsigned class_records[NumErrClasses];
  int unsigned ce_counted;
  bit tag_record_seen;

  function automatic void note_used(line_addr_t a);
    page_addr_t page = line_page(a);
    page_addr_t mask = '1;
    covered_first[{a[LineAddrW-1:3], 3'b000}] = 1;
    for (int k = 0; k <= TreeLevels; k++)
    covered_first[{page&(mask<<(TreeSlotW*k)), PageLineW'(0)}] = 1;
  endfunction

  // Lines of a region: four per page, each in its own data MAC line
  function automatic void region_set(input region_t r, input int unsigned first_page,
                                     input int unsigned pages, ref line_addr_t lines[$]);
    lines.delete();
    for (int p = 0; p < pages; p++) begin
      for (int i = 0; i < 4; i++) begin
        line_addr_t a = {r, 18'(first_page + p), 6'(16 * i + p % 8)};
        lines.push_back(a);
        note_used(a);
      end
    end
  endfunction

  // Set-up: keys, metadata key, every agent on one key ID
  task automatic start(input keyid_t keyid);
    tb_top.mp_load_keys();
    tb_top.mp_set_tree_keyid(TreeKey);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, keyid);
  endtask

  task automatic init_region(input region_t r, input region_mode_e mode);
    int unsigned cycles;
    tb_top.mp_region_init(r, mode, cycles);
    tb_info($sformatf(
            "region %0d initialized to mode %0d in %0d cycles, epoch %0d",
            r,
            mode,
            cycles,
            tb_ref_pkg::mp_epoch[r]
            ));
  endtask

  task automatic settle(input int unsigned limit);
    tb_top.quiesce(limit);
    tb_top.mp_wait_status(StatusIdle, 1'b1, "settle", limit);
  endtask

  // Expected outcome of one request of a burst
  typedef enum int unsigned {
    ExpectOk,
    ExpectFail,
    ExpectEither
  } expect_e;

  function automatic void judge(string tag, tb_result_t r, expect_e expect_outcome,
                                ref int unsigned failed);
    bit bad = r.poison || r.err;
    if (!r.done || r.aborted) begin
      tb_error($sformatf("%s: %s of %h did not complete", tag, op_name(r.op), r.addr));
      return;
    end
    if (bad) failed++;
    case (expect_outcome)
      ExpectOk:
      tb_check(!bad, $sformatf(
               "%s: %s of %h poison %0d err %0d", tag, op_name(r.op), r.addr, r.poison, r.err));
      ExpectFail:
      tb_check(bad, $sformatf("%s: %s of %h served, expected it refused", tag, op_name(r.op), r.addr
               ));
      default: ;
    endcase
  endfunction

  // One agent's share of a burst, with up to MaxInFlight requests in flight
  task automatic agent_burst(input string tag, input int unsigned a, input line_addr_t lines[$],
                             input req_op_e op, input expect_e expect_outcome,
                             ref int unsigned failed);
    int unsigned ids[$];
    foreach (lines[n]) begin
      tb_cmd_t c = make_cmd(CmdReq, op, lines[n]);
      if (op == ReqWriteUnique) begin
        c.mask = '1;
        c.data = random_line();
      end
      while (ids.size() >= MaxInFlight) begin
        @(posedge tb_top.clk);
        while (ids.size() != 0 && tb_top.cmd_finished(
            a, ids[0]
        ))
        judge(tag, tb_top.cmd_result(a, ids.pop_front()), expect_outcome, failed);
      end
      @(negedge tb_top.clk);
      ids.push_back(tb_top.post_cmd(a, c));
    end
    while (ids.size() != 0) begin
      @(posedge tb_top.clk);
      while (ids.size() != 0 && tb_top.cmd_finished(
          a, ids[0]
      ))
      judge(tag, tb_top.cmd_result(a, ids.pop_front()), expect_outcome, failed);
    end
  endtask

  // Spread a list of requests over the four cores
  task automatic burst(input string tag, input line_addr_t lines[$], input req_op_e op,
                       input expect_e expect_outcome);
    line_addr_t share[NumCores][$];
    int unsigned failed[NumCores] = '{default: 0};
    int unsigned total = 0;
    foreach (lines[i]) share[i%NumCores].push_back(lines[i]);
    fork
      agent_burst(tag, 0, share[0], op, expect_outcome, failed[0]);
      agent_burst(tag, 1, share[1], op, expect_outcome, failed[1]);
      agent_burst(tag, 2, share[2], op, expect_outcome, failed[2]);
      agent_burst(tag, 3, share[3], op, expect_outcome, failed[3]);
    join
    foreach (failed[c]) total += failed[c];
    tb_info($sformatf(
            "%s: %0d %s requests, %0d refused or poisoned", tag, lines.size(), op_name(op), total));
  endtask

  // Flip bits in every word of a RAM: one, or two neighbours
  task automatic flip_tags(input int unsigned bits, input int unsigned salt);
    int unsigned depth = `NHN_TB_MD_TAG_RAM.Depth;
    int unsigned width = `NHN_TB_MD_TAG_RAM.Width;
    for (int unsigned w = 0; w < depth; w++) begin
      int unsigned b = (w * 13 + salt) % (width - bits + 1);
      for (int unsigned i = 0; i < bits; i++) begin
        `NHN_TB_MD_TAG_RAM.flip_bit(w, b + i);
        // The RAM model keeps only the last flip of a time step
        #0;
      end
    end
    tb_info($sformatf(
            "flipped %0d bit(s) in each of the %0d words of the tag RAM (%0d bits wide)",
            bits,
            depth,
            width
            ));
  endtask

  task automatic flip_data(input int unsigned bits, input int unsigned salt);
    int unsigned depth = `NHN_TB_MD_DATA_RAM.Depth;
    int unsigned width = `NHN_TB_MD_DATA_RAM.Width;
    for (int unsigned w = 0; w < depth; w++) begin
      int unsigned b = (w * 37 + salt) % (width - bits + 1);
      for (int unsigned i = 0; i < bits; i++) begin
        `NHN_TB_MD_DATA_RAM.flip_bit(w, b + i);
        #0;
      end
    end
    tb_info($sformatf(
            "flipped %0d bit(s) in each of the %0d words of the data RAM (%0d bits wide)",
            bits,
            depth,
            width
            ));
  endtask

  // Check every valid record against the classes allowed, then clear it. Correctable errors
  // make no record and only raise CE_COUNT, so no record may be lost to overflow without
  // uncorrectable errors.
  task automatic scan_records(input string tag, input bit allow_ce, input bit allow_md);
    logic [31:0] ce;
    logic [31:0] overflow;
    int unsigned merged = 0;
    for (int c = 0; c < NumErrClasses; c++) begin
      class_total[c]   = 0;
      class_records[c] = 0;
    end
    tag_record_seen = 0;
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      line_addr_t addr;
      err_class_e cls;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      addr = {hi[3:0], lo[31:6]};
      cls  = err_class_e'(info[7:4]);
      tb_info($sformatf("%s: record %0d class %0d line %h count %0d", tag, n, cls, addr, count[15:0]
              ));
      class_total[cls] += count[15:0];
      class_records[cls]++;
      tb_check(count[15:0] != 0, $sformatf("%s: record %0d has a count of 0", tag, n));
      tb_check(info[10:8] == '0 && info[21:16] == '0, $sformatf(
               "%s: record %0d port %0d key ID %0d, expected zero", tag, n, info[10:8], info[21:16]
               ));
      case (cls)
        ErrCorrectable: begin
          tb_error($sformatf("%s: record %0d of class 1, correctable errors make no record", tag, n
                   ));
        end
        ErrMdUncorrectable: begin
          tb_check(allow_md, $sformatf("%s: metadata uncorrectable record %0d not expected", tag, n
                   ));
          if (addr == '0) tag_record_seen = 1;
          tb_check(addr == '0 || covered_first.exists(addr), $sformatf(
                   "%s: metadata record %0d names line %h, which no cached metadata line covers first",
                   tag,
                   n,
                   addr
                   ));
        end
        default: tb_error($sformatf("%s: record %0d of class %0d not expected", tag, n, cls));
      endcase
      tb_top.u_apb.write(RegErrInfo0 + ErrRecordStride * n, 32'h1);
    end
    tb_top.u_apb.read(RegCeCount, ce);
    tb_top.u_apb.read(RegErrOverflow, overflow);
    tb_top.u_apb.write(RegCeCount, 32'h0);
    tb_top.u_apb.write(RegErrOverflow, 32'h0);
    for (int c = 0; c < NumErrClasses; c++) merged += class_total[c];
    ce_counted = ce[15:0];
    tb_info($sformatf(
            "%s: CE_COUNT %0d, uncorrectable errors in records %0d, overflow %0d",
            tag,
            ce[15:0],
            class_total[ErrMdUncorrectable],
            overflow[15:0]
            ));
    if (!allow_ce)
      tb_check(ce[15:0] == 0, $sformatf("%s: CE_COUNT %0d without any flip", tag, ce[15:0]));
    if (!allow_md)
      tb_check(overflow[15:0] == 0, $sformatf(
               "%s: ERR_OVERFLOW %0d without uncorrectable errors", tag, overflow[15:0]));
  endtask

  // Region locks as read, against an expected set and a set that may be either
  task automatic check_locks(input string tag, input logic [NumRegions-1:0] expected,
                             input logic [NumRegions-1:0] either,
                             output logic [NumRegions-1:0] seen);
    logic [31:0] lo;
    logic [31:0] hi;
    tb_top.u_apb.read(RegRegionLockLo, lo);
    tb_top.u_apb.read(RegRegionLockHi, hi);
    seen = {hi, lo};
    tb_info($sformatf("%s: REGION_LOCK %h", tag, seen));
    tb_check(
        (seen & ~either) == (expected & ~either), $sformatf(
        "%s: REGION_LOCK %h, expected %h (regions %h may be either)", tag, seen, expected, either));
  endtask

  // Caches and metadata to DRAM, then DRAM against the model
  task automatic finish_traffic(input string tag, input bit clean);
    settle(40000);
    tb_top.flush_all();
    settle(40000);
    tb_top.check_memory_image();
    if (clean) begin
      tb_info($sformatf("%s: metadata clean-and-invalidate", tag));
      tb_top.mp_md_clean_inv();
      settle(20000);
      tb_top.mp_check_md_image();
      tb_top.mp_check_tree();
    end
  endtask

  // Single flips are corrected wherever they fall
  task automatic test_single();
    string tag = "mp_md_flip_single";
    line_addr_t lines[$];
    int unsigned ce_errors = 0;
    logic [NumRegions-1:0] locks;
    start(6'd21);
    init_region(RegionInt, ModeIntegrity);
    region_set(RegionInt, 32, 128, lines);

    tb_info($sformatf(
            "%s: write and read %0d lines of 128 pages, which overfill the metadata cache",
            tag,
            lines.size()
            ));
    burst({tag, ": first writes"}, lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": first reads"}, lines, ReqReadOnce, ExpectOk);
    settle(20000);
    scan_records({tag, ": before the flips"}, 0, 0);

    flip_tags(1, $urandom_range(0, 1000));
    flip_data(1, $urandom_range(0, 1000));
    lines.shuffle();
    burst({tag, ": reads after the flips"}, lines, ReqReadOnce, ExpectOk);
    settle(20000);
    scan_records({tag, ": reads after the flips"}, 1, 0);
    ce_errors += ce_counted;
    burst({tag, ": writes after the flips"}, lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": reads of the new data"}, lines, ReqReadOnce, ExpectOk);
    settle(20000);
    scan_records({tag, ": writes and reads after the flips"}, 1, 0);
    ce_errors += ce_counted;

    finish_traffic(tag, 1);
    scan_records({tag, ": after the clean-and-invalidate"}, 1, 0);
    ce_errors += ce_counted;
    tb_info($sformatf("%s: %0d correctable errors counted in all", tag, ce_errors));
    tb_check(ce_errors != 0, $sformatf("%s: no correctable error counted", tag));
    check_locks(tag, '0, '0, locks);
    tb_top.check_records();
  endtask

  // Two flips in clean lines: each line is dropped and fetched again
  task automatic test_data_double();
    string tag = "mp_md_flip_data_double";
    line_addr_t lines[$];
    longint unsigned md_writes;
    logic [NumRegions-1:0] locks;
    start(6'd22);
    init_region(RegionInt, ModeIntegrity);
    region_set(RegionInt, 32, 32, lines);

    tb_info($sformatf(
            "%s: write %0d lines, push metadata to DRAM, then read them", tag, lines.size()));
    burst({tag, ": writes"}, lines, ReqWriteUnique, ExpectOk);
    settle(20000);
    tb_top.mp_md_clean_inv();
    md_writes = tb_top.evt_seen[EvtMdWrite];
    burst({tag, ": reads that cache clean metadata"}, lines, ReqReadOnce, ExpectOk);
    settle(20000);
    tb_check(
        tb_top.evt_seen[EvtMdWrite] == md_writes, $sformatf(
        "%s: %0d metadata writes during the reads", tag, tb_top.evt_seen[EvtMdWrite] - md_writes));
    scan_records({tag, ": before the flips"}, 0, 0);

    flip_data(2, $urandom_range(0, 1000));
    lines.shuffle();
    burst({tag, ": reads after the flips"}, lines, ReqReadOnce, ExpectOk);
    settle(20000);
    scan_records({tag, ": reads after the flips"}, 1, 1);
    tb_check(class_total[ErrMdUncorrectable] != 0, $sformatf(
             "%s: no metadata uncorrectable record for the clean lines", tag));
    check_locks(tag, '0, '0, locks);

    tb_info($sformatf("%s: the region keeps working", tag));
    burst({tag, ": writes after the flips"}, lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": reads of the new data"}, lines, ReqReadOnce, ExpectOk);
    finish_traffic(tag, 1);
    scan_records({tag, ": after the clean-and-invalidate"}, 1, 1);
    check_locks(tag, '0, '0, locks);
    tb_top.check_records();
  endtask

  // Two flips in dirty lines lock the region down
  task automatic test_data_dirty();
    string tag = "mp_md_flip_data_dirty";
    line_addr_t lines[$];
    line_addr_t far_lines[$];
    line_addr_t plain_lines[$];
    line_addr_t more[$];
    logic [NumRegions-1:0] expected = '0;
    logic [NumRegions-1:0] either = '0;
    logic [NumRegions-1:0] locks;
    start(6'd23);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionFar, ModeEncrypt);
    init_region(RegionPlain, ModePlain);
    region_set(RegionFar, 40, 8, far_lines);
    region_set(RegionPlain, 40, 8, plain_lines);
    region_set(RegionInt, 32, 32, lines);

    tb_info($sformatf(
            "%s: write regions %0d and %0d, and push their metadata to DRAM",
            tag,
            RegionFar,
            RegionPlain
            ));
    burst({tag, ": writes of the far region"}, far_lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": writes of the plaintext region"}, plain_lines, ReqWriteUnique, ExpectOk);
    settle(20000);
    tb_top.mp_md_clean_inv();
    tb_info($sformatf(
            "%s: write %0d lines of region %0d, which leaves its metadata dirty",
            tag,
            lines.size(),
            RegionInt
            ));
    burst({tag, ": writes"}, lines, ReqWriteUnique, ExpectOk);
    settle(20000);
    scan_records({tag, ": before the flips"}, 0, 0);

    flip_data(2, $urandom_range(0, 1000));
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    lines.shuffle();
    burst({tag, ": reads after the flips"}, lines, ReqReadOnce, ExpectEither);
    settle(20000);

    // A dirty level-7 node locks down its eight regions, and only regions 0 to 7 share one
    expected[RegionInt] = 1'b1;
    for (int r = 0; r < TreeArity; r++) if (r != RegionInt) either[r] = 1'b1;
    check_locks(tag, expected, either, locks);
    for (int r = 0; r < NumRegions; r++) tb_ref_pkg::mp_locked[r] = locks[r];
    scan_records({tag, ": reads after the flips"}, 1, 1);
    tb_check(class_total[ErrMdUncorrectable] != 0, $sformatf(
             "%s: no metadata uncorrectable record", tag));

    tb_info($sformatf("%s: requests to region %0d are refused", tag, RegionInt));
    burst({tag, ": reads of the locked region"}, lines, ReqReadOnce, ExpectFail);
    burst({tag, ": writes to the locked region"}, lines[0:15], ReqWriteUnique, ExpectFail);

    tb_info($sformatf("%s: regions %0d and %0d keep working", tag, RegionFar, RegionPlain));
    burst({tag, ": reads of the far region"}, far_lines, ReqReadOnce, ExpectOk);
    burst({tag, ": reads of the plaintext region"}, plain_lines, ReqReadOnce, ExpectOk);
    region_set(RegionFar, 60, 8, more);
    burst({tag, ": new writes to the far region"}, more, ReqWriteUnique, ExpectOk);
    burst({tag, ": reads of the new far lines"}, more, ReqReadOnce, ExpectOk);
    burst({tag, ": new writes to the plaintext region"}, plain_lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": reads of the new plaintext lines"}, plain_lines, ReqReadOnce, ExpectOk);
    settle(20000);
    scan_records({tag, ": traffic while locked"}, 1, 1);

    tb_info($sformatf("%s: initialize region %0d again", tag, RegionInt));
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);
    init_region(RegionInt, ModeIntegrity);
    for (int r = 0; r < TreeArity; r++) begin
      if (r != RegionInt && locks[r]) begin
        tb_info($sformatf("%s: initialize region %0d again, locked by a level-7 node", tag, r));
        init_region(region_t'(r), ModePlain);
      end
    end
    check_locks(tag, '0, '0, locks);
    burst({tag, ": reads after the initialization"}, lines, ReqReadOnce, ExpectOk);
    burst({tag, ": writes after the initialization"}, lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": reads of the new data"}, lines, ReqReadOnce, ExpectOk);
    finish_traffic(tag, 1);
    scan_records({tag, ": after the clean-and-invalidate"}, 1, 1);
    check_locks(tag, '0, '0, locks);
    tb_top.check_records();
  endtask

  // Two flips in every tag word lock down every encrypted region
  task automatic test_tag_double();
    string tag = "mp_md_flip_tag_double";
    line_addr_t int_lines[$];
    line_addr_t enc_lines[$];
    line_addr_t far_lines[$];
    line_addr_t plain_lines[$];
    line_addr_t encrypted[$];
    logic [NumRegions-1:0] expected = '0;
    logic [NumRegions-1:0] locks;
    start(6'd24);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionFar, ModeIntegrity);
    init_region(RegionPlain, ModePlain);
    region_set(RegionInt, 32, 32, int_lines);
    region_set(RegionEnc, 32, 16, enc_lines);
    region_set(RegionFar, 32, 16, far_lines);
    region_set(RegionPlain, 32, 16, plain_lines);
    encrypted = {int_lines, enc_lines, far_lines};

    tb_info($sformatf("%s: write and read every region", tag));
    burst({tag, ": writes"}, encrypted, ReqWriteUnique, ExpectOk);
    burst({tag, ": plaintext writes"}, plain_lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": reads"}, encrypted, ReqReadOnce, ExpectOk);
    settle(20000);
    scan_records({tag, ": before the flips"}, 0, 0);

    flip_tags(2, $urandom_range(0, 1000));
    foreach (encrypted[i]) tb_ref_pkg::poison_allowed[encrypted[i]] = 1;
    burst({tag, ": reads after the flips"}, int_lines, ReqReadOnce, ExpectEither);
    settle(20000);
    expected[RegionInt] = 1'b1;
    expected[RegionEnc] = 1'b1;
    expected[RegionFar] = 1'b1;
    check_locks(tag, expected, '0, locks);
    foreach (expected[r]) tb_ref_pkg::mp_locked[r] = expected[r];
    scan_records({tag, ": reads after the flips"}, 1, 1);
    tb_check(tag_record_seen, $sformatf(
             "%s: no metadata uncorrectable record with address zero", tag));

    tb_info($sformatf("%s: every encrypted region refuses, the plaintext region works", tag));
    burst({tag, ": reads of the encrypted regions"}, encrypted, ReqReadOnce, ExpectFail);
    burst({tag, ": writes to the encrypted regions"}, far_lines, ReqWriteUnique, ExpectFail);
    burst({tag, ": plaintext reads"}, plain_lines, ReqReadOnce, ExpectOk);
    burst({tag, ": plaintext writes"}, plain_lines, ReqWriteUnique, ExpectOk);
    burst({tag, ": plaintext reads of the new data"}, plain_lines, ReqReadOnce, ExpectOk);

    // The tag RAM keeps the flipped words, so no clean-and-invalidate is run
    finish_traffic(tag, 0);
    scan_records({tag, ": at the end"}, 1, 1);
    check_locks(tag, expected, '0, locks);
    tb_top.check_records();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "mp_md_flip_single": test_single();
      "mp_md_flip_data_double": test_data_double();
      "mp_md_flip_data_dirty": test_data_dirty();
      "mp_md_flip_tag_double": test_tag_double();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
