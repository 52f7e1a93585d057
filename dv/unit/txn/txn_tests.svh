// Directed tests of the transaction unit, included in the testbench module

// Lines on distinct sets
localparam line_addr_t LineA = 30'h0001_0101;
localparam line_addr_t LineB = 30'h0002_0202;
localparam line_addr_t LineC = 30'h0003_0303;
localparam line_addr_t LineD = 30'h0004_0404;
localparam line_addr_t LineE = 30'h0005_0505;
localparam line_addr_t LineF = 30'h0006_0606;
localparam line_addr_t LineV = 30'h0007_0707;
localparam line_addr_t LineW = 30'h0008_0808;
localparam line_addr_t LineX = 30'h0009_0909;
localparam line_addr_t LineY = 30'h000a_0a0a;

function automatic keyid_t key_of(port_idx_t port);
  return keyid_t'(port + 8);
endfunction

// Read from memory, with and without invalidations
task automatic test_read_mem();
  trk_alloc_t x;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  mem[LineC] = random_line();

  $display("ReadShared miss: memory, grant E");
  x             = mk_alloc(1, ReqReadShared, LineA, 0, 8'h11, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(0, 8'h11, StateE, 1'b0, mem[LineA]);
  push_alloc(x);

  $display("ReadUnique over two sharers: CompData after the last SnpResp");
  set_line(0, LineB, StateS, mem[LineB]);
  set_line(2, LineB, StateS, mem[LineB]);
  knob[2].delay = 120;
  x             = mk_alloc(2, ReqReadUnique, LineB, 1, 8'h21, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  x.snp_targets = 4'b0101;
  x.snp_op      = SnpInvalidate;
  expect_cd(1, 8'h21, StateE, 1'b0, mem[LineB]);
  push_alloc(x);

  $display("ReadOnce from the DMA port: CompData I, no CompAck");
  x          = mk_alloc(3, ReqReadOnce, LineC, 4, 8'h31, FlowReadOnce);
  x.mem_read = 1'b1;
  expect_cd(4, 8'h31, StateI, 1'b0, mem[LineC]);
  push_alloc(x);

  drain();
  check(cd_seen[1][8'h21].first_cycle > rsp_cycle[2][0], "CompData before the last SnpResp");
  check(snp_log[0].size() == 1 && snp_log[2].size() == 1, "two invalidations");
  check(snp_log[1].size() == 0 && snp_log[3].size() == 0, "no snoop to other cores");
  check(snp_log[0][0].op == SnpInvalidate && snp_log[0][0].trk == 2 && snp_log[0][0].addr == LineB,
        "snoop fields");
  check(reads_of(LineA) == 1 && reads_of(LineB) == 1 && reads_of(LineC) == 1, "one read each");
  check(writes_of(LineA) + writes_of(LineB) + writes_of(LineC) == 0, "no writes");
  check(release_cycle[1] > cd_seen[0][8'h11].last_cycle + ack_delay, "release after CompAck");
  check(release_cycle[3] != 0, "ReadOnce released");
endtask

// Forward of dirty data, with the latency through the unit
task automatic test_fwd_dirty();
  trk_alloc_t x;
  line_data_t d;
  line_data_t e;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  d          = random_line();
  e          = random_line();

  $display("ReadShared, owner in M: CompData S, dirty data also to memory");
  set_line(0, LineA, StateM, d);
  x             = mk_alloc(5, ReqReadShared, LineA, 1, 8'h51, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(1, 8'h51, StateS, 1'b0, d);
  push_alloc(x);
  drain();
  check_mem(LineA, d, "dirty forward to a sharer");
  check(writes_of(LineA) == 1 && reads_of(LineA) == 0, "one write, no read");
  check(cache[0][LineA].state == StateS, "owner ends in S");
  check(snp_cycle[0][0] == alloc_cycle[5], "snoop leaves in the allocation cycle");
  check(cd_seen[1][8'h51].first_cycle == snp_data_in_cycle[0][0] + 2,
        "first CompData beat leaves two cycles after its SnpData beat arrives");
  check(cd_seen[1][8'h51].last_cycle == cd_seen[1][8'h51].first_cycle + 1, "beats back to back");
  $display("Forward through the unit: allocation to snoop %0d cycles, SnpData to CompData %0d",
           snp_cycle[0][0] - alloc_cycle[5],
           cd_seen[1][8'h51].first_cycle - snp_data_in_cycle[0][0]);

  $display("ReadUnique, owner in M: CompData M, no memory write");
  set_line(3, LineB, StateM, e);
  knob[3].data_first = 1'b0;
  x                  = mk_alloc(6, ReqReadUnique, LineB, 2, 8'h61, FlowRead);
  x.fwd              = 1'b1;
  x.owner            = 3;
  x.snp_targets      = 4'b1000;
  x.snp_op           = SnpUnique;
  x.grant_state      = StateE;
  expect_cd(2, 8'h61, StateM, 1'b0, e);
  push_alloc(x);
  drain();
  check(writes_of(LineB) == 0 && reads_of(LineB) == 0, "no memory access");
  check(!cache[3].exists(LineB), "owner invalidated");
endtask

// Forward of clean data, and owners that answer without data
task automatic test_fwd_clean();
  trk_alloc_t x;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  mem[LineC] = random_line();
  mem[LineD] = random_line();

  $display("ReadShared, owner in E: CompData S");
  set_line(0, LineA, StateE, mem[LineA]);
  x             = mk_alloc(7, ReqReadShared, LineA, 1, 8'h71, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(1, 8'h71, StateS, 1'b0, mem[LineA]);
  push_alloc(x);

  $display("ReadUnique, owner in E, SnpResp first: CompData E");
  set_line(2, LineB, StateE, mem[LineB]);
  knob[2].data_first = 1'b0;
  x                  = mk_alloc(8, ReqReadUnique, LineB, 3, 8'h81, FlowRead);
  x.fwd              = 1'b1;
  x.owner            = 2;
  x.snp_targets      = 4'b0100;
  x.snp_op           = SnpUnique;
  x.grant_state      = StateE;
  expect_cd(3, 8'h81, StateE, 1'b0, mem[LineB]);
  push_alloc(x);

  $display("ReadShared, owner lost the line: memory, grant S");
  x             = mk_alloc(9, ReqReadShared, LineC, 0, 8'h91, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 1;
  x.snp_targets = 4'b0010;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(0, 8'h91, StateS, 1'b0, mem[LineC]);
  push_alloc(x);

  $display("ReadUnique, owner lost the line: memory, grant E");
  x             = mk_alloc(10, ReqReadUnique, LineD, 2, 8'ha1, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 3;
  x.snp_targets = 4'b1000;
  x.snp_op      = SnpUnique;
  x.grant_state = StateE;
  expect_cd(2, 8'ha1, StateE, 1'b0, mem[LineD]);
  push_alloc(x);

  drain();
  check(writes_of(LineA) + writes_of(LineB) == 0, "no memory write for clean data");
  check(reads_of(LineA) + reads_of(LineB) == 0, "no memory read with data forwarded");
  check(reads_of(LineC) == 1 && reads_of(LineD) == 1, "memory read without owner data");
endtask

// Forward to a requester whose output is stalled
task automatic test_fwd_stall();
  trk_alloc_t x;
  line_data_t d;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  d          = random_line();

  $display("ReadShared, dirty, requester output blocked");
  set_line(0, LineA, StateM, d);
  hdat_block[1] = 1'b1;
  x             = mk_alloc(11, ReqReadShared, LineA, 1, 8'hb1, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(1, 8'hb1, StateS, 1'b0, d);
  push_alloc(x);
  while (snp_data_in_cycle[0].size() == 0) @(posedge clk);
  wait_cycles(30);
  check(!cd_seen[1].exists(8'hb1), "CompData sent while blocked");
  hdat_block[1] = 1'b0;

  $display("ReadUnique, clean, requester output ready 30 percent of cycles");
  set_line(2, LineB, StateE, mem[LineB]);
  hdat_ready_pct[3] = 30;
  x                 = mk_alloc(12, ReqReadUnique, LineB, 3, 8'hc1, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 2;
  x.snp_targets     = 4'b0100;
  x.snp_op          = SnpUnique;
  x.grant_state     = StateE;
  expect_cd(3, 8'hc1, StateE, 1'b0, mem[LineB]);
  push_alloc(x);
  drain();
  check_mem(LineA, d, "dirty copy written while the requester waited");
  check(writes_of(LineA) == 1 && writes_of(LineB) == 0, "writes");
endtask

// ReadOnce with a forward: the holder keeps its line
task automatic test_readonce_fwd();
  trk_alloc_t x;
  line_data_t d;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  d          = random_line();

  $display("ReadOnce, holder in M: CompData I, holder keeps M, no write");
  set_line(1, LineA, StateM, d);
  x             = mk_alloc(13, ReqReadOnce, LineA, 4, 8'hd1, FlowReadOnce);
  x.fwd         = 1'b1;
  x.owner       = 1;
  x.snp_targets = 4'b0010;
  x.snp_op      = SnpOnce;
  expect_cd(4, 8'hd1, StateI, 1'b0, d);
  push_alloc(x);

  $display("ReadOnce from the debug port, holder in E");
  set_line(2, LineB, StateE, mem[LineB]);
  x             = mk_alloc(14, ReqReadOnce, LineB, 5, 8'he1, FlowReadOnce);
  x.fwd         = 1'b1;
  x.owner       = 2;
  x.snp_targets = 4'b0100;
  x.snp_op      = SnpOnce;
  expect_cd(5, 8'he1, StateI, 1'b0, mem[LineB]);
  push_alloc(x);

  drain();
  check(cache[1][LineA].state == StateM && cache[2][LineB].state == StateE, "holders keep state");
  check(writes_of(LineA) + writes_of(LineB) + reads_of(LineA) + reads_of(LineB) == 0,
        "no memory access");
endtask

// One WriteUnique: expected memory from the reference merge
task automatic write_unique(trk_idx_t t, line_addr_t addr, port_idx_t port, txn_id_t txn,
                            byte_mask_t mask, int holder, cache_state_e holder_state,
                            core_mask_t sharers, output line_data_t expected,
                            input bit poisoned = 1'b0);
  trk_alloc_t x;
  line_data_t w;
  line_data_t base;
  w = random_line();
  if (!mem.exists(addr)) mem[addr] = random_line();
  base = mem[addr];
  x = mk_alloc(t, ReqWriteUnique, addr, port, txn, FlowWriteUnique);
  x.req.mask = mask;
  x.mem_read = !(&mask);
  x.poison = poisoned;
  if (holder >= 0) begin
    line_data_t d;
    d = (holder_state == StateM) ? random_line() : mem[addr];
    set_line(holder, addr, holder_state, d);
    if (holder_state == StateM) base = d;
    x.snp_targets = core_mask_t'(1) << holder;
    x.snp_op      = SnpCleanInvalid;
  end else if (sharers != '0) begin
    for (int c = 0; c < NumCores; c++) if (sharers[c]) set_line(c, addr, StateS, mem[addr]);
    x.snp_targets = sharers;
    x.snp_op      = SnpInvalidate;
  end
  expected = merge_line(mask, w, base);
  expect_wgo(port, txn, w, 1'b1);
  expect_comp(port, txn, StateI, 1'b0);
  push_alloc(x);
endtask

task automatic test_write_unique();
  line_data_t exp_a;
  line_data_t exp_b;
  line_data_t exp_c;
  line_data_t exp_d;
  line_data_t exp_e;
  line_data_t exp_f;
  line_data_t exp_g;
  line_data_t exp_h;
  line_data_t exp_i;
  line_data_t exp_j;

  $display("WriteUnique: partial over memory, full over memory");
  write_unique(20, LineA, 4, 8'h01, random_mask(), -1, StateI, '0, exp_a);
  write_unique(21, LineB, 4, 8'h02, '1, -1, StateI, '0, exp_b);
  $display("WriteUnique: partial and full over dirty data");
  write_unique(22, LineC, 5, 8'h03, random_mask(), 2, StateM, '0, exp_c);
  write_unique(23, LineD, 0, 8'h04, '1, 3, StateM, '0, exp_d);
  $display("WriteUnique: partial over a clean holder, partial over sharers");
  write_unique(24, LineE, 1, 8'h05, random_mask(), 0, StateE, '0, exp_e);
  write_unique(25, LineF, 4, 8'h06, random_mask(), -1, StateI, 4'b1010, exp_f);
  drain();

  $display("WriteUnique: base data before the write data");
  hrsp_block[5] = 1'b1;
  write_unique(26, LineV, 5, 8'h07, random_mask(), 1, StateM, '0, exp_g);
  write_unique(27, LineX, 5, 8'h08, random_mask(), -1, StateI, '0, exp_h);
  wait_cycles(100);
  hrsp_block[5] = 1'b0;
  drain();

  $display("WriteUnique: full mask over a slow sharer, Comp after its SnpResp");
  knob[0].delay = 90;
  write_unique(29, LineY, 4, 8'h0a, '1, -1, StateI, 4'b0001, exp_j);
  drain();
  knob[0].delay = 3;
  check(comp_cycle[4][8'h0a] > rsp_cycle[0][$], "Comp after the invalidation");
  check_mem(LineY, exp_j, "full mask over a sharer");

  $display("WriteUnique: dirty data after the write data");
  knob[3].delay = 40;
  write_unique(28, LineW, 4, 8'h09, random_mask(), 3, StateM, '0, exp_i);
  drain();

  check_mem(LineA, exp_a, "partial over memory");
  check_mem(LineB, exp_b, "full over memory");
  check_mem(LineC, exp_c, "partial over dirty data");
  check_mem(LineD, exp_d, "full over dirty data");
  check_mem(LineE, exp_e, "partial over a clean holder");
  check_mem(LineF, exp_f, "partial over sharers");
  check_mem(LineV, exp_g, "dirty base data first");
  check_mem(LineX, exp_h, "memory base data first");
  check_mem(LineW, exp_i, "dirty base data last");
  check(reads_of(LineA) == 1 && reads_of(LineB) == 0, "memory read only for a partial mask");
  check(reads_of(LineC) == 0 && reads_of(LineD) == 0 && reads_of(LineV) == 0,
        "no memory read over dirty data");
  check(reads_of(LineE) == 1 && reads_of(LineF) == 1, "memory read without dirty data");
  check(writes_of(LineA) == 1 && writes_of(LineC) == 1 && writes_of(LineF) == 1, "one write each");
  check(comp_cycle[4][8'h01] > mwr_done_cycle[LineA], "Comp after the write completed");
  check(comp_cycle[5][8'h03] > mwr_done_cycle[LineC], "Comp after the write completed");
  check(!cache[2].exists(LineC) && !cache[3].exists(LineB) && !cache[1].exists(LineF),
        "holders invalidated");
endtask

// A partial WriteUnique to a poisoned line reads memory with the poisoned
// flag, so that memory protection does not check the data, and merges over
// it without err. The same writes to lines that are not poisoned read without
// the flag.
task automatic test_wu_poison_read();
  line_data_t exp_a;
  line_data_t exp_b;
  line_data_t exp_c;
  line_data_t exp_d;
  line_data_t exp_e;
  line_data_t exp_f;

  $display("Partial WriteUnique over memory, poisoned and not");
  write_unique(20, LineA, 4, 8'h01, random_mask(), -1, StateI, '0, exp_a, 1'b1);
  write_unique(21, LineB, 5, 8'h02, random_mask(), -1, StateI, '0, exp_b, 1'b0);
  $display("Partial WriteUnique over a clean holder, poisoned and not");
  write_unique(22, LineC, 4, 8'h03, random_mask(), 0, StateE, '0, exp_c, 1'b1);
  write_unique(23, LineD, 5, 8'h04, random_mask(), 1, StateE, '0, exp_d, 1'b0);
  $display("Partial WriteUnique over sharers, poisoned and not");
  write_unique(24, LineE, 4, 8'h05, random_mask(), -1, StateI, 4'b0110, exp_e, 1'b1);
  write_unique(25, LineF, 5, 8'h06, random_mask(), -1, StateI, 4'b1001, exp_f, 1'b0);
  drain();

  check_mem(LineA, exp_a, "poisoned partial over memory");
  check_mem(LineB, exp_b, "partial over memory");
  check_mem(LineC, exp_c, "poisoned partial over a clean holder");
  check_mem(LineD, exp_d, "partial over a clean holder");
  check_mem(LineE, exp_e, "poisoned partial over sharers");
  check_mem(LineF, exp_f, "partial over sharers");
  check(reads_of(LineA) == 1 && reads_of(LineC) == 1 && reads_of(LineE) == 1,
        "one memory read for each poisoned partial write");
  check(reads_of(LineB) == 1 && reads_of(LineD) == 1 && reads_of(LineF) == 1,
        "one memory read for each partial write");
  check(poisoned_reads_of(LineA) == 1 && poisoned_reads_of(LineC) == 1 && poisoned_reads_of(LineE
        ) == 1, "a poisoned line read without the poisoned flag");
  check(poisoned_reads_of(LineB) == 0 && poisoned_reads_of(LineD) == 0 && poisoned_reads_of(LineF
        ) == 0, "a line read with the poisoned flag that is not poisoned");
endtask

// WriteBack, lost WriteBack, Evict and the one-message flows
task automatic test_writeback();
  trk_alloc_t x;
  line_data_t w;
  line_data_t old;
  w          = random_line();
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  old        = mem[LineB];

  $display("WriteBack with valid data");
  x = mk_alloc(30, ReqWriteBack, LineA, 1, 8'h31, FlowWriteBack);
  expect_wgo(1, 8'h31, w, 1'b1);
  push_alloc(x);

  $display("WriteBack whose data is flagged invalid");
  x = mk_alloc(31, ReqWriteBack, LineB, 2, 8'h32, FlowWriteBack);
  expect_wgo(2, 8'h32, random_line(), 1'b0);
  expect_lost_data_mark(31, LineB, x.owner_before);
  push_alloc(x);

  $display("Lost WriteBack, Evict, error Comp, poisoned data, CleanUnique");
  x = mk_alloc(32, ReqWriteBack, LineC, 0, 8'h33, FlowWriteBackLost);
  expect_comp(0, 8'h33, StateI, 1'b0);
  push_alloc(x);
  x = mk_alloc(33, ReqEvict, LineD, 3, 8'h34, FlowEvict);
  expect_comp(3, 8'h34, StateI, 1'b0);
  push_alloc(x);
  x     = mk_alloc(34, ReqReadShared, LineE, 4, 8'h35, FlowErrorComp);
  x.err = 1'b1;
  expect_comp(4, 8'h35, StateI, 1'b1);
  push_alloc(x);
  x     = mk_alloc(35, ReqCleanUnique, LineF, 0, 8'h36, FlowErrorComp);
  x.err = 1'b1;
  expect_comp(0, 8'h36, StateI, 1'b1);
  push_alloc(x);
  x        = mk_alloc(36, ReqReadShared, LineV, 3, 8'h37, FlowPoisonData);
  x.poison = 1'b1;
  expect_cd(3, 8'h37, StateI, 1'b1, '0);
  push_alloc(x);
  set_line(2, LineW, StateS, '0);
  x             = mk_alloc(37, ReqCleanUnique, LineW, 1, 8'h38, FlowCleanUnique);
  x.snp_targets = 4'b0100;
  x.grant_state = StateE;
  expect_comp(1, 8'h38, StateE, 1'b0);
  push_alloc(x);

  drain();
  check_mem(LineA, w, "WriteBack data");
  check_mem(LineB, old, "invalid WriteBack data dropped");
  check(writes_of(LineA) == 1 && writes_of(LineB) == 0, "writes");
  check(comp_cycle[1][8'h38] > rsp_cycle[2][0], "CleanUnique Comp after the SnpResp");
  for (int t = 30; t <= 37; t++) check(release_cycle[t] != 0, $sformatf("tracker %0d released", t));
endtask

// Victim back-invalidation
task automatic test_victim();
  trk_alloc_t x;
  line_data_t d;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  mem[LineC] = random_line();
  mem[LineV] = random_line();
  mem[LineW] = random_line();
  d          = random_line();

  $display("Caching miss with a dirty victim");
  set_line(3, LineV, StateM, d);
  x                  = mk_alloc(10, ReqReadShared, LineA, 0, 8'h41, FlowRead);
  x.mem_read         = 1'b1;
  x.grant_state      = StateE;
  x.victim.valid     = 1'b1;
  x.victim.trk       = 60;
  x.victim.addr      = LineV;
  x.victim.holders   = 4'b1000;
  x.victim.is_unique = 1'b1;
  x.victim.owner     = 6'd5;
  expect_cd(0, 8'h41, StateE, 1'b0, mem[LineA]);
  push_alloc(x);
  drain();
  check_mem(LineV, d, "victim dirty data");
  check(writes_of(LineV) == 1, "victim written once");
  check(
      snp_log[3].size() == 1 && snp_log[3][0].op == SnpCleanInvalid &&
        snp_log[3][0].trk == 60 && snp_log[3][0].addr == LineV,
      "victim snoop");
  check(snp_cycle[3][0] == alloc_cycle[10], "victim snoop in the allocation cycle");

  $display("Clean shared victim, and a victim snoop to the requester's snooped core");
  set_line(0, LineW, StateS, mem[LineW]);
  set_line(1, LineW, StateS, mem[LineW]);
  set_line(1, LineB, StateS, mem[LineB]);
  x                  = mk_alloc(11, ReqReadUnique, LineB, 2, 8'h42, FlowRead);
  x.mem_read         = 1'b1;
  x.grant_state      = StateE;
  x.snp_targets      = 4'b0010;
  x.snp_op           = SnpInvalidate;
  x.victim.valid     = 1'b1;
  x.victim.trk       = 61;
  x.victim.addr      = LineW;
  x.victim.holders   = 4'b0011;
  x.victim.is_unique = 1'b0;
  expect_cd(2, 8'h42, StateE, 1'b0, mem[LineB]);
  push_alloc(x);
  drain();
  check(writes_of(LineW) == 0, "clean victim not written");
  check(snp_log[1].size() == 2, "both snoops reach core 1");
  check(!cache[0].exists(LineW) && !cache[1].exists(LineW), "victim holders invalidated");
  check(release_cycle[61] != 0 && release_cycle[60] != 0, "victims released");
endtask

// Three trackers on one line
task automatic test_waitlist();
  trk_alloc_t x;
  mem[LineA] = random_line();
  ack_delay  = 25;

  $display("Active tracker with two waiters");
  x             = mk_alloc(1, ReqReadUnique, LineA, 0, 8'h01, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  x.way         = 4'd7;
  expect_cd(0, 8'h01, StateE, 1'b0, mem[LineA]);
  push_alloc(x);
  x          = mk_alloc(2, ReqReadShared, LineA, 1, 8'h02, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 1;
  push_alloc(x);
  x          = mk_alloc(3, ReqReadShared, LineA, 2, 8'h03, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 1;
  push_alloc(x);

  $display("Head waiter takes over, re-enters and runs");
  wait_woken(2);
  check(handover_seen[1] && handover_to[1] == 2, "hand-over to the first waiter");
  x             = mk_alloc(2, ReqReadShared, LineA, 1, 8'h02, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateS;
  x.way         = 4'd7;
  expect_cd(1, 8'h02, StateS, 1'b0, mem[LineA]);
  push_alloc(x);

  wait_woken(3);
  check(handover_seen[2] && handover_to[2] == 3, "hand-over to the second waiter");
  x             = mk_alloc(3, ReqReadShared, LineA, 2, 8'h03, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateS;
  x.way         = 4'd9;
  expect_cd(2, 8'h03, StateS, 1'b0, mem[LineA]);
  push_alloc(x);
  drain();
  check(release_cycle[1] < release_cycle[2] && release_cycle[2] < release_cycle[3],
        "trackers retire in order");
  check(!handover_seen[3], "no hand-over from the last tracker");
endtask

// Append behind the new owner in the cycle of the hand-over
task automatic test_same_cycle_append();
  trk_alloc_t x;
  mem[LineA] = random_line();
  ack_delay  = 20;

  $display("Append to a list of one in the hand-over cycle");
  x             = mk_alloc(1, ReqReadUnique, LineA, 0, 8'h01, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(0, 8'h01, StateE, 1'b0, mem[LineA]);
  push_alloc(x);
  x          = mk_alloc(2, ReqReadShared, LineA, 1, 8'h02, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 1;
  push_alloc(x);
  x          = mk_alloc(4, ReqReadShared, LineA, 2, 8'h04, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 2;
  push_alloc_on_handover(x, 2);

  wait_woken(2);
  x             = mk_alloc(2, ReqReadShared, LineA, 1, 8'h02, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateS;
  expect_cd(1, 8'h02, StateS, 1'b0, mem[LineA]);
  push_alloc(x);
  wait_woken(4);
  check(handover_to[2] == 4, "appended tracker follows the new owner");
  x             = mk_alloc(4, ReqReadShared, LineA, 2, 8'h04, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateS;
  expect_cd(2, 8'h04, StateS, 1'b0, mem[LineA]);
  push_alloc(x);
  drain();

  $display("Append to a list of two in the hand-over cycle");
  handover_seen = '0;
  x             = mk_alloc(5, ReqReadUnique, LineB, 0, 8'h05, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  if (!mem.exists(LineB)) mem[LineB] = random_line();
  expect_cd(0, 8'h05, StateE, 1'b0, mem[LineB]);
  push_alloc(x);
  for (int t = 6; t <= 7; t++) begin
    x = mk_alloc(trk_idx_t'(t), ReqEvict, LineB, port_idx_t'(t - 5), txn_id_t'(t), FlowEvict);
    x.kind = AllocWait;
    x.line_trk = 5;
    push_alloc(x);
  end
  x          = mk_alloc(8, ReqEvict, LineB, 3, 8'h08, FlowEvict);
  x.kind     = AllocWait;
  x.line_trk = 6;
  push_alloc_on_handover(x, 6);
  for (int t = 6; t <= 8; t++) begin
    wait_woken(trk_idx_t'(t));
    x = mk_alloc(trk_idx_t'(t), ReqEvict, LineB, port_idx_t'(t == 8 ? 3 : t - 5), txn_id_t'(t),
                 FlowEvict);
    expect_comp(port_idx_t'(t == 8 ? 3 : t - 5), txn_id_t'(t), StateI, 1'b0);
    push_alloc(x);
  end
  drain();
  check(handover_to[5] == 6 && handover_to[6] == 7 && handover_to[7] == 8, "list order 5, 6, 7, 8");
endtask

// Park until a retirement, then wake
task automatic test_park_wake();
  trk_alloc_t x;
  mem[LineA] = random_line();

  $display("Parked tracker waits for a retirement");
  x      = mk_alloc(5, ReqReadShared, LineA, 0, 8'h05, FlowRead);
  x.kind = AllocPark;
  push_alloc(x);
  wait_cycles(60);
  check(woken_q.size() == 0, "parked tracker woken without a retirement");
  x = mk_alloc(6, ReqEvict, LineB, 1, 8'h06, FlowEvict);
  expect_comp(1, 8'h06, StateI, 1'b0);
  push_alloc(x);
  wait_woken(5);
  check(release_cycle[6] != 0, "woken after the retirement");
  x             = mk_alloc(5, ReqReadShared, LineA, 0, 8'h05, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(0, 8'h05, StateE, 1'b0, mem[LineA]);
  push_alloc(x);
  drain();

  $display("Park in the cycle of a retirement wakes at once");
  x = mk_alloc(9, ReqEvict, LineC, 2, 8'h09, FlowEvict);
  expect_comp(2, 8'h09, StateI, 1'b0);
  push_alloc(x);
  x      = mk_alloc(7, ReqReadShared, LineD, 3, 8'h07, FlowRead);
  x.kind = AllocPark;
  push_alloc_on_retire(x);
  wait_woken(7);
  x             = mk_alloc(7, ReqReadShared, LineD, 3, 8'h07, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  if (!mem.exists(LineD)) mem[LineD] = random_line();
  expect_cd(3, 8'h07, StateE, 1'b0, mem[LineD]);
  push_alloc(x);
  drain();
endtask

// Snoop timeouts, repairs and late answers
task automatic test_snoop_timeout();
  trk_alloc_t x;
  line_data_t d;
  trk_gen_t   old_gen;
  snp_timeout = 40;
  mem[LineA]  = random_line();
  mem[LineB]  = random_line();
  mem[LineV]  = random_line();
  d           = random_line();

  $display("Owner never answers: poisoned CompData, record, repair");
  set_line(0, LineA, StateM, d);
  knob[0].drop_resp = 1'b1;
  knob[0].drop_data = 1'b1;
  x                 = mk_alloc(12, ReqReadShared, LineA, 1, 8'h12, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 0;
  x.snp_targets     = 4'b0001;
  x.snp_op          = SnpShared;
  x.grant_state     = StateS;
  x.way             = 4'd3;
  x.holders_before  = 4'b0001;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd3;
  expect_cd(1, 8'h12, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(1), 1);
  exp_rep.push_back('{trk: 12, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd3,
                        presence: 4'b0001,
                        is_unique: 1'b1,
                        owner: 6'd3
                    }
                    });
  push_alloc(x);
  drain();
  check(cd_seen[1][8'h12].first_cycle >= alloc_cycle[12] + 40, "poison only after the timeout");
  old_gen = last_gen[12];

  $display("The timed-out tracker returns to the pool, its late dirty answer marks the line");
  check(release_cycle[12] != 0, "tracker 12 kept out of the pool after its transaction");
  begin
    arsp_msg_t r;
    adat_msg_t h;
    r       = '0;
    r.op    = ArspSnpResp;
    r.trk   = 12;
    r.gen   = old_gen;
    r.state = StateS;
    r.fwd   = 1'b1;
    r.dirty = 1'b1;
    exp_mark.push_back(LineA);
    arsp_q[0].push_back('{due: cycle + 2, msg: r});
    wait_cycles(20);
    h       = '0;
    h.op    = AdatSnpData;
    h.trk   = 12;
    h.gen   = old_gen;
    h.state = StateS;
    h.dirty = 1'b1;
    queue_line(0, cycle + 1, h, d);
  end
  drain();
  check(writes_of(LineA) == 0, "late dirty data not written");

  $display("Late answer with the old generation is dropped");
  knob[0].drop_resp = 1'b0;
  knob[0].drop_data = 1'b0;
  knob[0].delay     = 30;
  set_line(0, LineB, StateE, mem[LineB]);
  x             = mk_alloc(12, ReqReadShared, LineB, 3, 8'h13, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(3, 8'h13, StateS, 1'b0, mem[LineB]);
  push_alloc(x);
  while (snp_log[0].size() < 2) @(posedge clk);
  check(last_gen[12] != old_gen, "new generation");
  begin
    arsp_msg_t r;
    adat_msg_t h;
    r       = '0;
    r.op    = ArspSnpResp;
    r.trk   = 12;
    r.gen   = old_gen;
    r.state = StateS;
    r.fwd   = 1'b1;
    r.dirty = 1'b1;
    arsp_q[0].push_back('{due: cycle + 2, msg: r});
    h       = '0;
    h.op    = AdatSnpData;
    h.trk   = 12;
    h.gen   = old_gen;
    h.state = StateS;
    h.dirty = 1'b1;
    queue_line(0, cycle + 1, h, d);
  end
  drain();
  check(writes_of(LineB) == 0, "stale dirty data not written");
  check(cd_seen[3][8'h13].first_cycle >= snp_cycle[0][1] + 30,
        "CompData waited for the real answer");
  knob[0].delay = 3;

  $display("CleanUnique whose sharer never answers: Comp with err");
  knob[2].delay     = 3;
  knob[2].drop_resp = 1'b1;
  set_line(2, LineC, StateS, '0);
  x                = mk_alloc(13, ReqCleanUnique, LineC, 0, 8'h14, FlowCleanUnique);
  x.snp_targets    = 4'b0100;
  x.grant_state    = StateE;
  x.way            = 4'd4;
  x.holders_before = 4'b0101;
  x.unique_before  = 1'b0;
  x.owner_before   = 6'd9;
  expect_comp(0, 8'h14, StateI, 1'b1);
  expect_err(ErrSnpTimeout, LineC, key_of(0), 0);
  exp_rep.push_back('{trk: 13, addr: LineC,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd4,
                        presence: 4'b0100,
                        is_unique: 1'b0,
                        owner: 6'd9
                    }
                    });
  push_alloc(x);
  drain();
  knob[2].drop_resp = 1'b0;

  $display("Forwarded data arrives, SnpResp never does: data kept, record only");
  set_line(1, LineD, StateM, d);
  knob[1].drop_resp = 1'b1;
  x                 = mk_alloc(14, ReqReadUnique, LineD, 2, 8'h15, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 1;
  x.snp_targets     = 4'b0010;
  x.snp_op          = SnpUnique;
  x.grant_state     = StateE;
  x.way             = 4'd5;
  x.holders_before  = 4'b0010;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd1;
  expect_cd(2, 8'h15, StateM, 1'b0, d);
  expect_err(ErrSnpTimeout, LineD, key_of(2), 2);
  push_alloc(x);
  drain();
  knob[1].drop_resp = 1'b0;

  $display("Data complete but held for a blocked requester at the timeout: record only");
  set_line(1, LineF, StateM, d);
  knob[1].drop_resp = 1'b1;
  hdat_block[0]     = 1'b1;
  x                 = mk_alloc(16, ReqReadShared, LineF, 0, 8'h17, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 1;
  x.snp_targets     = 4'b0010;
  x.snp_op          = SnpShared;
  x.grant_state     = StateS;
  x.way             = 4'd6;
  x.holders_before  = 4'b0010;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd1;
  expect_cd(0, 8'h17, StateS, 1'b0, d);
  expect_err(ErrSnpTimeout, LineF, key_of(0), 0);
  push_alloc(x);
  wait_cycles(70);
  hdat_block[0] = 1'b0;
  drain();
  knob[1].drop_resp = 1'b0;
  check_mem(LineF, d, "dirty data of a timed-out forward written");

  $display("ReadOnce whose owner answers but its data is lost: poison, owner kept Unique");
  set_line(1, LineW, StateM, d);
  knob[1].drop_data = 1'b1;
  x                 = mk_alloc(17, ReqReadOnce, LineW, 0, 8'h18, FlowReadOnce);
  x.fwd             = 1'b1;
  x.owner           = 1;
  x.snp_targets     = 4'b0010;
  x.snp_op          = SnpOnce;
  x.way             = 4'd7;
  x.holders_before  = 4'b0010;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd4;
  expect_cd(0, 8'h18, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineW, key_of(0), 0);
  exp_rep.push_back('{trk: 17, addr: LineW,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd7,
                        presence: 4'b0010,
                        is_unique: 1'b1,
                        owner: 6'd4
                    }
                    });
  push_alloc(x);
  drain();
  knob[1].drop_data = 1'b0;
  check(cache[1][LineW].state == StateM, "owner keeps its line");

  $display("ReadShared whose owner answers with fwd but its data is lost: owner kept Unique");
  set_line(2, LineX, StateM, d);
  knob[2].drop_data = 1'b1;
  x                 = mk_alloc(18, ReqReadShared, LineX, 3, 8'h19, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 2;
  x.snp_targets     = 4'b0100;
  x.snp_op          = SnpShared;
  x.grant_state     = StateS;
  x.way             = 4'd8;
  x.holders_before  = 4'b0100;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd5;
  expect_cd(3, 8'h19, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineX, key_of(3), 3);
  exp_rep.push_back('{trk: 18, addr: LineX,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd8,
                        presence: 4'b0100,
                        is_unique: 1'b1,
                        owner: 6'd5
                    }
                    });
  push_alloc(x);
  drain();
  knob[2].drop_data = 1'b0;

  $display("Victim whose holder never answers: record and a repair in the table");
  set_line(3, LineV, StateM, d);
  knob[3].drop_resp  = 1'b1;
  knob[3].drop_data  = 1'b1;
  x                  = mk_alloc(15, ReqReadShared, LineE, 0, 8'h16, FlowRead);
  x.mem_read         = 1'b1;
  x.grant_state      = StateE;
  x.victim.valid     = 1'b1;
  x.victim.trk       = 62;
  x.victim.addr      = LineV;
  x.victim.holders   = 4'b1000;
  x.victim.is_unique = 1'b1;
  x.victim.owner     = 6'd7;
  if (!mem.exists(LineE)) mem[LineE] = random_line();
  expect_cd(0, 8'h16, StateE, 1'b0, mem[LineE]);
  expect_err(ErrSnpTimeout, LineV, 6'd7, 3);
  exp_rep.push_back('{trk: 62, addr: LineV,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: '0,
                        presence: 4'b1000,
                        is_unique: 1'b1,
                        owner: 6'd7
                    }
                    });
  push_alloc(x);
  drain();
  check(writes_of(LineV) == 0, "timed-out victim writes nothing");
  check(!tb_cam[62], "timed-out victim still holds its line");
  check(release_cycle[62] != 0, "timed-out victim kept out of the pool");
endtask

// Memory errors
task automatic test_mem_error();
  trk_alloc_t x;
  line_data_t exp_b;
  line_data_t exp_d;
  line_data_t old_b;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  mem[LineC] = random_line();
  mem[LineD] = random_line();
  old_b      = mem[LineB];

  $display("Read error: poisoned CompData, a record and the requester taken out of the entry");
  mem_rd_err[LineA] = 1'b1;
  x                 = mk_alloc(40, ReqReadShared, LineA, 2, 8'h40, FlowRead);
  x.mem_read        = 1'b1;
  x.grant_state     = StateE;
  expect_cd(2, 8'h40, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineA, key_of(2), 2);
  expect_removal(40, LineA, 2);
  push_alloc(x);

  $display("Write error on a WriteUnique: Comp with err, a record and a mark of the line");
  mem_wr_err[LineB] = 1'b1;
  write_unique(41, LineB, 4, 8'h41, random_mask(), -1, StateI, '0, exp_b);
  expect_comp(4, 8'h41, StateI, 1'b1);
  expect_err(ErrMemWrite, LineB, key_of(4), 4);
  exp_rep.push_back('{trk: 41, addr: LineB, info: '0});

  $display("Write error on a WriteBack: record and a mark of the line");
  mem_wr_err[LineC] = 1'b1;
  x                 = mk_alloc(42, ReqWriteBack, LineC, 1, 8'h42, FlowWriteBack);
  expect_wgo(1, 8'h42, random_line(), 1'b1);
  expect_err(ErrMemWrite, LineC, key_of(1), 1);
  exp_rep.push_back('{trk: 42, addr: LineC, info: '0});
  push_alloc(x);

  $display("Read error under a WriteUnique merge: Comp with err, nothing written");
  mem_rd_err[LineD] = 1'b1;
  write_unique(43, LineD, 5, 8'h43, random_mask(), -1, StateI, '0, exp_d);
  expect_comp(5, 8'h43, StateI, 1'b1);
  expect_err(ErrMemRead, LineD, key_of(5), 5);
  drain();
  check_mem(LineB, old_b, "failed write leaves memory");
  check(writes_of(LineD) == 0, "no write after a failed base read");
endtask

// Memory reads whose first AXI answer is an error: the retry's data is used,
// and a second error fails the request
task automatic test_mem_retry();
  trk_alloc_t  x;
  line_data_t  expected;
  line_addr_t  a;
  txn_id_t     txn;
  int unsigned step;
  string       when;
  step = 0;

  // Send the write data before the first answer, between it and the retry, and last
  for (int timing = 0; timing < 3; timing++) begin
    rd_lat_min   = (timing == 0) ? 40 : 4;
    rd_lat_max   = rd_lat_min;
    rd_retry_lat = (timing == 1) ? 40 : 4;
    for (int p = 0; p < NumPorts; p++) wd_delay[p] = (timing == 2) ? 80 : 0;
    when = (timing == 0) ? "first" : (timing == 1) ? "between the answers" : "last";
    for (int fails = 1; fails <= 2; fails++) begin
      for (int sharer = 0; sharer < 2; sharer++) begin
        a               = line_addr_t'(32'h6000 + step * 32'h41);
        txn             = txn_id_t'(8'h80 + step);
        mem[a]          = random_line();
        mem_rd_fails[a] = fails;
        $display("Partial WriteUnique, %0d failed answers, %s, write data %s", fails,
                 sharer != 0 ? "one sharer" : "no holder", when);
        write_unique(trk_idx_t'(20 + step), a, 4, txn, 64'h00ff_00ff_00ff_00ff, -1, StateI,
                     (sharer != 0) ? 4'b0001 : 4'b0000, expected);
        if (fails > 1) begin
          expect_comp(4, txn, StateI, 1'b1);
          expect_err(ErrMemRead, a, key_of(4), 4);
        end
        drain();
        if (fails > 1) begin
          check(writes_of(a) == 0, "write after two failed answers");
        end else begin
          check(writes_of(a) == 1, "one write after a retried read");
          check_mem(a, expected, "merge over the retried read");
        end
        step++;
      end
    end
  end

  // Reads from memory take the retry's data, or poison after two errors
  rd_lat_min   = 4;
  rd_lat_max   = 30;
  rd_retry_lat = 20;
  for (int p = 0; p < NumPorts; p++) wd_delay[p] = 0;
  for (int fails = 1; fails <= 2; fails++) begin
    $display("ReadShared and ReadOnce, %0d failed answers", fails);
    a               = line_addr_t'(32'h6800 + fails);
    txn             = txn_id_t'(8'hc0 + fails);
    mem[a]          = random_line();
    mem_rd_fails[a] = fails;
    x               = mk_alloc(40, ReqReadShared, a, 2, txn, FlowRead);
    x.mem_read      = 1'b1;
    x.grant_state   = StateE;
    if (fails > 1) begin
      expect_cd(2, txn, StateI, 1'b1, '0);
      expect_err(ErrMemRead, a, key_of(2), 2);
      expect_removal(40, a, 2);
    end else begin
      expect_cd(2, txn, StateE, 1'b0, mem[a]);
    end
    push_alloc(x);

    a               = line_addr_t'(32'h6900 + fails);
    txn             = txn_id_t'(8'hd0 + fails);
    mem[a]          = random_line();
    mem_rd_fails[a] = fails;
    x               = mk_alloc(41, ReqReadOnce, a, 5, txn, FlowReadOnce);
    x.mem_read      = 1'b1;
    expect_cd(5, txn, StateI, fails > 1, (fails > 1) ? '0 : mem[a]);
    if (fails > 1) expect_err(ErrMemRead, a, key_of(5), 5);
    push_alloc(x);
    drain();
  end
  check(rd_retries == step + 4, $sformatf("%0d reads retried, expected %0d", rd_retries, step + 4));
endtask

// Partial WriteUnique whose merge read is retried once, with its write data swept
// across the retry's beats, so that a write data merge and the retried beat's
// merge meet on one slot in consecutive cycles
task automatic test_wu_retry_merge();
  line_data_t expected;
  line_addr_t a;
  txn_id_t    txn;
  rd_lat_min   = 4;
  rd_lat_max   = 4;
  rd_retry_lat = 30;
  for (int delay = 0; delay < 48; delay++) begin
    for (int p = 0; p < NumPorts; p++) wd_delay[p] = delay;
    a               = line_addr_t'(32'h6400 + delay * 32'h43);
    txn             = txn_id_t'(8'h40 + delay);
    mem[a]          = random_line();
    mem_rd_fails[a] = 1;
    $display("Partial WriteUnique over a retried read, write data delay %0d", delay);
    write_unique(trk_idx_t'(20 + delay % 16), a, 4, txn, 64'h00ff_00ff_00ff_00ff, -1, StateI,
                 4'b0000, expected);
    drain();
    check(writes_of(a) == 1, "one write after a retried read");
    check_mem(a, expected, "merge over the retried read");
  end
endtask

// Partial WriteUnique from the debug port over a clean Unique holder, which answers
// without data, so the merge comes from a memory read whose first answer fails
task automatic test_mem_retry_holder();
  line_data_t  expected;
  line_addr_t  a;
  txn_id_t     txn;
  int unsigned step;
  string       when;
  step = 0;

  // Send the write data before the first answer, between it and the retry, and last
  for (int timing = 0; timing < 3; timing++) begin
    rd_lat_min   = (timing == 0) ? 40 : 4;
    rd_lat_max   = rd_lat_min;
    rd_retry_lat = (timing == 1) ? 40 : 4;
    for (int p = 0; p < NumPorts; p++) wd_delay[p] = (timing == 2) ? 80 : 0;
    when = (timing == 0) ? "first" : (timing == 1) ? "between the answers" : "last";
    for (int fails = 1; fails <= 2; fails++) begin
      a               = line_addr_t'(32'h5000 + step * 32'h41);
      txn             = txn_id_t'(8'h80 + step);
      mem[a]          = random_line();
      mem_rd_fails[a] = fails;
      $display("Partial WriteUnique over a clean holder, %0d failed answers, write data %s", fails,
               when);
      write_unique(trk_idx_t'(20 + step), a, 5, txn, 64'h00ff_00ff_00ff_00ff, 1, StateE, 4'b0000,
                   expected);
      if (fails > 1) begin
        expect_comp(5, txn, StateI, 1'b1);
        expect_err(ErrMemRead, a, key_of(5), 5);
      end
      drain();
      if (fails > 1) begin
        check(writes_of(a) == 0, "write after two failed answers");
      end else begin
        check(writes_of(a) == 1, "one write after a retried read");
        check_mem(a, expected, "merge over the retried read");
      end
      step++;
    end
  end
  check(rd_retries == step, $sformatf("%0d reads retried, expected %0d", rd_retries, step));
endtask

// Forwarded lines whose SnpData reaches the unit around the snoop timeout. The
// requester keeps the line only when the timeout counts its data, and otherwise
// gets poison on at least the second beat and is taken out of the entry.
task automatic test_fwd_tmo_edge();
  trk_alloc_t  x;
  line_data_t  d;
  line_addr_t  a;
  trk_idx_t    t;
  txn_id_t     txn;
  port_idx_t   port;
  free_cd_t    got;
  int unsigned kept;
  int unsigned poisoned;
  int unsigned marks;
  string       what;
  snp_timeout = 60;
  kept        = 0;
  poisoned    = 0;
  for (int kind = 0; kind < 3; kind++) begin
    what = (kind == 0) ? "ReadShared" : (kind == 1) ? "ReadUnique" : "ReadOnce";
    $display("%s forwarded by an owner in M, answers swept across the timeout", what);
    for (int delay = 44; delay <= 62; delay++) begin
      a      = line_addr_t'(32'h7000 + kind * 32'h100 + delay);
      t      = trk_idx_t'(kind * 20 + delay - 44);
      txn    = txn_id_t'(kind * 32 + delay - 44);
      port   = (kind == 0) ? 1 : (kind == 1) ? 2 : 4;
      d      = random_line();
      mem[a] = random_line();
      set_line(0, a, StateM, d);
      knob[0].delay = delay;
      knob[0].data_first = 1'b0;
      x = mk_alloc(
          t,
          (kind == 0) ? ReqReadShared : (kind == 1) ? ReqReadUnique : ReqReadOnce,
          a,
          port,
          txn,
          (kind == 2) ? FlowReadOnce : FlowRead
      );
      x.fwd = 1'b1;
      x.owner = 0;
      x.snp_targets = 4'b0001;
      x.snp_op = (kind == 0) ? SnpShared : (kind == 1) ? SnpUnique : SnpOnce;
      x.grant_state = (kind == 0) ? StateS : (kind == 1) ? StateE : StateI;
      x.way = 4'd3;
      x.holders_before = 4'b0001;
      x.unique_before = 1'b1;
      x.owner_before = 6'd3;
      free_outcome = 1'b1;
      marks = mark_log.size();
      push_alloc(x);
      drain();
      free_outcome = 1'b0;
      marks        = mark_log.size() - marks;

      // Judge the CompData, the repair and the record together
      check(free_cd.size() == 1, $sformatf(
            "%s delay %0d: %0d CompData lines", what, delay, free_cd.size()));
      if (free_cd.size() == 1) begin
        got = free_cd[0];
        if (!got.poison0 && !got.poison1) begin
          kept++;
          check(got.data == d, $sformatf("%s delay %0d: forwarded data differs", what, delay));
          check(got.state == ((kind == 0) ? StateS : (kind == 1) ? StateM : StateI), $sformatf(
                "%s delay %0d: state %0d", what, delay, got.state));
          check(free_rep.size() == 0, $sformatf(
                "%s delay %0d: line forwarded whole, yet the entry was repaired", what, delay));
          check(free_err.size() == 0, $sformatf(
                "%s delay %0d: line forwarded whole, yet a timeout was recorded", what, delay));
          check(marks == 0, $sformatf(
                "%s delay %0d: line forwarded whole, yet marked poisoned", what, delay));
          if (kind == 0) check_mem(a, d, "dirty data of a whole forward written");
        end else begin
          poisoned++;
          check(got.poison1, $sformatf(
                "%s delay %0d: beat 1 sent with data after a poisoned beat 0", what, delay));
          check(!got.poison0 || got.state == StateI, $sformatf(
                "%s delay %0d: poisoned beat 0 with state %0d", what, delay, got.state));
          check(free_rep.size() == 1 && free_err.size() == 1, $sformatf(
                "%s delay %0d: poisoned line with %0d repairs and %0d records",
                what,
                delay,
                free_rep.size(),
                free_err.size()
                ));
          if (free_rep.size() == 1) begin
            check(!free_rep[0].info.presence[port%NumCores] || !is_core_port(port), $sformatf(
                  "%s delay %0d: repair keeps the poisoned requester", what, delay));
          end
          if (free_err.size() == 1) begin
            check(free_err[0].cls == ErrSnpTimeout && free_err[0].addr == a, $sformatf(
                  "%s delay %0d: record class %0d", what, delay, free_err[0].cls));
          end
          check(writes_of(a) == 0, $sformatf(
                "%s delay %0d: line of a lost forward written", what, delay));
        end
      end
      free_cd.delete();
      free_err.delete();
      free_rep.delete();
    end
  end
  knob[0].delay      = 3;
  knob[0].data_first = 1'b1;
  $display("%0d lines forwarded whole, %0d poisoned", kept, poisoned);
  check(kept != 0 && poisoned != 0, "the sweep did not reach both outcomes");
endtask

function automatic exp_rep_t removal(trk_idx_t t, line_addr_t addr, port_idx_t port);
  exp_rep_t r;
  r             = '0;
  r.trk         = t;
  r.addr        = addr;
  r.info.remove = 1'b1;
  r.info.core   = core_idx_t'(port);
  return r;
endfunction

task automatic expect_removal(trk_idx_t t, line_addr_t addr, port_idx_t port);
  exp_rep.push_back(removal(t, addr, port));
endtask

// A caching read that ends in poison leaves the filter entry before it retires
task automatic test_poison_cleanup();
  trk_alloc_t x;
  mem[LineA] = random_line();
  mem[LineB] = random_line();
  mem[LineC] = random_line();
  mem[LineD] = random_line();
  mem[LineE] = random_line();
  mem[LineF] = random_line();
  mem[LineV] = random_line();
  repair_delay = 9;
  ack_delay    = 1;

  $display("ReadShared miss, memory read fails: removal of core 1 before release");
  mem_rd_err[LineA] = 1'b1;
  x                 = mk_alloc(20, ReqReadShared, LineA, 1, 8'h20, FlowRead);
  x.mem_read        = 1'b1;
  x.grant_state     = StateE;
  expect_cd(1, 8'h20, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineA, key_of(1), 1);
  expect_removal(20, LineA, 1);
  push_alloc(x);
  drain();
  check(repair_done_cycle[20] != 0, "removal done");
  check(release_cycle[20] > repair_done_cycle[20], "release after the removal is done");
  check(release_cycle[20] > cd_seen[1][8'h20].last_cycle + ack_delay, "release after CompAck");

  $display("ReadUnique over sharers, memory read fails: removal of core 3 only");
  mem_rd_err[LineB] = 1'b1;
  set_line(0, LineB, StateS, mem[LineB]);
  set_line(2, LineB, StateS, mem[LineB]);
  x             = mk_alloc(21, ReqReadUnique, LineB, 3, 8'h21, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  x.snp_targets = 4'b0101;
  x.snp_op      = SnpInvalidate;
  expect_cd(3, 8'h21, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineB, key_of(3), 3);
  expect_removal(21, LineB, 3);
  push_alloc(x);
  drain();
  check(release_cycle[21] > repair_done_cycle[21], "release after the removal is done");

  $display("CleanUnique served as ReadUnique, memory read fails: removal");
  mem_rd_err[LineC] = 1'b1;
  x                 = mk_alloc(22, ReqCleanUnique, LineC, 0, 8'h22, FlowRead);
  x.mem_read        = 1'b1;
  x.grant_state     = StateE;
  expect_cd(0, 8'h22, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineC, key_of(0), 0);
  expect_removal(22, LineC, 0);
  push_alloc(x);
  drain();
  check(release_cycle[22] > repair_done_cycle[22], "release after the removal is done");

  $display("Forward whose owner has no data, memory read fails: removal");
  mem_rd_err[LineD] = 1'b1;
  x                 = mk_alloc(23, ReqReadShared, LineD, 2, 8'h23, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 1;
  x.snp_targets     = 4'b0010;
  x.snp_op          = SnpShared;
  x.grant_state     = StateS;
  expect_cd(2, 8'h23, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineD, key_of(2), 2);
  expect_removal(23, LineD, 2);
  push_alloc(x);
  drain();
  check(reads_of(LineD) == 1, "memory read after a forward without data");

  $display("Forward on a poisoned entry whose owner has no data: poison and removal");
  x             = mk_alloc(24, ReqReadUnique, LineE, 3, 8'h24, FlowRead);
  x.fwd         = 1'b1;
  x.poison      = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpUnique;
  x.grant_state = StateE;
  expect_cd(3, 8'h24, StateI, 1'b1, '0);
  expect_removal(24, LineE, 3);
  push_alloc(x);
  drain();
  check(reads_of(LineE) == 0, "no memory read for a poisoned entry");

  $display("Memory read error on a ReadOnce and on a DMA read: no removal");
  mem_rd_err[LineF] = 1'b1;
  x                 = mk_alloc(25, ReqReadOnce, LineF, 1, 8'h25, FlowReadOnce);
  x.mem_read        = 1'b1;
  expect_cd(1, 8'h25, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineF, key_of(1), 1);
  push_alloc(x);
  drain();

  $display("Good read: no removal");
  x             = mk_alloc(26, ReqReadShared, LineV, 1, 8'h26, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateS;
  expect_cd(1, 8'h26, StateS, 1'b0, mem[LineV]);
  push_alloc(x);
  drain();

  $display("Silent sharer times out while the memory read fails: the timeout repair only");
  snp_timeout       = 30;
  mem_rd_err[LineA] = 1'b1;
  rd_lat_min        = 50;
  rd_lat_max        = 60;
  set_line(2, LineA, StateS, mem[LineA]);
  knob[2].drop_resp = 1'b1;
  x                 = mk_alloc(27, ReqReadUnique, LineA, 0, 8'h27, FlowRead);
  x.mem_read        = 1'b1;
  x.grant_state     = StateE;
  x.snp_targets     = 4'b0100;
  x.way             = 4'd7;
  x.holders_before  = 4'b0101;
  x.owner_before    = 6'd2;
  expect_cd(0, 8'h27, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(0), 0);
  expect_err(ErrMemRead, LineA, key_of(0), 0);
  exp_rep.push_back('{trk: 27, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd7,
                        presence: 4'b0100,
                        is_unique: 1'b0,
                        owner: 6'd2
                    }
                    });
  push_alloc(x);
  drain();
  knob[2].drop_resp = 1'b0;
endtask

// Many lines to one port: forwards and memory data never interleave
task automatic test_port_contention();
  trk_alloc_t x;

  $display("Pairs of forwards to one port, with gaps between SnpData beats");
  adat_valid_pct = 50;
  for (int round = 0; round < 16; round++) begin
    for (int i = 0; i < 2; i++) begin
      line_addr_t a;
      line_data_t d;
      txn_id_t    txn;
      a   = line_addr_t'(32'h9000 + round * 2 + i);
      d   = random_line();
      txn = txn_id_t'(200 + round * 2 + i);
      set_line(i, a, StateM, d);
      knob[i].delay = $urandom_range(1, 3);
      x             = mk_alloc(trk_idx_t'(2 + i), ReqReadOnce, a, 5, txn, FlowReadOnce);
      x.fwd         = 1'b1;
      x.owner       = core_idx_t'(i);
      x.snp_targets = core_mask_t'(1) << i;
      x.snp_op      = SnpOnce;
      expect_cd(5, txn, StateI, 1'b0, d);
      push_alloc(x);
    end
    drain();
  end

  $display("Memory data and forwards to one port under backpressure");
  hdat_ready_pct[4] = 60;
  adat_valid_pct    = 60;
  rd_lat_min        = 1;
  rd_lat_max        = 6;
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 48; i++) begin
      line_addr_t a;
      int         holder;
      txn_id_t    txn;
      a      = line_addr_t'(32'h100 + round * 32'h1000 + i * 32'h41);
      holder = $urandom_range(5);
      txn    = txn_id_t'(round * 48 + i);
      mem[a] = random_line();
      x      = mk_alloc(trk_idx_t'(8 + i), ReqReadOnce, a, 4, txn, FlowReadOnce);
      if (holder < NumCores) begin
        line_data_t d;
        d = random_line();
        set_line(holder, a, StateM, d);
        knob[holder].delay = $urandom_range(1, 6);
        x.fwd              = 1'b1;
        x.owner            = core_idx_t'(holder);
        x.snp_targets      = core_mask_t'(1) << holder;
        x.snp_op           = SnpOnce;
        expect_cd(4, txn, StateI, 1'b0, d);
      end else begin
        x.mem_read = 1'b1;
        expect_cd(4, txn, StateI, 1'b0, mem[a]);
      end
      push_alloc(x);
    end
    drain();
  end
endtask

// Random independent transactions on fresh lines, many in flight
task automatic random_one(trk_idx_t t, line_addr_t a, ref int unsigned txn_next[NumPorts],
                          ref int unsigned victims);
  trk_alloc_t x;
  line_data_t d;
  line_data_t w;
  int         kind;
  port_idx_t  core;
  port_idx_t  any;
  int         other;
  txn_id_t    txn;
  byte_mask_t mask;

  core   = port_idx_t'($urandom_range(NumCores - 1));
  any    = port_idx_t'($urandom_range(NumPorts - 1));
  other  = (int'(core) + 1 + $urandom_range(NumCores - 2)) % NumCores;
  d      = random_line();
  w      = random_line();
  mem[a] = random_line();
  for (int c = 0; c < NumCores; c++) knob[c].delay = $urandom_range(1, 12);
  for (int c = 0; c < NumCores; c++) knob[c].data_first = $urandom_range(1);
  kind = $urandom_range(11);
  case (kind)
    0, 1: begin
      txn = txn_id_t'(txn_next[core]++);
      x = mk_alloc(t, $urandom_range(1) ? ReqReadShared : ReqReadUnique, a, core, txn, FlowRead);
      x.mem_read = 1'b1;
      x.grant_state = (x.req.op == ReqReadShared) ? StateS : StateE;
      expect_cd(core, txn, x.grant_state, 1'b0, mem[a]);
    end
    2, 3: begin
      bit dirty;
      txn   = txn_id_t'(txn_next[core]++);
      dirty = $urandom_range(1);
      set_line(other, a, dirty ? StateM : StateE, dirty ? d : mem[a]);
      x = mk_alloc(t, $urandom_range(1) ? ReqReadShared : ReqReadUnique, a, core, txn, FlowRead);
      x.fwd = 1'b1;
      x.owner = core_idx_t'(other);
      x.snp_targets = core_mask_t'(1) << other;
      x.snp_op = (x.req.op == ReqReadShared) ? SnpShared : SnpUnique;
      x.grant_state = (x.req.op == ReqReadShared) ? StateS : StateE;
      expect_cd(core, txn, (x.req.op == ReqReadShared) ? StateS : (dirty ? StateM : StateE), 1'b0,
                dirty ? d : mem[a]);
      if (dirty && x.req.op == ReqReadShared) mem_expect[a] = d;
    end
    4: begin
      bit held;
      txn  = txn_id_t'(txn_next[any]++);
      held = $urandom_range(1);
      if (held) set_line(other, a, StateM, d);
      x = mk_alloc(t, ReqReadOnce, a, any, txn, FlowReadOnce);
      if (held) begin
        x.fwd         = 1'b1;
        x.owner       = core_idx_t'(other);
        x.snp_targets = core_mask_t'(1) << other;
        x.snp_op      = SnpOnce;
      end else begin
        x.mem_read = 1'b1;
      end
      expect_cd(any, txn, StateI, 1'b0, held ? d : mem[a]);
    end
    5, 6: begin
      line_data_t e;
      int         holder;
      txn    = txn_id_t'(txn_next[any]++);
      mask   = ($urandom_range(3) == 0) ? '1 : random_mask();
      holder = ($urandom_range(1) == 0) ? other : -1;
      write_unique(t, a, any, txn, mask, holder, StateM, '0, e);
      mem_expect[a] = e;
    end
    7: begin
      bit valid;
      txn = txn_id_t'(txn_next[core]++);
      valid = $urandom_range(3) != 0;
      x = mk_alloc(t, ReqWriteBack, a, core, txn, FlowWriteBack);
      expect_wgo(core, txn, w, valid);
      if (!valid) expect_lost_data_mark(t, a, x.owner_before);
      mem_expect[a] = valid ? w : mem[a];
    end
    8: begin
      txn = txn_id_t'(txn_next[core]++);
      x   = mk_alloc(t, ReqEvict, a, core, txn, FlowEvict);
      expect_comp(core, txn, StateI, 1'b0);
    end
    9: begin
      txn = txn_id_t'(txn_next[core]++);
      set_line(other, a, StateS, mem[a]);
      x = mk_alloc(t, ReqCleanUnique, a, core, txn, FlowCleanUnique);
      x.snp_targets = core_mask_t'(1) << other;
      x.grant_state = StateE;
      expect_comp(core, txn, StateE, 1'b0);
    end
    default: begin
      txn = txn_id_t'(txn_next[any]++);
      x = mk_alloc(t, ReqReadShared, a, any, txn, FlowPoisonData);
      x.poison = 1'b1;
      expect_cd(any, txn, StateI, 1'b1, '0);
    end
  endcase

  // Now and then a dirty victim rides along
  if (kind != 5 && kind != 6 && $urandom_range(7) == 0 && victims < 8) begin
    line_addr_t v;
    trk_idx_t   vt;
    int         holder;
    v      = a | line_addr_t'(30'h2000_0000);
    holder = $urandom_range(NumCores - 1);
    vt     = trk_idx_t'(56 + victims);
    if (victim_free[vt]) begin
      mem[v] = random_line();
      d      = random_line();
      set_line(holder, v, StateM, d);
      x.victim.valid     = 1'b1;
      x.victim.trk       = vt;
      x.victim.addr      = v;
      x.victim.holders   = core_mask_t'(1) << holder;
      x.victim.is_unique = 1'b1;
      x.victim.owner     = 6'd2;
      mem_expect[v]      = d;
      victim_free[vt]    = 1'b0;
      victims++;
    end
  end
  if (kind != 5 && kind != 6) push_alloc(x);
endtask

task automatic test_random();
  int unsigned txn_next[NumPorts];
  int unsigned victims;
  int unsigned done;
  trk_idx_t    t;
  for (int p = 0; p < NumPorts; p++) txn_next[p] = 0;
  for (int i = 56; i < NumTrackers; i++) victim_free[i] = 1'b1;
  victims        = 0;
  mem_ready_pct  = 70;
  adat_valid_pct = 70;
  snp_ready_pct  = 70;
  rd_lat_min     = 5;
  rd_lat_max     = 80;
  for (int p = 0; p < NumPorts; p++) hdat_ready_pct[p] = $urandom_range(50, 100);

  $display("600 random transactions on fresh lines");
  for (int n = 0; n < 600; n++) begin
    // Throttle the snoop outputs hard for the first third
    snp_ready_pct = (n < 200) ? 15 : 80;
    // Take a free tracker from 0 to 55
    forever begin
      t = trk_idx_t'($urandom_range(55));
      if (!tb_busy[t] && alloc_q.size() < 2) break;
      @(posedge clk);
    end
    tb_busy[t] = 1'b1;
    random_one(t, line_addr_t'(32'h0100_0000 + n * 32'h11), txn_next, victims);
    if (victims == 8) begin
      drain();
      victims = 0;
      for (int i = 56; i < NumTrackers; i++) victim_free[i] = 1'b1;
    end
  end
  drain();
  foreach (mem_expect[a]) check_mem(a, mem_expect[a], "random");
endtask

// Reset in the middle of traffic, then a transaction in the first cycles after it
task automatic test_reset_traffic();
  int unsigned txn_next[NumPorts];
  int unsigned victims;
  trk_idx_t    t;
  for (int p = 0; p < NumPorts; p++) txn_next[p] = 0;
  for (int i = 56; i < NumTrackers; i++) victim_free[i] = 1'b1;
  victims = 0;

  $display("Random traffic, reset while it runs");
  for (int n = 0; n < 80; n++) begin
    forever begin
      t = trk_idx_t'($urandom_range(55));
      if (!tb_busy[t] && alloc_q.size() < 2) break;
      @(posedge clk);
    end
    tb_busy[t] = 1'b1;
    random_one(t, line_addr_t'(32'h0200_0000 + n * 32'h11), txn_next, victims);
  end
  wait_cycles(20);
  check(!idle, "traffic in flight before the reset");
  reset_all();

  $display("Every output quiet after the reset");
  check(cam_valid == '0 && snp_valid == '0 && hrsp_valid == '0 && hdat_valid == '0,
        "link outputs after reset");
  check(!mrd_req_valid && !mwr_req_valid && !err_valid && !wake_valid && !repair_valid,
        "request outputs after reset");
  check(idle, "idle after reset");
  mem_expect.delete();

  $display("Transactions right after the reset");
  test_fwd_dirty();
endtask

// WriteUnique merges whose two sources arrive in consecutive cycles
task automatic test_wu_race();
  line_data_t expected[16];
  for (int mode = 1; mode <= 2; mode++) begin
    $display(
        "Race mode %0d: %s", mode,
        mode == 1 ? "write data one cycle after memory data" : "memory data one cycle after write data");
    race_mode = mode;
    for (int i = 0; i < 8; i++) begin
      write_unique(trk_idx_t'(40 + i), line_addr_t'(32'h5000 + mode * 32'h100 + i), 4,
                   txn_id_t'(mode * 16 + i), random_mask(), -1, StateI, '0, expected[(mode-1)*8+i]);
    end
    drain();
    for (int i = 0; i < 8; i++) begin
      check_mem(line_addr_t'(32'h5000 + mode * 32'h100 + i), expected[(mode-1)*8+i], "race");
    end
  end
  race_mode = 0;
endtask

// Use up a core's snoop credits with answered invalidations, then stop its
// credit returns
task automatic starve_core(int core, trk_idx_t first, txn_id_t txn0);
  int unsigned start;
  start = cycle;
  while (core_room[core] != 0 && cycle - start < 200) @(posedge clk);
  link_credit_pct[core] = 0;
  snoop_core(first, LinkSnpCredits, core, 5, txn0);
  drain();
  check(link_credits[core] == 0 && core_room[core] == LinkSnpCredits, $sformatf(
        "core %0d still holds snoop credits", core));
endtask

// A snoop that waits for a credit within the timeout is answered in time: the
// wait counts against the timer, which starts when the snoop is queued
task automatic test_snoop_credit();
  trk_alloc_t x;
  line_data_t d;
  snp_timeout = 60;
  d           = random_line();

  $display("Core 0 has no snoop credit for 25 cycles, then answers within the timeout");
  starve_core(0, 40, 8'h40);
  set_line(0, LineA, StateM, d);
  knob[0].delay = 10;
  x             = mk_alloc(20, ReqReadShared, LineA, 1, 8'h21, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(1, 8'h21, StateS, 1'b0, d);
  push_alloc(x);
  wait_cycles(25);
  check(snp_log[0].size() == LinkSnpCredits, "snoop given to the port without a credit");
  link_credit_pct[0] = 100;
  drain();
  check(link_log[0].size() == LinkSnpCredits + 1, "snoop not sent after the credit");
  check(cd_seen[1][8'h21].first_cycle >= alloc_cycle[20] + 25, "CompData before the credit");

  $display("Port not ready for longer than the timeout: the snoop times out and is never sent");
  snp_ready_pct = 0;
  set_line(0, LineB, StateE, mem.exists(LineB) ? mem[LineB] : random_line());
  x                = mk_alloc(21, ReqReadShared, LineB, 2, 8'h22, FlowRead);
  x.fwd            = 1'b1;
  x.owner          = 0;
  x.snp_targets    = 4'b0001;
  x.snp_op         = SnpShared;
  x.grant_state    = StateS;
  x.way            = 4'd2;
  x.holders_before = 4'b0001;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd2;
  expect_cd(2, 8'h22, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineB, key_of(2), 2);
  exp_rep.push_back('{trk: 21, addr: LineB,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd2,
                        presence: 4'b0001,
                        is_unique: 1'b1,
                        owner: 6'd2
                    }
                    });
  push_alloc(x);
  wait_cycles(100);
  snp_ready_pct = 100;
  drain();
  check(snp_log[0].size() == LinkSnpCredits + 1, "timed-out snoop given to the port");
  check(cache[0][LineB].state == StateE, "core 0 snooped after the timeout");
endtask

// A core that returns no snoop credit is timed out like a silent core. Its
// snoop is never sent, not even when the credit comes back.
task automatic test_snoop_credit_hold();
  trk_alloc_t  x;
  line_data_t  d;
  line_data_t  old_c;
  int unsigned sent0;
  snp_timeout = 40;
  d           = random_line();
  mem[LineB]  = random_line();

  $display("Core 0 returns no snoop credit: poisoned CompData, record, repair");
  starve_core(0, 40, 8'h40);
  sent0 = link_log[0].size();
  set_line(0, LineA, StateM, d);
  x                = mk_alloc(22, ReqReadShared, LineA, 1, 8'h22, FlowRead);
  x.fwd            = 1'b1;
  x.owner          = 0;
  x.snp_targets    = 4'b0001;
  x.snp_op         = SnpShared;
  x.grant_state    = StateS;
  x.way            = 4'd3;
  x.holders_before = 4'b0001;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd3;
  expect_cd(1, 8'h22, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(1), 1);
  exp_rep.push_back('{trk: 22, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd3,
                        presence: 4'b0001,
                        is_unique: 1'b1,
                        owner: 6'd3
                    }
                    });
  push_alloc(x);
  drain();
  check(cd_seen[1][8'h22].first_cycle >= alloc_cycle[22] + 40, "poison before the timeout");
  check(release_cycle[22] > alloc_cycle[22], "starved tracker not released");
  link_credit_pct[0] = 100;
  wait_cycles(40);
  check(link_log[0].size() == sent0, "timed-out snoop sent after the credit returned");
  check(cache[0][LineA].state == StateM, "core 0 lost its line to a dropped snoop");

  $display("Core 2 returns no credit while core 3 answers: core 2 stays listed");
  starve_core(2, 44, 8'h44);
  set_line(2, LineB, StateS, mem[LineB]);
  set_line(3, LineB, StateS, mem[LineB]);
  knob[3].delay    = 3;
  x                = mk_alloc(23, ReqReadUnique, LineB, 1, 8'h23, FlowRead);
  x.mem_read       = 1'b1;
  x.grant_state    = StateE;
  x.snp_targets    = 4'b1100;
  x.snp_op         = SnpInvalidate;
  x.way            = 4'd4;
  x.holders_before = 4'b1100;
  x.unique_before  = 1'b0;
  x.owner_before   = 6'd4;
  expect_cd(1, 8'h23, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineB, key_of(1), 1);
  exp_rep.push_back('{trk: 23, addr: LineB,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd4,
                        presence: 4'b0100,
                        is_unique: 1'b0,
                        owner: 6'd4
                    }
                    });
  push_alloc(x);
  drain();
  check(rsp_cycle[3].size() != 0, "core 3 not snooped");
  link_credit_pct[2] = 100;
  wait_cycles(40);
  check(cache[2][LineB].state == StateS, "core 2 got its snoop after the timeout");

  $display("Core 1 returns no credit under a full-mask WriteUnique: data dropped, error Comp");
  starve_core(1, 48, 8'h48);
  mem[LineC] = random_line();
  old_c      = mem[LineC];
  set_line(1, LineC, StateM, random_line());
  x                = mk_alloc(24, ReqWriteUnique, LineC, 4, 8'h24, FlowWriteUnique);
  x.req.mask       = '1;
  x.snp_targets    = 4'b0010;
  x.snp_op         = SnpCleanInvalid;
  x.way            = 4'd5;
  x.holders_before = 4'b0010;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd5;
  expect_wgo(4, 8'h24, random_line(), 1'b1);
  expect_comp(4, 8'h24, StateI, 1'b1);
  expect_err(ErrSnpTimeout, LineC, key_of(4), 4);
  exp_rep.push_back('{trk: 24, addr: LineC,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd5,
                        presence: 4'b0010,
                        is_unique: 1'b1,
                        owner: 6'd5
                    }
                    });
  push_alloc(x);
  drain();
  check(comp_cycle[4][8'h24] >= alloc_cycle[24] + 40, "error Comp before the timeout");
  check(writes_of(LineC) == 0, "timed-out WriteUnique wrote memory");
  check_mem(LineC, old_c, "timed-out WriteUnique");
  link_credit_pct[1] = 100;
  wait_cycles(40);
  check(cache[1][LineC].state == StateM, "core 1 got its snoop after the timeout");
endtask

// A WriteUnique whose holder never answers and whose WriteData arrives long
// after the timeout: the data is dropped, and the tracker then serves a new
// WriteUnique from the same port with its own data
task automatic test_wu_late_data();
  trk_alloc_t x;
  line_data_t old_c;
  line_data_t exp_d;
  line_data_t exp_e;
  snp_timeout = 40;
  mem[LineC]  = random_line();
  old_c       = mem[LineC];

  $display("WriteUnique with a silent holder, WriteData 150 cycles after WriteGo");
  set_line(1, LineC, StateM, random_line());
  knob[1].drop_resp = 1'b1;
  knob[1].drop_data = 1'b1;
  wd_delay[4]       = 150;
  x                 = mk_alloc(24, ReqWriteUnique, LineC, 4, 8'h30, FlowWriteUnique);
  x.req.mask        = '1;
  x.snp_targets     = 4'b0010;
  x.snp_op          = SnpCleanInvalid;
  x.way             = 4'd5;
  x.holders_before  = 4'b0010;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd5;
  expect_wgo(4, 8'h30, random_line(), 1'b1);
  expect_comp(4, 8'h30, StateI, 1'b1);
  expect_err(ErrSnpTimeout, LineC, key_of(4), 4);
  exp_rep.push_back('{trk: 24, addr: LineC,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd5,
                        presence: 4'b0010,
                        is_unique: 1'b1,
                        owner: 6'd5
                    }
                    });
  push_alloc(x);
  drain();
  knob[1].drop_resp = 1'b0;
  knob[1].drop_data = 1'b0;
  wd_delay[4]       = 0;
  check(comp_cycle[4][8'h30] >= alloc_cycle[24] + 40, "error Comp before the timeout");
  check(writes_of(LineC) == 0, "timed-out WriteUnique wrote memory");
  check_mem(LineC, old_c, "timed-out WriteUnique");

  $display("The same tracker serves a partial and then a full WriteUnique from the same port");
  write_unique(24, LineD, 4, 8'h31, random_mask(), -1, StateI, '0, exp_d);
  drain();
  write_unique(24, LineE, 4, 8'h32, '1, -1, StateI, '0, exp_e);
  drain();
  check_mem(LineD, exp_d, "partial WriteUnique after the late data");
  check_mem(LineE, exp_e, "full WriteUnique after the late data");
endtask

// Lost answers on one tracker, reused each time, and late answers after reuse
task automatic test_late_reuse();
  trk_alloc_t  x;
  line_data_t  d;
  trk_gen_t    lost_gen;
  trk_gen_t    gens_seen[$];
  int unsigned rounds;
  snp_timeout = 30;

  $display("Tracker 20 loses one answer of each core in turn and is reused each time");
  for (int i = 0; i < NumCores; i++) begin
    line_addr_t  a;
    int unsigned start;
    a = line_addr_t'(32'h0100_0000 + i);
    mem[a] = random_line();
    knob[i].drop_resp = 1'b1;
    set_line(i, a, StateS, mem[a]);
    x = mk_alloc(20, ReqReadUnique, a, port_idx_t'((i + 1) % NumCores), txn_id_t'(8'h80 + i),
                 FlowRead);
    x.mem_read = 1'b1;
    x.grant_state = StateE;
    x.snp_targets = core_mask_t'(1) << i;
    x.snp_op = SnpInvalidate;
    x.way = 4'd1;
    x.holders_before = core_mask_t'(1) << i;
    x.owner_before = 6'd1;
    expect_cd(port_idx_t'((i + 1) % NumCores), txn_id_t'(8'h80 + i), StateI, 1'b1, '0);
    expect_err(ErrSnpTimeout, a, key_of(port_idx_t'((i + 1) % NumCores)),
               port_idx_t'((i + 1) % NumCores));
    exp_rep.push_back('{trk: 20, addr: a,
                      info: '{
                          remove: 1'b0,
                          core: '0,
                          way: 4'd1,
                          presence: core_mask_t'(1) << i,
                          is_unique: 1'b0,
                          owner: 6'd1
                      }
                      });
    start = cycle;
    push_alloc(x);
    wait_release(20, start);
    gens_seen.push_back(last_gen[20]);
    knob[i].drop_resp = 1'b0;
  end
  drain();
  foreach (gens_seen[i]) begin
    for (int j = 0; j < i; j++) begin
      check(gens_seen[i] != gens_seen[j], "a generation given out twice in four uses");
    end
  end
  check(kept_made == NumCores, $sformatf(
        "%0d abandoned snoops kept, expected %0d", kept_made, NumCores));
  check(fenced == '0, "a core fenced for abandoned snoops of different cores");

  $display("A late answer to core 1's lost snoop is dropped while the tracker waits again");
  lost_gen = gens_seen[1];
  d = random_line();
  set_line(1, LineC, StateM, d);
  knob[1].delay = 20;
  x             = mk_alloc(20, ReqReadShared, LineC, 2, 8'h90, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 1;
  x.snp_targets = 4'b0010;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(2, 8'h90, StateS, 1'b0, d);
  push_alloc(x);
  while (snp_log[1].size() == 0 || snp_log[1][$].addr != LineC) @(posedge clk);
  check(last_gen[20] != lost_gen, "lost generation given out again");
  begin
    arsp_msg_t r;
    adat_msg_t h;
    r       = '0;
    r.op    = ArspSnpResp;
    r.trk   = 20;
    r.gen   = lost_gen;
    r.state = StateI;
    r.fwd   = 1'b1;
    r.dirty = 1'b0;
    arsp_q[1].push_back('{due: cycle + 1, msg: r});
    h       = '0;
    h.op    = AdatSnpData;
    h.trk   = 20;
    h.gen   = lost_gen;
    h.state = StateI;
    queue_line(1, cycle + 1, h, random_line());
  end
  drain();
  check(cd_seen[2][8'h90].first_cycle >= snp_cycle[1][$] + 20, "late answer taken as current");
  check(writes_of(LineC) == 1, "dirty forward to a sharer not written once");
  knob[1].delay = 3;

  $display("A kept generation is skipped when the tracker's generation wraps");
  knob[2].drop_resp = 1'b1;
  mem[LineD] = random_line();
  set_line(2, LineD, StateS, mem[LineD]);
  x                = mk_alloc(21, ReqReadUnique, LineD, 0, 8'hA0, FlowRead);
  x.mem_read       = 1'b1;
  x.grant_state    = StateE;
  x.snp_targets    = 4'b0100;
  x.snp_op         = SnpInvalidate;
  x.way            = 4'd2;
  x.holders_before = 4'b0100;
  x.owner_before   = 6'd2;
  expect_cd(0, 8'hA0, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineD, key_of(0), 0);
  exp_rep.push_back('{trk: 21, addr: LineD,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd2,
                        presence: 4'b0100,
                        is_unique: 1'b0,
                        owner: 6'd2
                    }
                    });
  push_alloc(x);
  drain();
  knob[2].drop_resp = 1'b0;
  lost_gen = last_gen[21];
  rounds = 0;
  for (int i = 0; i < (1 << TrkGenW) + 4; i++) begin
    line_addr_t a;
    a = line_addr_t'(32'h0200_0000 + i);
    mem[a] = random_line();
    set_line(3, a, StateS, mem[a]);
    x             = mk_alloc(21, ReqReadUnique, a, 0, txn_id_t'(i), FlowRead);
    x.mem_read    = 1'b1;
    x.grant_state = StateE;
    x.snp_targets = 4'b1000;
    x.snp_op      = SnpInvalidate;
    expect_cd(0, txn_id_t'(i), StateE, 1'b0, mem[a]);
    push_alloc(x);
    wait_release(21, cycle);
    check(last_gen[21] != lost_gen, $sformatf("kept generation %0d given out again", lost_gen));
    rounds++;
  end
  drain();
  $display("%0d reuses of tracker 21 never took generation %0d", rounds, lost_gen);
endtask

// A late dirty answer marks its line poisoned, and a read of that line meanwhile
// gets poison
task automatic test_late_dirty();
  trk_alloc_t  x;
  line_data_t  d;
  int unsigned reads;
  snp_timeout = 30;
  d           = random_line();
  mem[LineA]  = random_line();
  mem[LineB]  = random_line();

  $display("Core 0 answers a SnpUnique after the timeout, its tracker already reused");
  set_line(0, LineA, StateM, d);
  knob[0].delay    = 90;
  x                = mk_alloc(30, ReqReadUnique, LineA, 1, 8'h30, FlowRead);
  x.fwd            = 1'b1;
  x.owner          = 0;
  x.snp_targets    = 4'b0001;
  x.snp_op         = SnpUnique;
  x.grant_state    = StateE;
  x.way            = 4'd3;
  x.holders_before = 4'b0001;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd3;
  expect_cd(1, 8'h30, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(1), 1);
  exp_rep.push_back('{trk: 30, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd3,
                        presence: 4'b0001,
                        is_unique: 1'b1,
                        owner: 6'd3
                    }
                    });
  push_alloc(x);
  wait_release(30, alloc_cycle[30]);
  knob[0].delay = 3;
  run_read(30, ReqReadShared, LineB, 2, 8'h31);

  $display("A read of the line while the mark waits for the pipeline gets poison");
  mark_block = 1'b1;
  exp_mark.push_back(LineA);
  while (rsp_cycle[0].size() == 0) @(posedge clk);
  reads         = reads_of(LineA);
  x             = mk_alloc(31, ReqReadShared, LineA, 2, 8'h32, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  x.way         = 4'd3;
  expect_cd(2, 8'h32, StateI, 1'b1, '0);
  expect_removal(31, LineA, 2);
  push_alloc(x);
  wait_cycles(60);
  check(cd_seen[2].exists(8'h32) == 0, "read answered while the mark waits");
  mark_block = 1'b0;
  drain();
  check(writes_of(LineA) == 0, "late dirty data written");
  check(reads_of(LineA) == reads, "read of the old line while it is being marked");
  check(mark_log.size() == 1 && mark_log[0] == LineA, "one mark of the line");
endtask

// A read from memory for the core that owes an abandoned snoop's answer, made
// while the entry lists that core as Unique holder, is poisoned until the
// answer arrives, and so is every read of the line while the late dirty
// answer's mark waits. Other reads of the line get memory's data.
task automatic holder_read(trk_idx_t t, txn_id_t txn, bit poisoned);
  trk_alloc_t x;
  x                = mk_alloc(t, ReqReadShared, LineA, 0, txn, FlowRead);
  x.mem_read       = 1'b1;
  x.grant_state    = StateE;
  x.holders_before = 4'b0001;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd8;
  if (poisoned) begin
    expect_cd(0, txn, StateI, 1'b1, '0);
  end else begin
    expect_cd(0, txn, StateE, 1'b0, mem[LineA]);
  end
  push_alloc(x);
endtask

// Tracker t takes core c's dirty line for a ReadUnique, and core c never answers
task automatic lose_forward(trk_idx_t t, line_addr_t a, int c, port_idx_t port, txn_id_t txn);
  trk_alloc_t x;
  set_line(c, a, StateM, random_line());
  knob[c].drop_resp = 1'b1;
  knob[c].drop_data = 1'b1;
  x                 = mk_alloc(t, ReqReadUnique, a, port, txn, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = core_idx_t'(c);
  x.snp_targets     = core_mask_t'(1) << c;
  x.snp_op          = SnpUnique;
  x.grant_state     = StateE;
  x.way             = 4'd3;
  x.holders_before  = core_mask_t'(1) << c;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd8;
  expect_cd(port, txn, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, a, key_of(port), port);
  exp_rep.push_back('{trk: t, addr: a,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd3,
                        presence: core_mask_t'(1) << c,
                        is_unique: 1'b1,
                        owner: 6'd8
                    }
                    });
  push_alloc(x);
  drain();
  knob[c].drop_resp = 1'b0;
  knob[c].drop_data = 1'b0;
endtask

// A read from core 2 with no entry, made while a late dirty answer's mark of
// its line waits
task automatic marked_read(trk_idx_t t, line_addr_t a, txn_id_t txn);
  trk_alloc_t x;
  x             = mk_alloc(t, ReqReadShared, a, 2, txn, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(2, txn, StateI, 1'b1, '0);
  expect_removal(t, a, 2);
  push_alloc(x);
endtask

task automatic test_late_own_read();
  trk_gen_t    gen_a;
  trk_gen_t    gen_c;
  trk_gen_t    gen_d;
  int unsigned reads;
  snp_timeout = 30;
  mem[LineA]  = random_line();
  mem[LineB]  = random_line();
  mem[LineC]  = random_line();
  mem[LineD]  = random_line();

  $display("Core 0 never answers a SnpUnique of tracker 30, which times out");
  lose_forward(30, LineA, 0, 1, 8'h30);
  gen_a = last_gen[30];
  check(kept_owes(30, 0, cycle), "core 0 does not owe the abandoned snoop");

  $display("Core 0 reads the line as its Unique holder before tracker 30 starts again: poison");
  reads = reads_of(LineA);
  holder_read(31, 8'h31, 1'b1);
  drain();
  check(reads_of(LineA) == reads + 1, "the poisoned read did not reach memory once");

  $display("Core 2, and core 0 with no entry, read the line from memory meanwhile");
  run_read(32, ReqReadShared, LineA, 2, 8'h32);
  drain();
  run_read(33, ReqReadShared, LineA, 0, 8'h33);
  drain();

  $display("The record is kept when tracker 30 starts again, and still poisons the read");
  run_read(30, ReqReadShared, LineB, 3, 8'h34);
  drain();
  check(kept_owes(30, 0, cycle), "the kept record of core 0 was dropped at the start");
  holder_read(35, 8'h35, 1'b1);
  drain();

  $display("A partial WriteUnique of core 0 as Unique holder fails and marks the line");
  begin
    trk_alloc_t   w;
    int unsigned  writes;
    repair_info_t info;
    writes           = writes_of(LineA);
    w                = mk_alloc(38, ReqWriteUnique, LineA, 0, 8'h3D, FlowWriteUnique);
    w.req.mask       = random_mask() & ~byte_mask_t'(1);
    w.mem_read       = 1'b1;
    w.holders_before = 4'b0001;
    w.unique_before  = 1'b1;
    w.owner_before   = 6'd8;
    info             = '0;
    info.owner       = 6'd8;
    expect_wgo(0, 8'h3D, random_line(), 1'b1);
    expect_comp(0, 8'h3D, StateI, 1'b1);
    exp_rep.push_back('{trk: 38, addr: LineA, info: info});
    push_alloc(w);
    drain();
    check(writes_of(LineA) == writes, "the failed WriteUnique wrote the line");
  end

  $display("While the marks of three late dirty answers wait, reads of the lines get poison");
  lose_forward(40, LineC, 1, 3, 8'h38);
  gen_c = last_gen[40];
  lose_forward(42, LineD, 3, 1, 8'h3A);
  gen_d = last_gen[42];
  run_read(42, ReqReadShared, LineB, 0, 8'h3B);
  drain();
  mark_block = 1'b1;
  exp_mark.push_back(LineA);
  exp_mark.push_back(LineC);
  exp_mark.push_back(LineD);
  send_late(0, 30, gen_a, 1'b0, 1'b1, '0);
  send_late(1, 40, gen_c, 1'b0, 1'b1, '0);
  send_late(3, 42, gen_d, 1'b0, 1'b1, '0);
  wait_cycles(6);
  marked_read(36, LineA, 8'h36);
  marked_read(41, LineC, 8'h39);
  marked_read(43, LineD, 8'h3C);
  wait_cycles(100);
  mark_block = 1'b0;
  drain();
  check(mark_log.size() >= 3, "the lines were not marked");
  check(!kept_owes(30, 0, cycle) && !kept_owes(40, 1, cycle) && !kept_owes(42, 3, cycle),
        "an answer is still owed");

  $display("With nothing owed, core 0's read as Unique holder gets memory's data");
  holder_read(37, 8'h37, 1'b0);
  drain();
endtask

// An invalidation of one sharer whose answer is lost: poisoned CompData,
// record and a repair that lists the sharer as before
task automatic lose_invalidation(trk_idx_t t, line_addr_t a, int core, port_idx_t port,
                                 txn_id_t txn);
  trk_alloc_t x;
  if (!mem.exists(a)) mem[a] = random_line();
  set_line(core, a, StateS, mem[a]);
  x                = mk_alloc(t, ReqReadUnique, a, port, txn, FlowRead);
  x.mem_read       = 1'b1;
  x.grant_state    = StateE;
  x.snp_targets    = core_mask_t'(1) << core;
  x.snp_op         = SnpInvalidate;
  x.way            = 4'd6;
  x.holders_before = core_mask_t'(1) << core;
  x.owner_before   = 6'd6;
  expect_cd(port, txn, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, a, key_of(port), port);
  exp_rep.push_back('{trk: t, addr: a,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd6,
                        presence: core_mask_t'(1) << core,
                        is_unique: 1'b0,
                        owner: 6'd6
                    }
                    });
  push_alloc(x);
endtask

task automatic send_late(int core, trk_idx_t t, trk_gen_t gen, bit fwd, bit dirty,
                         line_data_t data);
  arsp_msg_t r;
  adat_msg_t h;
  r       = '0;
  r.op    = ArspSnpResp;
  r.trk   = t;
  r.gen   = gen;
  r.state = StateI;
  r.fwd   = fwd;
  r.dirty = dirty;
  arsp_q[core].push_back('{due: cycle + 1, msg: r});
  if (fwd) begin
    h       = '0;
    h.op    = AdatSnpData;
    h.trk   = t;
    h.gen   = gen;
    h.state = StateI;
    h.dirty = dirty;
    queue_line(core, cycle + 1, h, data);
  end
endtask

// Two abandoned snoops of one tracker by two cores are both kept, the tracker
// skips both generations when its counter wraps, and late answers after that
// are dropped
task automatic test_late_two_cores();
  trk_alloc_t x;
  line_data_t d;
  trk_gen_t   gen_a;
  trk_gen_t   gen_b;
  snp_timeout = 30;
  d           = random_line();
  mem[LineA]  = random_line();

  $display("Tracker 40 loses core 0's dirty forward, then core 1's invalidation");
  set_line(0, LineA, StateM, d);
  knob[0].drop_resp = 1'b1;
  knob[0].drop_data = 1'b1;
  x                 = mk_alloc(40, ReqReadUnique, LineA, 2, 8'h40, FlowRead);
  x.fwd             = 1'b1;
  x.owner           = 0;
  x.snp_targets     = 4'b0001;
  x.snp_op          = SnpUnique;
  x.grant_state     = StateE;
  x.way             = 4'd3;
  x.holders_before  = 4'b0001;
  x.unique_before   = 1'b1;
  x.owner_before    = 6'd3;
  expect_cd(2, 8'h40, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(2), 2);
  exp_rep.push_back('{trk: 40, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd3,
                        presence: 4'b0001,
                        is_unique: 1'b1,
                        owner: 6'd3
                    }
                    });
  push_alloc(x);
  wait_release(40, alloc_cycle[40]);
  gen_a = last_gen[40];
  knob[0].drop_resp = 1'b0;
  knob[0].drop_data = 1'b0;
  knob[1].drop_resp = 1'b1;
  lose_invalidation(40, LineB, 1, 3, 8'h41);
  drain();
  gen_b = last_gen[40];
  knob[1].drop_resp = 1'b0;
  check(gen_a != gen_b, "both abandoned snoops carry one generation");
  check(kept_m[40][0] && kept_m[40][1] && kept_gen_m[40][0] == gen_a && kept_gen_m[40][1] == gen_b,
        "model keeps both abandoned snoops");
  check(fenced == '0 && fence_count[0] == 0 && fence_count[1] == 0,
        "a core fenced for one abandoned snoop");

  $display("Tracker 40 is reused %0d times and skips generations %0d and %0d", 260, gen_a, gen_b);
  for (int i = 0; i < 260; i++) begin
    line_addr_t a;
    a = line_addr_t'(32'h0300_0000 + i);
    mem[a] = random_line();
    set_line(3, a, StateS, mem[a]);
    x             = mk_alloc(40, ReqReadUnique, a, 2, txn_id_t'(i), FlowRead);
    x.mem_read    = 1'b1;
    x.grant_state = StateE;
    x.snp_targets = 4'b1000;
    x.snp_op      = SnpInvalidate;
    expect_cd(2, txn_id_t'(i), StateE, 1'b0, mem[a]);
    push_alloc(x);
    wait_release(40, cycle);
    check(last_gen[40] != gen_a && last_gen[40] != gen_b, $sformatf(
          "kept generation %0d given out again", last_gen[40]));
  end
  drain();

  $display("Late answers after the counter passed the kept generations are dropped");
  set_line(0, LineC, StateE, mem.exists(LineC) ? mem[LineC] : random_line());
  if (!mem.exists(LineC)) mem[LineC] = cache[0][LineC].data;
  knob[0].delay = 25;
  x             = mk_alloc(40, ReqReadShared, LineC, 2, 8'h42, FlowRead);
  x.fwd         = 1'b1;
  x.owner       = 0;
  x.snp_targets = 4'b0001;
  x.snp_op      = SnpShared;
  x.grant_state = StateS;
  expect_cd(2, 8'h42, StateS, 1'b0, mem[LineC]);
  push_alloc(x);
  while (snp_log[0].size() == 0 || snp_log[0][$].addr != LineC) @(posedge clk);
  exp_mark.push_back(LineA);
  send_late(0, 40, gen_a, 1'b1, 1'b1, d);
  send_late(1, 40, gen_b, 1'b0, 1'b0, '0);
  drain();
  knob[0].delay = 3;
  check(cd_seen[2][8'h42].first_cycle >= snp_cycle[0][$] + 25, "late answer taken as current");
  check(writes_of(LineA) == 0 && writes_of(LineC) == 0, "late data written");
  check(!kept_owes(40, 0, cycle) && !kept_owes(40, 1, cycle), "kept snoops still owed");
  check(fenced == '0, "a core fenced");
endtask

// A second abandoned snoop of one tracker by the same core fences the core.
// A fenced core's answers are dropped, and its queued snoops are never sent.
task automatic test_late_fence();
  trk_alloc_t  x;
  trk_gen_t    gen_a;
  trk_gen_t    gen_b;
  int unsigned sent1;
  int unsigned sent2;
  snp_timeout = 30;
  mem[LineA]  = random_line();
  mem[LineB]  = random_line();

  $display("Core 1 loses two invalidations of tracker 41: fenced at the second timeout");
  knob[1].drop_resp = 1'b1;
  lose_invalidation(41, LineA, 1, 0, 8'h50);
  wait_release(41, alloc_cycle[41]);
  gen_a = last_gen[41];
  lose_invalidation(41, LineB, 1, 0, 8'h51);
  drain();
  gen_b = last_gen[41];
  knob[1].drop_resp = 1'b0;
  check(fence_count[1] == 1 && fenced == 4'b0010, $sformatf(
        "core 1 fenced %0d times, FENCED %b", fence_count[1], fenced));
  check(fence_cycle[1] == alloc_cycle[41] + 31, "fence request not in the cycle after the timeout");

  $display("Late answers of the fenced core are dropped, a dirty one marks nothing");
  sent1 = snp_log[1].size();
  send_late(1, 41, gen_a, 1'b1, 1'b1, random_line());
  send_late(1, 41, gen_b, 1'b0, 1'b1, '0);
  drain();
  check(mark_log.size() == 0, "a fenced core's late dirty answer marked its line");

  $display("An invalidation of the fenced core and a live one: the fenced one counts as silent");
  set_line(2, LineC, StateS, '0);
  x                = mk_alloc(41, ReqReadUnique, LineC, 0, 8'h52, FlowRead);
  x.mem_read       = 1'b1;
  x.grant_state    = StateE;
  x.snp_targets    = 4'b0110;
  x.snp_op         = SnpInvalidate;
  x.holders_before = 4'b0110;
  x.owner_before   = 6'd6;
  expect_cd(0, 8'h52, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineC, key_of(0), 0);
  exp_rep.push_back('{trk: 41, addr: LineC,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd9,
                        presence: 4'b0010,
                        is_unique: 1'b0,
                        owner: 6'd6
                    }
                    });
  push_alloc(x);
  drain();
  check(snp_log[1].size() == sent1, "snoop sent to a fenced core");

  $display("A snoop queued for core 2 when it is fenced is never sent and times out");
  starve_core(2, 44, 8'h60);
  sent2 = link_log[2].size();
  lose_invalidation(42, LineD, 2, 0, 8'h61);
  wait_cycles(10);
  @(negedge clk);
  fenced[2] = 1'b1;
  link_credit_pct[2] = 100;
  drain();
  check(link_log[2].size() == sent2 && snp_log[2][$].trk != 42,
        "queued snoop sent to a fenced core");

  $display("The current answer of a core fenced after its snoop left is dropped");
  knob[3].delay = 20;
  lose_invalidation(43, LineE, 3, 0, 8'h62);
  while (snp_log[3].size() == 0 || snp_log[3][$].trk != 43) @(posedge clk);
  wait_cycles(2);
  @(negedge clk);
  fenced[3] = 1'b1;
  drain();
  knob[3].delay = 3;
  check(rsp_cycle[3].size() != 0, "core 3 never answered");
  check(fence_count[2] == 0 && fence_count[3] == 0, "fence requested for a fenced core");
endtask

// The kept snoop's SnpResp counts from the cycle after it arrives at the
// tracker's next timeout too: one the cycle before keeps its core from being
// fenced, one in the timeout cycle fences it
task automatic test_late_fence_edge();
  arsp_msg_t   r;
  trk_gen_t    gen_a;
  trk_gen_t    gen_b;
  int unsigned last_alloc;
  int unsigned timeout_at;
  snp_timeout = 30;
  knob[1].drop_resp = 1'b1;
  r = '0;
  r.op = ArspSnpResp;
  r.trk = 46;
  r.state = StateI;

  $display("Core 1 abandons a snoop of tracker 46");
  lose_invalidation(46, LineA, 1, 0, 8'h70);
  wait_release(46, alloc_cycle[46]);
  gen_a = last_gen[46];

  $display("Its answer arrives the cycle before the next timeout: kept again, not fenced");
  last_alloc = alloc_cycle[46];
  lose_invalidation(46, LineB, 1, 0, 8'h71);
  while (alloc_cycle[46] == last_alloc) @(posedge clk);
  timeout_at = alloc_cycle[46] + snp_timeout;
  r.gen = gen_a;
  arsp_q[1].push_back('{due: timeout_at - 1, msg: r});
  wait_release(46, alloc_cycle[46]);
  gen_b = last_gen[46];
  check(rsp_cycle[1].size() != 0 && rsp_cycle[1][$] == timeout_at - 1,
        "late answer not taken the cycle before the timeout");
  check(gen_b != gen_a && fence_count[1] == 0 && fenced == '0, "core 1 fenced");

  $display("Its next answer arrives in the timeout cycle: fenced");
  last_alloc = alloc_cycle[46];
  lose_invalidation(46, LineC, 1, 0, 8'h72);
  while (alloc_cycle[46] == last_alloc) @(posedge clk);
  timeout_at = alloc_cycle[46] + snp_timeout;
  r.gen = gen_b;
  arsp_q[1].push_back('{due: timeout_at, msg: r});
  drain();
  knob[1].drop_resp = 1'b0;
  check(rsp_cycle[1][$] == timeout_at, "late answer not taken in the timeout cycle");
  check(fence_count[1] == 1 && fenced == 4'b0010, $sformatf(
        "core 1 fenced %0d times, FENCED %b", fence_count[1], fenced));
  check(fence_cycle[1] == timeout_at + 1, "fence request not in the cycle after the timeout");
endtask

// A fenced core gets no snoop and its FlushDone is dropped
task automatic test_fenced();
  trk_alloc_t x;
  arsp_msg_t  a;
  line_data_t old_b;
  line_data_t w;
  mem[LineA] = random_line();

  $display("Invalidation of a fenced core and a live one: the fenced one counts as silent");
  snp_timeout = 40;
  fenced = 4'b0010;
  set_line(1, LineA, StateS, mem[LineA]);
  set_line(2, LineA, StateS, mem[LineA]);
  x                = mk_alloc(8, ReqReadUnique, LineA, 0, 8'h08, FlowRead);
  x.mem_read       = 1'b1;
  x.grant_state    = StateE;
  x.snp_targets    = 4'b0110;
  x.snp_op         = SnpInvalidate;
  x.holders_before = 4'b0110;
  x.owner_before   = 6'd8;
  expect_cd(0, 8'h08, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(0), 0);
  exp_rep.push_back('{trk: 8, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd8,
                        presence: 4'b0010,
                        is_unique: 1'b0,
                        owner: 6'd8
                    }
                    });
  push_alloc(x);
  drain();
  snp_timeout = 0;
  check(snp_log[1].size() == 0 && snp_log[2].size() == 1, "snoops of a fenced core");
  check(cd_seen[0][8'h08].first_cycle >= alloc_cycle[8] + 40, "poison before the timeout");

  $display("SnpFlushAll goes only to cores that are not fenced, a fenced FlushDone is dropped");
  flush_snp_req = 4'b0011;
  wait_cycles(40);
  check(flush_link_cycle[0].size() == 1 && flush_link_cycle[1].size() == 0,
        "SnpFlushAll to a fenced core");
  a    = '0;
  a.op = ArspFlushDone;
  arsp_q[1].push_back('{due: cycle + 1, msg: a});
  wait_cycles(10);
  check(flush_done_count[1] == 0, "FlushDone of a fenced core taken");
  flush_snp_req = '0;
  drain();

  $display("WriteBack of a fenced core: WriteGo, valid data dropped");
  mem[LineB] = random_line();
  old_b      = mem[LineB];
  x          = mk_alloc(9, ReqWriteBack, LineB, 1, 8'h09, FlowFlushWriteBack);
  x.err      = 1'b1;
  expect_wgo(1, 8'h09, random_line(), 1'b1);
  push_alloc(x);
  drain();
  check(writes_of(LineB) == 0, "fenced WriteBack wrote memory");
  check_mem(LineB, old_b, "fenced WriteBack");
  check(release_cycle[9] > alloc_cycle[9], "fenced WriteBack tracker not released");

  $display("Flush-mode WriteBack of a live core: data written");
  x = mk_alloc(10, ReqWriteBack, LineC, 0, 8'h0a, FlowFlushWriteBack);
  w = random_line();
  expect_wgo(0, 8'h0a, w, 1'b1);
  push_alloc(x);
  drain();
  check_mem(LineC, w, "flush-mode WriteBack");
endtask

// A core fenced in the cycle of a decision that snoops it is never snooped and
// counts as silent at the timeout, so the line is repaired and poisoned
task automatic test_fence_decision();
  trk_alloc_t x;
  line_data_t d;
  line_data_t w;
  line_data_t old_b;
  snp_timeout = 40;
  d           = random_line();
  w           = random_line();
  mem[LineA]  = random_line();
  mem[LineB]  = random_line();
  old_b       = mem[LineB];

  $display("Core 2 holds line A in M and is fenced as core 1's ReadUnique is decided");
  set_line(2, LineA, StateM, d);
  x                = mk_alloc(20, ReqReadUnique, LineA, 1, 8'h20, FlowRead);
  x.fwd            = 1'b1;
  x.owner          = 2;
  x.snp_targets    = 4'b0100;
  x.snp_op         = SnpUnique;
  x.grant_state    = StateE;
  x.way            = 4'd2;
  x.holders_before = 4'b0100;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd9;
  expect_cd(1, 8'h20, StateI, 1'b1, '0);
  expect_err(ErrSnpTimeout, LineA, key_of(1), 1);
  exp_rep.push_back('{trk: 20, addr: LineA,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd2,
                        presence: 4'b0100,
                        is_unique: 1'b1,
                        owner: 6'd9
                    }
                    });
  fence_on_alloc = 4'b0100;
  push_alloc(x);
  drain();
  check(fenced == 4'b0100 && fence_count[2] == 0, $sformatf("FENCED %b", fenced));
  check(snp_log[2].size() == 0 && link_log[2].size() == 0, "snoop sent to the fenced core");
  check(cd_seen[1][8'h20].first_cycle >= alloc_cycle[20] + 40, "poison before the timeout");
  check(reads_of(LineA) == 0 && writes_of(LineA) == 0, "memory accessed for the fenced owner");
  check(cache[2][LineA].state == StateM, "fenced core lost its copy");

  $display("Core 3 holds line B in M and is fenced as core 0's full WriteUnique is decided");
  set_line(3, LineB, StateM, d);
  x                = mk_alloc(21, ReqWriteUnique, LineB, 0, 8'h21, FlowWriteUnique);
  x.snp_targets    = 4'b1000;
  x.snp_op         = SnpCleanInvalid;
  x.way            = 4'd3;
  x.holders_before = 4'b1000;
  x.unique_before  = 1'b1;
  x.owner_before   = 6'd10;
  expect_wgo(0, 8'h21, w, 1'b1);
  expect_comp(0, 8'h21, StateI, 1'b1);
  expect_err(ErrSnpTimeout, LineB, key_of(0), 0);
  exp_rep.push_back('{trk: 21, addr: LineB,
                    info: '{
                        remove: 1'b0,
                        core: '0,
                        way: 4'd3,
                        presence: 4'b1000,
                        is_unique: 1'b1,
                        owner: 6'd10
                    }
                    });
  fence_on_alloc = 4'b1000;
  push_alloc(x);
  drain();
  check(fenced == 4'b1100 && fence_count[3] == 0, $sformatf("FENCED %b", fenced));
  check(snp_log[3].size() == 0 && link_log[3].size() == 0, "snoop sent to the fenced core");
  check(comp_cycle[0][8'h21] >= alloc_cycle[21] + 40, "Comp before the timeout");
  check(writes_of(LineB) == 0 && reads_of(LineB) == 0, "WriteUnique reached memory");
  check_mem(LineB, old_b, "WriteUnique over a fenced owner");
endtask

// Allocation of a held tracker
function automatic trk_alloc_t mk_hold(trk_idx_t trk, alloc_kind_e kind, req_op_e op,
                                       line_addr_t addr, port_idx_t port, txn_id_t txn);
  trk_alloc_t a;
  a      = mk_alloc(trk, op, addr, port, txn, FlowEvict);
  a.kind = kind;
  return a;
endfunction

// Evict that a woken tracker runs when it comes back
task automatic run_evict(trk_idx_t t, line_addr_t addr, port_idx_t port, txn_id_t txn);
  trk_alloc_t x;
  x = mk_alloc(t, ReqEvict, addr, port, txn, FlowEvict);
  expect_comp(port, txn, StateI, 1'b0);
  push_alloc(x);
endtask

// Read from memory that a woken tracker runs when it comes back
task automatic run_read(trk_idx_t t, req_op_e op, line_addr_t addr, port_idx_t port, txn_id_t txn);
  trk_alloc_t x;
  if (!mem.exists(addr)) mem[addr] = random_line();
  x             = mk_alloc(t, op, addr, port, txn, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(port, txn, StateE, 1'b0, mem[addr]);
  push_alloc(x);
endtask

// Requests on a locked page: held outside the CAM, woken in order after the unlock
task automatic test_page_wait();
  trk_alloc_t x;
  ack_delay = 30;

  $display("Three requests on the locked page hold no line and stay allocated");
  page_lock = 1'b1;
  push_alloc(mk_hold(10, AllocPageWait, ReqReadShared, LineA, 0, 8'h10));
  push_alloc(mk_hold(12, AllocPageWait, ReqReadUnique, LineB, 1, 8'h12));
  push_alloc(mk_hold(11, AllocPageWait, ReqEvict, LineC, 2, 8'h11));
  wait_cycles(60);
  check(woken_q.size() == 0, "tracker woken while the page is locked");
  check(cam_valid == '0, "held trackers in the CAM");
  check(!drain_busy, "held trackers count against the drain");
  check(release_cycle[10] == 0 && release_cycle[11] == 0 && release_cycle[12] == 0,
        "held tracker released");

  $display("Unlock: they wake in the order they were held");
  page_lock = 1'b0;
  wait_woken(10);
  wait_woken(12);
  wait_woken(11);
  run_read(10, ReqReadShared, LineA, 0, 8'h10);
  run_read(12, ReqReadUnique, LineB, 1, 8'h12);
  run_evict(11, LineC, 2, 8'h11);
  drain();

  $display("A woken head waiter on the locked page hands its line to the next waiter");
  handover_seen = '0;
  run_read(20, ReqReadUnique, LineD, 0, 8'h20);
  x          = mk_alloc(21, ReqReadShared, LineD, 1, 8'h21, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 20;
  push_alloc(x);
  x          = mk_alloc(22, ReqEvict, LineD, 2, 8'h22, FlowEvict);
  x.kind     = AllocWait;
  x.line_trk = 20;
  push_alloc(x);
  wait_cycles(4);
  page_lock = 1'b1;
  wait_woken(21);
  check(handover_to[20] == 21, "hand-over from the retiring tracker");
  push_alloc(mk_hold(21, AllocPageWait, ReqReadShared, LineD, 1, 8'h21));
  wait_woken(22);
  check(handover_seen[21] && handover_to[21] == 22, "the held head waiter hands its line on");
  check(release_cycle[21] == 0, "the held head waiter stays allocated");
  run_evict(22, LineD, 2, 8'h22);
  wait_cycles(80);
  check(release_cycle[22] > release_cycle[20], "the waiter behind the held one completes");
  check(woken_q.size() == 0, "held head waiter woken while the page is locked");
  check(!drain_busy, "only a held tracker left, yet drain_busy");
  page_lock = 1'b0;
  wait_woken(21);
  run_read(21, ReqReadShared, LineD, 1, 8'h21);
  drain();
  check(release_cycle[21] > release_cycle[22], "held head waiter served last");
  $display("%0d held trackers woken", hold_wakes);
endtask

// Requests held by the recovery sequence, with a page lock at the same time
task automatic test_suspend();
  trk_alloc_t x;
  line_data_t w;
  w         = random_line();
  ack_delay = 30;

  $display("Requests suspended by recovery, and a WriteBack that passes a suspended head");
  rcv_active = 1'b1;
  push_alloc(mk_hold(30, AllocSuspend, ReqReadShared, LineA, 0, 8'h30));
  push_alloc(mk_hold(31, AllocSuspend, ReqCleanUnique, LineB, 1, 8'h31));
  run_read(32, ReqReadUnique, LineC, 0, 8'h32);
  x          = mk_alloc(33, ReqReadShared, LineC, 2, 8'h33, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 32;
  push_alloc(x);
  x          = mk_alloc(34, ReqWriteBack, LineC, 3, 8'h34, FlowFlushWriteBack);
  x.kind     = AllocWait;
  x.line_trk = 32;
  push_alloc(x);
  wait_woken(33);
  push_alloc(mk_hold(33, AllocSuspend, ReqReadShared, LineC, 2, 8'h33));
  wait_woken(34);
  check(handover_to[33] == 34, "the suspended head waiter hands its line to the WriteBack");
  x = mk_alloc(34, ReqWriteBack, LineC, 3, 8'h34, FlowFlushWriteBack);
  expect_wgo(3, 8'h34, w, 1'b1);
  push_alloc(x);

  $display("A page unlock during recovery wakes only the page-waiting tracker");
  page_lock = 1'b1;
  push_alloc(mk_hold(35, AllocPageWait, ReqReadOnce, LineE, 4, 8'h35));
  wait_cycles(30);
  page_lock = 1'b0;
  wait_woken(35);
  run_evict(35, LineE, 3, 8'h35);
  wait_cycles(100);
  check(woken_q.size() == 0, "suspended tracker woken during recovery");
  check(writes_of(LineC) == 1, "flush-mode WriteBack written during recovery");
  check(!drain_busy, "only suspended trackers left, yet drain_busy");

  $display("End of recovery: suspended trackers wake in the order they were suspended");
  rcv_active = 1'b0;
  wait_woken(30);
  wait_woken(31);
  wait_woken(33);
  run_read(30, ReqReadShared, LineA, 0, 8'h30);
  run_evict(31, LineB, 1, 8'h31);
  run_read(33, ReqReadShared, LineC, 2, 8'h33);
  drain();
  check_mem(LineC, w, "flush-mode WriteBack data");
  check(release_cycle[33] > release_cycle[34], "suspended head waiter served after the WriteBack");
endtask

// Wake order of both queues under a slow wake port
task automatic test_wake_order();
  int          order      [20];
  bit          is_page    [20];
  trk_idx_t    expect_page[ $];
  trk_idx_t    expect_susp[ $];
  trk_idx_t    woke       [ $];
  int unsigned start;

  $display("Twenty trackers held in shuffled order, page and recovery mixed");
  for (int i = 0; i < 20; i++) order[i] = 2 * i + 3;
  order.shuffle();
  page_lock      = 1'b1;
  rcv_active     = 1'b1;
  wake_ready_pct = 25;
  for (int i = 0; i < 20; i++) begin
    is_page[i] = $urandom_range(1);
    push_alloc(mk_hold(
               trk_idx_t'(order[i]),
               is_page[i] ? AllocPageWait : AllocSuspend,
               ReqEvict,
               line_addr_t'(32'h0300_0000 + i * 32'h41),
               port_idx_t'(i % NumPorts),
               txn_id_t'(i)
               ));
    if (is_page[i]) expect_page.push_back(trk_idx_t'(order[i]));
    else expect_susp.push_back(trk_idx_t'(order[i]));
    // Let the last ones meet the unlock on their way in
    if (i == 15) page_lock = 1'b0;
    @(posedge clk);
  end
  wait_cycles(40);

  $display("Page waiters leave first, suspended trackers after the end of recovery");
  start = cycle;
  while (woken_q.size() < expect_page.size() && cycle - start < 2000) @(posedge clk);
  woke = woken_q;
  check(woke == expect_page, "page-waiting trackers left out of order");
  wait_cycles(30);
  check(woken_q.size() == expect_page.size(), "a suspended tracker left during recovery");
  rcv_active = 1'b0;
  start = cycle;
  while (woken_q.size() < 20 && cycle - start < 2000) @(posedge clk);
  woke = woken_q[expect_page.size():$];
  check(woke == expect_susp, "suspended trackers left out of order");
  woken_q.delete();
  for (int i = 0; i < 20; i++) begin
    run_evict(trk_idx_t'(order[i]), line_addr_t'(32'h0300_0000 + i * 32'h41),
              port_idx_t'(i % NumPorts), txn_id_t'(i));
  end
  drain();
  $display("%0d held trackers woken", hold_wakes);
endtask

// Drain status for active, waiting, parked and held trackers
task automatic test_drain_busy();
  trk_alloc_t x;
  ack_delay = 40;

  $display("Idle unit is drained");
  wait_cycles(5);
  check(!drain_busy, "drain_busy when idle");

  $display("An active tracker and its waiter keep it busy until both retire");
  run_read(5, ReqReadUnique, LineA, 0, 8'h05);
  x          = mk_alloc(6, ReqReadShared, LineA, 1, 8'h06, FlowRead);
  x.kind     = AllocWait;
  x.line_trk = 5;
  push_alloc(x);
  wait_cycles(3);
  check(drain_busy, "drain_busy low with an active tracker");
  wait_woken(6);
  check(drain_busy, "drain_busy low with a woken waiter");
  run_read(6, ReqReadShared, LineA, 1, 8'h06);
  drain();
  wait_cycles(2);
  check(!drain_busy, "drain_busy after the last retirement");

  $display("A parked tracker does not count until a retirement wakes it");
  x      = mk_alloc(7, ReqReadShared, LineB, 2, 8'h07, FlowRead);
  x.kind = AllocPark;
  push_alloc(x);
  wait_cycles(10);
  check(!drain_busy, "a parked tracker counts against the drain");
  run_evict(8, LineC, 3, 8'h08);
  wait_woken(7);
  check(drain_busy, "drain_busy low with a woken parked tracker");
  run_read(7, ReqReadShared, LineB, 2, 8'h07);
  drain();
  $display("drain_busy checked high %0d and low %0d times", drain_high_checks, drain_low_checks);
endtask

// Snoop lines to a core through several trackers
task automatic snoop_core(trk_idx_t first, int n, int core, int requester, txn_id_t txn0);
  trk_alloc_t x;
  for (int i = 0; i < n; i++) begin
    line_addr_t a;
    a = line_addr_t'(32'h0400_0000 + first * 32'h100 + i);
    mem[a] = random_line();
    set_line(core, a, StateS, mem[a]);
    x = mk_alloc(
        trk_idx_t'(first + i),
        ReqReadUnique,
        a,
        port_idx_t'(requester),
        txn_id_t'(txn0 + i),
        FlowRead
    );
    x.mem_read = 1'b1;
    x.grant_state = StateE;
    x.snp_targets = core_mask_t'(1) << core;
    x.snp_op = SnpInvalidate;
    expect_cd(port_idx_t'(requester), txn_id_t'(txn0 + i), StateE, 1'b0, mem[a]);
    push_alloc(x);
  end
endtask

// SnpFlushAll and FlushDone of the recovery sequence
task automatic test_flush();
  arsp_msg_t   a;
  int unsigned start;

  $display("SnpFlushAll to every core, request held high past FlushDone");
  flush_snp_req = '1;
  start = cycle;
  while ((flush_done_count[0] == 0 || flush_done_count[1] == 0 || flush_done_count[2] == 0 ||
          flush_done_count[3] == 0) && cycle - start < 500) begin
    @(posedge clk);
  end
  wait_cycles(40);
  for (int c = 0; c < NumCores; c++) begin
    check(flush_link_cycle[c].size() == 1, $sformatf(
          "core %0d got %0d SnpFlushAll", c, flush_link_cycle[c].size()));
    check(flush_done_count[c] == 1, $sformatf(
          "core %0d: %0d FlushDone reported", c, flush_done_count[c]));
  end
  flush_snp_req = '0;
  wait_cycles(5);

  $display("FlushDone without a SnpFlushAll, and from the DMA port, is dropped");
  a    = '0;
  a.op = ArspFlushDone;
  arsp_q[2].push_back('{due: cycle + 2, msg: a});
  arsp_q[4].push_back('{due: cycle + 3, msg: a});
  wait_cycles(20);
  check(flush_done_count[2] == 1 && flush_done_count[0] == 1, "stray FlushDone reported");

  $display("SnpFlushAll after the snoops already queued for core 1, later snoops after it");
  link_credit_pct[1] = 8;
  snp_ready_pct      = 40;
  knob[1].delay      = 2;
  snoop_core(40, 6, 1, 0, 8'h40);
  wait_cycles(8);
  flush_snp_req[1] = 1'b1;
  snoop_core(50, 4, 1, 2, 8'h50);
  start = cycle;
  while (flush_port_cycle[1].size() == 0 && cycle - start < 3000) @(posedge clk);
  check(flush_port_cycle[1].size() == 1, "SnpFlushAll to core 1 not sent");
  // Act as the recovery controller, which drops the request once the SnpFlushAll is sent
  while (!flush_snp_sent[1] && cycle - start < 3000) @(posedge clk);
  flush_snp_req[1] = 1'b0;
  link_credit_pct[1] = 100;
  snp_ready_pct = 100;
  drain();
  check(flush_done_count[1] == 2, "second FlushDone of core 1 not reported");
  check(flush_ahead_n[1] != 0, "no snoop was queued at the request");
  check(link_log[1].size() == 12, $sformatf("core 1 got %0d snoops", link_log[1].size()));
  $display("%0d snoops queued ahead of the SnpFlushAll, %0d held behind it", flush_ahead_n[1],
           snp_after_flush[1]);

  $display("SnpFlushAll to a core whose snoop register is busy, FlushDone late");
  flush_done_delay   = 150;
  link_credit_pct[3] = 0;
  snoop_core(56, LinkSnpCredits, 3, 1, 8'h60);
  wait_cycles(10);
  flush_snp_req[3] = 1'b1;
  wait_cycles(4);
  snoop_core(62, 2, 3, 1, 8'h70);
  wait_cycles(30);
  check(flush_link_cycle[3].size() == 1, "SnpFlushAll sent without a credit");
  link_credit_pct[3] = 30;
  start = cycle;
  while (flush_done_count[3] < 2 && cycle - start < 3000) @(posedge clk);
  flush_snp_req[3] = 1'b0;
  drain();
  check(flush_done_count[3] == 2, "late FlushDone of core 3 not reported");
  check(link_log[3].size() == 8, $sformatf("core 3 got %0d snoops", link_log[3].size()));
  check(link_log[3][1].trk == 56 && link_log[3][4].trk == 59 && link_log[3][5].op == SnpFlushAll,
        "SnpFlushAll not right behind the queued snoops");
  check(snp_after_flush[3] == 2, "later snoops not held behind the SnpFlushAll");
endtask

// Reset with held trackers and a cache flush under way, then the same uses at once
task automatic test_reset_held();
  arsp_msg_t a;

  $display("Held trackers and an outstanding SnpFlushAll when the reset comes");
  page_lock  = 1'b1;
  rcv_active = 1'b1;
  push_alloc(mk_hold(3, AllocPageWait, ReqReadShared, LineA, 0, 8'h03));
  push_alloc(mk_hold(4, AllocSuspend, ReqReadShared, LineB, 1, 8'h04));
  run_read(5, ReqReadUnique, LineC, 2, 8'h05);
  flush_auto         = 1'b0;
  link_credit_pct[1] = 0;
  snoop_core(20, LinkSnpCredits, 1, 3, 8'h20);
  wait_cycles(30);
  flush_snp_req = 4'b0011;
  wait_cycles(30);
  check(flush_link_cycle[0].size() == 1 && flush_link_cycle[1].size() == 0,
        "SnpFlushAll to core 0 only");
  check(drain_busy, "drain_busy low with a read in flight");
  reset_all();

  $display("After the reset nothing is held, owed or flushing");
  wait_cycles(20);
  check(!drain_busy && idle && !wake_valid && cam_valid == '0, "state left over from the reset");
  check(snp_valid == '0, "SnpFlushAll left over from the reset");
  a    = '0;
  a.op = ArspFlushDone;
  arsp_q[0].push_back('{due: cycle + 1, msg: a});
  wait_cycles(10);
  check(flush_done_count[0] == 0, "FlushDone taken for a SnpFlushAll from before the reset");

  $display("Page wait, suspension and flush right after the reset");
  page_lock     = 1'b1;
  rcv_active    = 1'b1;
  flush_snp_req = 4'b0100;
  push_alloc(mk_hold(3, AllocPageWait, ReqReadShared, LineA, 0, 8'h13));
  push_alloc(mk_hold(4, AllocSuspend, ReqReadShared, LineB, 1, 8'h14));
  wait_cycles(30);
  check(flush_done_count[2] == 1, "flush of core 2 after the reset");
  page_lock  = 1'b0;
  rcv_active = 1'b0;
  wait_woken(3);
  wait_woken(4);
  run_read(3, ReqReadShared, LineA, 0, 8'h13);
  run_read(4, ReqReadShared, LineB, 1, 8'h14);
  flush_snp_req = '0;
  drain();
endtask

// Send a mark or check of the re-encryption sequencer and wait for its done
task automatic send_seq_mark(line_addr_t addr, bit is_check);
  int unsigned dones;
  int unsigned start;
  dones = seq_mark_dones;
  start = cycle;
  seq_mark_next = '{
      addr: addr,
      check: is_check,
      keyid: is_check ? keyid_t'(21) : '0,
      port: is_check ? port_idx_t'(4) : '0
  };
  seq_mark_req = 1'b1;
  while (seq_mark_dones == dones) begin
    @(posedge clk);
    if (cycle - start > WatchdogCycles) begin
      fail($sformatf("sequencer mark of line %h never done", addr));
      return;
    end
  end
endtask

// A poison mark of the re-encryption sequencer poisons every running tracker
// on its line. The trackers here were decided before the page lock, and their
// reads wait behind one read that the memory port does not take. A read made
// after the mark carries the poisoned flag, and a read flow ends in poison
// without a record. A read taken before the mark keeps its flag, and its
// tracker poisons the answer. A partial WriteUnique merges over memory as it
// is and completes without err. A check, and a mark of a line without a
// tracker, change nothing.
task automatic test_seq_mark();
  trk_alloc_t x;
  line_data_t exp_d;
  mem[LineA]    = random_line();
  mem[LineB]    = random_line();
  mem[LineC]    = random_line();
  mem[LineD]    = random_line();
  mem[LineE]    = random_line();
  mem_ready_pct = 0;

  $display("Reads of lines A, B, C, E and a partial WriteUnique of D, memory port stalled");
  x             = mk_alloc(40, ReqReadShared, LineA, 0, 8'h40, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(0, 8'h40, StateI, 1'b1, '0);
  expect_removal(40, LineA, 0);
  push_alloc(x);
  x             = mk_alloc(41, ReqReadShared, LineB, 1, 8'h41, FlowRead);
  x.mem_read    = 1'b1;
  x.grant_state = StateE;
  expect_cd(1, 8'h41, StateI, 1'b1, '0);
  expect_removal(41, LineB, 1);
  push_alloc(x);
  x          = mk_alloc(42, ReqReadOnce, LineC, 4, 8'h42, FlowReadOnce);
  x.mem_read = 1'b1;
  expect_cd(4, 8'h42, StateI, 1'b0, mem[LineC]);
  push_alloc(x);
  write_unique(43, LineD, 5, 8'h43, 64'h00ff_0f0f_f000_3c3c, -1, StateI, '0, exp_d);
  run_read(44, ReqReadShared, LineE, 2, 8'h44);
  wait_cycles(40);
  check(mrd_req_valid && mrd_req.req.slot == 40, "tracker 40's read is not the one waiting");
  check(mrd_req_valid && !mrd_req.poisoned, "read of line A poisoned before any mark");

  $display("Page locked: marks of A, B and D, a check of C, a mark of F without a tracker");
  page_lock = 1'b1;
  send_seq_mark(LineA, 1'b0);
  send_seq_mark(LineB, 1'b0);
  send_seq_mark(LineC, 1'b1);
  send_seq_mark(LineD, 1'b0);
  send_seq_mark(LineF, 1'b0);
  wait_cycles(4);
  page_lock = 1'b0;
  check(reads_of(LineA) + reads_of(LineB) + reads_of(LineC) + reads_of(LineD) + reads_of(LineE
        ) == 0, "memory read while the memory port was stalled");
  check(seq_mark_log.size() == 5 && mark_log.size() == 0, "marks not passed on one by one");

  $display("Memory port open: the reads go out and the trackers finish");
  mem_ready_pct = 80;
  drain();
  check(reads_of(LineA) == 1 && poisoned_reads_of(LineA) == 0,
        "read taken before the mark changed its flag");
  check(reads_of(LineB) == 1 && poisoned_reads_of(LineB) == 1,
        "read made after the mark of its line without the poisoned flag");
  check(reads_of(LineD) == 1 && poisoned_reads_of(LineD) == 1,
        "merge read made after the mark of its line without the poisoned flag");
  check(reads_of(LineC) == 1 && poisoned_reads_of(LineC) == 0, "a check poisoned a read");
  check(reads_of(LineE) == 1 && poisoned_reads_of(LineE) == 0, "a mark of line F poisoned a read");
  check_mem(LineD, exp_d, "partial WriteUnique over a marked line");
  check(writes_of(LineA) + writes_of(LineB) + writes_of(LineC) + writes_of(LineE) == 0,
        "write of a line that was only read");
endtask

// A tracker's line counts as marked from its first pending mark until its
// release: after a failed write of a WriteUnique or a WriteBack, and after a
// WriteBack whose data comes flagged invalid. A failed read and writes that
// succeed mark nothing. The marks are held in the pipeline for a while, so that
// the line stays marked past its mark's take.
task automatic test_marked();
  trk_alloc_t  x;
  line_data_t  expected;
  line_data_t  old_b;
  int unsigned lives_before;
  int unsigned cycles_before;
  mem[LineA]    = random_line();
  mem[LineB]    = random_line();
  mem[LineC]    = random_line();
  mem[LineD]    = random_line();
  mem[LineE]    = random_line();
  mem[LineF]    = random_line();
  old_b         = mem[LineB];
  lives_before  = marked_lives;
  cycles_before = marked_cycles;
  repair_delay  = 20;

  $display("Write errors on a WriteUnique and a WriteBack");
  mem_wr_err[LineB] = 1'b1;
  write_unique(41, LineB, 4, 8'h41, '1, -1, StateI, '0, expected);
  expect_comp(4, 8'h41, StateI, 1'b1);
  expect_err(ErrMemWrite, LineB, key_of(4), 4);
  exp_rep.push_back('{trk: 41, addr: LineB, info: '0});
  mem_wr_err[LineC] = 1'b1;
  x = mk_alloc(42, ReqWriteBack, LineC, 1, 8'h42, FlowWriteBack);
  expect_wgo(1, 8'h42, random_line(), 1'b1);
  expect_err(ErrMemWrite, LineC, key_of(1), 1);
  exp_rep.push_back('{trk: 42, addr: LineC, info: '0});
  push_alloc(x);

  $display("WriteBack whose data is flagged invalid");
  x = mk_alloc(43, ReqWriteBack, LineD, 2, 8'h43, FlowWriteBack);
  expect_wgo(2, 8'h43, random_line(), 1'b0);
  expect_lost_data_mark(43, LineD, x.owner_before);
  push_alloc(x);

  $display("Read error, and a WriteUnique and a WriteBack that succeed");
  mem_rd_err[LineA] = 1'b1;
  x                 = mk_alloc(44, ReqReadShared, LineA, 0, 8'h44, FlowRead);
  x.mem_read        = 1'b1;
  x.grant_state     = StateE;
  expect_cd(0, 8'h44, StateI, 1'b1, '0);
  expect_err(ErrMemRead, LineA, key_of(0), 0);
  expect_removal(44, LineA, 0);
  push_alloc(x);
  write_unique(45, LineE, 5, 8'h45, '1, -1, StateI, '0, expected);
  x = mk_alloc(46, ReqWriteBack, LineF, 3, 8'h46, FlowWriteBack);
  expect_wgo(3, 8'h46, random_line(), 1'b1);
  push_alloc(x);
  drain();

  $display("%0d trackers marked, for %0d tracker cycles", marked_lives - lives_before,
           marked_cycles - cycles_before);
  check(marked_lives - lives_before == 3, $sformatf(
        "%0d trackers marked, expected 3", marked_lives - lives_before));
  check(marked_cycles - cycles_before >= 3 * repair_delay,
        "a line was not marked while its mark was written");
  check_mem(LineB, old_b, "failed write leaves memory");
endtask

// A WriteUnique of any mask or a WriteBack that stage D found on a poisoned
// line keeps the line marked from its allocation until its write completes
// without error, or until release if it never writes well, because a
// full-mask WriteUnique and a WriteBack remove the line's entry. Reads of a
// poisoned line and writers on other lines are not marked. The WriteGo of
// port 4 is held for a while, so that its full-mask WriteUnique stays active
// and marked before its write, as it would behind a re-encryption. Port 0
// takes the WriteGo of its full-mask WriteUnique on a poisoned line and then
// stops taking responses, with the WriteGo of a second WriteUnique left in
// the port's output register, so that the first one's Comp stays in its
// tracker after a good write. That tracker must no longer be marked.
task automatic test_poisoned_writers();
  trk_alloc_t  x;
  line_data_t  exp_a;
  line_data_t  exp_b;
  line_data_t  exp_e;
  line_data_t  exp_v;
  line_data_t  exp_w;
  line_data_t  wb_data;
  line_data_t  old_d;
  int unsigned lives_before;
  int unsigned writers_before;
  int unsigned cycles_before;
  int unsigned written_before;
  int unsigned start;
  mem[LineC]     = random_line();
  mem[LineD]     = random_line();
  mem[LineF]     = random_line();
  old_d          = mem[LineD];
  wb_data        = random_line();
  lives_before   = marked_lives;
  writers_before = writer_lives;
  cycles_before  = marked_cycles;
  written_before = written_cycles;

  $display("Full-mask WriteUnique on a poisoned line, its WriteGo held");
  hrsp_block[4] = 1'b1;
  write_unique(50, LineA, 4, 8'h51, '1, -1, StateI, '0, exp_a, 1'b1);
  $display("Partial WriteUnique on a poisoned line");
  write_unique(51, LineB, 5, 8'h52, random_mask(), -1, StateI, '0, exp_b, 1'b1);
  $display("Full-mask WriteUnique on a poisoned line, its Comp to be held after the write");
  write_unique(56, LineV, 0, 8'h57, '1, -1, StateI, '0, exp_v, 1'b1);

  $display("WriteBacks on poisoned lines, with valid data and flagged invalid");
  x        = mk_alloc(52, ReqWriteBack, LineC, 1, 8'h53, FlowWriteBack);
  x.poison = 1'b1;
  expect_wgo(1, 8'h53, wb_data, 1'b1);
  push_alloc(x);
  x        = mk_alloc(53, ReqWriteBack, LineD, 2, 8'h54, FlowWriteBack);
  x.poison = 1'b1;
  expect_wgo(2, 8'h54, random_line(), 1'b0);
  expect_lost_data_mark(53, LineD, x.owner_before);
  push_alloc(x);

  $display("Read of a poisoned line, and a full-mask WriteUnique without poison");
  x        = mk_alloc(54, ReqReadOnce, LineF, 3, 8'h55, FlowPoisonData);
  x.poison = 1'b1;
  expect_cd(3, 8'h55, StateI, 1'b1, '0);
  push_alloc(x);
  write_unique(55, LineE, 5, 8'h56, '1, -1, StateI, '0, exp_e);

  $display("Port 0 stops taking responses after its first WriteGo");
  start = cycle;
  while (exp_wgo[0].exists(8'h57) && cycle - start < WatchdogCycles) wait_cycles(1);
  hrsp_block[0] = 1'b1;
  write_unique(57, LineW, 0, 8'h58, '1, -1, StateI, '0, exp_w);

  wait_cycles(80);
  check(release_cycle[50] == 0 && cam_valid[50] && cam_mark[50],
        "held WriteUnique on a poisoned line is not marked");
  check(!cam_mark[55], "WriteUnique on a line without poison is marked");

  $display("Keep the Comp of port 0 for 40 cycles after its write");
  start = cycle;
  while (!mwr_done_cycle.exists(LineV) && cycle - start < WatchdogCycles) wait_cycles(1);
  while (mwr_done_cycle.exists(LineV) && cycle < mwr_done_cycle[LineV] + 40) wait_cycles(1);
  check(mwr_done_cycle.exists(LineV) && release_cycle[56] == 0 && cam_valid[56],
        "WriteUnique on port 0 did not stay active after its write");
  check(!cam_mark[56], "WriteUnique on a poisoned line still marked after its write");
  hrsp_block[4] = 1'b0;
  hrsp_block[0] = 1'b0;
  drain();

  $display("%0d poisoned writers marked, %0d trackers marked, for %0d tracker cycles",
           writer_lives - writers_before, marked_lives - lives_before,
           marked_cycles - cycles_before);
  $display("%0d tracker cycles unmarked after a good write", written_cycles - written_before);
  check(writer_lives - writers_before == 5, $sformatf(
        "%0d poisoned writers, expected 5", writer_lives - writers_before));
  check(marked_lives - lives_before == 5, $sformatf(
        "%0d trackers marked, expected 5", marked_lives - lives_before));
  check(marked_cycles - cycles_before >= 80, "the held WriteUnique was not marked while held");
  check(written_cycles - written_before >= 40,
        "the WriteUnique with its Comp held was not seen unmarked after its write");
  check(comp_cycle[0][8'h57] >= mwr_done_cycle[LineV] + 40,
        "Comp of port 0 was not held after its write");
  check_mem(LineA, exp_a, "full-mask WriteUnique on a poisoned line");
  check_mem(LineB, exp_b, "partial WriteUnique on a poisoned line");
  check_mem(LineC, wb_data, "WriteBack on a poisoned line");
  check_mem(LineD, old_d, "invalid WriteBack data dropped");
  check_mem(LineE, exp_e, "full-mask WriteUnique");
  check_mem(LineV, exp_v, "full-mask WriteUnique on a poisoned line, its Comp held");
  check_mem(LineW, exp_w, "full-mask WriteUnique behind a held response");
  check(reads_of(LineA) == 0 && reads_of(LineF) == 0 && reads_of(LineV) == 0,
        "memory read of a line that needs none");
endtask

task automatic run_test(string name);
  case (name)
    "read_mem":          test_read_mem();
    "fwd_dirty":         test_fwd_dirty();
    "fwd_clean":         test_fwd_clean();
    "fwd_stall":         test_fwd_stall();
    "readonce_fwd":      test_readonce_fwd();
    "write_unique":      test_write_unique();
    "wu_poison_read":    test_wu_poison_read();
    "writeback":         test_writeback();
    "victim":            test_victim();
    "waitlist":          test_waitlist();
    "same_cycle_append": test_same_cycle_append();
    "park_wake":         test_park_wake();
    "snoop_timeout":     test_snoop_timeout();
    "snoop_credit":      test_snoop_credit();
    "snoop_credit_hold": test_snoop_credit_hold();
    "late_reuse":        test_late_reuse();
    "late_dirty":        test_late_dirty();
    "late_own_read":     test_late_own_read();
    "late_two_cores":    test_late_two_cores();
    "late_fence":        test_late_fence();
    "late_fence_edge":   test_late_fence_edge();
    "fenced":            test_fenced();
    "fence_decision":    test_fence_decision();
    "mem_error":         test_mem_error();
    "mem_retry":         test_mem_retry();
    "mem_retry_holder":  test_mem_retry_holder();
    "wu_retry_merge":    test_wu_retry_merge();
    "fwd_tmo_edge":      test_fwd_tmo_edge();
    "poison_cleanup":    test_poison_cleanup();
    "port_contention":   test_port_contention();
    "random":            test_random();
    "reset_traffic":     test_reset_traffic();
    "wu_race":           test_wu_race();
    "wu_late_data":      test_wu_late_data();
    "page_wait":         test_page_wait();
    "suspend":           test_suspend();
    "wake_order":        test_wake_order();
    "drain_busy":        test_drain_busy();
    "flush":             test_flush();
    "reset_held":        test_reset_held();
    "seq_mark":          test_seq_mark();
    "marked":            test_marked();
    "poisoned_writers":  test_poisoned_writers();
    default:             fail($sformatf("no test named %s", name));
  endcase
endtask
