// Memory protection order and WriteUnique streaming tests

`ifndef NHN_TB_MPORD_TAG_RAM
`define NHN_TB_MPORD_TAG_RAM tb_top.dut.u_mp_sub.u_md.u_pipe.u_tag_ram
`endif
`ifndef NHN_TB_MPORD_MP_STATE
`define NHN_TB_MPORD_MP_STATE tb_top.dut.u_mp_sub.u_mp_state
`endif

module tb_mpord_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionFar = 6'd13;
  localparam region_t RegionPlain = 6'd20;
  localparam int unsigned EpochCodeW = EpochW + secded_parity_w(EpochW);
  localparam int unsigned RootCodeW = NodeCtrW + secded_parity_w(NodeCtrW);

  // WriteUniques the DMA agent keeps in flight while it streams, below the 56 trackers that
  // serve ports so that none is answered Retry
  localparam int unsigned StreamWindow = 48;

  // Tests of this module
  string known[$] = '{
      "mpord_md_tag_lockdown",
      "mpord_epoch_double",
      "mpord_first_cycle",
      "perf_wu_stream_plain",
      "perf_wu_stream_int"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // Error records as read from the block
  typedef struct {
    err_class_e  cls;
    line_addr_t  addr;
    int unsigned count;
    port_idx_t   port;
    keyid_t      keyid;
  } seen_record_t;

  // Read every valid record, then clear it in the block
  task automatic take_records(input string tag, output seen_record_t seen[$]);
    seen.delete();
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      seen_record_t s;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      s.cls   = err_class_e'(info[7:4]);
      s.addr  = {hi[3:0], lo[31:6]};
      s.count = count[15:0];
      s.port  = port_idx_t'(info[10:8]);
      s.keyid = keyid_t'(info[21:16]);
      tb_info($sformatf(
              "%s: record class %0d line %h count %0d port %0d key ID %0d",
              tag,
              s.cls,
              s.addr,
              s.count,
              s.port,
              s.keyid
              ));
      seen.push_back(s);
      tb_top.u_apb.write(RegErrInfo0 + ErrRecordStride * n, 32'h1);
    end
  endtask

  // Read CE_COUNT and clear it
  task automatic take_ce(output int unsigned ce);
    logic [31:0] data;
    tb_top.u_apb.read(RegCeCount, data);
    tb_top.u_apb.write(RegCeCount, 32'h0);
    ce = data[15:0];
  endtask

  task automatic read_region_locks(output logic [NumRegions-1:0] locks);
    logic [31:0] lo;
    logic [31:0] hi;
    tb_top.u_apb.read(RegRegionLockLo, lo);
    tb_top.u_apb.read(RegRegionLockHi, hi);
    locks = {hi, lo};
  endtask

  // Request command with random write data
  function automatic tb_cmd_t request_cmd(req_op_e op, line_addr_t addr, byte_mask_t mask);
    tb_cmd_t c = make_cmd(CmdReq, op, addr);
    c.mask = mask;
    c.data = random_line();
    return c;
  endfunction

  task automatic wait_cmd(input int unsigned a, input int unsigned id, input int unsigned limit,
                          output tb_result_t r);
    for (int unsigned i = 0; i < limit && !tb_top.cmd_finished(a, id); i++) @(posedge tb_top.clk);
    if (!tb_top.cmd_finished(a, id)) begin
      tb_error($sformatf("agent %0d: command %0d not finished within %0d cycles", a, id, limit));
      tb_top.report_outstanding();
      tb_top.finish_test();
    end
    r = tb_top.cmd_result(a, id);
  endtask

  // A request refused as the specification says: poisoned CompData or Comp with err
  function automatic bit refused(tb_result_t r);
    if (r.op inside {ReqReadShared, ReqReadUnique, ReqReadOnce})
      return r.got_data && r.poison && r.data == '0;
    return r.got_comp && r.err && !r.got_data;
  endfunction

  function automatic bit served(tb_result_t r);
    return r.done && !r.aborted && !r.poison && !r.err;
  endfunction

  // Cycle of the first request of an agent for a line in the request log
  function automatic longint request_cycle(int unsigned a, line_addr_t addr);
    foreach (tb_top.req_log[i])
    if (tb_top.req_log[i].port == a && tb_top.req_log[i].msg.addr == addr)
      return longint'(tb_top.req_log[i].t);
    return -1;
  endfunction

  // Cycle of the first request decision for a line, taken from the decision stage
  bit decision_log_on;
  longint unsigned decision_t[line_addr_t];

  always @(posedge tb_top.clk) begin
    if (decision_log_on && tb_top.bfm_rst_n && tb_top.dut.u_coh_sub.alloc_valid) begin
      line_addr_t a;
      a = tb_top.dut.u_coh_sub.alloc.req.addr;
      if (!decision_t.exists(a)) decision_t[a] = cycle;
    end
  end

  // Line of page p of a region
  function automatic line_addr_t page_line(region_t r, int unsigned page, int unsigned idx);
    return {r, 18'(page), 6'(idx)};
  endfunction

  task automatic start(input keyid_t keyid);
    tb_top.u_mp_tests.mp_start(keyid);
  endtask

  task automatic init_region(input region_t r, input region_mode_e mode);
    tb_top.u_mp_tests.init_region(r, mode);
  endtask

  task automatic settle(input int unsigned limit);
    tb_top.u_mp_tests.settle(limit);
  endtask

  //--------------------------------------------------------------------------------------------
  // Uncorrectable metadata tag met by accesses close behind

  // One other access of a burst
  typedef struct {
    int unsigned agent;
    req_op_e     op;
    line_addr_t  addr;
    int unsigned offset;
    bit          partial;
  } burst_req_t;

  // Tag RAM row of a metadata line, assuming one row per set indexed by the line's low bits
  function automatic int unsigned tag_row(md_line_t line);
    return int'(line) % `NHN_TB_MPORD_TAG_RAM.Depth;
  endfunction

  // Metadata lines that a data line's read or write can use
  function automatic void md_lines_of(line_addr_t a, ref md_line_t lines[$]);
    page_addr_t page = line_page(a);
    lines.push_back(md_dmac_line(a));
    lines.push_back(md_leaf_line(page));
    lines.push_back(md_lmac_line(page));
    lines.push_back(md_kid_line(page));
    for (int k = 1; k <= TreeLevels; k++) lines.push_back(md_node_line(tree_level_t'(k), page));
  endfunction

  tb_result_t others_result[5];

  task automatic tag_trial(input int unsigned trial, input int unsigned base_offset,
                           input bit reinit);
    string tag = $sformatf("mpord_md_tag_lockdown trial %0d", trial);
    line_addr_t target = page_line(RegionInt, 33, 0);
    burst_req_t others[$];
    line_addr_t encrypted[$];
    line_addr_t plain[$];
    int unsigned ids[$];
    int unsigned target_id;
    int unsigned row;
    int unsigned rows_used[int unsigned];
    md_line_t lines[$];
    tb_result_t r;
    tb_result_t target_result;
    seen_record_t seen[$];
    int unsigned ce;
    int unsigned wr_before[line_addr_t];
    logic [NumRegions-1:0] locks;
    logic [NumRegions-1:0] expected_locks;
    longint target_arrival;
    bit tag_record = 0;

    others = '{
        '{1, ReqReadShared, page_line(RegionEnc, 1, 0), base_offset, 0},
        '{2, ReqReadOnce, page_line(RegionInt, 2, 1), base_offset, 0},
        '{3, ReqWriteUnique, page_line(RegionFar, 3, 2), base_offset + 1, 0},
        '{PortDma, ReqReadOnce, page_line(RegionEnc, 5, 3), base_offset + 1, 0},
        '{PortDebug, ReqWriteUnique, page_line(RegionInt, 6, 4), base_offset + 2, 1}
    };
    encrypted.push_back(target);
    foreach (others[i]) encrypted.push_back(others[i].addr);
    for (int i = 0; i < 4; i++) plain.push_back(page_line(RegionPlain, 40 + i, i));

    // Set-up: every region written and read once, so that its metadata is cached
    if (trial != 0) begin
      tb_top.reset_dut(8);
      tb_top.wait_ready();
    end
    start(6'd30);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionFar, ModeIntegrity);
    foreach (encrypted[i]) begin
      tb_top.agent_req(PortDma, ReqWriteUnique, encrypted[i], '1, random_line(), 0, r);
      tb_check(served(r), $sformatf("%s: first write of %h failed", tag, encrypted[i]));
    end
    foreach (plain[i]) begin
      tb_top.agent_req(PortDma, ReqWriteUnique, plain[i], '1, random_line(), 0, r);
      tb_check(served(r), $sformatf("%s: first write of %h failed", tag, plain[i]));
    end
    foreach (encrypted[i]) begin
      tb_top.agent_req(PortDma, ReqReadOnce, encrypted[i], '0, '0, 0, r);
      tb_check(served(r), $sformatf("%s: first read of %h failed", tag, encrypted[i]));
    end
    settle(20000);
    take_records({tag, ": before the flips"}, seen);
    tb_check(seen.size() == 0, $sformatf("%s: %0d records before the flips", tag, seen.size()));
    take_ce(ce);
    tb_check(ce == 0, $sformatf("%s: CE_COUNT %0d before the flips", tag, ce));

    // Break the row of the target's leaf counter line, which no other access of the burst uses
    row = tag_row(md_leaf_line(line_page(target)));
    foreach (others[i]) begin
      lines.delete();
      md_lines_of(others[i].addr, lines);
      foreach (lines[j]) rows_used[tag_row(lines[j])] = 1;
    end
    tb_check(!rows_used.exists(row), $sformatf(
             "%s: tag row %0d is also used by another access of the burst", tag, row));
    tb_info($sformatf(
            "%s: two bits flipped in tag row %0d of %0d (%0d bits), the row of line %h's leaf counter line",
            tag,
            row,
            `NHN_TB_MPORD_TAG_RAM.Depth,
            `NHN_TB_MPORD_TAG_RAM.Width,
            target
            ));
    `NHN_TB_MPORD_TAG_RAM.flip_bit(row, 3);
    #0;
    `NHN_TB_MPORD_TAG_RAM.flip_bit(row, 4);
    #0;
    foreach (encrypted[i]) tb_ref_pkg::poison_allowed[encrypted[i]] = 1;
    foreach (encrypted[i])
      wr_before[encrypted[i]] = tb_top.u_mem.wr_count.exists(encrypted[i]) ?
          tb_top.u_mem.wr_count[encrypted[i]] : 0;

    // Burst: the target read from core 0, the others from every other port close behind it
    tb_top.clear_logs();
    tb_top.log_enable = 1;
    decision_t.delete();
    decision_log_on = 1;
    for (int unsigned t = 0; t <= base_offset + 2; t++) begin
      @(negedge tb_top.clk);
      if (t == 0) target_id = tb_top.post_cmd(0, request_cmd(ReqReadOnce, target, '0));
      foreach (others[i]) begin
        if (others[i].offset != t) continue;
        ids.push_back(tb_top.post_cmd(
                      others[i].agent,
                      request_cmd(
                          others[i].op, others[i].addr, others[i].partial ? random_mask() : '1)
                      ));
      end
    end
    wait_cmd(0, target_id, 20000, target_result);
    foreach (others[i]) begin
      tb_result_t o;
      wait_cmd(others[i].agent, ids[i], 20000, o);
      others_result[i] = o;
    end
    settle(20000);
    decision_log_on = 0;
    tb_top.log_enable = 0;

    // The target and every access decided after it fail
    target_arrival = request_cycle(0, target);
    tb_check(refused(target_result), $sformatf(
             "%s: read of %h that meets the bad tag was served (poison %0d err %0d)",
             tag,
             target,
             target_result.poison,
             target_result.err
             ));
    tb_check(decision_t.exists(target), $sformatf("%s: no decision seen for %h", tag, target));
    foreach (others[i]) begin
      longint arrival = request_cycle(others[i].agent, others[i].addr);
      bit after = decision_t.exists(
          others[i].addr
      ) && decision_t.exists(
          target
      ) && decision_t[others[i].addr] > decision_t[target];
      int unsigned writes = tb_top.u_mem.wr_count.exists(
          others[i].addr
      ) ? tb_top.u_mem.wr_count[others[i].addr] : 0;
      tb_info($sformatf(
              "%s: agent %0d %s %h arrived %0d cycles after the target, decided %0d cycles after it, %0s%0s, done after %0d cycles, %0d memory writes",
              tag,
              others[i].agent,
              op_name(
                  others[i].op
              ),
              others[i].addr,
              arrival - target_arrival,
              longint'(decision_t[others[i].addr]) - longint'(decision_t[target]),
              refused(
                  others_result[i]
              ) ? "refused" : (served(
                  others_result[i]
              ) ? "served" : "other"),
              others_result[i].got_writego ? " after WriteGo" : "",
              others_result[i].t_done - others_result[i].t_issue,
              writes - wr_before[others[i].addr]
              ));
      tb_check(decision_t.exists(others[i].addr), $sformatf(
               "%s: no decision seen for %h", tag, others[i].addr));
      tb_check(others_result[i].done && !others_result[i].aborted, $sformatf(
               "%s: agent %0d %s %h did not complete",
               tag,
               others[i].agent,
               op_name(
                   others[i].op
               ),
               others[i].addr
               ));
      if (after) begin
        tb_check(refused(others_result[i]), $sformatf(
                 "%s: agent %0d %s %h, decided after the access that found the bad tag, was served",
                 tag,
                 others[i].agent,
                 op_name(
                     others[i].op
                 ),
                 others[i].addr
                 ));
        if (others[i].op == ReqWriteUnique)
          tb_check(writes == wr_before[others[i].addr], $sformatf(
                   "%s: refused WriteUnique of %h reached memory", tag, others[i].addr));
      end else begin
        tb_check(refused(others_result[i]) || served(others_result[i]), $sformatf(
                 "%s: agent %0d %s %h neither refused nor served",
                 tag,
                 others[i].agent,
                 op_name(
                     others[i].op
                 ),
                 others[i].addr
                 ));
      end
    end

    foreach (encrypted[i])
      wr_before[encrypted[i]] = tb_top.u_mem.wr_count.exists(encrypted[i]) ?
          tb_top.u_mem.wr_count[encrypted[i]] : 0;

    // One tag record at address zero, and every encrypted region locked
    take_records({tag, ": after the burst"}, seen);
    foreach (seen[i]) begin
      if (seen[i].cls == ErrMdUncorrectable && seen[i].addr == '0) begin
        tag_record = 1;
        tb_check(seen[i].count == 1, $sformatf(
                 "%s: the tag record has a count of %0d, expected the one of the access that found it",
                 tag,
                 seen[i].count
                 ));
      end else
        tb_error($sformatf("%s: unexpected record class %0d line %h", tag, seen[i].cls, seen[i].addr
                 ));
    end
    tb_check(tag_record, $sformatf(
             "%s: no metadata uncorrectable record at address zero for the bad tag", tag));
    take_ce(ce);
    expected_locks = '0;
    expected_locks[RegionEnc] = 1'b1;
    expected_locks[RegionInt] = 1'b1;
    expected_locks[RegionFar] = 1'b1;
    read_region_locks(locks);
    tb_check(locks == expected_locks, $sformatf(
             "%s: REGION_LOCK %h, expected %h", tag, locks, expected_locks));
    foreach (expected_locks[i]) tb_ref_pkg::mp_locked[i] = expected_locks[i];

    // Later requests of every encrypted region are refused, the plaintext region is served
    for (int a = 0; a < NumAgents; a++) begin
      foreach (encrypted[i]) begin
        tb_top.agent_req(a, ReqReadOnce, encrypted[i], '0, '0, 0, r);
        tb_check(
            refused(r), $sformatf(
            "%s: later read of %h by agent %0d in a locked region was served", tag, encrypted[i], a
            ));
      end
      tb_top.agent_req(a, ReqWriteUnique, encrypted[a%encrypted.size()], '1, random_line(), 0, r);
      tb_check(refused(r), $sformatf(
               "%s: later WriteUnique by agent %0d in a locked region was served", tag, a));
      tb_top.agent_req(a, ReqReadOnce, plain[a%plain.size()], '0, '0, 0, r);
      tb_check(served(r), $sformatf("%s: plaintext read by agent %0d refused", tag, a));
    end
    foreach (encrypted[i]) begin
      int unsigned writes = tb_top.u_mem.wr_count.exists(
          encrypted[i]
      ) ? tb_top.u_mem.wr_count[encrypted[i]] : 0;
      tb_check(writes == wr_before[encrypted[i]], $sformatf(
               "%s: line %h of a locked region written", tag, encrypted[i]));
    end
    settle(20000);
    take_records({tag, ": after the later requests"}, seen);
    tb_check(seen.size() == 0, $sformatf(
             "%s: %0d records made by requests to locked regions", tag, seen.size()));
    read_region_locks(locks);
    tb_check(locks == expected_locks, $sformatf(
             "%s: REGION_LOCK %h at the end, expected %h", tag, locks, expected_locks));
    if (!reinit) return;

    // An initialization ends the lockdown of its own region only. The broken row stays in the
    // tag RAM, so an access to it during the initialization may report it again.
    tb_info($sformatf("%s: initialize region %0d again", tag, RegionEnc));
    init_region(RegionEnc, ModeEncrypt);
    expected_locks[RegionEnc] = 1'b0;
    take_records({tag, ": after the initialization"}, seen);
    foreach (seen[i])
      tb_check(seen[i].cls == ErrMdUncorrectable && seen[i].addr == '0, $sformatf(
               "%s: unexpected record class %0d line %h", tag, seen[i].cls, seen[i].addr));
    read_region_locks(locks);
    tb_check(locks == expected_locks, $sformatf(
             "%s: REGION_LOCK %h after the initialization, expected %h", tag, locks, expected_locks
             ));
    foreach (expected_locks[i]) tb_ref_pkg::mp_locked[i] = expected_locks[i];
    for (int a = 0; a < NumAgents; a++) begin
      line_addr_t fresh = page_line(RegionEnc, 9, a);
      tb_top.agent_req(a, ReqWriteUnique, fresh, '1, random_line(), 0, r);
      tb_check(served(r), $sformatf("%s: write of %h after the initialization failed", tag, fresh));
      tb_top.agent_req((a + 1) % NumAgents, ReqReadOnce, fresh, '0, '0, 0, r);
      tb_check(served(r), $sformatf("%s: read of %h after the initialization failed", tag, fresh));
      tb_top.agent_req(a, ReqReadOnce, others[1].addr, '0, '0, 0, r);
      tb_check(refused(r), $sformatf(
               "%s: read of %h in a region still locked was served", tag, others[1].addr));
    end
  endtask

  task automatic test_md_tag_lockdown();
    for (int trial = 0; trial < 3; trial++) tag_trial(trial, trial, trial == 2);
    tb_top.flush_all();
    settle(20000);
    tb_top.check_memory_image();
  endtask

  //--------------------------------------------------------------------------------------------
  // Second fault on an epoch or root counter close behind the first

  // Flip bits of a stored code word at a falling edge, as a fault in its flops
  logic [EpochCodeW-1:0] epoch_flip_mask;
  logic [RootCodeW-1:0] root_flip_mask;
  int unsigned flip_index;
  bit flip_root;
  event flip_go;

  for (genvar r = 0; r < NumRegions; r++) begin : g_epoch_flip
    always @(flip_go) begin
      if (!flip_root && flip_index == r) begin
        logic [EpochCodeW-1:0] value;
        value = `NHN_TB_MPORD_MP_STATE.g_epoch[r].code_q ^ epoch_flip_mask;
        force `NHN_TB_MPORD_MP_STATE.g_epoch[r].code_q = value;
        release `NHN_TB_MPORD_MP_STATE.g_epoch[r].code_q;
      end
    end
  end

  for (genvar n = 0; n < NumRoots; n++) begin : g_root_flip
    always @(flip_go) begin
      if (flip_root && flip_index == n) begin
        logic [RootCodeW-1:0] value;
        value = `NHN_TB_MPORD_MP_STATE.g_root[n].code_q ^ root_flip_mask;
        force `NHN_TB_MPORD_MP_STATE.g_root[n].code_q = value;
        release `NHN_TB_MPORD_MP_STATE.g_root[n].code_q;
      end
    end
  end

  // Stored code words as the block holds them
  logic [EpochCodeW-1:0] epoch_code_q[NumRegions];
  logic [ RootCodeW-1:0] root_code_q [  NumRoots];

  for (genvar r = 0; r < NumRegions; r++) begin : g_epoch_view
    assign epoch_code_q[r] = `NHN_TB_MPORD_MP_STATE.g_epoch[r].code_q;
  end
  for (genvar n = 0; n < NumRoots; n++) begin : g_root_view
    assign root_code_q[n] = `NHN_TB_MPORD_MP_STATE.g_root[n].code_q;
  end

  function automatic logic [EpochCodeW-1:0] epoch_code(int unsigned r);
    logic [EpochCodeW-1:0] value = '0;
    for (int i = 0; i < NumRegions; i++) if (i == r) value = epoch_code_q[i];
    return value;
  endfunction

  function automatic logic [RootCodeW-1:0] root_code(int unsigned n);
    logic [RootCodeW-1:0] value = '0;
    for (int i = 0; i < NumRoots; i++) if (i == n) value = root_code_q[i];
    return value;
  endfunction

  function automatic logic [RootCodeW-1:0] code_now();
    return flip_root ? root_code(flip_index) : RootCodeW'(epoch_code(flip_index));
  endfunction

  // One trial: flip bit first_bit, then bit second_bit the given cycles later, and note every
  // rising edge at which the block itself wrote the word. The word is read at the rising edge,
  // before the edge's own writes, and again at the next falling edge, so no read depends on the
  // precision of a delay.
  task automatic double_flip(input bit root, input int unsigned index, input int unsigned first_bit,
                             input int unsigned second_bit, input int unsigned delay,
                             output int unsigned writes_seen, output bit second_overwritten);
    logic [RootCodeW-1:0] word_before;
    logic [RootCodeW-1:0] word_after;
    int unsigned written_at[$];
    flip_root = root;
    flip_index = index;
    writes_seen = 0;
    second_overwritten = 0;
    @(negedge tb_top.clk);
    for (int unsigned t = 0; t <= delay + 8; t++) begin
      if (t == 0 || t == delay) begin
        epoch_flip_mask = '0;
        root_flip_mask  = '0;
        if (root) root_flip_mask[(t==0)?first_bit : second_bit] = 1'b1;
        else epoch_flip_mask[(t==0)?first_bit : second_bit] = 1'b1;
        ->flip_go;
      end
      @(posedge tb_top.clk);
      word_before = code_now();
      @(negedge tb_top.clk);
      word_after = code_now();
      if (word_after != word_before) begin
        writes_seen++;
        written_at.push_back(t);
        if (t == delay) second_overwritten = 1;
      end
    end
    tb_info($sformatf(
            "%s %0d: bit %0d flipped, bit %0d flipped %0d cycles later, the block wrote the word %0d cycles after the first flip%0s",
            root ? "root counter" : "epoch of region",
            index,
            first_bit,
            second_bit,
            delay,
            written_at.size() ? int'(written_at[0]) : -1,
            second_overwritten ? " (in the cycle of the second flip)" : ""
            ));
  endtask

  // Lines of a region used to see whether it still serves
  task automatic region_write_read(input string tag, input region_t r, input bit expect_served,
                                   input int unsigned writer);
    tb_result_t res;
    line_addr_t a = page_line(r, 7, writer);
    if (!expect_served) tb_ref_pkg::poison_allowed[a] = 1;
    tb_top.agent_req(writer, ReqWriteUnique, a, '1, random_line(), 0, res);
    if (expect_served) tb_check(served(res), $sformatf("%s: write to region %0d refused", tag, r));
    else tb_check(refused(res), $sformatf("%s: write to locked region %0d served", tag, r));
    tb_top.agent_req(PortDma, ReqReadOnce, a, '0, '0, 0, res);
    if (expect_served) tb_check(served(res), $sformatf("%s: read of region %0d refused", tag, r));
    else tb_check(refused(res), $sformatf("%s: read of locked region %0d served", tag, r));
  endtask

  // One trial: a value, its two flipped bits and the cycles between them
  typedef struct {
    bit          root;
    int unsigned index;
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned delay;
  } flip_case_t;

  task automatic test_epoch_double();
    string tag = "mpord_epoch_double";
    flip_case_t cases[$];
    int unsigned hits = 0;
    seen_record_t seen[$];
    int unsigned ce;
    start(6'd31);

    // Epochs of regions 16 to 22 and root counters 3 to 7, each once. The last case of each
    // flips the first fault's bit back.
    for (int unsigned d = 1; d <= 6; d++) cases.push_back('{0, 15 + d, 3, 9, d});
    cases.push_back('{0, 22, 3, 3, 1});
    for (int unsigned d = 1; d <= 4; d++) cases.push_back('{1, 3 + d, 3, 9, d});
    cases.push_back('{1, 3, 5, 5, 1});

    foreach (cases[k]) begin
      flip_case_t c = cases[k];
      region_t r = c.root ? region_t'(TreeArity * c.index) : region_t'(c.index);
      string case_tag = $sformatf(
          "%s: %s %0d, bits %0d and %0d, %0d cycles apart",
          tag,
          c.root ? "root counter" : "epoch of region",
          c.index,
          c.first_bit,
          c.second_bit,
          c.delay
      );
      int unsigned writes;
      bit overwritten;
      epoch_t epoch_before;
      epoch_t epoch_after;
      node_ctr_t root_before;
      node_ctr_t root_after;
      logic [NumRegions-1:0] locks;

      init_region(r, ModeIntegrity);
      region_write_read(case_tag, r, 1, k % NumCores);
      settle(20000);
      take_records({case_tag, ": before"}, seen);
      tb_check(seen.size() == 0, $sformatf("%s: records before the flips", case_tag));
      take_ce(ce);
      tb_top.mp_read_epoch(r, epoch_before);
      tb_top.mp_read_root(c.root ? c.index : 0, root_before);

      double_flip(c.root, c.index, c.first_bit, c.second_bit, c.delay, writes, overwritten);
      if (overwritten) hits++;
      tb_top.wait_cycles(NumRegions + NumRoots + 40);

      // Both faults counted as correctable, the value right and the region serving
      take_ce(ce);
      take_records({case_tag, ": after"}, seen);
      read_region_locks(locks);
      tb_info($sformatf(
              "%s: CE_COUNT %0d, %0d records, REGION_LOCK %h", case_tag, ce, seen.size(), locks));
      tb_check(ce == 2, $sformatf("%s: CE_COUNT %0d, expected 2", case_tag, ce));
      foreach (seen[i])
      tb_error($sformatf(
               "%s: unexpected record class %0d line %h", case_tag, seen[i].cls, seen[i].addr));
      tb_check(locks == '0, $sformatf("%s: REGION_LOCK %h, expected none", case_tag, locks));
      tb_top.mp_read_epoch(r, epoch_after);
      tb_top.mp_read_root(c.root ? c.index : 0, root_after);
      tb_check(epoch_after == epoch_before && root_after == root_before, $sformatf(
               "%s: value changed (epoch %0d to %0d, root %h to %h)",
               case_tag,
               epoch_before,
               epoch_after,
               root_before,
               root_after
               ));
      foreach (locks[i]) if (locks[i]) tb_ref_pkg::mp_locked[i] = 1;
      region_write_read(case_tag, r, !locks[r], (k + 1) % NumCores);
      settle(20000);
      take_records({case_tag, ": traffic after"}, seen);
      tb_check(seen.size() == 0, $sformatf("%s: records made by the traffic after", case_tag));
    end
    tb_info($sformatf("%s: %0d second flips fell in the cycle of a write of the word", tag, hits));
    tb_check(hits != 0, $sformatf(
             "%s: no second flip fell in the cycle in which the block wrote the word", tag));
    tb_top.flush_all();
    settle(20000);
    tb_top.check_memory_image();
  endtask

  //--------------------------------------------------------------------------------------------
  // Accesses in the first cycle after a reset in mid-traffic

  task automatic mixed_traffic(input int unsigned ops);
    line_addr_t pool[$];
    int unsigned weights[7] = '{30, 30, 8, 8, 10, 6, 8};
    int unsigned io_weights[7] = '{0, 0, 6, 6, 0, 0, 0};
    for (int t = 0; t < 32; t++) begin
      pool.push_back(page_line(RegionEnc, 3 * t, t % 64));
      pool.push_back(page_line(RegionInt, 5 * t + 1, (t * 7) % 64));
      pool.push_back(page_line(RegionPlain, 2 * t, (t * 5) % 64));
    end
    fork
      tb_top.agent_random(0, ops, pool, 4, weights);
      tb_top.agent_random(1, ops, pool, 4, weights);
      tb_top.agent_random(2, ops, pool, 4, weights);
      tb_top.agent_random(3, ops, pool, 4, weights);
      tb_top.agent_random(PortDma, ops / 2, pool, 6, io_weights);
      tb_top.agent_random(PortDebug, ops / 2, pool, 6, io_weights);
    join
  endtask

  // Accesses of one port to a region in each mode, after the initializations have ended
  task automatic region_round(input string tag, input int unsigned a, input int unsigned page);
    region_t regions[3] = '{RegionPlain, RegionEnc, RegionInt};
    foreach (regions[i]) begin
      tb_result_t r;
      line_addr_t addr = page_line(regions[i], page, a);
      tb_top.agent_req(a, ReqWriteUnique, addr, (i % 2) ? random_mask() : '1, random_line(), 0, r);
      tb_check(served(r), $sformatf("%s: agent %0d WriteUnique %h failed", tag, a, addr));
      tb_top.agent_req((a + 1) % NumAgents, ReqReadOnce, addr, '0, '0, 0, r);
      tb_check(served(r), $sformatf(
               "%s: agent %0d ReadOnce %h failed", tag, (a + 1) % NumAgents, addr));
    end
  endtask

  // Every port queues three accesses during the reset's filter clear, so that the first leaves
  // with its first credit and the others right behind it. Firmware meanwhile loads new keys and
  // initializes one of the two encrypted regions again; the other stays plaintext, as every
  // region is after a reset, until that initialization has ended.
  task automatic test_first_cycle();
    localparam int unsigned Rounds = 2;
    string tag = "mpord_first_cycle";
    region_t regions[3] = '{RegionPlain, RegionEnc, RegionInt};
    seen_record_t seen[$];
    start(6'd32);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    for (int round = 0; round < Rounds; round++) begin
      string round_tag = $sformatf("%s round %0d", tag, round);
      int unsigned reset_at = 1500 + 900 * round;
      region_t first_init = (round == 0) ? RegionEnc : RegionInt;
      region_t second_init = (round == 0) ? RegionInt : RegionEnc;
      region_mode_e first_mode = (round == 0) ? ModeEncrypt : ModeIntegrity;
      region_mode_e second_mode = (round == 0) ? ModeIntegrity : ModeEncrypt;
      longint unsigned first_credit[NumAgents];
      int unsigned ids[NumAgents][$];
      line_addr_t addrs[NumAgents][$];
      req_op_e ops[NumAgents][$];

      tb_info($sformatf(
              "%s: traffic in all three regions, reset after %0d cycles", round_tag, reset_at));
      fork
        mixed_traffic(100000);
        tb_top.wait_cycles(reset_at);
      join_any
      disable fork;
      tb_info($sformatf(
              "%s: reset with %0d memory reads and %0d write responses pending",
              round_tag,
              tb_top.u_mem.reads.size(),
              tb_top.u_mem.bresps.size()
              ));
      tb_check(tb_top.u_mem.reads.size() + tb_top.u_mem.bresps.size() != 0, $sformatf(
               "%s: no memory access in flight at the reset", round_tag));
      tb_top.reset_dut(8);
      tb_top.clear_logs();
      tb_top.log_enable = 1;

      // Queue the accesses: a port's first goes to a different region in each round
      for (int a = 0; a < NumAgents; a++) begin
        for (int k = 0; k < 3; k++) begin
          region_t region = regions[(a+k+round)%3];
          line_addr_t addr = page_line(region, 100 + 8 * round + k, a);
          req_op_e op;
          tb_cmd_t c;
          if (a < NumCores) op = (k == 1 || a == round) ? ReqReadUnique : ReqReadShared;
          else op = (k == round) ? ReqWriteUnique : ReqReadOnce;
          if (op == ReqReadUnique) c = make_cmd(CmdStore, op, addr);
          else c = request_cmd(op, addr, (a % 2) ? random_mask() : '1);
          if (region == first_init) tb_ref_pkg::poison_allowed[addr] = 1;
          addrs[a].push_back(addr);
          ops[a].push_back(op);
          ids[a].push_back(tb_top.post_cmd(a, c));
        end
      end

      // New keys, and one region initialized from the first cycles after the release
      tb_top.u_mp_tests.mp_setup_block();
      init_region(first_init, first_mode);

      // The initializing region refuses, the plaintext ones serve, and nothing is recorded
      for (int a = 0; a < NumAgents; a++) begin
        for (int k = 0; k < ids[a].size(); k++) begin
          tb_result_t r;
          bit initializing = line_region(addrs[a][k]) == first_init;
          wait_cmd(a, ids[a][k], 20000, r);
          tb_info($sformatf(
                  "%s: agent %0d %s %h (region %0d%0s): %0s",
                  round_tag,
                  a,
                  op_name(
                      ops[a][k]
                  ),
                  addrs[a][k],
                  line_region(
                      addrs[a][k]
                  ),
                  initializing ? ", initializing" : "",
                  served(
                      r
                  ) ? "served" : (refused(
                      r
                  ) ? "refused" : "other")
                  ));
          if (initializing)
            tb_check(refused(r) && !r.got_writego, $sformatf(
                     "%s: agent %0d %s %h to an initializing region was not refused",
                     round_tag,
                     a,
                     op_name(
                         ops[a][k]
                     ),
                     addrs[a][k]
                     ));
          else
            tb_check(served(r), $sformatf(
                     "%s: agent %0d %s %h after the reset: poison %0d err %0d",
                     round_tag,
                     a,
                     op_name(
                         ops[a][k]
                     ),
                     addrs[a][k],
                     r.poison,
                     r.err
                     ));
          tb_ref_pkg::poison_allowed.delete(addrs[a][k]);
        end
      end

      // Every port sent its first access in the cycle after its first credit
      first_credit[0] = tb_top.gen_core[0].u_bfm.u_link.first_req_credit;
      first_credit[1] = tb_top.gen_core[1].u_bfm.u_link.first_req_credit;
      first_credit[2] = tb_top.gen_core[2].u_bfm.u_link.first_req_credit;
      first_credit[3] = tb_top.gen_core[3].u_bfm.u_link.first_req_credit;
      first_credit[4] = tb_top.u_dma.u_link.first_req_credit;
      first_credit[5] = tb_top.u_dbg.u_link.first_req_credit;
      for (int a = 0; a < NumAgents; a++) begin
        longint sent = request_cycle(a, addrs[a][0]);
        tb_info($sformatf(
                "%s: port %0d got its first credit %0d cycles after the release and sent %s %h (region %0d) in the cycle after it",
                round_tag,
                a,
                first_credit[a] - tb_top.release_cycle,
                op_name(
                    ops[a][0]
                ),
                addrs[a][0],
                line_region(
                    addrs[a][0]
                )
                ));
        tb_check(sent == longint'(first_credit[a]) + 1, $sformatf(
                 "%s: port %0d sent its first access %0d cycles after its first credit",
                 round_tag,
                 a,
                 sent - longint'(first_credit[a])
                 ));
      end
      tb_top.log_enable = 0;
      settle(20000);
      take_records({round_tag, ": after the first accesses"}, seen);
      tb_check(seen.size() == 0, $sformatf(
               "%s: %0d records after the first accesses", round_tag, seen.size()));

      // The other encrypted region, then every port in every mode
      tb_top.flush_all();
      settle(20000);
      init_region(second_init, second_mode);
      for (int a = 0; a < NumAgents; a++) region_round(round_tag, a, 120 + 8 * round);
      settle(20000);
      tb_top.flush_all();
      settle(20000);
      tb_top.check_memory_image();
    end
    tb_top.u_mp_tests.finish_mp();
  endtask

  //--------------------------------------------------------------------------------------------
  // WriteUnique streaming from the DMA port

  task automatic wu_pass(input string tag, input line_addr_t lines[$], input bit measured,
                         output real rate);
    int unsigned in_flight[$];
    longint unsigned done_t[$];
    int unsigned n = lines.size();
    int unsigned skip = n / 8;
    rate = 0.0;
    foreach (lines[i]) begin
      byte_mask_t mask = (measured && i % 4 == 3) ? random_mask() : '1;
      tb_cmd_t c = request_cmd(ReqWriteUnique, lines[i], mask);
      while (in_flight.size() >= StreamWindow) begin
        @(posedge tb_top.clk);
        while (in_flight.size() != 0 && tb_top.cmd_finished(
            PortDma, in_flight[0]
        )) begin
          tb_result_t r = tb_top.cmd_result(PortDma, in_flight.pop_front());
          tb_check(served(r), $sformatf("%s: WriteUnique %h failed", tag, r.addr));
          done_t.push_back(r.t_done);
        end
      end
      @(negedge tb_top.clk);
      in_flight.push_back(tb_top.post_cmd(PortDma, c));
    end
    while (in_flight.size() != 0) begin
      tb_result_t r;
      wait_cmd(PortDma, in_flight.pop_front(), 20000, r);
      tb_check(served(r), $sformatf("%s: WriteUnique %h failed", tag, r.addr));
      done_t.push_back(r.t_done);
    end
    if (!measured) return;
    done_t.sort();
    rate = real'(n - 2 * skip) / real'(done_t[n-skip-1] - done_t[skip-1]);
    tb_info($sformatf(
            "%s: %0d WriteUniques completed in %0d cycles between the %0dth and the %0dth",
            tag,
            n - 2 * skip,
            done_t[n-skip-1] - done_t[skip-1],
            skip,
            n - skip
            ));
  endtask

  // Read lines with ReadOnce from one agent, several in flight; the agent checks the data
  task automatic read_back(input string tag, input int unsigned a, input line_addr_t lines[$]);
    int unsigned in_flight[$];
    foreach (lines[i]) begin
      while (in_flight.size() >= MaxOutstanding) begin
        @(posedge tb_top.clk);
        while (in_flight.size() != 0 && tb_top.cmd_finished(
            a, in_flight[0]
        )) begin
          tb_result_t r = tb_top.cmd_result(a, in_flight.pop_front());
          tb_check(served(r), $sformatf("%s: read back of %h failed", tag, r.addr));
        end
      end
      @(negedge tb_top.clk);
      in_flight.push_back(tb_top.post_cmd(a, request_cmd(ReqReadOnce, lines[i], '0)));
    end
    while (in_flight.size() != 0) begin
      tb_result_t r;
      wait_cmd(a, in_flight.pop_front(), 20000, r);
      tb_check(served(r), $sformatf("%s: read back of %h failed", tag, r.addr));
    end
  endtask

  task automatic test_wu_stream(input string name, input region_mode_e mode);
    localparam int unsigned Lines = 512;
    region_t r = (mode == ModePlain) ? RegionPlain : RegionInt;
    line_addr_t lines[$];
    line_addr_t held[$];
    int unsigned holders[line_addr_t][$];
    bit still_held[line_addr_t];
    int unsigned snoop_mark;
    real rate;
    start(6'd33);
    if (mode != ModePlain) init_region(r, mode);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, MaxOutstanding, 0);
    tb_top.agent_limits(PortDma, StreamWindow, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    for (int i = 0; i < Lines; i++) lines.push_back(page_line(r, 64, 0) + line_addr_t'(i));

    tb_info($sformatf("%s: first pass writes %0d lines", name, Lines));
    wu_pass({name, " (first pass)"}, lines, 0, rate);
    settle(20000);

    // Cores take every eighth line: in M, in S with two sharers, or in E
    for (int i = 5; i < Lines; i += 8) begin
      int unsigned k = i / 8;
      int unsigned c = k % NumCores;
      tb_result_t  res;
      held.push_back(lines[i]);
      case (k % 3)
        0: begin
          tb_top.core_store(c, lines[i], res);
          holders[lines[i]].push_back(c);
        end
        1: begin
          tb_top.core_load(c, lines[i], res);
          tb_top.core_load((c + 1) % NumCores, lines[i], res);
          holders[lines[i]].push_back(c);
          holders[lines[i]].push_back((c + 1) % NumCores);
        end
        default: begin
          tb_top.core_load(c, lines[i], res);
          holders[lines[i]].push_back(c);
        end
      endcase
      tb_check(served(res), $sformatf("%s: core %0d could not take %h", name, c, lines[i]));
    end
    settle(20000);
    foreach (held[i]) begin
      int unsigned cores[$] = holders[held[i]];
      foreach (cores[j])
      if (tb_top.core_state(cores[j], held[i]) != StateI) still_held[held[i]] = 1;
    end
    tb_info($sformatf(
            "%s: cores hold %0d of the %0d lines before the measured pass",
            name,
            still_held.size(),
            Lines
            ));
    tb_check(still_held.size() >= held.size() / 2, $sformatf(
             "%s: only %0d lines held by cores", name, still_held.size()));

    snoop_mark = tb_top.snoop_log.size();
    wu_pass(name, lines, 1, rate);
    settle(20000);
    tb_info(
        $sformatf(
        "%s: %0d snoops sent during the measured pass", name, tb_top.snoop_log.size() - snoop_mark
        ));
    $display("PERF %s lines_per_cycle=%.3f", name.substr(5, name.len() - 1), rate);

    // Held lines were snooped away, and every line reads back its last write
    foreach (still_held[a]) begin
      int unsigned snoops = 0;
      for (int s = snoop_mark; s < tb_top.snoop_log.size(); s++)
      if (tb_top.snoop_log[s].addr == a) snoops++;
      tb_check(snoops != 0, $sformatf("%s: held line %h was not snooped", name, a));
      for (int c = 0; c < NumCores; c++)
      tb_check(tb_top.core_state(c, a) == StateI, $sformatf(
               "%s: core %0d still holds %h after the WriteUnique", name, c, a));
    end
    read_back(name, PortDebug, lines);
    if (mode == ModePlain) begin
      tb_top.u_mp_tests.finish_traffic();
      tb_top.check_records();
    end else begin
      tb_top.u_mp_tests.finish_mp();
    end
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "mpord_md_tag_lockdown": test_md_tag_lockdown();
      "mpord_epoch_double": test_epoch_double();
      "mpord_first_cycle": test_first_cycle();
      "perf_wu_stream_plain": test_wu_stream(name, ModePlain);
      "perf_wu_stream_int": test_wu_stream(name, ModeIntegrity);
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
