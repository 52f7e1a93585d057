// Fault injection campaign

`define NHN_TB_FAULT_SF_RAM(b) tb_top.dut.u_coh_sub.u_sf.g_bank[b].u_ram
`define NHN_TB_FAULT_MP_STATE tb_top.dut.u_mp_sub.u_mp_state

module tb_fault_tests;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  // Target regions in the first level-7 subtree, background regions in the second
  localparam region_t RegionInt = 6'd1;
  localparam region_t RegionEnc = 6'd2;
  localparam region_t RegionPlain = 6'd3;
  localparam region_t BgInt = 6'd9;
  localparam region_t BgPlain = 6'd10;
  localparam region_t BgEnc = 6'd11;
  localparam keyid_t TreeKey = 6'd63;
  localparam logic [31:0] Timeout = 32'd256;
  localparam int unsigned BgOps = 16;
  localparam int unsigned SettleLimit = 40000;
  localparam int unsigned CmdLimit = 20000;
  localparam int unsigned EvtRecovery = 28;
  localparam int unsigned EpochCodeW = EpochW + secded_parity_w(EpochW);
  localparam int unsigned RootCodeW = NodeCtrW + secded_parity_w(NodeCtrW);
  localparam real Target = 99.5;
  localparam logic [ApbAddrW-1:0] RegFenced = 12'h03C;

  string known[$] = '{"fault_campaign"};

  function automatic bit has(input string name);
    return name inside {known};
  endfunction

  // Fault kinds, the class each belongs to, and its weight in the schedule
  typedef enum int unsigned {
    FaultDataInt,
    FaultDataIntMulti,
    FaultDataEnc,
    FaultMac,
    FaultCounter,
    FaultNode,
    FaultReplayLineMac,
    FaultReplayMac,
    FaultReplayCounter,
    FaultReplayAll,
    FaultSfCe,
    FaultSfUe,
    FaultMdTagCe,
    FaultMdTagUe,
    FaultMdDataCe,
    FaultMdDataUeClean,
    FaultMdDataUeDirty,
    FaultEpochCe,
    FaultEpochUe,
    FaultRootCe,
    FaultRootUe,
    FaultMemDataRd1,
    FaultMemDataRd2,
    FaultMemDataWr1,
    FaultMemDataWr2,
    FaultMemMdRd1,
    FaultMemMdRd2,
    FaultMemMdWr1,
    FaultMemMdWr2,
    FaultDropPlain,
    FaultDropFwd,
    FaultDropBackInv,
    FaultSfUeFenced,
    FaultSfUePoisoned,
    NumFaultKinds
  } fault_e;

  localparam int unsigned NumClasses = 5;

  function automatic string class_name(int unsigned c);
    case (c)
      0: return "dram_flip";
      1: return "replay";
      2: return "sram_flip";
      3: return "memory_error";
      default: return "snoop_drop";
    endcase
  endfunction

  function automatic string kind_name(fault_e k);
    case (k)
      FaultDataInt: return "data_bit_integrity";
      FaultDataIntMulti: return "data_bits_integrity_two_readers";
      FaultDataEnc: return "data_bits_encrypt_only";
      FaultMac: return "data_mac_bits";
      FaultCounter: return "counter_line_bits";
      FaultNode: return "tree_node_bits";
      FaultReplayLineMac: return "replay_line_and_mac";
      FaultReplayMac: return "replay_mac_line";
      FaultReplayCounter: return "replay_counter_line";
      FaultReplayAll: return "replay_line_mac_counter";
      FaultSfCe: return "filter_correctable";
      FaultSfUe: return "filter_uncorrectable";
      FaultMdTagCe: return "md_tag_correctable";
      FaultMdTagUe: return "md_tag_uncorrectable";
      FaultMdDataCe: return "md_data_correctable";
      FaultMdDataUeClean: return "md_data_uncorrectable_clean";
      FaultMdDataUeDirty: return "md_data_uncorrectable_dirty";
      FaultEpochCe: return "epoch_correctable";
      FaultEpochUe: return "epoch_uncorrectable";
      FaultRootCe: return "root_correctable";
      FaultRootUe: return "root_uncorrectable";
      FaultMemDataRd1: return "axi_data_read_once";
      FaultMemDataRd2: return "axi_data_read_twice";
      FaultMemDataWr1: return "axi_data_write_once";
      FaultMemDataWr2: return "axi_data_write_twice";
      FaultMemMdRd1: return "axi_md_read_once";
      FaultMemMdRd2: return "axi_md_read_twice";
      FaultMemMdWr1: return "axi_md_write_once";
      FaultMemMdWr2: return "axi_md_write_twice";
      FaultDropPlain: return "drop_plain_snoop";
      FaultDropFwd: return "drop_forward";
      FaultDropBackInv: return "drop_back_invalidation";
      FaultSfUeFenced: return "filter_uncorrectable_core_fenced";
      default: return "filter_uncorrectable_poisoned_set";
    endcase
  endfunction

  function automatic bit kind_by_name(input string name, output fault_e k);
    for (int i = 0; i < NumFaultKinds; i++) begin
      if (kind_name(fault_e'(i)) == name) begin
        k = fault_e'(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned class_of(fault_e k);
    if (k inside {FaultSfUeFenced, FaultSfUePoisoned}) return 2;
    if (k <= FaultNode) return 0;
    if (k <= FaultReplayAll) return 1;
    if (k <= FaultRootUe) return 2;
    if (k <= FaultMemMdWr2) return 3;
    return 4;
  endfunction

  function automatic int unsigned weight_of(fault_e k);
    case (k)
      FaultDataInt, FaultDataEnc, FaultMac, FaultCounter, FaultNode: return 3;
      FaultDataIntMulti: return 2;
      FaultReplayLineMac, FaultReplayMac, FaultReplayCounter, FaultReplayAll: return 2;
      FaultSfCe, FaultSfUe: return 3;
      FaultDropPlain, FaultDropFwd, FaultDropBackInv: return 3;
      // Only a directed order runs the filter faults that set up a fence or a poisoned entry
      FaultSfUeFenced, FaultSfUePoisoned: return 0;
      default: return 1;
    endcase
  endfunction

  // Campaign state
  fault_e schedule[$];
  bit directed;
  int unsigned shard;
  int unsigned faults;
  int unsigned seed;
  int unsigned injected[NumFaultKinds];
  int unsigned caught[NumFaultKinds];
  int unsigned trial;

  // State of the fault under test
  fault_e kind;
  line_addr_t fault_addr;
  keyid_t fault_key;
  string phase_name;
  int unsigned phase_mark;
  string failed_check;
  string failed_msg;

  bit hung;

  // Dropped answers that each core still owes, by tracker, kept until a reset
  bit owed[NumCores][int unsigned];

  // A drop on a tracker that its core already owes an answer fences the core
  bit fence_expected;
  int unsigned fenced_core;
  longint unsigned fenced_seen;

  // Agents of one fault
  int unsigned writer;
  int unsigned reader;
  int unsigned second;
  int unsigned background[$];
  int unsigned bg_running;

  // Flipped bits to restore, and lines to put back, by AXI line index
  typedef logic [AxiAddrW-LineOffsetW-1:0] axi_line_t;
  typedef struct {
    axi_line_t   line;
    int unsigned bit_index;
  } flip_t;
  flip_t undo_flips[$];
  line_data_t restore_lines[axi_line_t];

  // First data lines that a metadata line of the fault's page can cover
  bit covered_first[line_addr_t];

  // Epoch and root counter codes changed through their flops at the next falling edge
  logic [EpochCodeW-1:0] epoch_flip[NumRegions];
  logic [RootCodeW-1:0] root_flip[NumRoots];

  initial begin
    foreach (epoch_flip[r]) epoch_flip[r] = '0;
    foreach (root_flip[n]) root_flip[n] = '0;
  end

  for (genvar r = 0; r < NumRegions; r++) begin : g_flip_epoch
    logic [EpochCodeW-1:0] value;
    always @(negedge tb_top.clk) begin
      if (epoch_flip[r] != '0) begin
        value = `NHN_TB_FAULT_MP_STATE.g_epoch[r].code_q ^ epoch_flip[r];
        force `NHN_TB_FAULT_MP_STATE.g_epoch[r].code_q = value;
        #1 release `NHN_TB_FAULT_MP_STATE.g_epoch[r].code_q;
        epoch_flip[r] = '0;
      end
    end
  end

  for (genvar n = 0; n < NumRoots; n++) begin : g_flip_root
    logic [RootCodeW-1:0] value;
    always @(negedge tb_top.clk) begin
      if (root_flip[n] != '0) begin
        value = `NHN_TB_FAULT_MP_STATE.g_root[n].code_q ^ root_flip[n];
        force `NHN_TB_FAULT_MP_STATE.g_root[n].code_q = value;
        #1 release `NHN_TB_FAULT_MP_STATE.g_root[n].code_q;
        root_flip[n] = '0;
      end
    end
  end

  // Check phases: a mismatch counts against the phase in which it was found
  function automatic void phase(string name);
    if (failed_check == "" && diverted_count != phase_mark) begin
      failed_check = phase_name;
      failed_msg   = diverted_first;
    end
    phase_mark = diverted_count;
    diverted_first = "";
    phase_name = name;
  endfunction

  function automatic void fcheck(bit ok, string msg);
    if (!ok) tb_error($sformatf("%s: %s", kind_name(kind), msg));
  endfunction

  // Lines
  function automatic line_addr_t target_line(region_t r);
    return {r, 18'(64 * (trial + 1) + 8), 6'($urandom_range(0, 55))};
  endfunction

  function automatic line_addr_t page_first(line_addr_t a, int unsigned level);
    page_addr_t page = line_page(a);
    page_addr_t mask = '1;
    return {page & (mask << (TreeSlotW * level)), PageLineW'(0)};
  endfunction

  function automatic void note_used(line_addr_t a);
    covered_first[{a[LineAddrW-1:3], 3'b000}] = 1;
    for (int k = 0; k <= TreeLevels; k++) covered_first[page_first(a, k)] = 1;
  endfunction

  function automatic axi_line_t md_index(md_line_t line);
    return tb_top.u_mem.md_line_index(line);
  endfunction

  // Requests with a bound on their answer. A request left without one marks the fault as hung,
  // later steps of the fault are skipped, and a reset clears the block.
  task automatic agent_cmd(input int unsigned a, input tb_cmd_t c, output tb_result_t r);
    int unsigned id;
    r = empty_result(c.op, c.addr);
    if (hung) return;
    id = tb_top.post_cmd(a, c);
    for (int unsigned i = 0; i < CmdLimit; i++) begin
      if (tb_top.cmd_finished(a, id)) begin
        r = tb_top.cmd_result(a, id);
        return;
      end
      @(posedge tb_top.clk);
    end
    hung = 1;
    fcheck(0, $sformatf(
           "agent %0d %s %h: no answer within %0d cycles", a, op_name(c.op), c.addr, CmdLimit));
  endtask

  task automatic agent_req(input int unsigned a, input req_op_e op, input line_addr_t addr,
                           input byte_mask_t mask, input line_data_t data, input bit raw,
                           output tb_result_t r);
    tb_cmd_t c = make_cmd(CmdReq, op, addr);
    c.mask = mask;
    c.data = data;
    c.raw  = raw;
    agent_cmd(a, c, r);
  endtask

  task automatic core_store(input int unsigned c, input line_addr_t addr, output tb_result_t r);
    agent_cmd(c, make_cmd(CmdStore, ReqReadUnique, addr), r);
  endtask

  task automatic core_load(input int unsigned c, input line_addr_t addr, output tb_result_t r);
    agent_cmd(c, make_cmd(CmdLoad, ReqReadShared, addr), r);
  endtask

  task automatic core_evict(input int unsigned c, input line_addr_t addr, output tb_result_t r);
    agent_cmd(c, make_cmd(CmdEvict, ReqEvict, addr), r);
  endtask

  task automatic flush_cores();
    tb_result_t r[NumCores];
    fork
      agent_cmd(0, make_cmd(CmdFlush, ReqEvict, '0), r[0]);
      agent_cmd(1, make_cmd(CmdFlush, ReqEvict, '0), r[1]);
      agent_cmd(2, make_cmd(CmdFlush, ReqEvict, '0), r[2]);
      agent_cmd(3, make_cmd(CmdFlush, ReqEvict, '0), r[3]);
    join
  endtask

  // Requests of one agent
  task automatic write_line(input int unsigned a, input line_addr_t addr, output tb_result_t r);
    tb_result_t e;
    if (a < NumCores) begin
      core_store(a, addr, r);
      if (r.done && !r.err && !r.poison) core_evict(a, addr, e);
    end else begin
      agent_req(a, ReqWriteUnique, addr, '1, random_line(), 0, r);
    end
  endtask

  // A core first gives up its own copy, so that the read reaches the block
  task automatic read_line(input int unsigned a, input line_addr_t addr, output tb_result_t r);
    if (a < NumCores && tb_top.core_state(a, addr) != StateI) core_evict(a, addr, r);
    agent_req(a, (a < NumCores) ? ReqReadShared : ReqReadOnce, addr, '0, '0, 0, r);
  endtask

  function automatic void expect_data(string what, tb_result_t r);
    fcheck(r.done && !r.aborted, {what, " did not complete"});
    fcheck(!r.poison && !r.err, $sformatf("%s got poison %0d err %0d", what, r.poison, r.err));
  endfunction

  function automatic void expect_refused(string what, tb_result_t r);
    fcheck(r.done && !r.aborted, {what, " did not complete"});
    fcheck(r.poison || r.err, {what, " was served, expected poison or an error Comp"});
    fcheck(r.data == '0, {what, " returned data with its poison"});
  endfunction

  // Block state
  task automatic settle();
    int unsigned mark = diverted_count;
    if (hung) return;
    tb_top.quiesce(SettleLimit);
    tb_top.mp_wait_status(StatusIdle, 1'b1, "settle", SettleLimit);
    if (diverted_count != mark) hung = 1;
  endtask

  task automatic clean_inv();
    int unsigned mark;
    settle();
    if (hung) return;
    mark = diverted_count;
    tb_top.mp_md_clean_inv();
    if (diverted_count != mark) hung = 1;
    settle();
  endtask

  task automatic init_region(input region_t r, input region_mode_e mode);
    int unsigned cycles;
    tb_top.mp_region_init(r, mode, cycles);
  endtask

  task automatic block_setup();
    tb_top.mp_load_keys();
    tb_top.mp_set_tree_keyid(TreeKey);
    tb_top.u_apb.write(RegSnpTimeout, Timeout);
    tb_top.u_apb.write(RegCtrl, 32'h0);
    tb_top.u_apb.write(RegIrqEnable, 32'hFFFE);
    tb_top.u_mem.set_latency(10, 40, 10, 40);
    init_region(RegionInt, ModeIntegrity);
    init_region(RegionEnc, ModeEncrypt);
    init_region(BgInt, ModeIntegrity);
    init_region(BgEnc, ModeEncrypt);
  endtask

  // Reset the block and its agents, then set it up again
  task automatic block_reset(input string why);
    tb_info($sformatf("fault %0d: reset the block (%s)", trial, why));
    for (int c = 0; c < NumCores; c++) tb_top.core_snoop_fault(c, 0, 0);
    tb_top.u_mem.clear_rules();
    tb_top.reset_dut(20);
    foreach (owed[c]) owed[c].delete();
    for (int unsigned i = 0; i < SettleLimit && bg_running != 0; i++) @(posedge tb_top.clk);
    if (bg_running != 0) tb_error("background traffic still running after the reset");
    tb_top.wait_ready();
    block_setup();
    hung = 0;
  endtask

  // Initialize every region the model holds locked, in its mode
  task automatic reinit_locked();
    for (int r = 0; r < NumRegions; r++) begin
      if (tb_ref_pkg::mp_locked[r]) begin
        tb_info($sformatf("fault %0d: initialize locked region %0d again", trial, r));
        init_region(region_t'(r), tb_ref_pkg::mp_mode[r]);
      end
    end
  endtask

  // Records: the expected ones from the model, then every record cleared
  task automatic clear_records();
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (info[0]) tb_top.u_apb.write(RegErrInfo0 + ErrRecordStride * n, 32'h1);
    end
    tb_top.u_apb.write(RegErrOverflow, 32'h0);
    tb_ref_pkg::records.delete();
    tb_ref_pkg::record_overflow = 0;
  endtask

  task automatic check_and_clear_records();
    tb_top.check_records();
    clear_records();
  endtask

  // Metadata uncorrectable records: class 3, key ID and port zero, a covered line or zero
  task automatic check_md_records(input bit allow_zero, input bit need_zero);
    int unsigned found = 0;
    bit zero_seen = 0;
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      line_addr_t addr;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      tb_top.u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      addr = {hi[3:0], lo[31:6]};
      found++;
      if (addr == '0) zero_seen = 1;
      fcheck(info[7:4] == ErrMdUncorrectable, $sformatf(
             "record of class %0d at %h, expected metadata uncorrectable", info[7:4], addr));
      fcheck(info[10:8] == '0 && info[21:16] == '0, $sformatf(
             "metadata record at %h names port %0d key ID %0d", addr, info[10:8], info[21:16]));
      fcheck(covered_first.exists(addr) || (allow_zero && addr == '0), $sformatf(
             "metadata record names line %h, which no metadata line of the fault covers first", addr
             ));
    end
    fcheck(found != 0, "no metadata uncorrectable record");
    if (need_zero) fcheck(zero_seen, "no metadata uncorrectable record with address zero");
    clear_records();
  endtask

  task automatic take_ce(output int unsigned ce);
    logic [31:0] value;
    tb_top.u_apb.read(RegCeCount, value);
    tb_top.u_apb.write(RegCeCount, 32'h0);
    ce = value[15:0];
  endtask

  task automatic read_event(input int unsigned e, output logic [31:0] value);
    tb_top.u_apb.read(RegEvt0 + ApbAddrW'(4 * e), value);
  endtask

  task automatic key_locks(output logic [63:0] locks);
    logic [31:0] lo;
    logic [31:0] hi;
    tb_top.u_apb.read(RegKeyidLockLo, lo);
    tb_top.u_apb.read(RegKeyidLockHi, hi);
    locks = {hi, lo};
  endtask

  task automatic set_policy(input keyid_t k, input bit on);
    logic [63:0] policy = on ? (64'd1 << k) : 64'd0;
    tb_top.u_apb.write(RegKeyidPolicyLo, policy[31:0]);
    tb_top.u_apb.write(RegKeyidPolicyHi, policy[63:32]);
  endtask

  // Model's view of an encrypt-only line after the attacker changed it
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

  function automatic void model_tree_lock(region_t r, int unsigned level);
    if (level == TreeLevels) begin
      for (int i = 0; i < TreeArity; i++) tb_ref_pkg::mp_locked[{r[RegionW-1:3], 3'(i)}] = 1;
    end else begin
      tb_ref_pkg::mp_locked[r] = 1;
    end
  endfunction

  // Attacker port: flip bits of any line and remember them
  function automatic void flip(axi_line_t line, int unsigned bit_index);
    flip_t f;
    tb_top.u_mem.flip_line_bit(line, bit_index);
    f.line = line;
    f.bit_index = bit_index;
    undo_flips.push_back(f);
  endfunction

  function automatic void undo_all();
    foreach (undo_flips[i]) tb_top.u_mem.flip_line_bit(undo_flips[i].line, undo_flips[i].bit_index);
    undo_flips.delete();
    foreach (restore_lines[line]) tb_top.u_mem.store_line(line, restore_lines[line]);
    restore_lines.delete();
  endfunction

  // Distinct bit positions below a width
  function automatic void pick_bits(int unsigned width, int unsigned count,
                                    ref int unsigned bits[$]);
    bits.delete();
    while (bits.size() < count) begin
      int unsigned b = $urandom_range(0, width - 1);
      if (!(b inside {bits})) bits.push_back(b);
    end
  endfunction

  // Background traffic from agents that the fault does not use, in regions it cannot reach
  localparam int unsigned BgLines = 12;

  function automatic line_addr_t bg_line(int unsigned a, region_t r, int unsigned i);
    return {r, 18'(4016 + a), 6'(4 * i + 1)};
  endfunction

  function automatic region_t bg_region(int unsigned i, bit plain_only);
    return plain_only ? BgPlain : region_t'(BgInt + (trial + i) % 3);
  endfunction

  task automatic bg_agent(input int unsigned a, input region_t r);
    line_addr_t pool[$];
    int unsigned weights[7] = '{3, 3, 1, 1, 2, 0, 0};
    if (a >= NumCores) weights = '{0, 0, 3, 2, 0, 0, 0};
    for (int i = 0; i < BgLines; i++) pool.push_back(bg_line(a, r, i));
    tb_top.agent_random(a, BgOps, pool, 4, weights);
    bg_running--;
  endtask

  // Background requests may be refused once a lock of every region takes effect
  function automatic void bg_allow_poison(input bit plain_only, input bit allow);
    foreach (background[i]) begin
      for (int l = 0; l < BgLines; l++) begin
        line_addr_t x = bg_line(background[i], bg_region(i, plain_only), l);
        if (allow) tb_ref_pkg::poison_allowed[x] = 1;
        else tb_ref_pkg::poison_allowed.delete(x);
      end
    end
  endfunction

  task automatic bg_start(input bit plain_only);
    foreach (background[i]) begin
      automatic int unsigned a = background[i];
      automatic region_t r = bg_region(i, plain_only);
      bg_running++;
      fork
        bg_agent(a, r);
      join_none
    end
  endtask

  task automatic bg_join();
    if (hung) return;
    for (int unsigned i = 0; i < SettleLimit && bg_running != 0; i++) @(posedge tb_top.clk);
    if (bg_running != 0) begin
      hung = 1;
      fcheck(0, "background traffic did not finish");
    end
  endtask

  // Agents of a fault: a writer and a reader, a second reader, and up to two in the background
  function automatic void pick_agents(bit cores_only);
    int unsigned used[$];
    if (cores_only) begin
      reader = trial % NumCores;
      writer = (reader + 1 + (trial / NumCores) % (NumCores - 1)) % NumCores;
      second = (reader + 2) % NumCores;
      if (second == writer) second = (reader + 3) % NumCores;
    end else begin
      reader = trial % NumAgents;
      writer = (reader + 1 + (trial / NumAgents) % (NumAgents - 1)) % NumAgents;
      second = (reader + 3) % NumAgents;
      if (second == writer) second = (reader + 4) % NumAgents;
    end
    used = '{writer, reader, second};
    background.delete();
    for (int a = NumAgents - 1; a >= 0 && background.size() < 2; a--) begin
      if (!(a inside {used})) background.push_back(a);
    end
    for (int a = 0; a < NumAgents; a++) begin
      tb_top.agent_set_keyid(a, (a inside {used}) ? fault_key : keyid_t'(8 + a));
    end
  endfunction

  function automatic region_t pick_region(bit allow_plain);
    int unsigned n = allow_plain ? 3 : 2;
    case (trial % n)
      0: return RegionInt;
      1: return RegionEnc;
      default: return RegionPlain;
    endcase
  endfunction

  // DRAM bit flips and replays
  task automatic fault_dram();
    bit replay = kind inside {FaultReplayLineMac, FaultReplayMac, FaultReplayCounter, FaultReplayAll};
    region_t r = (kind inside {FaultDataInt, FaultDataIntMulti, FaultMac, FaultReplayLineMac,
                               FaultReplayMac}) ? RegionInt :
        (kind == FaultDataEnc) ? RegionEnc : pick_region(
        0
    );
    line_addr_t a = target_line(r);
    line_addr_t other = {a[LineAddrW-1:PageLineW] + PageAddrW'(1), a[PageLineW-1:0]};
    int unsigned level = 0;
    bit tree = kind inside {FaultCounter, FaultNode, FaultReplayCounter, FaultReplayAll};
    bit mac_fail = !tree && kind != FaultDataEnc;
    bit two = kind == FaultDataIntMulti;
    // Two readers of one bad line need the key ID unlocked, or the second is refused unrecorded
    bit policy = mac_fail && !two && (trial / 2) % 2 == 1;
    axi_line_t lines[$];
    int unsigned bits[$];
    tb_result_t r1;
    tb_result_t r2;
    tb_result_t w;
    logic [63:0] locks;
    fault_addr = a;
    pick_agents(0);
    set_policy(fault_key, policy);

    // Write the line, and for metadata faults push the metadata to DRAM
    write_line(writer, a, w);
    fcheck(w.done && !w.poison && !w.err, "first write of the line failed");
    if (replay) begin
      clean_inv();
      lines = '{
          axi_line_t'(a),
          md_index(md_dmac_line(a)),
          md_index(md_leaf_line(line_page(a))),
          md_index(md_lmac_line(line_page(a))),
          md_index(md_kid_line(line_page(a)))
      };
      foreach (lines[i]) restore_lines[lines[i]] = tb_top.u_mem.peek_line(lines[i]);
      write_line(writer, a, w);
      fcheck(w.done && !w.poison && !w.err, "second write of the line failed");
    end
    if (kind != FaultDataInt && kind != FaultDataIntMulti && kind != FaultDataEnc) clean_inv();
    else settle();

    // Inject
    case (kind)
      FaultDataInt: begin
        pick_bits(LineW, 1, bits);
        foreach (bits[i]) flip(axi_line_t'(a), bits[i]);
      end
      FaultDataIntMulti, FaultDataEnc: begin
        pick_bits(LineW, $urandom_range(1, 4), bits);
        foreach (bits[i]) flip(axi_line_t'(a), bits[i]);
      end
      FaultMac: begin
        pick_bits(MacW, $urandom_range(1, 3), bits);
        foreach (bits[i]) flip(md_index(md_dmac_line(a)), tb_top.u_mem.dmac_bit_of(a) + bits[i]);
      end
      FaultCounter: begin
        case (trial % 3)
          0: begin
            pick_bits(MinorW, $urandom_range(1, 2), bits);
            foreach (bits[i])
            flip(md_index(md_leaf_line(line_page(a))), tb_top.u_mem.minor_bit_of(a) + bits[i]);
          end
          1: begin
            pick_bits(MajorW, 1, bits);
            foreach (bits[i]) flip(md_index(md_leaf_line(line_page(a))), bits[i]);
          end
          default: begin
            pick_bits(MacW, $urandom_range(1, 3), bits);
            foreach (bits[i])
            flip(md_index(md_lmac_line(line_page(a))), tb_top.u_mem.lmac_bit_of(a) + bits[i]);
          end
        endcase
      end
      FaultNode: begin
        level = ((trial / 2) % 4 == 3) ? TreeLevels : 1 + $urandom_range(0, RegionLevel - 1);
        if (trial % 2 == 0) begin
          pick_bits(6, $urandom_range(1, 2), bits);
          foreach (bits[i])
          flip(md_index(md_node_line(tree_level_t'(level), line_page(a))),
               tb_top.u_mem.node_ctr_bit_of(level, a) + bits[i]);
        end else begin
          pick_bits(MacW, $urandom_range(1, 3), bits);
          foreach (bits[i])
          flip(md_index(md_node_line(tree_level_t'(level), line_page(a))), LineW - MacW + bits[i]);
        end
      end
      default: begin
        // Replays put old copies back: the line and its MAC, the MAC line, the counter line,
        // or the line, MAC, counter, leaf MAC and key ID lines together
        line_data_t current[axi_line_t];
        foreach (lines[i]) current[lines[i]] = tb_top.u_mem.peek_line(lines[i]);
        case (kind)
          FaultReplayLineMac: lines = '{lines[0], lines[1]};
          FaultReplayMac: lines = '{lines[1]};
          FaultReplayCounter: lines = '{lines[2]};
          default: ;
        endcase
        foreach (lines[i]) begin
          tb_top.u_mem.store_line(lines[i], restore_lines[lines[i]]);
        end
        restore_lines = current;
      end
    endcase
    tb_info($sformatf(
            "fault %0d: %s at line %h in region %0d%s, key ID %0d, reader %0d",
            trial,
            kind_name(
                kind
            ),
            a,
            r,
            (kind == FaultNode) ? $sformatf(
                " level %0d", level
            ) : "",
            fault_key,
            reader
            ));

    // Expected outcome
    if (kind == FaultDataEnc) model_rewritten(a);
    else tb_ref_pkg::poison_required[a] = 1;

    phase("detected");
    bg_start(0);
    if (two) begin
      fork
        read_line(reader, a, r1);
        read_line(second, a, r2);
      join
    end else begin
      read_line(reader, a, r1);
    end
    if (kind == FaultDataEnc) begin
      expect_data("read of the changed encrypt-only line", r1);
    end else begin
      expect_refused("read after the fault", r1);
      if (two) expect_refused("second reader after the fault", r2);
    end

    phase("logged");
    bg_join();
    settle();
    if (tree) begin
      tb_ref_pkg::expect_record_at_least(ErrTreeMac, page_first(a, level), '0, '0);
    end else if (mac_fail) begin
      tb_ref_pkg::expect_record(ErrDataMac, a, fault_key, port_idx_t'(reader), !two);
      if (two) tb_ref_pkg::expect_record(ErrDataMac, a, fault_key, port_idx_t'(second), 0);
    end
    check_and_clear_records();

    phase("recovered");
    if (tree) model_tree_lock(r, level);
    tb_top.mp_check_locks();
    key_locks(locks);
    fcheck(locks == ((policy && mac_fail) ? (64'd1 << fault_key) : 64'd0), $sformatf(
           "KEYID_LOCK %h with policy %0d", locks, policy));
    if (tree) begin
      // Lockdown refuses the rest of the region
      tb_ref_pkg::poison_allowed[other] = 1;
      read_line(second, other, r2);
      expect_refused("read of another line of the locked region", r2);
      tb_ref_pkg::poison_allowed.delete(other);
    end
    if (policy && mac_fail) begin
      tb_result_t rk;
      tb_ref_pkg::poison_allowed[other] = 1;
      read_line(reader, other, rk);
      expect_refused("request under the locked key ID", rk);
      tb_ref_pkg::poison_allowed.delete(other);
      tb_top.u_apb.write(RegKeyidLockLo, locks[31:0]);
      tb_top.u_apb.write(RegKeyidLockHi, locks[63:32]);
    end
    set_policy(fault_key, 0);
    flush_cores();
    settle();
    undo_all();
    tb_ref_pkg::poison_required.delete(a);
    if (kind == FaultDataEnc) model_rewritten(a);

    // A data MAC line read from DRAM is cached without a check, so drop the changed copy
    if (!tree && kind != FaultDataInt && kind != FaultDataIntMulti && kind != FaultDataEnc)
      clean_inv();
    if (tree) begin
      reinit_locked();
      a = {a[LineAddrW-1:PageLineW] + PageAddrW'(2), a[PageLineW-1:0]};
      write_line(writer, a, w);
      fcheck(w.done && !w.poison && !w.err, "write after the initialization failed");
    end
    read_line(reader, a, r1);
    expect_data("read after the recovery", r1);
  endtask

  // Snoop filter bit flips: one is corrected, two in one way start the recovery sequence
  task automatic sf_flip(input sf_set_t set, input int unsigned bit_index);
    case (set_bank(
        set
    ))
      2'd0: `NHN_TB_FAULT_SF_RAM(0).flip_bit(set >> SfBankW, bit_index);
      2'd1: `NHN_TB_FAULT_SF_RAM(1).flip_bit(set >> SfBankW, bit_index);
      2'd2: `NHN_TB_FAULT_SF_RAM(2).flip_bit(set >> SfBankW, bit_index);
      default: `NHN_TB_FAULT_SF_RAM(3).flip_bit(set >> SfBankW, bit_index);
    endcase
    // The RAM model keeps only the last flip of a time step
    #0;
  endtask

  // A sharer drops the SnpInvalidate of another sharer's CleanUnique, which poisons the line.
  // The repair lists the silent sharer as before, so the line's filter entry stays valid and
  // poisoned, unless the drop fences that core and the repair leaves it out.
  task automatic poison_shared(input int unsigned silent, input int unsigned upgrader,
                               input line_addr_t p);
    tb_result_t w;
    int unsigned mark;
    bit fenced_before = fence_expected;
    core_load(silent, p, w);
    fcheck(w.done && !w.poison && !w.err, $sformatf("core %0d could not share %h", silent, p));
    core_load(upgrader, p, w);
    fcheck(w.done && !w.poison && !w.err, $sformatf("core %0d could not share %h", upgrader, p));
    settle();
    mark = tb_top.snoop_log.size();
    tb_top.core_snoop_fault(silent, 1, 0);
    tb_ref_pkg::poison_allowed[p] = 1;
    core_store(upgrader, p, w);
    fcheck(w.done && !w.aborted && w.err, $sformatf(
           "CleanUnique %h of core %0d whose snoop was dropped got no error Comp", p, upgrader));
    note_drop(silent, mark);
    settle();
    tb_ref_pkg::expect_record(ErrSnpTimeout, p, fault_key, port_idx_t'(upgrader));
    if (fence_expected && !fenced_before) begin
      tb_ref_pkg::core_fenced[fenced_core] = 1;
      tb_ref_pkg::expect_record(ErrSnpTimeout, '0, '0, port_idx_t'(fenced_core));
      check_fenced();
    end else if (!fence_expected) begin
      tb_ref_pkg::sf_poisoned[p] = 1;
    end
  endtask

  // A core drops answers of CleanUniques on lines of other sets until it drops a second answer
  // of one tracker and is fenced. The specification leaves free which tracker a request gets,
  // so the number of drops depends on the block.
  task automatic fence_core(input int unsigned c, input int unsigned upgrader);
    localparam int unsigned MaxDrops = 8;
    for (int i = 0; i < MaxDrops && !fence_expected && !hung; i++) begin
      poison_shared(c, upgrader, {RegionPlain, 18'(64 * (trial + 1) + 16 + i), 6'(i)});
    end
    fcheck(fence_expected, $sformatf(
           "core %0d dropped %0d answers and never a second one of a tracker", c, MaxDrops));
  endtask

  // Every region refuses reads, plaintext regions included, and a full-line write in the
  // plaintext region is refused without reaching memory
  task automatic check_all_refused(input int unsigned agent);
    line_addr_t  l;
    int unsigned writes;
    tb_result_t  r;
    for (int g = 0; g < NumRegions; g++) begin
      l = {region_t'(g), 18'(3600), 6'(g)};
      agent_req(agent, ReqReadOnce, l, '0, '0, 0, r);
      expect_refused($sformatf("ReadOnce %h of region %0d after the lock of every region", l, g),
                     r);
    end
    l = {RegionPlain, 18'(3601), 6'(trial % 64)};
    writes = wr_count(l);
    tb_ref_pkg::poison_allowed[l] = 1;
    agent_req(agent, ReqWriteUnique, l, '1, random_line(), 0, r);
    fcheck(r.done && r.got_comp && r.err && !r.got_writego, $sformatf(
           "WriteUnique %h in a locked plaintext region: WriteGo %0d Comp %0d err %0d",
           l,
           r.got_writego,
           r.got_comp,
           r.err
           ));
    settle();
    fcheck(wr_count(l) == writes, $sformatf("refused WriteUnique %h reached memory", l));
    tb_ref_pkg::poison_allowed.delete(l);
    tb_info($sformatf("fault %0d: every region refuses after the clear", trial));
  endtask

  // Snoop filter bit flips: one is corrected, two in one way start the recovery sequence. The
  // clear at its end locks every region when a core is fenced or the set held a poisoned entry.
  task automatic fault_sf();
    region_t r = pick_region(1);
    line_addr_t a = target_line(r);
    line_addr_t p = a + (line_addr_t'(1) << SfSetW);
    sf_set_t set = line_set(a);
    bit ue = kind inside {FaultSfUe, FaultSfUeFenced, FaultSfUePoisoned};
    bit lock_all;
    int unsigned way = $urandom_range(0, SfWays - 1);
    int unsigned b = $urandom_range(0, SfCodeW - 2);
    int unsigned mark;
    int unsigned ce;
    int unsigned spare = 0;
    logic [31:0] rec0;
    logic [31:0] rec1;
    tb_result_t r1;
    tb_result_t w;
    fault_addr = a;
    pick_agents(1);

    // Set-up of the directed kinds: the core that no fault role uses is fenced, or a line of
    // the set is poisoned with its entry left valid
    while (spare inside {reader, writer, second}) spare++;
    if (kind == FaultSfUeFenced) fence_core(spare, writer);
    if (kind == FaultSfUePoisoned) poison_shared(second, writer, p);

    // A core holds the line, so the set has a valid entry
    if (trial % 2 == 0) begin
      core_store(writer, a, w);
    end else begin
      core_load(writer, a, w);
    end
    fcheck(w.done && !w.poison && !w.err, "the core could not take the line");
    settle();
    read_event(EvtRecovery, rec0);
    mark = tb_top.snoop_log.size();
    if (ue) begin
      sf_flip(set, way * SfCodeW + b);
      sf_flip(set, way * SfCodeW + b + 1);
    end else begin
      sf_flip(set, $urandom_range(0, SfRowW - 1));
    end
    lock_all = ue && tb_ref_pkg::clear_locks_all(set);
    tb_info($sformatf(
            "fault %0d: %s in set %h (way %0d) under line %h, key ID %0d, reader %0d%s",
            trial,
            kind_name(
                kind
            ),
            set,
            way,
            a,
            fault_key,
            reader,
            !lock_all ? "" : any_fenced() ?
                ", a core is fenced, so the clear locks every region" :
                ", the set held a poisoned entry, so the clear locks every region"
            ));

    // Requests replayed after the clear meet the lock of every region
    if (lock_all) begin
      tb_ref_pkg::poison_allowed[a] = 1;
      bg_allow_poison(0, 1);
    end

    phase("detected");
    bg_start(0);
    read_line(reader, a, r1);
    if (lock_all)
      expect_refused("read of the line in the flipped set, replayed under the lock", r1);
    else expect_data("read of the line in the flipped set", r1);

    phase("logged");
    bg_join();
    settle();
    take_ce(ce);
    read_event(EvtRecovery, rec1);
    if (ue) begin
      tb_ref_pkg::expect_record(ErrSfUncorrectable, line_addr_t'(set), fault_key,
                                port_idx_t'(reader));
      // The clear's report of the set merges into the record of the reader
      if (lock_all)
        tb_ref_pkg::expect_record(ErrSfUncorrectable, line_addr_t'(set), fault_key,
                                  port_idx_t'(reader));
      fcheck(rec1 == rec0 + 1, $sformatf("RECOVERY rose by %0d", rec1 - rec0));
    end else begin
      fcheck(ce == 1, $sformatf("CE_COUNT %0d after one flipped bit", ce));
      fcheck(rec1 == rec0, "a recovery sequence ran for a correctable error");
    end
    check_and_clear_records();

    phase("recovered");
    if (ue) begin
      // A fenced core gets no SnpFlushAll and counts as flushed
      for (int c = 0; c < NumCores; c++) begin
        int unsigned n = 0;
        int unsigned expected = tb_ref_pkg::core_fenced[c] ? 0 : 1;
        for (int i = mark; i < tb_top.snoop_log.size(); i++)
        if (tb_top.snoop_log[i].core == c && tb_top.snoop_log[i].op == SnpFlushAll) n++;
        fcheck(n == expected, $sformatf("core %0d got %0d SnpFlushAll, expected %0d", c, n, expected
               ));
      end
    end
    if (!lock_all) begin
      read_line(second, a, r1);
      expect_data("read after the recovery", r1);
      return;
    end

    // Lock of every region: REGION_LOCK reads all ones and every region refuses
    bg_allow_poison(0, 0);
    tb_ref_pkg::lock_all_regions();
    tb_top.mp_check_locks();
    check_all_refused(PortDma);
    tb_ref_pkg::poison_allowed.delete(a);

    // A fence lasts until the reset that ends the fault. Otherwise every region is initialized
    // again in its mode, as firmware would, which also clears the poison marks.
    if (fence_expected) return;
    flush_cores();
    settle();
    reinit_locked();
    tb_top.mp_check_locks();
    tb_ref_pkg::poison_allowed.delete(p);
    read_line(reader, a, r1);
    expect_data("read after the initialization", r1);
    write_line(writer, p, w);
    expect_data("write of the poisoned line after the initialization", w);
    read_line(reader, p, r1);
    expect_data("read of the poisoned line after the initialization", r1);
  endtask

  // Metadata cache bit flips in every word of the tag or data RAM
  task automatic fault_md();
    region_t r = pick_region(0);
    line_addr_t a = target_line(r);
    line_addr_t other = {a[LineAddrW-1:PageLineW] + PageAddrW'(1), a[PageLineW-1:0]};
    bit dirty = kind == FaultMdDataUeDirty || (kind == FaultMdDataCe && trial % 2 == 1);
    int unsigned ce;
    tb_result_t r1;
    tb_result_t w;
    logic [NumRegions-1:0] lock_expected = '0;
    fault_addr = a;
    pick_agents(0);
    covered_first.delete();
    note_used(a);
    note_used(other);

    clean_inv();
    write_line(writer, a, w);
    fcheck(w.done && !w.poison && !w.err, "write of the line failed");
    settle();
    if (!dirty) begin
      clean_inv();
      read_line(reader, a, r1);
      expect_data("read that installs clean metadata", r1);
      settle();
    end
    take_ce(ce);

    case (kind)
      FaultMdTagCe: tb_top.u_mdflip_tests.flip_tags(1, $urandom_range(0, 1000));
      FaultMdTagUe: tb_top.u_mdflip_tests.flip_tags(2, $urandom_range(0, 1000));
      FaultMdDataCe: tb_top.u_mdflip_tests.flip_data(1, $urandom_range(0, 1000));
      default: tb_top.u_mdflip_tests.flip_data(2, $urandom_range(0, 1000));
    endcase
    tb_info($sformatf(
            "fault %0d: %s with %s metadata of line %h in region %0d, reader %0d",
            trial,
            kind_name(
                kind
            ),
            dirty ? "dirty" : "clean",
            a,
            r,
            reader
            ));
    if (kind == FaultMdTagUe) begin
      lock_expected[RegionInt] = 1;
      lock_expected[RegionEnc] = 1;
      lock_expected[BgInt] = 1;
      lock_expected[BgEnc] = 1;
    end else if (kind == FaultMdDataUeDirty) begin
      lock_expected[r] = 1;
    end
    if (lock_expected != '0) tb_ref_pkg::poison_required[a] = 1;

    phase("detected");
    bg_start(1);
    read_line(reader, a, r1);
    if (lock_expected != '0) expect_refused("read after the flips", r1);
    else expect_data("read after the flips", r1);
    if (kind inside {FaultMdTagCe, FaultMdDataCe}) begin
      tb_result_t r2;
      write_line(writer, a, w);
      expect_data("write after the flips", w);
      read_line(second, a, r2);
      expect_data("read of the new data", r2);
      if (dirty) clean_inv();
    end

    phase("logged");
    bg_join();
    settle();
    take_ce(ce);
    if (kind inside {FaultMdTagCe, FaultMdDataCe}) begin
      fcheck(ce != 0, "CE_COUNT did not rise");
      check_and_clear_records();
    end else begin
      check_md_records(kind == FaultMdTagUe, kind == FaultMdTagUe);
    end

    phase("recovered");
    foreach (lock_expected[i]) if (lock_expected[i]) tb_ref_pkg::mp_locked[i] = 1;
    tb_top.mp_check_locks();
    if (lock_expected != '0) begin
      tb_ref_pkg::poison_allowed[other] = 1;
      read_line(second, other, r1);
      expect_refused("read of another line of a locked region", r1);
      tb_ref_pkg::poison_allowed.delete(other);
    end
    tb_ref_pkg::poison_required.delete(a);
    foreach (lock_expected[i]) if (lock_expected[i]) tb_ref_pkg::poison_allowed[a] = 1;
  endtask

  // Epoch and root counter flips through their flops
  task automatic fault_state();
    region_t r = pick_region(0);
    line_addr_t a = target_line(r);
    bit ue = kind inside {FaultEpochUe, FaultRootUe};
    bit root = kind inside {FaultRootCe, FaultRootUe};
    int unsigned count = ue ? 2 : 1;
    int unsigned bits[$];
    int unsigned ce;
    epoch_t epoch;
    node_ctr_t root_before;
    node_ctr_t root_after;
    tb_result_t r1;
    tb_result_t w;
    fault_addr = a;
    pick_agents(0);

    write_line(writer, a, w);
    fcheck(w.done && !w.poison && !w.err, "write of the line failed");
    settle();
    take_ce(ce);
    tb_top.mp_read_root(0, root_before);
    if (root) begin
      pick_bits(RootCodeW, count, bits);
      foreach (bits[i]) root_flip[0][bits[i]] = 1'b1;
    end else begin
      pick_bits(EpochCodeW, count, bits);
      foreach (bits[i]) epoch_flip[r][bits[i]] = 1'b1;
    end
    tb_info($sformatf(
            "fault %0d: %s, %0d bit(s), region %0d, line %h", trial, kind_name(kind), count, r, a));
    tb_top.wait_cycles(NumRegions + NumRoots + 12);
    if (ue) begin
      if (root) for (int i = 0; i < TreeArity; i++) tb_ref_pkg::mp_locked[i] = 1;
      else tb_ref_pkg::mp_locked[r] = 1;
      tb_ref_pkg::poison_required[a] = 1;
    end

    phase("detected");
    bg_start(1);
    read_line(reader, a, r1);
    if (ue) begin
      expect_refused("read after the flips", r1);
    end else begin
      expect_data("read after the flip", r1);
      write_line(writer, a, w);
      expect_data("write after the flip", w);
      read_line(second, a, r1);
      expect_data("read of the new data", r1);
      tb_top.mp_read_epoch(r, epoch);
      fcheck(epoch == tb_ref_pkg::mp_epoch[r], $sformatf(
             "EPOCH_%0d reads %0d, expected %0d", r, epoch, tb_ref_pkg::mp_epoch[r]));
      tb_top.mp_read_root(0, root_after);
      fcheck(root_after == root_before, $sformatf(
             "ROOT_0 reads %h, expected %h", root_after, root_before));
    end

    phase("logged");
    bg_join();
    settle();
    take_ce(ce);
    if (ue) begin
      tb_ref_pkg::expect_record(ErrMdUncorrectable, root ? line_addr_t'(0) : {r, 24'h0}, '0, '0);
    end else begin
      fcheck(ce == 1, $sformatf("CE_COUNT %0d after one flipped bit", ce));
    end
    check_and_clear_records();

    phase("recovered");
    tb_top.mp_check_locks();
    tb_ref_pkg::poison_required.delete(a);
    if (ue) tb_ref_pkg::poison_allowed[a] = 1;
  endtask

  // AXI error responses on data and metadata
  task automatic fault_mem();
    bit md = kind inside {FaultMemMdRd1, FaultMemMdRd2, FaultMemMdWr1, FaultMemMdWr2};
    bit wr = kind inside {FaultMemDataWr1, FaultMemDataWr2, FaultMemMdWr1, FaultMemMdWr2};
    bit twice = kind inside {FaultMemDataRd2, FaultMemDataWr2, FaultMemMdRd2, FaultMemMdWr2};
    region_t r = (kind == FaultMemDataWr2) ? RegionPlain : md ? pick_region(0) : pick_region(1);
    line_addr_t a = target_line(r);
    logic [1:0] resp = (trial % 2) ? AxiDecErr : AxiSlvErr;
    bit use_dmac = md && r == RegionInt && trial % 2 == 1;
    md_line_t md_line = use_dmac ? md_dmac_line(a) : md_leaf_line(line_page(a));
    line_addr_t md_first = use_dmac ? {a[LineAddrW-1:3], 3'b000} : page_first(a, 0);
    tb_result_t r1;
    tb_result_t w;
    fault_addr = a;
    pick_agents(0);

    // The line exists before the fault, except for a data write fault, which writes it
    if (md && wr) clean_inv();
    if (!(wr && !md)) begin
      write_line(writer, a, w);
      fcheck(w.done && !w.poison && !w.err, "write of the line failed");
    end
    if (md && !wr) clean_inv();
    else settle();
    if (md) tb_top.u_mem.inject_line(wr, md_index(md_line), resp, twice ? 2 : 1);
    else tb_top.u_mem.inject(wr, a, resp, twice ? 2 : 1);
    tb_info($sformatf(
            "fault %0d: %s (%s) at line %h%s in region %0d, key ID %0d, agent %0d",
            trial,
            kind_name(
                kind
            ),
            (resp == AxiSlvErr) ? "SLVERR" : "DECERR",
            a,
            md ? $sformatf(
                " (metadata line %h)", md_line
            ) : "",
            r,
            fault_key,
            wr ? writer : reader
            ));

    phase("detected");
    bg_start(0);
    if (wr && !md) begin
      if (twice) tb_ref_pkg::poison_allowed[a] = 1;
      write_line(writer, a, w);
      fcheck(w.done && !w.aborted, "write did not complete");
      if (twice && writer >= NumCores) fcheck(w.err, "WriteUnique failing twice got no error Comp");
      if (!twice) fcheck(!w.err && !w.poison, "write retried once reported an error");
      if (twice) begin
        tb_ref_pkg::poison_allowed.delete(a);
        tb_ref_pkg::poison_required[a] = 1;
      end
      settle();
      read_line(reader, a, r1);
      if (twice) expect_refused("read of the line whose write failed twice", r1);
      else expect_data("read of the written line", r1);
    end else if (wr) begin
      clean_inv();
    end else begin
      if (twice) tb_ref_pkg::poison_required[a] = 1;
      read_line(reader, a, r1);
      if (twice) expect_refused("read failing twice", r1);
      else expect_data("read retried once", r1);
      tb_ref_pkg::poison_required.delete(a);
    end
    bg_join();
    settle();
    fcheck(tb_top.u_mem.rules_left() == 0 && tb_top.u_mem.line_rules_left() == 0,
           "the injected error responses were not all taken");

    phase("logged");
    if (twice) begin
      if (md && wr) tb_ref_pkg::expect_record(ErrMemWrite, md_first, '0, '0);
      else if (md) tb_ref_pkg::expect_record(ErrMemRead, md_first, '0, '0);
      else if (wr) tb_ref_pkg::expect_record(ErrMemWrite, a, fault_key, port_idx_t'(writer));
      else tb_ref_pkg::expect_record(ErrMemRead, a, fault_key, port_idx_t'(reader));
    end
    check_and_clear_records();

    phase("recovered");
    if (md && wr && twice) tb_ref_pkg::mp_locked[r] = 1;
    tb_top.mp_check_locks();
    tb_top.u_mem.clear_rules();
    if (md && wr && twice) begin
      reinit_locked();
      a = {a[LineAddrW-1:PageLineW] + PageAddrW'(2), a[PageLineW-1:0]};
    end
    if (twice && wr && !md) begin
      // A full-line WriteUnique clears the poisoned line
      agent_req(second, ReqWriteUnique, a, '1, random_line(), 0, w);
      expect_data("full-line WriteUnique after the failed write", w);
    end else begin
      write_line(writer, a, w);
      expect_data("write after the fault", w);
    end
    settle();
    read_line(reader, a, r1);
    expect_data("read after the recovery", r1);
  endtask

  function automatic int unsigned wr_count(line_addr_t a);
    return tb_top.u_mem.wr_count.exists(a) ? tb_top.u_mem.wr_count[a] : 0;
  endfunction

  // Find the snoop that a core dropped after a mark in the snoop log. Its answer stays owed
  // until a reset, and a second drop on the same tracker fences the core.
  function automatic void note_drop(int unsigned c, int unsigned mark);
    int found = -1;
    tb_snoop_t sn;
    for (int i = mark; i < tb_top.snoop_log.size() && found < 0; i++)
    if (tb_top.snoop_log[i].core == c) found = i;
    if (found < 0) begin
      fcheck(0, $sformatf("core %0d got no snoop to drop", c));
      return;
    end
    sn = tb_top.snoop_log[found];
    if (owed[c].exists(sn.trk)) begin
      fence_expected = 1;
      fenced_core = c;
      tb_info($sformatf(
              "fault %0d: core %0d drops %s %h of tracker %0d generation %0d, and still owes the tracker an earlier answer, so it is fenced",
              trial,
              c,
              snp_name(
                  sn.op
              ),
              sn.addr,
              sn.trk,
              sn.gen
              ));
    end else begin
      owed[c][sn.trk] = 1;
      tb_info($sformatf(
              "fault %0d: core %0d drops %s %h of tracker %0d generation %0d and owes its answer until a reset",
              trial,
              c,
              snp_name(
                  sn.op
              ),
              sn.addr,
              sn.trk,
              sn.gen
              ));
    end
  endfunction

  function automatic bit any_fenced();
    foreach (tb_ref_pkg::core_fenced[c]) if (tb_ref_pkg::core_fenced[c]) return 1;
    return 0;
  endfunction

  // FENCED holds exactly the cores that the model has fenced
  task automatic check_fenced();
    logic [31:0] value;
    logic [NumCores-1:0] expected = '0;
    for (int c = 0; c < NumCores; c++) expected[c] = tb_ref_pkg::core_fenced[c];
    tb_top.u_apb.read(RegFenced, value);
    fcheck(value[NumCores-1:0] == expected, $sformatf(
           "FENCED reads %h, expected %h", value[NumCores-1:0], expected));
    fenced_seen = cycle;
  endtask

  // The fenced core gives up its copy of the fault's line, and every other request it sends is
  // refused as the Fenced cores table says
  task automatic fenced_requests(input int unsigned c, input line_addr_t held,
                                 input line_addr_t spare);
    req_op_e reads[3] = '{ReqReadShared, ReqReadUnique, ReqReadOnce};
    cache_state_e state = tb_top.core_state(c, held);
    int unsigned held_writes = wr_count(held);
    int unsigned spare_writes = wr_count(spare);
    tb_result_t r;

    // Give up the held copy: WriteGo and dropped data for a dirty one
    if (state != StateI) begin
      core_evict(c, held, r);
      if (state == StateM)
        fcheck(r.done && r.got_writego && !r.got_comp, $sformatf(
               "WriteBack %h of fenced core %0d: WriteGo %0d Comp %0d, expected WriteGo alone",
               held,
               c,
               r.got_writego,
               r.got_comp
               ));
      else
        fcheck(r.done && r.got_comp && !r.err && !r.got_writego, $sformatf(
               "Evict %h of fenced core %0d: Comp %0d err %0d, expected Comp",
               held,
               c,
               r.got_comp,
               r.err
               ));
      settle();
      fcheck(wr_count(held) == held_writes, $sformatf(
             "WriteData of fenced core %0d for %h reached memory", c, held));
    end

    // Refuse requests for a line that the core would otherwise be served
    foreach (reads[i]) begin
      agent_req(c, reads[i], spare, '0, '0, 0, r);
      fcheck(r.done && r.got_data && r.poison && r.data == '0, $sformatf(
             "%s %h of fenced core %0d: data %0d poison %0d err %0d, expected poisoned CompData",
             op_name(
                 reads[i]
             ),
             spare,
             c,
             r.got_data,
             r.poison,
             r.err
             ));
    end
    agent_req(c, ReqCleanUnique, spare, '0, '0, 1, r);
    fcheck(r.done && r.got_comp && r.err && !r.got_data && !r.got_writego, $sformatf(
           "CleanUnique %h of fenced core %0d: Comp %0d err %0d data %0d, expected Comp with err",
           spare,
           c,
           r.got_comp,
           r.err,
           r.got_data
           ));
    agent_req(c, ReqWriteUnique, spare, '1, random_line(), 0, r);
    fcheck(r.done && r.got_comp && r.err && !r.got_writego, $sformatf(
           "WriteUnique %h of fenced core %0d: WriteGo %0d Comp %0d err %0d, expected Comp with err alone",
           spare,
           c,
           r.got_writego,
           r.got_comp,
           r.err
           ));
    agent_req(c, ReqEvict, spare, '0, '0, 1, r);
    fcheck(
        r.done && r.got_comp && !r.err && !r.got_writego, $sformatf(
        "Evict %h of fenced core %0d: Comp %0d err %0d, expected Comp", spare, c, r.got_comp, r.err
        ));
    agent_req(c, ReqReserved, spare, '0, '0, 1, r);
    fcheck(r.done && r.got_data && r.poison && r.data == '0 && !r.err, $sformatf(
           "reserved opcode %h of fenced core %0d: data %0d poison %0d err %0d, expected poisoned CompData",
           spare,
           c,
           r.got_data,
           r.poison,
           r.err
           ));
    settle();
    fcheck(wr_count(spare) == spare_writes, $sformatf(
           "refused WriteUnique %h of fenced core %0d reached memory", spare, c));
    tb_info($sformatf(
            "fault %0d: fenced core %0d gave up %h and sent seven requests for %h",
            trial,
            c,
            held,
            spare
            ));
  endtask

  // Snoop responses that never arrive
  task automatic fault_drop();
    region_t r = pick_region(1);
    line_addr_t a = target_line(r);
    line_addr_t spare;
    tb_result_t r1;
    tb_result_t w;
    int unsigned requester;
    int unsigned clearer;
    int unsigned mark;
    line_addr_t fill[$];
    fault_addr = a;
    pick_agents(1);

    case (kind)
      FaultDropFwd: begin
        // The owner drops the forwarding snoop of a dirty line
        core_store(writer, a, w);
        fcheck(w.done && !w.err, "store of the owner failed");
        settle();
        mark = tb_top.snoop_log.size();
        tb_top.core_snoop_fault(writer, 1, 0);
        requester = reader;
        tb_info($sformatf(
                "fault %0d: %s at line %h in region %0d, owner %0d drops, reader %0d",
                trial,
                kind_name(
                    kind
                ),
                a,
                r,
                writer,
                reader
                ));
        tb_ref_pkg::poison_allowed[a] = 1;
        phase("detected");
        bg_start(0);
        read_line(reader, a, r1);
        expect_refused("read whose forward was dropped", r1);
        note_drop(writer, mark);
        // The repair lists the silent owner as before, so the entry stays valid and poisoned
        if (!fence_expected) tb_ref_pkg::sf_poisoned[a] = 1;
      end
      FaultDropPlain: begin
        // A sharer drops the SnpInvalidate of another sharer's CleanUnique
        core_load(writer, a, w);
        core_load(second, a, w);
        core_load(reader, a, w);
        settle();
        mark = tb_top.snoop_log.size();
        tb_top.core_snoop_fault(writer, 1, 0);
        requester = reader;
        tb_info($sformatf(
                "fault %0d: %s at line %h in region %0d, sharer %0d drops, core %0d upgrades",
                trial,
                kind_name(
                    kind
                ),
                a,
                r,
                writer,
                reader
                ));
        tb_ref_pkg::poison_allowed[a] = 1;
        phase("detected");
        bg_start(0);
        core_store(reader, a, r1);
        fcheck(r1.done && !r1.aborted, "CleanUnique did not complete");
        fcheck(r1.err, "CleanUnique whose snoop was dropped got no error Comp");
        note_drop(writer, mark);
        if (!fence_expected) tb_ref_pkg::sf_poisoned[a] = 1;
      end
      default: begin
        // A victim's back-invalidation is dropped: the other ways of the set are busy
        sf_set_t set = line_set(a);
        line_addr_t b = {6'd0, 13'(20 + trial % 64), set};
        a = {r, 13'(trial + 1), set};
        fault_addr = a;
        writer = 1;
        reader = 2;
        background = '{PortDma, PortDebug};
        for (int c = 0; c < NumCores; c++) tb_top.agent_set_keyid(c, fault_key);
        tb_top.u_apb.write(RegSnpTimeout, Timeout);
        fork
          tb_top.u_cex_tests.fill_busy(3, set, 32 + trial % 64, SfWays - 1, fill);
          begin
            tb_top.wait_cycles(CmdLimit);
            hung = 1;
            fcheck(0, "core 3 could not fill the set");
          end
        join_any
        disable fork;
        core_store(writer, a, w);
        fcheck(w.done && !w.err, "store of the victim's owner failed");
        mark = tb_top.snoop_log.size();
        tb_top.core_snoop_fault(writer, 1, 0);
        requester = writer;
        tb_info($sformatf(
                "fault %0d: %s at line %h in region %0d, owner %0d drops, key ID %0d",
                trial,
                kind_name(
                    kind
                ),
                a,
                r,
                writer,
                fault_key
                ));
        tb_ref_pkg::poison_allowed[a] = 1;
        phase("detected");
        bg_start(0);
        read_line(reader, b, r1);
        expect_data("read that takes the victim's way", r1);
        tb_top.wait_cycles(4 * Timeout);
        tb_top.u_cex_tests.release_acks(3);
        note_drop(writer, mark);
      end
    endcase
    spare = {a[LineAddrW-1:PageLineW] + PageAddrW'(1), a[PageLineW-1:0]};

    phase("logged");
    bg_join();
    settle();
    tb_ref_pkg::expect_record(ErrSnpTimeout, a, fault_key, port_idx_t'(requester));
    if (fence_expected) begin
      tb_ref_pkg::core_fenced[fenced_core] = 1;
      tb_ref_pkg::expect_record(ErrSnpTimeout, '0, '0, port_idx_t'(fenced_core));
    end
    tb_top.check_records();

    phase("recovered");
    check_fenced();
    if (fence_expected) fcheck(tb_top.irq === 1'b1, "irq_o low with the record of the fence");
    clear_records();
    if (fence_expected) fenced_requests(fenced_core, a, spare);

    // The owner still holds the line, and its writeback or a full-line write clears the poison.
    // A fenced core's writeback is dropped and its WriteUnique refused, so another core writes.
    // The silent core's WriteBack or Evict takes the line out of the filter.
    flush_cores();
    settle();
    tb_ref_pkg::sf_poisoned.delete(a);
    clearer = (fence_expected && second == fenced_core) ? reader : second;
    agent_req(clearer, ReqWriteUnique, a, '1, random_line(), 0, w);
    expect_data("full-line WriteUnique after the timeout", w);
    tb_ref_pkg::poison_allowed.delete(a);
    settle();
    read_line(reader, a, r1);
    expect_data("read after the recovery", r1);
    tracker_probe();
  endtask

  // Every tracker is back in the pool: with the eight of the internal reserve kept aside, 56
  // requests held by a slow memory all find a tracker and none is answered Retry. A core issues
  // only while two requests of room remain for its writebacks, so each core may hold 10 with a
  // limit of 12. A fenced core sends nothing, because its requests are refused, and the DMA
  // agent and the debug port send its share on top of their 8 each.
  // The probe runs before the first fault too, where a Retry is an error of the testbench.
  task automatic tracker_probe();
    int unsigned ids[NumAgents][$];
    int unsigned share[NumAgents];
    int unsigned extra = 0;
    longint unsigned retries = 0;
    int unsigned sent = 0;
    int unsigned peak = 0;
    settle();
    if (hung) return;
    for (int a = 0; a < NumAgents; a++) begin
      share[a] = (a >= NumCores) ? 8 : tb_ref_pkg::fenced_agent(a) ? 0 : 10;
      if (tb_ref_pkg::fenced_agent(a)) extra += 10;
    end
    share[PortDma] += (extra + 1) / 2;
    share[PortDebug] += extra / 2;
    for (int p = 0; p < NumPorts; p++) retries -= tb_top.evt_seen[EvtRetry+p];
    for (int c = 0; c < NumCores; c++) tb_top.agent_limits(c, 12, 0);
    tb_top.agent_limits(PortDma, share[PortDma], 0);
    tb_top.agent_limits(PortDebug, share[PortDebug], 0);
    tb_top.u_mem.set_latency(600, 600, 10, 40);
    for (int a = 0; a < NumAgents; a++) begin
      for (int i = 0; i < share[a]; i++) begin
        ids[a].push_back(tb_top.post_cmd(
                         a, make_cmd(CmdReq, ReqReadOnce, {RegionPlain, 18'(3000 + a), 6'(i)})));
        sent++;
      end
    end
    for (int unsigned t = 0; t < CmdLimit; t++) begin
      bit all = 1;
      foreach (ids[a, i]) all &= tb_top.cmd_finished(a, ids[a][i]);
      begin
        int unsigned n = 0;
        for (int a = 0; a < NumAgents; a++) n += tb_top.agent_outstanding(a);
        if (n > peak) peak = n;
      end
      if (all) break;
      @(posedge tb_top.clk);
    end
    tb_info($sformatf("fault %0d: tracker probe, %0d requests outstanding at once", trial, peak));
    foreach (ids[a, i]) begin
      if (tb_top.cmd_finished(a, ids[a][i])) begin
        tb_result_t r = tb_top.cmd_result(a, ids[a][i]);
        expect_data("read of the tracker probe", r);
      end else begin
        hung = 1;
        fcheck(0, $sformatf("agent %0d: a read of the tracker probe got no answer", a));
      end
    end
    for (int p = 0; p < NumPorts; p++) retries += tb_top.evt_seen[EvtRetry+p];
    fcheck(retries == 0, $sformatf(
           "%0d of %0d requests held at once were answered Retry, so trackers are missing",
           retries,
           sent
           ));
    tb_top.u_mem.set_latency(10, 40, 10, 40);
    for (int a = 0; a < NumAgents; a++) tb_top.agent_limits(a, 8, 0);
  endtask

  // The model's permissions against the cores' caches
  function automatic void check_permissions();
    // Walk the cores by index, because the coverage build cannot take a
    // two-index foreach over an array of associative arrays
    for (int c = 0; c < NumCores; c++) begin
      foreach (tb_ref_pkg::core_state[c][addr]) begin
        cache_state_e s = tb_top.core_state(c, addr);
        fcheck(s == tb_ref_pkg::core_state[c][addr], $sformatf(
               "core %0d holds %h in %s, the model has %s",
               c,
               addr,
               state_name(
                   s
               ),
               state_name(
                   tb_ref_pkg::core_state[c][addr]
               )
               ));
      end
    end
  endfunction

  // One fault: inject, check the three outcomes, and leave the block as before
  task automatic run_fault();
    bit needs_reset;
    logic [63:0] locks;
    kind = schedule[(directed?trial : shard*faults+trial)%schedule.size()];
    fault_key = keyid_t'(16 + trial % 8);
    fault_addr = '0;
    failed_check = "";
    failed_msg = "";
    phase_mark = diverted_count;
    diverted_first = "";
    phase_name = "setup";
    undo_flips.delete();
    restore_lines.delete();
    hung = 0;
    fence_expected = 0;
    tb_top.clear_logs();
    case (class_of(
        kind
    ))
      0, 1: fault_dram();
      2: begin
        if (kind inside {FaultSfCe, FaultSfUe, FaultSfUeFenced, FaultSfUePoisoned}) fault_sf();
        else if (kind inside {FaultMdTagCe, FaultMdTagUe, FaultMdDataCe, FaultMdDataUeClean,
                              FaultMdDataUeDirty})
          fault_md();
        else fault_state();
      end
      3: fault_mem();
      default: fault_drop();
    endcase

    // Every line the fault did not touch keeps its value and its permissions
    phase("recovered");
    bg_join();
    settle();
    check_permissions();
    flush_cores();
    settle();
    if (hung) fcheck(0, "the block did not come back to idle");
    // A fence lasts until a reset
    needs_reset = fence_expected || kind inside {FaultMdTagCe, FaultMdTagUe, FaultMdDataCe,
        FaultMdDataUeClean, FaultMdDataUeDirty, FaultEpochUe, FaultRootUe};
    if (!hung) begin
      tb_top.check_memory_image();
      check_and_clear_records();
      key_locks(locks);
      fcheck(locks == '0, $sformatf("KEYID_LOCK %h after the fault", locks));
      tb_top.mp_check_locks();
    end
    if (fence_expected) begin
      int unsigned snoops = 0;
      foreach (tb_top.snoop_log[i]) begin
        if (tb_top.snoop_log[i].core == fenced_core && tb_top.snoop_log[i].t > fenced_seen)
          snoops++;
      end
      fcheck(snoops == 0, $sformatf(
             "%0d snoops to fenced core %0d after FENCED read 1", snoops, fenced_core));
    end
    phase("done");

    injected[kind]++;
    if (failed_check == "") begin
      caught[kind]++;
    end else begin
      $display(
          "FAULT MISS shard %0d fault %0d class %s kind %s address %h key %0d seed %0d check %s: %s",
          shard, trial, class_name(class_of(kind)), kind_name(kind), fault_addr, fault_key, seed,
          failed_check, failed_msg);
    end

    // A fault whose state persists, or a miss that left the block hung or its data in doubt, is
    // cleared by a reset. A miss found only in the recovered phase keeps the block running,
    // because the checks of that phase have compared every line with the model. Mismatches
    // during the reset and set-up are errors of the testbench, not misses.
    if (failed_check != "" && (hung || failed_check != "recovered")) needs_reset = 1;
    if (needs_reset) begin
      error_divert = 0;
      block_reset(failed_check == "" ? "persistent fault" : "after a miss");
      error_divert = 1;
    end
  endtask

  task automatic campaign();
    int unsigned total = 0;
    int unsigned total_caught = 0;
    real rate;
    string order;
    shard  = 0;
    faults = 50;
    void'($value$plusargs("shard=%d", shard));
    void'($value$plusargs("faults=%d", faults));
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    // Interleave the kinds, so that a stretch of the schedule mixes the classes. A directed
    // order of kind names, separated by commas, replaces the schedule.
    directed = $value$plusargs("order=%s", order);
    if (directed) begin
      string name = "";
      for (int i = 0; i <= order.len(); i++) begin
        if (i == order.len() || order[i] == ",") begin
          fault_e k;
          if (kind_by_name(name, k)) schedule.push_back(k);
          else tb_error({"unknown fault kind in the order: ", name});
          name = "";
        end else begin
          name = {name, order.substr(i, i)};
        end
      end
      if (schedule.size() == 0) $fatal(1, "the fault order names no kind");
    end else begin
      for (int w = 0; w < 3; w++) begin
        for (int k = 0; k < NumFaultKinds; k++) begin
          if (weight_of(fault_e'(k)) > w) schedule.push_back(fault_e'(k));
        end
      end
    end
    tb_info($sformatf(
            "fault campaign shard %0d: %0d faults from a %s of %0d",
            shard,
            faults,
            directed ? "directed order" : "schedule",
            schedule.size()
            ));
    block_setup();

    // Check the tracker probe on the fresh block, where it must find every tracker
    tb_info("fault campaign: tracker probe before the first fault");
    hung = 0;
    tracker_probe();
    check_count++;
    error_divert = 1;
    for (trial = 0; trial < faults; trial++) begin
      run_fault();
      if ((trial + 1) % 10 == 0)
        tb_info($sformatf(
                "fault campaign shard %0d: %0d of %0d faults done", shard, trial + 1, faults));
    end
    error_divert = 0;
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned n = 0;
      int unsigned m = 0;
      for (int k = 0; k < NumFaultKinds; k++) begin
        if (class_of(fault_e'(k)) == c) begin
          n += injected[k];
          m += caught[k];
        end
      end
      $display("FAULT CLASS shard %0d %s injected %0d caught %0d", shard, class_name(c), n, m);
    end
    for (int k = 0; k < NumFaultKinds; k++) begin
      $display("FAULT KIND shard %0d %s %s injected %0d caught %0d", shard, class_name(
               class_of(fault_e'(k))), kind_name(fault_e'(k)), injected[k], caught[k]);
      total += injected[k];
      total_caught += caught[k];
    end
    rate = (total == 0) ? 0.0 : 100.0 * total_caught / total;
    $display("FAULT SHARD %0d seed %0d injected %0d caught %0d rate %0.2f", shard, seed, total,
             total_caught, rate);
    check_count++;
    if (total != faults) tb_error($sformatf("%0d faults run, %0d planned", total, faults));
    if (rate < Target)
      tb_error($sformatf(
               "shard %0d caught %0.2f%% of its faults, below %0.1f%%", shard, rate, Target));
  endtask

  task automatic run(input string name);
    tb_top.wait_ready();
    case (name)
      "fault_campaign": campaign();
      default: tb_error({"no sequence for test ", name});
    endcase
  endtask

endmodule
