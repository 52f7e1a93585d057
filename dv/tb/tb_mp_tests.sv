// Memory protection test sequences

module tb_mp_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int None = -1;

  // Regions of the tests: two in one level-7 subtree, one in another
  localparam region_t RegionEnc = 6'd5;
  localparam region_t RegionInt = 6'd6;
  localparam region_t RegionPlain = 6'd7;
  localparam region_t RegionFar = 6'd13;
  localparam keyid_t TreeKey = 6'd63;

  // Metadata area of the node attack test at 40 GiB, clear of the data lines the tests use. The
  // others keep the reset value of 64 GiB, and +md_base=HEX moves it for any test.
  localparam axi_addr_t MdBaseLow = 40'h0A_0000_0000;
  axi_addr_t md_base_choice = MdBaseReset;

  // Tests of this module
  string known[$] = '{
      "mp_enc_basic",
      "mp_int_basic",
      "mp_mixed_random",
      "mp_ownership",
      "mp_wrong_key",
      "mp_attack_data",
      "mp_attack_mac",
      "mp_attack_counter",
      "mp_attack_node",
      "mp_replay_line",
      "mp_replay_counter",
      "mp_two_reader_poison",
      "mp_same_cycle_wb",
      "mp_epoch_saturation",
      "mp_init_victim_drop",
      "mp_reset_walk",
      "mp_keyid_line",
      "mp_poison_cleanup",
      "mp_perf_int_stream",
      "mp_overflow",
      "mp_reinit_clean",
      "mp_locked_region",
      "mp_evt_counters"
  };

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  int unsigned fresh_count[NumRegions];

  // Lines spread over sets and pages of a region
  function automatic line_addr_t fresh_line(region_t r);
    fresh_count[r]++;
    return {r, 24'(24'h01_0000 + fresh_count[r] * 37)};
  endfunction

  // Line idx of page p of a region
  function automatic line_addr_t page_line(region_t r, int unsigned page, int unsigned idx);
    return {r, 18'(page), 6'(idx)};
  endfunction

  function automatic string mode_name(region_mode_e mode);
    case (mode)
      ModePlain: return "plaintext";
      ModeEncrypt: return "encrypt-only";
      ModeIntegrity: return "integrity";
      default: return "reserved";
    endcase
  endfunction

  // Requests
  task automatic request(input int unsigned a, input req_op_e op, input line_addr_t addr,
                         output tb_result_t r);
    tb_top.agent_req(a, op, addr, '0, '0, 0, r);
  endtask

  task automatic write_unique(input int unsigned a, input line_addr_t addr, input byte_mask_t mask,
                              input line_data_t data, output tb_result_t r);
    tb_top.agent_req(a, ReqWriteUnique, addr, mask, data, 0, r);
  endtask

  task automatic load(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_load(c, a, r);
  endtask

  task automatic store(input int unsigned c, input line_addr_t a, output tb_result_t r);
    tb_top.core_store(c, a, r);
  endtask

  task automatic evict(input int unsigned c, input line_addr_t a);
    tb_result_t r;
    tb_top.core_evict(c, a, r);
  endtask

  // Write a line from a core and push it to memory
  task automatic write_line(input int unsigned c, input line_addr_t a);
    tb_result_t r;
    store(c, a, r);
    tb_check(r.done && !r.poison && !r.err, $sformatf("store of %h by core %0d failed", a, c));
    evict(c, a);
  endtask

  // Outcomes
  function automatic void expect_result(string name, tb_result_t r, bit data, bit comp,
                                        cache_state_e state);
    tb_check(r.done && !r.aborted, {name, ": did not complete"});
    if (!r.done) return;
    tb_check(r.got_data == data, $sformatf(
             "%s: CompData %0s", name, data ? "missing" : "not expected"));
    tb_check(r.got_comp == comp, $sformatf("%s: Comp %0s", name, comp ? "missing" : "not expected"
             ));
    tb_check(r.state == state, $sformatf(
             "%s: granted %s, expected %s", name, state_name(r.state), state_name(state)));
    tb_check(!r.poison && !r.err, $sformatf("%s: poison %0d err %0d", name, r.poison, r.err));
  endfunction

  function automatic void expect_poison(string name, tb_result_t r);
    tb_check(r.done && !r.aborted, {name, ": did not complete"});
    tb_check(r.poison || r.err, $sformatf("%s: neither poisoned nor an error Comp", name));
    tb_check(r.data == '0, $sformatf("%s: data returned with poison", name));
  endfunction

  function automatic void expect_state(string name, int unsigned c, line_addr_t a,
                                       cache_state_e state);
    cache_state_e s = tb_top.core_state(c, a);
    tb_check(s == state, $sformatf(
             "%s: core %0d holds %s, expected %s", name, c, state_name(s), state_name(state)));
  endfunction

  function automatic int unsigned snoop_mark();
    return tb_top.snoop_log.size();
  endfunction

  // Number of snoops for a line to a core since a mark
  function automatic int unsigned snoops_to(int unsigned mark, int unsigned core, line_addr_t addr);
    int unsigned n = 0;
    for (int i = mark; i < tb_top.snoop_log.size(); i++)
    if (tb_top.snoop_log[i].core == core && tb_top.snoop_log[i].addr == addr) n++;
    return n;
  endfunction

  function automatic int unsigned rd_count(line_addr_t a);
    return tb_top.u_mem.rd_count.exists(a) ? tb_top.u_mem.rd_count[a] : 0;
  endfunction

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  // Set-up: keys in the engine, metadata key, every agent on one key ID
  task automatic mp_setup_block();
    longint unsigned base = md_base_choice;
    void'($value$plusargs("md_base=%h", base));
    tb_top.mp_load_keys();
    if (axi_addr_t'(base) != MdBaseReset) tb_top.mp_set_md_base(axi_addr_t'(base));
    tb_top.mp_set_tree_keyid(TreeKey);
  endtask

  task automatic mp_start(input keyid_t keyid);
    mp_setup_block();
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, keyid);
  endtask

  task automatic init_region(input region_t r, input region_mode_e mode);
    int unsigned cycles;
    tb_top.mp_region_init(r, mode, cycles);
    tb_info($sformatf(
            "region %0d initialized to %s in %0d cycles, epoch %0d",
            r,
            mode_name(
                mode
            ),
            cycles,
            tb_ref_pkg::mp_epoch[r]
            ));
  endtask

  // Wait until the agents and the memory are quiet and the block reports IDLE, because
  // encrypted writes reach memory well after their agent has finished
  task automatic settle(input int unsigned limit);
    tb_top.quiesce(limit);
    tb_top.mp_wait_status(StatusIdle, 1'b1, "settle", limit);
  endtask

  task automatic finish_traffic();
    settle(40000);
    tb_top.flush_all();
    settle(40000);
    tb_top.check_memory_image();
  endtask

  // End of a test: caches and metadata to DRAM, then DRAM, records and locks
  task automatic finish_mp();
    finish_traffic();
    tb_top.mp_md_clean_inv();
    settle(20000);
    tb_top.mp_check_md_image();
    tb_top.mp_check_tree();
    tb_top.check_records();
    tb_top.mp_check_locks();
  endtask

  // DRAM holds the model's ciphertext of a written line, not its plaintext
  function automatic void expect_ciphertext(string name, line_addr_t a);
    line_data_t mem = tb_top.u_mem.peek(a);
    if (!tb_ref_pkg::mp_lines.exists(a)) begin
      tb_error($sformatf("%s: line %h was never written to memory", name, a));
      return;
    end
    tb_check(tb_ref_pkg::mp_lines[a].plain == tb_ref_pkg::latest(a), $sformatf(
             "%s: the latest value of %h did not reach memory", name, a));
    tb_check(mem != tb_ref_pkg::latest(a), $sformatf("%s: DRAM holds the plaintext of %h", name, a
             ));
    tb_check(mem == tb_ref_pkg::mp_lines[a].cipher, $sformatf(
             "%s: DRAM of %h is not the model's ciphertext", name, a));
  endfunction

  // A line that another region's failure must not affect still works
  task automatic check_region_works(input string name, input int unsigned writer,
                                    input int unsigned reader, input region_t r);
    tb_result_t res;
    line_addr_t a = fresh_line(r);
    store(writer, a, res);
    tb_check(res.done && !res.poison && !res.err, $sformatf(
             "%s: store in region %0d failed", name, r));
    evict(writer, a);
    request(reader, ReqReadShared, a, res);
    expect_result($sformatf("%s: read back in region %0d", name, r), res, 1, 0, StateE);
    evict(reader, a);
  endtask

  // Basic flows of one encrypted mode
  task automatic basic_flows(input region_mode_e mode);
    string tag = (mode == ModeEncrypt) ? "mp_enc_basic" : "mp_int_basic";
    region_t r = (mode == ModeEncrypt) ? RegionEnc : RegionInt;
    tb_result_t res;
    tb_result_t res2;
    line_addr_t z[3];
    line_addr_t a = fresh_line(r);
    line_addr_t b = fresh_line(r);
    line_addr_t c = fresh_line(r);
    line_addr_t d = fresh_line(r);
    line_addr_t e = fresh_line(r);
    line_addr_t p = fresh_line(RegionPlain);
    int unsigned reads0;
    int unsigned writes0;
    int unsigned mark;
    byte_mask_t mask;
    line_data_t data;
    logic [31:0] modes;

    mp_start(6'd9);
    init_region(r, mode);
    tb_top.u_apb.read(RegRegionMode0 + 4 * (r / 16), modes);
    tb_check(
        modes[2*(r%16)+:2] == 2'(mode), $sformatf(
        "%s: REGION_MODE shows %0d for region %0d, expected %0d", tag, modes[2*(r%16)+:2], r, mode
        ));

    tb_info($sformatf("%s: never-written lines read as zeros without a memory access", tag));
    for (int i = 0; i < 3; i++) z[i] = fresh_line(r);
    reads0  = tb_top.u_mem.reads_total;
    writes0 = tb_top.u_mem.writes_total;
    request(0, ReqReadShared, z[0], res);
    expect_result({tag, ": ReadShared of a never-written line"}, res, 1, 0, StateE);
    tb_check(res.data == '0, {tag, ": ReadShared of a never-written line is not zero"});
    request(1, ReqReadUnique, z[1], res);
    expect_result({tag, ": ReadUnique of a never-written line"}, res, 1, 0, StateE);
    tb_check(res.data == '0, {tag, ": ReadUnique of a never-written line is not zero"});
    request(PortDma, ReqReadOnce, z[2], res);
    expect_result({tag, ": ReadOnce of a never-written line"}, res, 1, 0, StateI);
    tb_check(res.data == '0, {tag, ": ReadOnce of a never-written line is not zero"});
    tb_check(tb_top.u_mem.reads_total == reads0 && tb_top.u_mem.writes_total == writes0, $sformatf(
             "%s: never-written reads made %0d memory reads and %0d writes",
             tag,
             tb_top.u_mem.reads_total - reads0,
             tb_top.u_mem.writes_total - writes0
             ));
    evict(0, z[0]);
    evict(1, z[1]);

    tb_info($sformatf("%s: WriteBack, then DRAM holds ciphertext", tag));
    write_line(0, a);
    settle(5000);
    expect_ciphertext({tag, ": WriteBack"}, a);

    tb_info($sformatf("%s: ReadShared of the written line by two other cores", tag));
    request(2, ReqReadShared, a, res);
    expect_result({tag, ": ReadShared after WriteBack"}, res, 1, 0, StateE);
    request(3, ReqReadShared, a, res);
    expect_result({tag, ": second ReadShared"}, res, 1, 0, StateS);

    tb_info($sformatf("%s: ReadUnique over sharers, store, then forwards", tag));
    mark = snoop_mark();
    store(1, a, res);
    tb_check(snoops_to(mark, 2, a) == 1 && snoops_to(mark, 3, a) == 1, $sformatf(
             "%s: ReadUnique over sharers did not invalidate both", tag));
    mark = snoop_mark();
    request(0, ReqReadShared, a, res);
    expect_result({tag, ": forwarded ReadShared of dirty data"}, res, 1, 0, StateS);
    tb_check(snoops_to(mark, 1, a) == 1, {tag, ": forwarded ReadShared sent no snoop to core 1"});
    settle(5000);
    expect_ciphertext({tag, ": dirty forward written to memory"}, a);
    store(2, b, res);
    mark = snoop_mark();
    request(PortDebug, ReqReadOnce, b, res);
    expect_result({tag, ": ReadOnce forwarded from the owner"}, res, 1, 0, StateI);
    tb_check(snoops_to(mark, 2, b) == 1, {tag, ": ReadOnce sent no SnpOnce"});
    mark = snoop_mark();
    request(3, ReqReadUnique, b, res);
    expect_result({tag, ": forwarded ReadUnique of dirty data"}, res, 1, 0, StateM);
    evict(3, b);

    tb_info($sformatf("%s: WriteUnique with full and partial masks", tag));
    data = random_line();
    write_unique(PortDma, c, '1, data, res);
    expect_result({tag, ": full WriteUnique of a never-written line"}, res, 0, 1, StateI);
    mask = random_mask();
    write_unique(PortDebug, d, mask, random_line(), res);
    expect_result({tag, ": partial WriteUnique of a never-written line"}, res, 0, 1, StateI);
    write_unique(PortDma, c, random_mask(), random_line(), res);
    expect_result({tag, ": partial WriteUnique of a written line"}, res, 0, 1, StateI);
    store(0, e, res);
    write_unique(PortDebug, e, random_mask(), random_line(), res);
    expect_result({tag, ": partial WriteUnique of a dirty line"}, res, 0, 1, StateI);
    expect_state({tag, ": partial WriteUnique of a dirty line"}, 0, e, StateI);
    settle(5000);
    expect_ciphertext({tag, ": full WriteUnique"}, c);
    expect_ciphertext({tag, ": partial WriteUnique"}, d);
    expect_ciphertext({tag, ": partial WriteUnique over dirty data"}, e);

    tb_info($sformatf("%s: read back through other cores after eviction", tag));
    tb_top.flush_all();
    settle(5000);
    request(1, ReqReadShared, c, res);
    expect_result({tag, ": read back of the WriteUnique line"}, res, 1, 0, StateE);
    request(2, ReqReadShared, d, res);
    expect_result({tag, ": read back of the partial WriteUnique line"}, res, 1, 0, StateE);
    request(3, ReqReadShared, a, res);
    expect_result({tag, ": read back of the forwarded line"}, res, 1, 0, StateE);
    request(PortDma, ReqReadOnce, e, res2);
    expect_result({tag, ": ReadOnce of the merged line"}, res2, 1, 0, StateI);

    tb_info($sformatf("%s: a plaintext region keeps plaintext in DRAM", tag));
    write_line(0, p);
    settle(5000);
    tb_check(tb_top.u_mem.peek(p) == tb_ref_pkg::latest(p), {
             tag, ": plaintext region line not stored as plaintext"});
    tb_check(!tb_ref_pkg::mp_lines.exists(p), {tag, ": plaintext line counted as encrypted"});

    tb_info($sformatf("%s: metadata clean-and-invalidate, then reads fetch it again", tag));
    tb_top.flush_all();
    settle(5000);
    tb_top.mp_md_clean_inv();
    tb_top.mp_check_md_image();
    request(2, ReqReadShared, a, res);
    expect_result({tag, ": read after clean-and-invalidate"}, res, 1, 0, StateE);
    request(PortDma, ReqReadOnce, c, res);
    expect_result({tag, ": ReadOnce after clean-and-invalidate"}, res, 1, 0, StateI);
    finish_mp();
  endtask

  task automatic test_mp_enc_basic();
    basic_flows(ModeEncrypt);
  endtask

  task automatic test_mp_int_basic();
    basic_flows(ModeIntegrity);
  endtask

  // Random traffic over regions of every mode, one key ID per pool of encrypted lines
  task automatic test_mp_mixed_random();
    localparam int unsigned NumKeys = 3;
    keyid_t keys[NumKeys] = '{6'd11, 6'd12, 6'd13};
    int unsigned agent_key_idx[NumAgents] = '{0, 0, 1, 2, 1, 0};
    line_addr_t pools[NumKeys][$];
    line_addr_t shared[$];
    sf_set_t hot_set = sf_set_t'($urandom());
    int unsigned core_weights[7] = '{30, 28, 8, 6, 10, 6, 12};
    int unsigned io_weights[7] = '{0, 0, 6, 4, 0, 0, 0};
    int unsigned ops = 300;
    bit traffic_done = 0;
    void'($value$plusargs("ops=%d", ops));

    mp_start(6'd0);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, keys[agent_key_idx[a]]);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionPlain, ModePlain);

    // Hot lines share one filter set across regions, so victims hit encrypted lines too. Their
    // tags start at 16, above the pages of each key ID, so no line is in two pools.
    for (int k = 0; k < NumKeys; k++) begin
      for (int t = 0; t < 5; t++) begin
        pools[k].push_back({RegionEnc, 24'({sf_tag_t'(16 + t * 8 + k), hot_set})});
        pools[k].push_back({RegionInt, 24'({sf_tag_t'(16 + t * 8 + k), hot_set})});
      end
      for (int t = 0; t < 10; t++) begin
        pools[k].push_back(page_line(RegionEnc, 40 + k, t * 6));
        pools[k].push_back(page_line(RegionInt, 40 + k, t * 5 + 1));
      end
      pools[k].push_back(page_line(RegionInt, 50, k * 2));
      pools[k].push_back(page_line(RegionEnc, 50, k * 2));
    end
    for (int t = 0; t < 6; t++)
      shared.push_back({RegionPlain, 24'({sf_tag_t'(16 + t * 8 + 7), hot_set})});
    for (int t = 0; t < 10; t++) shared.push_back(line_addr_t'(30'h0200_0000 + t * 5));

    for (int a = 0; a < NumAgents; a++) begin
      tb_top.agent_limits(a, $urandom_range(4, MaxOutstanding), 0);
      tb_top.agent_credit_delay(a, 0, $urandom_range(0, 12));
    end
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, $urandom_range(0, 8), 0);
    tb_top.u_mem.set_latency(20, 120, 20, 120);
    tb_top.u_mem.reorder = 1;
    tb_top.u_mem.interleave = 1;
    tb_top.u_mem.stall_pct = 10;

    tb_info(
        $sformatf(
        "mp_mixed_random: %0d operations per core over three modes and %0d key IDs", ops, NumKeys));
    fork
      begin
        fork
          begin
            line_addr_t pool[$] = {pools[agent_key_idx[0]], shared};
            tb_top.agent_random(0, ops, pool, 6, core_weights);
          end
          begin
            line_addr_t pool[$] = {pools[agent_key_idx[1]], shared};
            tb_top.agent_random(1, ops, pool, 6, core_weights);
          end
          begin
            line_addr_t pool[$] = {pools[agent_key_idx[2]], shared};
            tb_top.agent_random(2, ops, pool, 6, core_weights);
          end
          begin
            line_addr_t pool[$] = {pools[agent_key_idx[3]], shared};
            tb_top.agent_random(3, ops, pool, 6, core_weights);
          end
          begin
            line_addr_t pool[$] = {pools[agent_key_idx[PortDma]], shared};
            tb_top.agent_random(PortDma, ops * 3 / 8, pool, 10, io_weights);
          end
          begin
            line_addr_t pool[$] = {pools[agent_key_idx[PortDebug]], shared};
            tb_top.agent_random(PortDebug, ops * 3 / 8, pool, 20, io_weights);
          end
        join
        traffic_done = 1;
      end
      while (!traffic_done) begin
        tb_top.wait_cycles(2000);
        tb_info($sformatf(
                "mp_mixed_random: %0d reads checked, %0d stores, %0d encrypted writes",
                tb_ref_pkg::reads_checked,
                tb_ref_pkg::stores_done,
                tb_ref_pkg::enc_writes_seen
                ));
      end
    join
    tb_check(tb_ref_pkg::enc_writes_seen != 0, "mp_mixed_random: no encrypted line was written");
    tb_info($sformatf(
            "mp_mixed_random: %0d engine requests, %0d encryptions",
            tb_top.u_crypto.requests,
            tb_top.u_crypto.encryptions
            ));
    finish_mp();
  endtask

  // A request under another key ID than the cached owner's
  task automatic ownership_case(input region_mode_e mode);
    region_t r = (mode == ModeEncrypt) ? RegionEnc : RegionInt;
    string tag = $sformatf("mp_ownership (%s)", mode_name(mode));
    line_addr_t a = fresh_line(r);
    tb_result_t res;
    int unsigned mark;
    int unsigned reads0;
    keyid_t owner = 6'd21;
    keyid_t other = 6'd22;

    tb_top.agent_set_keyid(0, owner);
    tb_top.agent_set_keyid(3, owner);
    tb_top.agent_set_keyid(1, other);
    tb_top.agent_set_keyid(2, other);
    tb_top.agent_set_keyid(PortDma, other);
    write_line(0, a);
    tb_info($sformatf("%s: core 0 caches a line under key ID %0d", tag, owner));
    request(0, ReqReadShared, a, res);
    expect_result({tag, ": owner ReadShared"}, res, 1, 0, StateE);

    tb_info($sformatf("%s: requests under key ID %0d are poisoned, no snoop", tag, other));
    tb_ref_pkg::poison_allowed[a] = 1;
    mark = snoop_mark();
    reads0 = rd_count(a);
    request(1, ReqReadShared, a, res);
    expect_poison({tag, ": ReadShared under another key ID"}, res);
    tb_ref_pkg::expect_record(ErrOwnership, a, other, 3'd1);
    request(2, ReqReadUnique, a, res);
    expect_poison({tag, ": ReadUnique under another key ID"}, res);
    tb_ref_pkg::expect_record(ErrOwnership, a, other, 3'd1);
    request(PortDma, ReqReadOnce, a, res);
    expect_poison({tag, ": ReadOnce under another key ID"}, res);
    tb_ref_pkg::expect_record(ErrOwnership, a, other, 3'd1);
    write_unique(PortDma, a, '1, random_line(), res);
    tb_check(
        res.done && res.err && !res.got_writego, $sformatf(
        "%s: WriteUnique under another key ID: err %0d WriteGo %0d", tag, res.err, res.got_writego
        ));
    tb_ref_pkg::expect_record(ErrOwnership, a, other, 3'd1);
    tb_check(snoop_mark() == mark, $sformatf(
             "%s: %0d snoops sent for requests under another key ID", tag, snoop_mark() - mark));
    tb_check(rd_count(a) == reads0, {tag, ": memory read for a request under another key ID"});
    expect_state({tag, ": owner keeps the line"}, 0, a, StateE);
    expect_state({tag, ": poisoned requester"}, 1, a, StateI);
    expect_state({tag, ": poisoned requester"}, 2, a, StateI);
    tb_ref_pkg::poison_allowed.delete(a);

    tb_info($sformatf("%s: the filter entry is unchanged, the owner's key ID shares it", tag));
    mark = snoop_mark();
    request(3, ReqReadShared, a, res);
    expect_result({tag, ": ReadShared under the owner's key ID"}, res, 1, 0, StateS);
    tb_check(snoops_to(mark, 0, a) == 1, {tag, ": no snoop to the owner"});
    expect_state({tag, ": owner after sharing"}, 0, a, StateS);
    settle(5000);
    tb_top.check_records();
    tb_top.flush_all();
  endtask

  task automatic test_mp_ownership();
    tb_result_t res;
    line_addr_t p = fresh_line(RegionPlain);
    mp_start(6'd20);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    ownership_case(ModeEncrypt);
    ownership_case(ModeIntegrity);

    tb_info("mp_ownership: plaintext regions have no ownership check");
    store(0, p, res);
    request(1, ReqReadShared, p, res);
    expect_result("mp_ownership: plaintext ReadShared under another key ID", res, 1, 0, StateS);
    finish_mp();
  endtask

  // Reads under another key ID than the line's writer
  task automatic test_mp_wrong_key();
    tb_result_t res;
    line_addr_t a = fresh_line(RegionEnc);
    line_addr_t b = fresh_line(RegionInt);
    line_addr_t c = fresh_line(RegionInt);
    keyid_t key_a = 6'd30;
    keyid_t key_b = 6'd31;
    logic [31:0] locks;
    mp_start(key_a);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    tb_top.agent_set_keyid(1, key_b);
    tb_top.agent_set_keyid(PortDma, key_b);

    tb_info("mp_wrong_key: encrypt-only, written under one key ID and read under another");
    write_line(0, a);
    settle(2000);
    request(1, ReqReadShared, a, res);
    expect_result("mp_wrong_key: ReadShared under another key ID", res, 1, 0, StateE);
    tb_check(res.data == tb_ref_pkg::mp_cross_data(a, key_b) && res.data != tb_ref_pkg::latest(a),
             "mp_wrong_key: encrypt-only read under another key ID is not its decryption");
    evict(1, a);
    request(PortDma, ReqReadOnce, a, res);
    expect_result("mp_wrong_key: ReadOnce under another key ID", res, 1, 0, StateI);
    tb_check(res.data == tb_ref_pkg::mp_cross_data(a, key_b),
             "mp_wrong_key: ReadOnce under another key ID is not its decryption");

    tb_info("mp_wrong_key: the other key ID overwrites the line, the first reads it back");
    write_line(1, a);
    settle(2000);
    tb_check(tb_ref_pkg::mp_lines[a].keyid == key_b, "mp_wrong_key: line not written under key B");
    request(2, ReqReadShared, a, res);
    expect_result("mp_wrong_key: read back under the first key ID", res, 1, 0, StateE);
    tb_check(res.data == tb_ref_pkg::mp_cross_data(a, key_a),
             "mp_wrong_key: read back under the first key ID is not its decryption");
    evict(2, a);

    tb_info("mp_wrong_key: integrity, a read under another key ID fails its data MAC");
    write_line(0, b);
    settle(2000);
    request(1, ReqReadShared, b, res);
    expect_poison("mp_wrong_key: integrity ReadShared under another key ID", res);
    tb_ref_pkg::expect_record(ErrDataMac, b, key_b, 3'd1);
    request(PortDma, ReqReadOnce, b, res);
    expect_poison("mp_wrong_key: integrity ReadOnce under another key ID", res);
    tb_ref_pkg::expect_record(ErrDataMac, b, key_b, 3'(PortDma));
    request(2, ReqReadShared, b, res);
    expect_result("mp_wrong_key: integrity read under the writer's key ID", res, 1, 0, StateE);
    evict(2, b);
    tb_top.check_records();
    tb_top.u_apb.read(RegKeyidLockLo, locks);
    tb_check(locks == 0, $sformatf("mp_wrong_key: KEYID_LOCK_LO %h without a policy bit", locks));

    tb_info("mp_wrong_key: with its policy bit set, a data MAC error locks key ID B down");
    tb_top.u_apb.write(RegKeyidPolicyLo, 32'(1) << key_b);
    write_line(0, c);
    settle(2000);
    request(1, ReqReadShared, c, res);
    expect_poison("mp_wrong_key: read under key ID B with the policy bit", res);
    tb_ref_pkg::expect_record(ErrDataMac, c, key_b, 3'd1);
    tb_top.u_apb.read(RegKeyidLockLo, locks);
    tb_check(locks == (32'(1) << key_b), $sformatf(
             "mp_wrong_key: KEYID_LOCK_LO %h, expected key ID %0d", locks, key_b));
    tb_ref_pkg::poison_allowed[a] = 1;
    request(1, ReqReadShared, a, res);
    expect_poison("mp_wrong_key: request under a locked key ID", res);
    tb_ref_pkg::poison_allowed.delete(a);
    check_region_works("mp_wrong_key: key ID A after B's lockdown", 0, 2, RegionInt);
    tb_top.check_records();
    tb_top.u_apb.write(RegKeyidLockLo, 32'(1) << key_b);
    tb_top.u_apb.read(RegKeyidLockLo, locks);
    tb_check(locks == 0, $sformatf("mp_wrong_key: KEYID_LOCK_LO %h after the unlock", locks));
    tb_top.u_apb.write(RegKeyidPolicyLo, 32'h0);
    request(1, ReqReadShared, a, res);
    expect_result("mp_wrong_key: key ID B after the unlock", res, 1, 0, StateE);
    finish_mp();
  endtask

  // Attacks on DRAM after a metadata clean-and-invalidate
  typedef enum int unsigned {
    AttackData,
    AttackMac,
    AttackCounter,
    AttackNode,
    AttackReplayLine,
    AttackReplayCounter
  } attack_e;

  function automatic string attack_name(attack_e kind);
    case (kind)
      AttackData: return "mp_attack_data";
      AttackMac: return "mp_attack_mac";
      AttackCounter: return "mp_attack_counter";
      AttackNode: return "mp_attack_node";
      AttackReplayLine: return "mp_replay_line";
      default: return "mp_replay_counter";
    endcase
  endfunction

  // The model learns what an attacker left in DRAM for an encrypt-only line
  function automatic void model_rewritten(line_addr_t a);
    tb_ref_pkg::mp_line_t m = tb_ref_pkg::mp_lines[a];
    line_data_t mem = tb_top.u_mem.peek(a);
    m.plain = mem ^
        cipher_keystream(tb_ref_pkg::mp_keys[m.keyid], tb_ref_pkg::mp_data_addr(a), m.ctr);
    m.cipher = mem;
    tb_ref_pkg::mp_lines[a] = m;
    tb_ref_pkg::rebase(a, m.plain);
    tb_ref_pkg::versions[a][0].keyid = m.keyid;
    tb_ref_pkg::versions[a][0].key_known = 1;
  endfunction

  // First data line that a failing leaf (level 0) or node covers
  function automatic line_addr_t tree_first_line(line_addr_t a, int unsigned level);
    page_addr_t page = line_page(a);
    page_addr_t mask = '1;
    return {page & (mask << (TreeSlotW * level)), PageLineW'(0)};
  endfunction

  // Tree failures lock down the region, or every region under a level-7 node
  function automatic void model_tree_lock(region_t r, int unsigned level);
    if (level == TreeLevels) begin
      for (int i = 0; i < TreeArity; i++) tb_ref_pkg::mp_locked[{r[RegionW-1:3], 3'(i)}] = 1;
    end else begin
      tb_ref_pkg::mp_locked[r] = 1;
    end
  endfunction

  task automatic attack_case(input attack_e kind, input region_mode_e mode,
                             input int unsigned level);
    string tag = $sformatf(
        "%s (%s%s)",
        attack_name(
            kind
        ),
        mode_name(
            mode
        ),
        (kind == AttackNode) ? $sformatf(
            ", level %0d", level
        ) : ""
    );
    region_t r = (mode == ModeEncrypt) ? RegionEnc : RegionInt;
    line_addr_t a = fresh_line(r);
    line_addr_t neighbour = a + 1;
    line_addr_t lines[$];
    int unsigned bit_index = $urandom_range(0, LineW - 1);
    bit tree_fail = kind inside {AttackCounter, AttackNode, AttackReplayCounter};
    int unsigned fail_level = (kind == AttackNode) ? level : 0;
    bit mac_fail = (mode == ModeIntegrity) && kind inside {AttackData, AttackMac, AttackReplayLine};
    tb_result_t res;
    keyid_t keyid = tb_top.agent_keyid(0);

    tb_info($sformatf("%s: write a line and its neighbour, then push metadata to DRAM", tag));
    write_line(0, a);
    write_line(0, neighbour);
    settle(5000);
    tb_top.mp_md_clean_inv();
    if (kind inside {AttackReplayLine, AttackReplayCounter}) begin
      tb_top.u_mem.attack_save(a);
      tb_top.u_mem.md_save(tb_top.u_mem.dmac_line_of(a));
      tb_top.u_mem.md_save(tb_top.u_mem.leaf_line_of(a));
      tb_top.u_mem.md_save(tb_top.u_mem.lmac_line_of(a));
      tb_top.u_mem.md_save(tb_top.u_mem.kid_line_of(a));
      tb_info($sformatf("%s: saved the line and its counter set, now write it again", tag));
      write_line(1, a);
      settle(5000);
      tb_top.mp_md_clean_inv();
    end

    case (kind)
      AttackData: begin
        tb_info($sformatf("%s: flip data bit %0d of line %h in DRAM", tag, bit_index, a));
        tb_top.u_mem.flip_data(a, bit_index);
      end
      AttackMac: begin
        bit_index = $urandom_range(0, MacW - 1);
        tb_info($sformatf("%s: flip bit %0d of the data MAC of line %h", tag, bit_index, a));
        tb_top.u_mem.flip_dmac(a, bit_index);
      end
      AttackCounter: begin
        bit_index = $urandom_range(0, MinorW - 1);
        tb_info($sformatf("%s: flip bit %0d of the minor counter of line %h", tag, bit_index, a));
        tb_top.u_mem.flip_minor(a, bit_index);
      end
      AttackNode: begin
        bit_index = $urandom_range(0, 5);
        tb_info($sformatf(
                "%s: flip bit %0d of the level-%0d counter over line %h", tag, bit_index, level, a
                ));
        tb_top.u_mem.flip_node_ctr(level, a, bit_index);
      end
      AttackReplayLine: begin
        tb_info($sformatf("%s: replay the old data and data MAC of line %h", tag, a));
        tb_top.u_mem.attack_replay(a);
        tb_top.u_mem.md_replay(tb_top.u_mem.dmac_line_of(a));
      end
      default: begin
        tb_info($sformatf(
                "%s: replay the old data, MAC, counter, leaf MAC and key ID lines of %h", tag, a));
        tb_top.u_mem.attack_replay(a);
        tb_top.u_mem.md_replay(tb_top.u_mem.dmac_line_of(a));
        tb_top.u_mem.md_replay(tb_top.u_mem.leaf_line_of(a));
        tb_top.u_mem.md_replay(tb_top.u_mem.lmac_line_of(a));
        tb_top.u_mem.md_replay(tb_top.u_mem.kid_line_of(a));
      end
    endcase

    // Expected outcome of the next read
    if (tree_fail || mac_fail) begin
      tb_ref_pkg::poison_required[a] = 1;
    end else begin
      model_rewritten(a);
    end
    request(2, ReqReadShared, a, res);
    if (tree_fail) begin
      expect_poison({tag, ": read after the attack"}, res);
      tb_ref_pkg::expect_record_at_least(ErrTreeMac, tree_first_line(a, fail_level), '0, '0);
      model_tree_lock(r, fail_level);
      tb_ref_pkg::poison_allowed[neighbour] = 1;
      request(3, ReqReadShared, neighbour, res);
      expect_poison({tag, ": read of another line of the locked region"}, res);
    end else if (mac_fail) begin
      expect_poison({tag, ": read after the attack"}, res);
      tb_ref_pkg::expect_record(ErrDataMac, a, keyid, 3'd2);
      request(3, ReqReadShared, neighbour, res);
      expect_result({tag, ": neighbour line of the failed line"}, res, 1, 0, StateE);
      evict(3, neighbour);
    end else begin
      expect_result({tag, ": encrypt-only read after the attack"}, res, 1, 0, StateE);
      evict(2, a);
    end
    settle(5000);
    tb_top.check_records();
    tb_top.mp_check_locks();

    tb_info($sformatf("%s: other regions keep working", tag));
    check_region_works(tag, 1, 3, RegionFar);
    if (!tree_fail || fail_level < TreeLevels)
      check_region_works(tag, 1, 3, (r == RegionEnc) ? RegionInt : RegionEnc);
    if (tree_fail) begin
      // Forget the locked region's lines; they stay poisoned until it is initialized again
      tb_ref_pkg::region_lines(r, lines);
      foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    end
    settle(5000);
    tb_top.check_records();
  endtask

  task automatic attack_test(input attack_e kind);
    if (kind == AttackNode) md_base_choice = MdBaseLow;
    mp_start(6'd40);
    tb_top.agent_set_keyid(2, 6'd40);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionFar, ModeIntegrity);
    case (kind)
      AttackNode: begin
        attack_case(kind, ModeIntegrity, 1 + $urandom_range(0, RegionLevel - 1));
        init_region(RegionInt, ModeIntegrity);
        attack_case(kind, ModeEncrypt, TreeLevels);
      end
      AttackCounter, AttackReplayCounter: begin
        attack_case(kind, ModeIntegrity, 0);
        init_region(RegionInt, ModeIntegrity);
        attack_case(kind, ModeEncrypt, 0);
      end
      default: begin
        attack_case(kind, ModeIntegrity, 0);
        attack_case(kind, ModeEncrypt, 0);
      end
    endcase
    finish_mp();
  endtask

  // Two cores read one line whose MAC fails
  task automatic test_mp_two_reader_poison();
    tb_result_t r1;
    tb_result_t r2;
    line_addr_t a = fresh_line(RegionInt);
    mp_start(6'd44);
    init_region(RegionInt, ModeIntegrity);
    write_line(0, a);
    settle(2000);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.flip_dmac(a, 17);
    tb_ref_pkg::poison_required[a] = 1;
    tb_info("mp_two_reader_poison: cores 1 and 2 read a line whose data MAC fails");
    fork
      request(1, ReqReadShared, a, r1);
      request(2, ReqReadShared, a, r2);
    join
    expect_poison("mp_two_reader_poison: core 1", r1);
    expect_poison("mp_two_reader_poison: core 2", r2);
    tb_ref_pkg::expect_record(ErrDataMac, a, 6'd44, '0, 0);
    tb_ref_pkg::expect_record(ErrDataMac, a, 6'd44, '0, 0);
    settle(2000);
    tb_top.check_records();
    finish_mp();
  endtask

  // Same-cycle writebacks of two lines under one counter line
  task automatic test_mp_same_cycle_wb();
    line_addr_t a = page_line(RegionInt, 77, 3);
    line_addr_t b = page_line(RegionInt, 77, 41);
    tb_result_t res;
    bit same = 0;
    mp_start(6'd45);
    init_region(RegionInt, ModeIntegrity);
    write_line(0, a);
    write_line(1, b);
    settle(2000);
    tb_top.mp_md_clean_inv();
    tb_check(tb_top.u_mem.dram_minor(a) == 1 && tb_top.u_mem.dram_minor(b) == 1,
             "mp_same_cycle_wb: minors are not 1 after the first writes");
    for (int attempt = 0; attempt < 4 && !same; attempt++) begin
      int unsigned t_a = 0;
      int unsigned t_b = 0;
      minor_t ma = tb_ref_pkg::mp_minor(a);
      minor_t mb = tb_ref_pkg::mp_minor(b);
      store(0, a, res);
      store(1, b, res);
      tb_top.clear_logs();
      tb_top.log_enable = 1;
      tb_info($sformatf("mp_same_cycle_wb: attempt %0d, WriteBacks from cores 0 and 1", attempt));
      fork
        evict(0, a);
        evict(1, b);
      join
      tb_top.log_enable = 0;
      foreach (tb_top.req_log[i]) begin
        if (tb_top.req_log[i].msg.op != ReqWriteBack) continue;
        if (tb_top.req_log[i].msg.addr == a) t_a = tb_top.req_log[i].t;
        if (tb_top.req_log[i].msg.addr == b) t_b = tb_top.req_log[i].t;
      end
      same = (t_a == t_b) && t_a != 0;
      tb_info($sformatf("mp_same_cycle_wb: WriteBacks arrived at cycles %0d and %0d", t_a, t_b));
      settle(2000);
      tb_top.mp_md_clean_inv();
      tb_check(tb_top.u_mem.dram_minor(a) == ma + 1 && tb_top.u_mem.dram_minor(b) == mb + 1,
               $sformatf(
               "mp_same_cycle_wb: DRAM minors %0d and %0d, expected %0d and %0d",
               tb_top.u_mem.dram_minor(
                   a
               ),
               tb_top.u_mem.dram_minor(
                   b
               ),
               ma + 1,
               mb + 1
               ));
    end
    tb_check(same, "mp_same_cycle_wb: the two WriteBacks never arrived in one cycle");
    request(2, ReqReadShared, a, res);
    expect_result("mp_same_cycle_wb: read back of the first line", res, 1, 0, StateE);
    request(3, ReqReadShared, b, res);
    expect_result("mp_same_cycle_wb: read back of the second line", res, 1, 0, StateE);
    finish_mp();
  endtask

  // Epoch saturation: once a region's epoch is 0xFFFF, its next initialization is refused and
  // recorded, and the region keeps its mode, epoch and contents. The test presets the epoch to
  // 0xFFFE through the region state's simulation hook and initializes once. With +inits=N it
  // runs N initializations from epoch 0 instead (65,535 reach the maximum).
  task automatic test_mp_epoch_saturation();
    int unsigned cycles;
    longint unsigned total = 0;
    int unsigned count = 0;
    epoch_t epoch;
    logic [31:0] modes;
    line_addr_t a = fresh_line(RegionInt);
    line_addr_t b = fresh_line(RegionInt);
    tb_result_t res;
    mp_start(6'd46);
    if ($value$plusargs("inits=%d", count)) begin
      tb_info($sformatf("mp_epoch_saturation: %0d initializations of an idle region", count));
      for (int i = 0; i < count; i++) begin
        tb_top.mp_region_init(RegionInt, (i % 2) ? ModeEncrypt : ModeIntegrity, cycles);
        total += cycles;
        if (i < 4 || i % 4096 == 0)
          tb_info($sformatf("mp_epoch_saturation: initialization %0d took %0d cycles", i, cycles));
      end
      if (count != 0)
        tb_info($sformatf("mp_epoch_saturation: %0d cycles per initialization", total / count));
    end else begin
      tb_info("mp_epoch_saturation: preset the epoch to 0xFFFE, then initialize once");
      tb_top.mp_preset_epoch(RegionInt, EpochMax - 1);
      tb_ref_pkg::mp_epoch[RegionInt] = EpochMax - 1;
      tb_top.mp_read_epoch(RegionInt, epoch);
      tb_check(epoch == EpochMax - 1, $sformatf(
               "mp_epoch_saturation: EPOCH reads %h after the preset, expected fffe", epoch));
      tb_top.mp_region_init(RegionInt, ModeIntegrity, cycles);
    end
    if (tb_ref_pkg::mp_epoch[RegionInt] != EpochMax) begin
      tb_error($sformatf(
               "mp_epoch_saturation: epoch %0d, the refusal at 0xFFFF is not reached (needs +inits=%0d)",
               tb_ref_pkg::mp_epoch[RegionInt],
               count + EpochMax - tb_ref_pkg::mp_epoch[RegionInt]
               ));
      return;
    end

    tb_info("mp_epoch_saturation: write lines of the region at epoch 0xFFFF");
    write_line(0, a);
    write_unique(PortDma, b, '1, random_line(), res);
    expect_result("mp_epoch_saturation: WriteUnique at epoch 0xFFFF", res, 0, 1, StateI);
    store(1, b, res);
    settle(5000);

    tb_info("mp_epoch_saturation: one more initialization is refused and recorded");
    tb_top.mp_region_init(RegionInt, ModeEncrypt, cycles);
    tb_top.mp_read_epoch(RegionInt, epoch);
    tb_check(epoch == EpochMax, $sformatf("mp_epoch_saturation: epoch %h after the refusal", epoch
             ));
    tb_top.u_apb.read(RegRegionMode0 + 4 * (RegionInt / 16), modes);
    tb_check(modes[2*(RegionInt%16)+:2] == 2'(ModeIntegrity), $sformatf(
             "mp_epoch_saturation: refused initialization changed the mode to %0d",
             modes[2*(RegionInt%16)+:2]
             ));
    tb_check(tb_ref_pkg::mp_mode[RegionInt] == ModeIntegrity,
             "mp_epoch_saturation: the model changed the mode of a refused initialization");
    tb_top.mp_check_locks();
    tb_top.check_records();

    tb_info("mp_epoch_saturation: the region keeps its contents and its dirty line");
    expect_state("mp_epoch_saturation: dirty line after the refusal", 1, b, StateM);
    request(2, ReqReadShared, a, res);
    expect_result("mp_epoch_saturation: read after the refusal", res, 1, 0, StateE);
    evict(2, a);
    request(3, ReqReadShared, b, res);
    expect_result("mp_epoch_saturation: forwarded read after the refusal", res, 1, 0, StateS);
    check_region_works("mp_epoch_saturation: after the refusal", 0, 3, RegionInt);
    finish_mp();
  endtask

  // Initializing a region drops the dirty data that cores hold for it
  task automatic test_mp_init_victim_drop();
    line_addr_t a = fresh_line(RegionInt);
    line_addr_t b = fresh_line(RegionInt);
    line_addr_t c = fresh_line(RegionInt);
    line_addr_t keep = fresh_line(RegionEnc);
    line_data_t mem_a;
    line_data_t mem_b;
    int unsigned wr_a;
    int unsigned wr_b;
    int unsigned wr_c;
    int unsigned mark;
    tb_result_t res;
    int unsigned cores[$] = '{2, 3};
    mp_start(6'd47);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    write_line(0, a);
    write_line(0, keep);
    store(0, keep, res);
    settle(2000);
    tb_info("mp_init_victim_drop: dirty lines in cores 0 and 1, a shared line in cores 2 and 3");
    store(0, a, res);
    store(1, b, res);
    foreach (cores[i]) request(cores[i], ReqReadShared, c, res);
    settle(2000);
    mem_a = tb_top.u_mem.peek(a);
    mem_b = tb_top.u_mem.peek(b);
    wr_a  = wr_count(a);
    wr_b  = wr_count(b);
    wr_c  = wr_count(c);
    mark  = snoop_mark();
    init_region(RegionInt, ModeIntegrity);
    settle(2000);
    for (int k = 0; k < NumCores; k++) begin
      expect_state("mp_init_victim_drop: after initialization", k, a, StateI);
      expect_state("mp_init_victim_drop: after initialization", k, b, StateI);
      expect_state("mp_init_victim_drop: after initialization", k, c, StateI);
    end
    tb_check(snoops_to(mark, 0, a) == 1 && snoops_to(mark, 1, b) == 1,
             "mp_init_victim_drop: the purge did not snoop the dirty holders");
    tb_check(wr_count(a) == wr_a && wr_count(b) == wr_b && wr_count(c) == wr_c,
             "mp_init_victim_drop: the purge wrote dropped data to memory");
    tb_check(tb_top.u_mem.peek(a) == mem_a && tb_top.u_mem.peek(b) == mem_b,
             "mp_init_victim_drop: DRAM changed by the initialization");
    expect_state("mp_init_victim_drop: line of another region", 0, keep, StateM);

    tb_info("mp_init_victim_drop: the region's lines read as zeros");
    request(2, ReqReadShared, a, res);
    expect_result("mp_init_victim_drop: read of the dropped line", res, 1, 0, StateE);
    tb_check(res.data == '0, "mp_init_victim_drop: dropped line does not read as zeros");
    request(3, ReqReadShared, b, res);
    expect_result("mp_init_victim_drop: read of the second dropped line", res, 1, 0, StateE);
    tb_check(res.data == '0, "mp_init_victim_drop: second dropped line does not read as zeros");
    request(PortDma, ReqReadOnce, c, res);
    expect_result("mp_init_victim_drop: read of the shared line", res, 1, 0, StateI);
    tb_check(res.data == '0, "mp_init_victim_drop: shared line does not read as zeros");
    tb_top.flush_all();
    victim_during_init();
    finish_mp();
  endtask

  // Sixteen dirty lines of the region fill one filter set. While the region initializes,
  // misses of another region in that set take them as victims, and the cores give them up
  // with WriteBacks; every copy of their data must be dropped.
  task automatic victim_during_init();
    sf_set_t set = sf_set_t'($urandom());
    line_addr_t dirty[$];
    line_addr_t other[$];
    int unsigned writes[$];
    int unsigned cycles;
    for (int c = 0; c < NumCores; c++) begin
      for (int j = 0; j < 4; j++) begin
        dirty.push_back({RegionInt, 24'({sf_tag_t'(64 + c + 8 * j), set})});
        other.push_back({RegionEnc, 24'({sf_tag_t'(128 + c + 8 * j), set})});
      end
    end
    tb_info("mp_init_victim_drop: 16 dirty lines of the region fill one filter set");
    foreach (dirty[i]) write_line(i / 4, dirty[i]);
    settle(2000);
    foreach (dirty[i]) begin
      tb_result_t res;
      store(i / 4, dirty[i], res);
      writes.push_back(wr_count(dirty[i]));
    end
    settle(2000);
    tb_info("mp_init_victim_drop: initialize while misses of another region need victims");
    fork
      tb_top.mp_region_init(RegionInt, ModeIntegrity, cycles);
      begin
        // Start the misses after the region is surely initializing
        tb_top.wait_cycles(40);
        fork
          for (int j = 0; j < 4; j++) begin
            tb_result_t res;
            load(0, other[j], res);
          end
          for (int j = 4; j < 8; j++) begin
            tb_result_t res;
            load(1, other[j], res);
          end
          for (int j = 8; j < 12; j++) begin
            tb_result_t res;
            load(2, other[j], res);
          end
          for (int j = 12; j < 16; j++) begin
            tb_result_t res;
            load(3, other[j], res);
          end
        join
      end
    join
    settle(5000);
    tb_info($sformatf("mp_init_victim_drop: initialization took %0d cycles", cycles));
    foreach (dirty[i]) begin
      for (int k = 0; k < NumCores; k++) begin
        expect_state("mp_init_victim_drop: purged line", k, dirty[i], StateI);
      end
      tb_check(wr_count(dirty[i]) == writes[i], $sformatf(
               "mp_init_victim_drop: dirty data of %h written during the initialization", dirty[i]
               ));
    end
  endtask

  // Random traffic over the encrypted regions, for the reset test
  task automatic encrypted_traffic(input int unsigned ops);
    line_addr_t pool[$];
    int unsigned weights[7] = '{30, 30, 8, 8, 10, 6, 8};
    int unsigned io_weights[7] = '{0, 0, 6, 6, 0, 0, 0};
    for (int t = 0; t < 48; t++) begin
      pool.push_back(page_line(RegionEnc, 3 * t, t % 64));
      pool.push_back(page_line(RegionInt, 5 * t + 1, (t * 7) % 64));
    end
    fork
      tb_top.agent_random(0, ops, pool, 4, weights);
      tb_top.agent_random(1, ops, pool, 4, weights);
      tb_top.agent_random(2, ops, pool, 4, weights);
      tb_top.agent_random(3, ops, pool, 4, weights);
      tb_top.agent_random(PortDma, ops / 2, pool, 6, io_weights);
    join
  endtask

  // Reset during encrypted traffic, then re-initialization and zero reads
  task automatic test_mp_reset_walk();
    tb_result_t res;
    line_addr_t written[$];
    epoch_t epoch;
    logic [31:0] modes;
    int unsigned reset_at = 2500;
    void'($value$plusargs("reset_at=%d", reset_at));
    mp_start(6'd48);
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    tb_top.u_mem.set_latency(20, 150, 20, 150);
    tb_top.u_mem.reorder = 1;
    tb_info($sformatf("mp_reset_walk: encrypted traffic, reset after %0d cycles", reset_at));
    fork
      encrypted_traffic(100000);
      tb_top.wait_cycles(reset_at);
    join_any
    disable fork;
    tb_info($sformatf(
            "mp_reset_walk: reset with %0d encrypted writes done and %0d memory reads pending",
            tb_ref_pkg::enc_writes_seen,
            tb_top.u_mem.reads.size()
            ));
    tb_check(tb_ref_pkg::enc_writes_seen != 0,
             "mp_reset_walk: no encrypted write before the reset");
    foreach (tb_ref_pkg::mp_lines[addr]) written.push_back(addr);
    tb_top.reset_dut(8);
    tb_top.wait_ready();

    tb_info("mp_reset_walk: after reset every region is plaintext with epoch 0");
    tb_top.u_apb.read(RegRegionMode0, modes);
    tb_check(modes == 0, $sformatf("mp_reset_walk: REGION_MODE_0 %h after reset", modes));
    tb_top.mp_read_epoch(RegionInt, epoch);
    tb_check(epoch == 0, $sformatf(
             "mp_reset_walk: EPOCH of region %0d is %0d after reset", RegionInt, epoch));
    tb_top.mp_check_locks();

    tb_info("mp_reset_walk: new keys, regions initialized again, written lines read as zeros");
    mp_setup_block();
    init_region(RegionEnc, ModeEncrypt);
    init_region(RegionInt, ModeIntegrity);
    foreach (written[i]) begin
      if (i >= 16) break;
      request(PortDma, ReqReadOnce, written[i], res);
      expect_result("mp_reset_walk: read of a line written before the reset", res, 1, 0, StateI);
      tb_check(res.data == '0, $sformatf(
               "mp_reset_walk: line %h written before the reset does not read as zeros", written[i]
               ));
    end
    tb_info("mp_reset_walk: traffic after the re-initialization");
    encrypted_traffic(120);
    finish_mp();
  endtask

  // Every data write records its key ID in the page's key ID line
  task automatic test_mp_keyid_line();
    keyid_t keys[NumAgents] = '{6'd3, 6'd7, 6'd12, 6'd40, 6'd21, 6'd33};
    tb_result_t res;
    mp_start(6'd0);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_set_keyid(a, keys[a]);
    tb_info("mp_keyid_line: six key IDs write lines of one page in each encrypted region");
    for (int k = 0; k < NumCores; k++) begin
      write_line(k, page_line(RegionInt, 9, 2 * k));
      write_line(k, page_line(RegionEnc, 9, 2 * k + 1));
    end
    write_unique(PortDma, page_line(RegionInt, 9, 20), '1, random_line(), res);
    write_unique(PortDebug, page_line(RegionEnc, 9, 21), '1, random_line(), res);
    settle(5000);
    tb_top.mp_md_clean_inv();
    tb_top.mp_check_md_image();
    for (int k = 0; k < NumCores; k++) begin
      tb_check(tb_top.u_mem.dram_keyid(page_line(RegionInt, 9, 2 * k)) == keys[k], $sformatf(
               "mp_keyid_line: line %0d of the integrity page shows key ID %0d, expected %0d",
               2 * k,
               tb_top.u_mem.dram_keyid(
                   page_line(RegionInt, 9, 2 * k)
               ),
               keys[k]
               ));
    end

    tb_info("mp_keyid_line: another key ID overwrites line 0 with a full WriteUnique");
    tb_top.agent_set_keyid(PortDma, keys[1]);
    write_unique(PortDma, page_line(RegionInt, 9, 0), '1, random_line(), res);
    expect_result("mp_keyid_line: full WriteUnique under another key ID", res, 0, 1, StateI);
    settle(5000);
    tb_top.mp_md_clean_inv();
    tb_check(tb_top.u_mem.dram_keyid(page_line(RegionInt, 9, 0)) == keys[1], $sformatf(
             "mp_keyid_line: overwritten line shows key ID %0d, expected %0d",
             tb_top.u_mem.dram_keyid(
                 page_line(RegionInt, 9, 0)
             ),
             keys[1]
             ));
    request(1, ReqReadShared, page_line(RegionInt, 9, 0), res);
    expect_result("mp_keyid_line: read under the new writer's key ID", res, 1, 0, StateE);
    evict(1, page_line(RegionInt, 9, 0));

    tb_info("mp_keyid_line: a changed key ID line is found at the next write to its page");
    settle(2000);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.md_flip(tb_top.u_mem.kid_line_of(page_line(RegionEnc, 9, 0)), 6 * 3 + 1);
    request(2, ReqReadShared, page_line(RegionEnc, 9, 5), res);
    expect_result("mp_keyid_line: a read of the page needs no key ID line", res, 1, 0, StateE);
    evict(2, page_line(RegionEnc, 9, 5));
    tb_ref_pkg::poison_allowed[page_line(RegionEnc, 9, 7)] = 1;
    write_unique(PortDebug, page_line(RegionEnc, 9, 7), '1, random_line(), res);
    tb_check(res.done && res.err, "mp_keyid_line: write with a changed key ID line did not fail");
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, page_line(RegionEnc, 9, 0), '0, '0);
    tb_ref_pkg::mp_locked[RegionEnc] = 1;
    settle(2000);
    tb_top.check_records();
    tb_top.mp_check_locks();
    finish_mp();
  endtask

  // A caching read poisoned by a MAC failure leaves no filter entry behind
  task automatic test_mp_poison_cleanup();
    line_addr_t  a = fresh_line(RegionInt);
    line_addr_t  b = fresh_line(RegionInt);
    tb_result_t  res;
    int unsigned mark;
    mp_start(6'd50);
    tb_top.agent_set_keyid(1, 6'd51);
    init_region(RegionInt, ModeIntegrity);
    write_line(0, a);
    write_line(0, b);
    settle(2000);

    tb_info("mp_poison_cleanup: ReadShared under another key ID fails its data MAC");
    request(1, ReqReadShared, a, res);
    expect_poison("mp_poison_cleanup: ReadShared under another key ID", res);
    tb_ref_pkg::expect_record(ErrDataMac, a, 6'd51, 3'd1);
    mark = snoop_mark();
    request(2, ReqReadUnique, a, res);
    expect_result("mp_poison_cleanup: ReadUnique under the writer's key ID", res, 1, 0, StateE);
    tb_check(snoops_to(mark, 1, a) == 0, "mp_poison_cleanup: the poisoned reader was snooped");
    evict(2, a);

    tb_info("mp_poison_cleanup: ReadUnique of a line whose MAC was flipped in DRAM");
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.md_save(tb_top.u_mem.dmac_line_of(b));
    tb_top.u_mem.flip_dmac(b, 5);
    tb_ref_pkg::poison_required[b] = 1;
    request(3, ReqReadUnique, b, res);
    expect_poison("mp_poison_cleanup: ReadUnique with a bad MAC", res);
    tb_ref_pkg::expect_record(ErrDataMac, b, 6'd50, 3'd3);
    tb_ref_pkg::poison_required.delete(b);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.md_replay(tb_top.u_mem.dmac_line_of(b));
    mark = snoop_mark();
    request(0, ReqReadShared, b, res);
    expect_result("mp_poison_cleanup: read after the MAC was restored", res, 1, 0, StateE);
    tb_check(snoops_to(mark, 3, b) == 0, "mp_poison_cleanup: the poisoned reader was snooped");
    finish_mp();
  endtask

  // Write lines from one agent with a window of outstanding requests
  task automatic fill_lines(input int unsigned a, input line_addr_t base, input int unsigned lines);
    int unsigned ids[$];
    for (int unsigned n = 0; n < lines; n++) begin
      tb_cmd_t c = make_cmd(CmdReq, ReqWriteUnique, base + line_addr_t'(n));
      c.mask = '1;
      c.data = random_line();
      while (ids.size() >= 8) begin
        tb_result_t r;
        @(posedge tb_top.clk);
        while (ids.size() != 0 && tb_top.cmd_finished(
            a, ids[0]
        )) begin
          r = tb_top.cmd_result(a, ids.pop_front());
          tb_check(r.done && !r.err, $sformatf("fill: WriteUnique of agent %0d failed", a));
        end
      end
      // Post between clock edges, one per cycle, so that the agent takes each command apart
      @(negedge tb_top.clk);
      ids.push_back(tb_top.post_cmd(a, c));
    end
    while (ids.size() != 0) begin
      @(posedge tb_top.clk);
      while (ids.size() != 0 && tb_top.cmd_finished(
          a, ids[0]
      ))
      void'(tb_top.cmd_result(a, ids.pop_front()));
    end
  endtask

  // Integrity streaming reads from four cores with counters cached
  task automatic test_mp_perf_int_stream();
    localparam int unsigned LinesPerCore = 512;
    localparam int unsigned Total = NumCores * LinesPerCore;
    localparam int unsigned Skip = Total / 8;
    line_addr_t base[NumCores];
    longint unsigned t0 = 0;
    longint unsigned t1 = 0;
    int unsigned count0;
    real rate;
    tb_result_t res;
    mp_start(6'd52);
    init_region(RegionInt, ModeIntegrity);
    for (int c = 0; c < NumCores; c++) base[c] = page_line(RegionInt, 64 + 16 * c, 0);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_credit_delay(a, 0, 0);
    tb_top.u_mem.set_latency(60, 60, 60, 60);
    tb_info($sformatf("mp_perf_int_stream: write %0d lines", Total));
    fork
      fill_lines(0, base[0], LinesPerCore);
      fill_lines(1, base[1], LinesPerCore);
      fill_lines(2, base[2], LinesPerCore);
      fill_lines(3, base[3], LinesPerCore);
    join
    settle(5000);

    tb_info("mp_perf_int_stream: bring every leaf counter line into the metadata cache");
    for (int c = 0; c < NumCores; c++) begin
      for (int p = 0; p < LinesPerCore / LinesPerPage; p++) begin
        request(PortDma, ReqReadOnce, base[c] + line_addr_t'(p * LinesPerPage + 63), res);
      end
    end
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, MaxOutstanding, 0);
    count0 = tb_top.lines_delivered;
    tb_info("mp_perf_int_stream: four cores stream ReadShared");
    fork
      tb_top.core_stream(0, base[0], LinesPerCore, ReqReadShared);
      tb_top.core_stream(1, base[1], LinesPerCore, ReqReadShared);
      tb_top.core_stream(2, base[2], LinesPerCore, ReqReadShared);
      tb_top.core_stream(3, base[3], LinesPerCore, ReqReadShared);
      begin
        while (tb_top.lines_delivered - count0 < Skip) @(posedge tb_top.clk);
        t0 = cycle;
        while (tb_top.lines_delivered - count0 < Total - Skip) @(posedge tb_top.clk);
        t1 = cycle;
      end
    join
    rate = real'(Total - 2 * Skip) / real'(t1 - t0);
    tb_info($sformatf(
            "mp_perf_int_stream: %0d lines in %0d cycles, %.3f lines per cycle (target 0.30)",
            Total - 2 * Skip,
            t1 - t0,
            rate
            ));
    tb_check(rate >= 0.30, $sformatf("mp_perf_int_stream: %.3f lines per cycle is below 0.30", rate
             ));
    finish_mp();
  endtask

  // Minor counter overflow: the write that finds 127 re-encrypts its page, here with no other
  // written line, and is itself written with major counter 1 and minor 1
  task automatic test_mp_overflow();
    line_addr_t a = fresh_line(RegionInt);
    keyid_t keyid = 6'd53;
    tb_result_t res;
    line_data_t fresh_data;
    int unsigned encryptions;
    int unsigned writes;
    cry_ctr_t ctr;
    mp_start(keyid);
    init_region(RegionInt, ModeIntegrity);
    tb_info("mp_overflow: 127 writes to one line, by WriteUnique and WriteBack");
    for (int i = 0; i < MinorMax; i++) begin
      if (i % 8 == 7) begin
        write_line(i % NumCores, a);
      end else begin
        write_unique((i % 2) ? PortDma : PortDebug, a, '1, random_line(), res);
        expect_result("mp_overflow: WriteUnique", res, 0, 1, StateI);
      end
      if (i % 32 == 31)
        tb_info($sformatf("mp_overflow: %0d writes, minor %0d", i + 1, tb_ref_pkg::mp_minor(a)));
    end
    settle(2000);
    tb_check(tb_ref_pkg::mp_minor(a) == MinorMax, $sformatf(
             "mp_overflow: minor %0d after 127 writes", tb_ref_pkg::mp_minor(a)));

    tb_info("mp_overflow: the 128th write, a WriteBack, re-encrypts the page and is written");
    store(1, a, res);
    tb_check(res.done && !res.poison && !res.err, "mp_overflow: store at minor 127 failed");
    encryptions = tb_top.u_crypto.encryptions;
    writes = wr_count(a);
    evict(1, a);
    settle(2000);
    tb_check(tb_ref_pkg::mp_page_major(line_page(a)) == 1 && tb_ref_pkg::mp_minor(a) == 1,
             $sformatf(
             "mp_overflow: the model holds major %0d minor %0d after the 128th write",
             tb_ref_pkg::mp_page_major(
                 line_page(a)
             ),
             tb_ref_pkg::mp_minor(
                 a
             )
             ));
    tb_check(tb_top.u_crypto.encryptions == encryptions + 1 && wr_count(a) == writes + 1, $sformatf(
             "mp_overflow: %0d encryptions and %0d writes of the line for the 128th write",
             tb_top.u_crypto.encryptions - encryptions,
             wr_count(
                 a
             ) - writes
             ));
    ctr = data_ctr(tb_ref_pkg::mp_epoch[RegionInt], 64'd1, 7'd1);
    tb_check(tb_top.u_mem.peek(a) == (tb_ref_pkg::latest(a) ^ cipher_keystream(
             tb_ref_pkg::mp_keys[keyid], line_axi_addr(a), ctr)),
             "mp_overflow: DRAM does not hold the line encrypted with major 1 minor 1");
    tb_top.check_records();

    tb_info("mp_overflow: reads return the data, and the next write takes minor 2");
    request(2, ReqReadShared, a, res);
    expect_result("mp_overflow: read after the re-encryption", res, 1, 0, StateE);
    evict(2, a);
    request(PortDma, ReqReadOnce, a, res);
    expect_result("mp_overflow: ReadOnce after the re-encryption", res, 1, 0, StateI);
    write_unique(PortDebug, a, '1, random_line(), res);
    expect_result("mp_overflow: WriteUnique after the re-encryption", res, 0, 1, StateI);
    request(3, ReqReadShared, a, res);
    expect_result("mp_overflow: read after the WriteUnique", res, 1, 0, StateE);
    evict(3, a);
    settle(2000);
    tb_top.mp_md_clean_inv();
    tb_top.u_reenc_tests.check_page_counters("mp_overflow", line_page(a));
    tb_top.mp_check_tree();

    tb_info("mp_overflow: initialization clears the counters, and a write succeeds");
    init_region(RegionInt, ModeIntegrity);
    request(0, ReqReadShared, a, res);
    expect_result("mp_overflow: read after the initialization", res, 1, 0, StateE);
    tb_check(res.data == '0, "mp_overflow: line does not read as zeros after the initialization");
    evict(0, a);
    fresh_data = random_line();
    write_unique(PortDma, a, '1, fresh_data, res);
    expect_result("mp_overflow: WriteUnique after the initialization", res, 0, 1, StateI);
    request(2, ReqReadShared, a, res);
    expect_result("mp_overflow: read after the WriteUnique", res, 1, 0, StateE);
    tb_check(res.data == fresh_data, "mp_overflow: read does not return the WriteUnique's data");
    finish_mp();
  endtask

  // A region initialized again, with a clean-and-invalidate before and after, reads as zeros
  task automatic test_mp_reinit_clean();
    line_addr_t a = fresh_line(RegionInt);
    line_addr_t b = fresh_line(RegionInt);
    tb_result_t res;
    mp_start(6'd54);
    init_region(RegionInt, ModeIntegrity);
    tb_info("mp_reinit_clean: write a line, push its metadata to DRAM, initialize again");
    write_line(0, a);
    settle(2000);
    tb_top.mp_md_clean_inv();
    init_region(RegionInt, ModeIntegrity);
    tb_top.mp_md_clean_inv();
    tb_info("mp_reinit_clean: the written line and a never-written line read as zeros");
    request(1, ReqReadShared, a, res);
    expect_result("mp_reinit_clean: read of the line written before", res, 1, 0, StateE);
    tb_check(res.data == '0, "mp_reinit_clean: line written before does not read as zeros");
    request(2, ReqReadShared, b, res);
    expect_result("mp_reinit_clean: read of a never-written line", res, 1, 0, StateE);
    tb_info("mp_reinit_clean: write and read back in the new epoch");
    write_line(3, b);
    tb_top.flush_all();
    settle(2000);
    tb_top.mp_md_clean_inv();
    request(0, ReqReadShared, b, res);
    expect_result("mp_reinit_clean: read back in the new epoch", res, 1, 0, StateE);
    evict(0, b);

    tb_info("mp_reinit_clean: a tree failure locks the region, which is initialized again");
    settle(2000);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.flip_minor(b, 1);
    tb_ref_pkg::poison_required[b] = 1;
    request(1, ReqReadShared, b, res);
    expect_poison("mp_reinit_clean: read with a changed counter", res);
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, tree_first_line(b, 0), '0, '0);
    tb_ref_pkg::mp_locked[RegionInt] = 1;
    settle(2000);
    tb_top.mp_check_locks();
    tb_ref_pkg::poison_required.delete(b);
    init_region(RegionInt, ModeIntegrity);
    tb_top.mp_check_locks();
    tb_top.mp_md_clean_inv();
    request(2, ReqReadShared, b, res);
    expect_result("mp_reinit_clean: read after the lockdown and initialization", res, 1, 0, StateE);
    tb_check(res.data == '0, "mp_reinit_clean: line does not read as zeros after the lockdown");
    request(3, ReqReadShared, fresh_line(RegionInt), res);
    expect_result("mp_reinit_clean: never-written line after the lockdown", res, 1, 0, StateE);
    finish_mp();
  endtask

  // A region locked down by a tree MAC failure writes nothing: a WriteBack completes its
  // handshake and the dirty data of WriteBacks, snoops and victims is dropped without a counter.
  // Other requests to the region are refused until it is initialized again.
  task automatic test_mp_locked_region();
    line_addr_t bad = page_line(RegionInt, 20, 5);
    line_addr_t wb = page_line(RegionInt, 21, 9);
    line_addr_t shared_line = page_line(RegionInt, 22, 3);
    line_addr_t refused = page_line(RegionInt, 23, 17);
    sf_set_t set = sf_set_t'({5'd30, 6'd12});
    line_addr_t dirty[$];
    line_addr_t other[$];
    line_addr_t watched[$];
    line_addr_t lines[$];
    line_data_t data_before[$];
    int unsigned data_writes[$];
    int unsigned enc_before[$];
    line_data_t md_before[$];
    int unsigned md_writes_before[$];
    md_line_t md_watched[$];
    int unsigned encryptions;
    int unsigned reads;
    int unsigned mark;
    logic [31:0] modes;
    tb_result_t res;
    mp_start(6'd57);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    for (int c = 0; c < NumCores; c++) begin
      for (int j = 0; j < 4; j++) begin
        dirty.push_back({RegionInt, 24'({sf_tag_t'(64 + c + 8 * j), set})});
        other.push_back({RegionEnc, 24'({sf_tag_t'(128 + c + 8 * j), set})});
      end
    end

    tb_info("mp_locked_region: write lines of the region, then hold some dirty and one shared");
    write_line(0, bad);
    write_line(1, wb);
    write_line(2, shared_line);
    write_line(3, refused);
    foreach (dirty[i]) write_line(i / 4, dirty[i]);
    settle(5000);
    store(1, wb, res);
    tb_check(res.done && !res.poison && !res.err, "mp_locked_region: store of the WriteBack line");
    request(2, ReqReadShared, shared_line, res);
    request(3, ReqReadShared, shared_line, res);
    expect_result("mp_locked_region: second reader of the shared line", res, 1, 0, StateS);
    foreach (dirty[i]) begin
      store(i / 4, dirty[i], res);
      tb_check(res.done && !res.poison && !res.err, $sformatf(
               "mp_locked_region: store of victim line %h", dirty[i]));
    end
    settle(5000);
    tb_top.mp_md_clean_inv();

    // Record DRAM and the engine's work for every line that must stay untouched
    watched = {wb, dirty};
    foreach (watched[i]) begin
      line_addr_t a = watched[i];
      data_before.push_back(tb_top.u_mem.peek(a));
      data_writes.push_back(wr_count(a));
      enc_before.push_back(tb_ref_pkg::enc_log.exists(tb_ref_pkg::mp_data_addr(a)
                           ) ? tb_ref_pkg::enc_log[tb_ref_pkg::mp_data_addr(a)].size() : 0);
      md_watched.push_back(tb_top.u_mem.leaf_line_of(a));
      md_watched.push_back(tb_top.u_mem.kid_line_of(a));
      md_watched.push_back(tb_top.u_mem.dmac_line_of(a));
      md_watched.push_back(tb_top.u_mem.lmac_line_of(a));
    end
    foreach (md_watched[i]) begin
      md_before.push_back(tb_top.u_mem.md_peek(md_watched[i]));
      md_writes_before.push_back(tb_top.u_mem.md_writes(md_watched[i]));
    end
    tb_check(tb_top.u_mem.dram_minor(wb) == 1, $sformatf(
             "mp_locked_region: minor counter of %h is %0d before the lockdown, expected 1",
             wb,
             tb_top.u_mem.dram_minor(
                 wb
             )
             ));

    tb_info("mp_locked_region: a changed leaf counter line locks the region down");
    tb_top.u_mem.flip_minor(bad, 2);
    tb_ref_pkg::poison_required[bad] = 1;
    request(0, ReqReadShared, bad, res);
    expect_poison("mp_locked_region: read with a changed counter", res);
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, tree_first_line(bad, 0), '0, '0);
    tb_ref_pkg::mp_locked[RegionInt] = 1;
    tb_ref_pkg::region_lines(RegionInt, lines);
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    settle(5000);
    tb_top.mp_check_locks();
    tb_top.check_records();
    encryptions = tb_top.u_crypto.encryptions;

    tb_info("mp_locked_region: a WriteBack completes its handshake and its data is dropped");
    tb_top.core_evict(1, wb, res);
    tb_check(res.done && res.got_writego && !res.err && !res.poison, $sformatf(
             "mp_locked_region: WriteBack done %0d WriteGo %0d err %0d",
             res.done,
             res.got_writego,
             res.err
             ));
    expect_state("mp_locked_region: after the WriteBack", 1, wb, StateI);

    tb_info("mp_locked_region: misses of another region take the dirty lines as victims");
    mark = snoop_mark();
    fork
      for (int j = 0; j < 4; j++) begin
        tb_result_t r;
        load(0, other[j], r);
      end
      for (int j = 4; j < 8; j++) begin
        tb_result_t r;
        load(1, other[j], r);
      end
      for (int j = 8; j < 12; j++) begin
        tb_result_t r;
        load(2, other[j], r);
      end
      for (int j = 12; j < 16; j++) begin
        tb_result_t r;
        load(3, other[j], r);
      end
    join
    settle(5000);
    begin
      int unsigned snooped = 0;
      foreach (dirty[i]) begin
        if (snoops_to(mark, i / 4, dirty[i]) == 0) continue;
        snooped++;
        expect_state("mp_locked_region: victim line", i / 4, dirty[i], StateI);
      end
      tb_info($sformatf("mp_locked_region: %0d of 16 dirty lines were snooped as victims", snooped
              ));
      tb_check(snooped != 0, "mp_locked_region: no dirty line of the region became a victim");
    end

    tb_info("mp_locked_region: other requests to the region are refused");
    reads = rd_count(refused);
    request(2, ReqReadShared, refused, res);
    expect_poison("mp_locked_region: ReadShared", res);
    tb_check(res.poison && res.got_data,
             "mp_locked_region: ReadShared did not get poisoned CompData");
    request(3, ReqReadUnique, refused, res);
    expect_poison("mp_locked_region: ReadUnique", res);
    tb_check(res.poison && res.got_data,
             "mp_locked_region: ReadUnique did not get poisoned CompData");
    request(PortDma, ReqReadOnce, refused, res);
    expect_poison("mp_locked_region: ReadOnce", res);
    tb_check(res.poison && res.got_data,
             "mp_locked_region: ReadOnce did not get poisoned CompData");
    tb_check(rd_count(refused) == reads, "mp_locked_region: a refused read read memory");
    expect_state("mp_locked_region: sharer before its CleanUnique", 3, shared_line, StateS);
    expect_state("mp_locked_region: sharer before its Evict", 2, shared_line, StateS);
    store(3, shared_line, res);
    tb_check(res.done && res.err && !res.got_data, $sformatf(
             "mp_locked_region: CleanUnique err %0d CompData %0d, expected an error Comp",
             res.err,
             res.got_data
             ));
    expect_state("mp_locked_region: after the refused CleanUnique", 3, shared_line, StateI);
    write_unique(PortDebug, refused, '1, random_line(), res);
    tb_check(res.done && res.err && !res.got_writego, $sformatf(
             "mp_locked_region: WriteUnique err %0d WriteGo %0d, expected an error Comp alone",
             res.err,
             res.got_writego
             ));
    tb_top.core_evict(2, shared_line, res);
    tb_check(res.done && res.got_comp && !res.err, "mp_locked_region: Evict not completed");
    settle(5000);
    tb_top.check_records();

    // The cores write back the dirty lines that they still hold
    tb_top.flush_all();
    settle(5000);
    foreach (dirty[i]) expect_state("mp_locked_region: flushed line", i / 4, dirty[i], StateI);

    tb_info("mp_locked_region: nothing of the dropped writes reached DRAM or the engine");
    tb_top.mp_md_clean_inv();
    tb_check(tb_top.u_crypto.encryptions == encryptions, $sformatf(
             "mp_locked_region: %0d encryptions while the region was locked",
             tb_top.u_crypto.encryptions - encryptions
             ));
    foreach (watched[i]) begin
      line_addr_t a = watched[i];
      int unsigned encs = tb_ref_pkg::enc_log.exists(
          tb_ref_pkg::mp_data_addr(a)
      ) ? tb_ref_pkg::enc_log[tb_ref_pkg::mp_data_addr(
          a
      )].size() : 0;
      tb_check(tb_top.u_mem.peek(a) == data_before[i] && wr_count(a) == data_writes[i], $sformatf(
               "mp_locked_region: line %h written in DRAM while locked", a));
      tb_check(encs == enc_before[i], $sformatf(
               "mp_locked_region: line %h encrypted while locked", a));
    end
    foreach (md_watched[i]) begin
      tb_check(tb_top.u_mem.md_peek(md_watched[i]) == md_before[i] && tb_top.u_mem.md_writes(
               md_watched[i]) == md_writes_before[i], $sformatf(
               "mp_locked_region: metadata line %h written while locked", md_watched[i]));
    end
    tb_check(tb_top.u_mem.dram_minor(wb) == 1, $sformatf(
             "mp_locked_region: minor counter of %h is %0d after the dropped WriteBack",
             wb,
             tb_top.u_mem.dram_minor(
                 wb
             )
             ));
    tb_top.mp_check_locks();

    tb_info("mp_locked_region: the region works again after its initialization");
    tb_ref_pkg::poison_required.delete(bad);
    foreach (lines[i]) tb_ref_pkg::poison_allowed.delete(lines[i]);
    init_region(RegionInt, ModeIntegrity);
    tb_top.mp_check_locks();
    tb_top.u_apb.read(RegRegionMode0 + 4 * (RegionInt / 16), modes);
    tb_check(modes[2*(RegionInt%16)+:2] == 2'(ModeIntegrity),
             "mp_locked_region: REGION_MODE changed by the initialization after the lockdown");
    request(2, ReqReadShared, wb, res);
    expect_result("mp_locked_region: read of the dropped line after the initialization", res, 1, 0,
                  StateE);
    tb_check(res.data == '0, "mp_locked_region: dropped line does not read as zeros");
    evict(2, wb);
    write_line(1, wb);
    write_line(0, refused);
    request(3, ReqReadShared, refused, res);
    expect_result("mp_locked_region: read back after the initialization", res, 1, 0, StateE);
    evict(3, refused);
    check_region_works("mp_locked_region: after the initialization", 0, 2, RegionInt);
    finish_mp();
  endtask

  // Event counters
  function automatic string event_name(int unsigned e);
    case (e)
      0, 1, 2, 3, 4, 5: return $sformatf("requests accepted on port %0d", e);
      6, 7, 8, 9, 10, 11: return $sformatf("Retry on port %0d", e - 6);
      12: return "CreditGrant";
      13: return "snoops";
      14: return "SnpResp with fwd";
      15: return "data line reads";
      16: return "data line writes";
      17: return "metadata reads";
      18: return "metadata writes";
      19: return "metadata hits";
      20: return "metadata misses";
      21: return "metadata write-backs";
      22: return "metadata walks";
      23: return "counter increments";
      24: return "page re-encryptions";
      25: return "data MAC failures";
      26: return "tree MAC failures";
      27: return "poisoned lines";
      default: return "recovery sequences";
    endcase
  endfunction

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  // Errors of one class that the reference model expects, and whether more may have merged
  function automatic int unsigned expected_errors(err_class_e cls, output bit at_least);
    int unsigned n = 0;
    at_least = 0;
    foreach (tb_ref_pkg::records[i]) begin
      if (tb_ref_pkg::records[i].cls != cls) continue;
      n += tb_ref_pkg::records[i].count;
      at_least |= tb_ref_pkg::records[i].count_at_least;
    end
    return n;
  endfunction

  // Counts taken at the ports, the memory port, the engine and the reference model
  function automatic longint unsigned expected_event(int unsigned e, output bit at_least);
    at_least = 0;
    case (e)
      0, 1, 2, 3, 4, 5: return tb_top.req_seen[e] - tb_top.evt_seen[EvtRetry+e];
      23: return tb_top.u_crypto.op_count[CryEncrypt];
      // Metadata write-backs against the metadata write bursts seen on AXI,
      // which this test never fails. Hits, misses and walks are not seen at
      // the ports and are checked as relations in check_md_events.
      21: return tb_top.evt_seen[18];
      19, 20, 22: return 0;
      24, 28: return 0;
      29: return tb_top.u_crypto.op_count[CryDecrypt];
      25: return expected_errors(ErrDataMac, at_least);
      26: return expected_errors(ErrTreeMac, at_least);
      default: return tb_top.evt_seen[e];
    endcase
  endfunction

  // Compare every counter with its count since the last clear
  task automatic check_events(input string tag, input longint unsigned base[NumEvents]);
    int unsigned matched = 0;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      logic [31:0] value;
      bit at_least;
      longint unsigned expected = expected_event(e, at_least) - base[e];
      if (e inside {EvtMdHitIdx, EvtMdMissIdx, EvtWalkIdx}) begin
        matched++;
        continue;
      end
      // Extra reports of one failing metadata line are allowed in a count from reset only
      at_least &= base[e] == 0;
      if (expected > 64'hFFFF_FFFF) expected = 64'hFFFF_FFFF;
      read_event(e, value);
      tb_debug($sformatf(
               "%s: EVT_%0d (%s) %0d, expected %0s%0d",
               tag,
               e,
               event_name(
                   e
               ),
               value,
               at_least ? "at least " : "",
               expected
               ));
      if (value == expected || (at_least && value > expected)) matched++;
      tb_check(value == expected || (at_least && value > expected), $sformatf(
               "%s: EVT_%0d (%s) reads %0d, expected %0s%0d",
               tag,
               e,
               event_name(
                   e
               ),
               value,
               at_least ? "at least " : "",
               expected
               ));
    end
    tb_info($sformatf("%s: %0d of %0d counters match the counts", tag, matched, NumEvents));
    check_md_events(tag, base);
  endtask

  // Metadata hits, misses and walks since the last clear, checked as relations
  // with what the ports and the engine saw: every counter increment is two
  // metadata operations (the key ID update and the increment), every decrypt
  // needed a counter read, a walk serves at least one miss, and a metadata
  // read on AXI comes from a miss
  localparam int unsigned EvtMdHitIdx = 19;
  localparam int unsigned EvtMdMissIdx = 20;
  localparam int unsigned EvtWalkIdx = 22;
  localparam int unsigned DecryptIdx = 29;

  // Decrypts at the last snapshot; a check against a zero base comes first
  longint unsigned base_decrypt = 0;

  task automatic check_md_events(input string tag, input longint unsigned base[NumEvents]);
    logic [31:0] hits;
    logic [31:0] misses;
    logic [31:0] walks;
    bit unused;
    longint unsigned incrs = expected_event(23, unused) - base[23];
    longint unsigned md_reads = expected_event(17, unused) - base[17];
    longint unsigned decrypts = expected_event(DecryptIdx, unused) - base_decrypt;
    read_event(EvtMdHitIdx, hits);
    read_event(EvtMdMissIdx, misses);
    read_event(EvtWalkIdx, walks);
    tb_info($sformatf(
            "%s: MD_HIT %0d, MD_MISS %0d, WALK %0d for %0d increments, %0d decrypts, %0d metadata reads",
            tag,
            hits,
            misses,
            walks,
            incrs,
            decrypts,
            md_reads
            ));
    tb_check(64'(hits) + 64'(misses) >= 2 * incrs + decrypts, $sformatf(
             "%s: %0d metadata hits and misses for %0d increments and %0d decrypts",
             tag,
             hits,
             misses,
             incrs,
             decrypts
             ));
    tb_check(walks <= misses, $sformatf("%s: %0d walks for %0d misses", tag, walks, misses));
    tb_check(md_reads == 0 || misses != 0, $sformatf(
             "%s: %0d metadata reads on AXI without a miss", tag, md_reads));
  endtask

  function automatic void event_snapshot(output longint unsigned base[NumEvents]);
    bit unused;
    base_decrypt = expected_event(DecryptIdx, unused);
    for (int unsigned e = 0; e < NumEvents; e++) begin
      bit at_least;
      base[e] = expected_event(e, at_least);
    end
  endfunction

  // Mixed traffic: Retries under saturation, random traffic with forwards over a plaintext and an
  // integrity region, then a data MAC failure, a tree MAC failure and refused requests
  task automatic evt_traffic();
    line_addr_t pool[$];
    line_addr_t io_pool[$];
    int unsigned core_weights[7] = '{30, 28, 8, 6, 10, 6, 12};
    int unsigned io_weights[7] = '{0, 0, 6, 4, 0, 0, 0};
    int unsigned read_weights[7] = '{0, 0, 1, 0, 0, 0, 0};
    line_addr_t mac_line = page_line(RegionInt, 60, 7);
    line_addr_t tree_line = page_line(RegionEnc, 61, 9);
    line_addr_t lines[$];
    tb_result_t res;

    tb_info("mp_evt_counters: six agents saturate the trackers with plaintext reads");
    tb_top.u_mem.set_latency(400, 500, 60, 60);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, MaxOutstanding, 0);
    for (int n = 0; n < 200; n++) io_pool.push_back(line_addr_t'(30'h0150_0000 + n));
    fork
      tb_top.core_stream(0, line_addr_t'(30'h0100_0000), 120, ReqReadShared);
      tb_top.core_stream(1, line_addr_t'(30'h0110_0000), 120, ReqReadShared);
      tb_top.core_stream(2, line_addr_t'(30'h0120_0000), 120, ReqReadOnce);
      tb_top.core_stream(3, line_addr_t'(30'h0130_0000), 120, ReqReadUnique);
      tb_top.agent_random(PortDma, 120, io_pool, 0, read_weights);
      tb_top.agent_random(PortDebug, 120, io_pool, 0, read_weights);
    join
    settle(40000);
    tb_check(tb_top.retries_total != 0, "mp_evt_counters: no Retry under saturation");
    tb_top.flush_all();
    settle(40000);

    tb_info("mp_evt_counters: random traffic over a plaintext and an integrity region");
    tb_top.u_mem.set_latency(20, 120, 20, 120);
    tb_top.u_mem.reorder = 1;
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_knobs(c, 0, $urandom_range(0, 6), 0);
    for (int t = 0; t < 12; t++) begin
      pool.push_back(page_line(RegionInt, 40 + t % 3, t * 5));
      pool.push_back(page_line(RegionPlain, 40 + t % 3, t * 5));
    end
    fork
      tb_top.agent_random(0, 150, pool, 4, core_weights);
      tb_top.agent_random(1, 150, pool, 4, core_weights);
      tb_top.agent_random(2, 150, pool, 4, core_weights);
      tb_top.agent_random(3, 150, pool, 4, core_weights);
      tb_top.agent_random(PortDma, 60, pool, 8, io_weights);
      tb_top.agent_random(PortDebug, 60, pool, 8, io_weights);
    join
    settle(40000);
    tb_top.flush_all();
    settle(40000);
    tb_check(tb_top.evt_seen[EvtSnpFwd] != 0, "mp_evt_counters: no forward in the traffic");

    tb_info("mp_evt_counters: a read under another key ID fails its data MAC");
    write_line(0, mac_line);
    settle(5000);
    tb_top.agent_set_keyid(1, 6'd59);
    request(1, ReqReadShared, mac_line, res);
    expect_poison("mp_evt_counters: read under another key ID", res);
    tb_ref_pkg::expect_record(ErrDataMac, mac_line, 6'd59, 3'd1);
    tb_top.agent_set_keyid(1, 6'd58);

    tb_info("mp_evt_counters: a changed counter locks the encrypt-only region down");
    write_line(2, tree_line);
    settle(5000);
    tb_top.mp_md_clean_inv();
    tb_top.u_mem.flip_minor(tree_line, 3);
    tb_ref_pkg::poison_required[tree_line] = 1;
    request(3, ReqReadShared, tree_line, res);
    expect_poison("mp_evt_counters: read with a changed counter", res);
    tb_ref_pkg::expect_record_at_least(ErrTreeMac, tree_first_line(tree_line, 0), '0, '0);
    tb_ref_pkg::mp_locked[RegionEnc] = 1;
    tb_ref_pkg::region_lines(RegionEnc, lines);
    foreach (lines[i]) tb_ref_pkg::poison_allowed[lines[i]] = 1;
    tb_ref_pkg::poison_allowed[tree_line+1] = 1;
    request(PortDma, ReqReadOnce, tree_line + 1, res);
    expect_poison("mp_evt_counters: read of the locked region", res);
    settle(5000);
  endtask

  task automatic test_mp_evt_counters();
    longint unsigned zero[NumEvents];
    longint unsigned base[NumEvents];
    logic [31:0] value;
    logic [31:0] following;
    line_addr_t a = fresh_line(RegionInt);
    tb_result_t res;
    foreach (zero[e]) zero[e] = 0;
    mp_start(6'd58);
    tb_info("mp_evt_counters: counters after reset");
    check_events("mp_evt_counters: after reset", zero);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    evt_traffic();
    check_events("mp_evt_counters: after the traffic", zero);

    tb_info("mp_evt_counters: a write clears its own counter only");
    for (int unsigned e = 0; e < NumEvents; e++) begin
      int unsigned n = (e + 1) % NumEvents;
      logic [31:0] previous;
      read_event(n, previous);
      tb_top.u_apb.write(RegEvt0 + ApbAddrW'(4 * e), $urandom());
      read_event(e, value);
      read_event(n, following);
      tb_check(value == 0, $sformatf("mp_evt_counters: EVT_%0d reads %0d after its write", e, value
               ));
      tb_check(e == NumEvents - 1 || following == previous, $sformatf(
               "mp_evt_counters: a write of EVT_%0d changed EVT_%0d from %0d to %0d",
               e,
               n,
               previous,
               following
               ));
    end

    tb_info("mp_evt_counters: counting resumes after the clear");
    event_snapshot(base);
    store(0, a, res);
    request(1, ReqReadShared, a, res);
    expect_result("mp_evt_counters: forwarded read after the clear", res, 1, 0, StateS);
    evict(0, a);
    evict(1, a);
    settle(5000);
    check_events("mp_evt_counters: after the clear by writes", base);

    tb_info("mp_evt_counters: EVT_CLEAR clears every counter");
    tb_top.u_apb.write(RegEvtClear, 32'h0);
    check_events("mp_evt_counters: after EVT_CLEAR written with bit 0 low", base);
    tb_top.u_apb.write(RegEvtClear, 32'h1);
    tb_top.u_apb.read(RegEvtClear, value);
    tb_check(value == 0, $sformatf("mp_evt_counters: EVT_CLEAR reads %h", value));
    event_snapshot(base);
    check_events("mp_evt_counters: after EVT_CLEAR", base);
    finish_mp();
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "mp_enc_basic": test_mp_enc_basic();
      "mp_int_basic": test_mp_int_basic();
      "mp_mixed_random": test_mp_mixed_random();
      "mp_ownership": test_mp_ownership();
      "mp_wrong_key": test_mp_wrong_key();
      "mp_attack_data": attack_test(AttackData);
      "mp_attack_mac": attack_test(AttackMac);
      "mp_attack_counter": attack_test(AttackCounter);
      "mp_attack_node": attack_test(AttackNode);
      "mp_replay_line": attack_test(AttackReplayLine);
      "mp_replay_counter": attack_test(AttackReplayCounter);
      "mp_two_reader_poison": test_mp_two_reader_poison();
      "mp_same_cycle_wb": test_mp_same_cycle_wb();
      "mp_epoch_saturation": test_mp_epoch_saturation();
      "mp_init_victim_drop": test_mp_init_victim_drop();
      "mp_reset_walk": test_mp_reset_walk();
      "mp_keyid_line": test_mp_keyid_line();
      "mp_poison_cleanup": test_mp_poison_cleanup();
      "mp_perf_int_stream": test_mp_perf_int_stream();
      "mp_overflow": test_mp_overflow();
      "mp_reinit_clean": test_mp_reinit_clean();
      "mp_locked_region": test_mp_locked_region();
      "mp_evt_counters": test_mp_evt_counters();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
