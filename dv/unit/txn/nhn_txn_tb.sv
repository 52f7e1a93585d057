// Transaction unit testbench

module nhn_txn_tb;
  import nhn_pkg::*;
  import txn_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned IdleQuietCycles = 8;
  localparam int unsigned HeldDue = 32'hffff_ffff;
  localparam int unsigned LinkSnpCredits = 4;
  // Data of a read answered with an AXI error
  localparam line_data_t ErrLine = {(nhn_pkg::LineBytes) {8'hee}};

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stage D
  logic                                         alloc_valid;
  trk_alloc_t                                   alloc;
  // Line CAM
  trk_mask_t                                    cam_valid;
  line_addr_t                 [NumTrackers-1:0] cam_addr;
  trk_mask_t                                    cam_mark;
  trk_mask_t                                    way_valid;
  sf_set_t                    [NumTrackers-1:0] trk_set;
  sf_way_t                    [NumTrackers-1:0] trk_way;
  trk_mask_t                                    retire;
  trk_mask_t                                    handover_valid;
  trk_idx_t                   [NumTrackers-1:0] handover_idx;
  // Wake and repair
  logic                                         wake_valid;
  trk_idx_t                                     wake_trk;
  req_info_t                                    wake_req;
  logic                                         wake_ready;
  logic                                         repair_valid;
  trk_idx_t                                     repair_trk;
  line_addr_t                                   repair_addr;
  repair_info_t                                 repair;
  nhn_pipe_pkg::repair_kind_e                   repair_kind;
  logic                                         repair_ready;
  logic                                         repair_done;
  trk_idx_t                                     repair_done_trk;
  trk_mask_t                                    trk_release;
  // Page lock and recovery, set by the tests and driven with the other inputs
  logic                                         page_lock;
  logic                                         rcv_active;
  core_mask_t                                   flush_snp_req;
  logic                                         page_lock_in;
  logic                                         rcv_active_in;
  core_mask_t                                   flush_snp_req_in;
  logic                                         drain_busy;
  core_mask_t                                   flush_snp_sent;
  core_mask_t                                   flush_done;
  // Ports
  port_mask_t                                   arsp_valid;
  arsp_msg_t                  [   NumPorts-1:0] arsp;
  port_mask_t                                   arsp_ready;
  port_mask_t                                   adat_valid;
  adat_msg_t                  [   NumPorts-1:0] adat;
  port_mask_t                                   adat_ready;
  core_mask_t                                   snp_valid;
  snp_msg_t                   [   NumCores-1:0] snp;
  core_mask_t                                   snp_ready;
  core_mask_t                                   snp_credit;
  core_mask_t                                   snp_link_valid;
  trk_idx_t                   [   NumCores-1:0] snp_link_trk;
  // Fenced cores, fence records and poison marks
  core_mask_t                                   fenced;
  core_mask_t                                   fence_req;
  logic                                         rcv_err_valid;
  err_report_t                                  rcv_err;
  logic                                         seq_mark_valid;
  line_mark_t                                   seq_mark;
  logic                                         seq_mark_ready;
  logic                                         seq_mark_done;
  logic                                         mark_valid;
  line_mark_t                                   mark;
  line_addr_t                                   mark_addr;
  logic                                         mark_ready;
  logic                                         mark_done;
  port_mask_t                                   hrsp_valid;
  hrsp_msg_t                  [   NumPorts-1:0] hrsp;
  port_mask_t                                   hrsp_ready;
  port_mask_t                                   hdat_valid;
  hdat_msg_t                  [   NumPorts-1:0] hdat;
  port_mask_t                                   hdat_ready;
  // Memory port
  logic                                         mrd_req_valid;
  trk_rd_req_t                                  mrd_req;
  logic                                         mrd_req_ready;
  logic                                         mrd_beat_valid;
  mem_rd_beat_t                                 mrd_beat;
  logic                                         mrd_beat_ready;
  logic                                         mrd_done_valid;
  mem_done_t                                    mrd_done;
  logic                                         mwr_req_valid;
  mem_req_t                                     mwr_req;
  logic                                         mwr_req_ready;
  logic                                         buf_rd_valid;
  buf_rd_req_t                                  buf_rd;
  logic                                         buf_rd_ready;
  beat_t                                        buf_rd_data;
  logic                                         mwr_done_valid;
  mem_done_t                                    mwr_done;
  // Configuration and status
  logic                       [SnpTimeoutW-1:0] snp_timeout;
  logic                                         err_valid;
  err_report_t                                  err;
  logic                                         idle;

  nhn_txn u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc),
      .cam_valid_o      (cam_valid),
      .cam_addr_o       (cam_addr),
      .cam_mark_o       (cam_mark),
      .way_valid_o      (way_valid),
      .trk_set_o        (trk_set),
      .trk_way_o        (trk_way),
      .retire_o         (retire),
      .handover_valid_o (handover_valid),
      .handover_idx_o   (handover_idx),
      .wake_valid_o     (wake_valid),
      .wake_trk_o       (wake_trk),
      .wake_req_o       (wake_req),
      .wake_ready_i     (wake_ready),
      .repair_valid_o   (repair_valid),
      .repair_trk_o     (repair_trk),
      .repair_addr_o    (repair_addr),
      .repair_o         (repair),
      .repair_kind_o    (repair_kind),
      .repair_ready_i   (repair_ready),
      .repair_done_i    (repair_done),
      .repair_done_trk_i(repair_done_trk),
      .trk_release_o    (trk_release),
      .page_lock_valid_i(page_lock_in),
      .rcv_active_i     (rcv_active_in),
      .drain_busy_o     (drain_busy),
      .flush_snp_req_i  (flush_snp_req_in),
      .flush_snp_sent_o (flush_snp_sent),
      .flush_done_o     (flush_done),
      .arsp_in_valid_i  (arsp_valid),
      .arsp_in_i        (arsp),
      .arsp_in_ready_o  (arsp_ready),
      .adat_in_valid_i  (adat_valid),
      .adat_in_i        (adat),
      .adat_in_ready_o  (adat_ready),
      .snp_out_valid_o  (snp_valid),
      .snp_out_o        (snp),
      .snp_out_ready_i  (snp_ready),
      .snp_credit_i     (snp_credit),
      .snp_link_valid_i (snp_link_valid),
      .snp_link_trk_i   (snp_link_trk),
      .fenced_i         (fenced),
      .fence_req_o      (fence_req),
      .rcv_err_valid_i  (rcv_err_valid),
      .rcv_err_i        (rcv_err),
      .seq_mark_valid_i (seq_mark_valid),
      .seq_mark_i       (seq_mark),
      .seq_mark_ready_o (seq_mark_ready),
      .seq_mark_done_o  (seq_mark_done),
      .mark_valid_o     (mark_valid),
      .mark_o           (mark),
      .mark_ready_i     (mark_ready),
      .mark_done_i      (mark_done),
      .hrsp_out_valid_o (hrsp_valid),
      .hrsp_out_o       (hrsp),
      .hrsp_out_ready_i (hrsp_ready),
      .hdat_out_valid_o (hdat_valid),
      .hdat_out_o       (hdat),
      .hdat_out_ready_i (hdat_ready),
      .mrd_req_valid_o  (mrd_req_valid),
      .mrd_req_o        (mrd_req),
      .mrd_req_ready_i  (mrd_req_ready),
      .mrd_beat_valid_i (mrd_beat_valid),
      .mrd_beat_i       (mrd_beat),
      .mrd_beat_ready_o (mrd_beat_ready),
      .mrd_done_valid_i (mrd_done_valid),
      .mrd_done_i       (mrd_done),
      .mwr_req_valid_o  (mwr_req_valid),
      .mwr_req_o        (mwr_req),
      .mwr_req_ready_i  (mwr_req_ready),
      .buf_rd_valid_i   (buf_rd_valid),
      .buf_rd_i         (buf_rd),
      .buf_rd_ready_o   (buf_rd_ready),
      .buf_rd_data_o    (buf_rd_data),
      .mwr_done_valid_i (mwr_done_valid),
      .mwr_done_i       (mwr_done),
      .snp_timeout_i    (snp_timeout),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .idle_o           (idle)
  );

  assign mark_addr = mark.addr;

  // ------------------------------------------------------------------------
  // Testbench state
  // ------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;
  string       test_name;

  // Memory model
  line_data_t  mem               [line_addr_t];
  bit          mem_rd_err        [line_addr_t];
  int unsigned mem_rd_fails      [line_addr_t];
  int unsigned rd_retry_lat;
  int unsigned rd_retries;
  bit          mem_rd_wfail      [line_addr_t];
  bit          mem_wr_err        [line_addr_t];
  int unsigned mrd_count         [line_addr_t];
  int unsigned mrd_poisoned      [line_addr_t];
  int unsigned mwr_count         [line_addr_t];
  int unsigned mwr_done_cycle    [line_addr_t];
  rd_job_t     rd_jobs           [          $];
  int          rd_cur;
  mem_done_t   rd_done_q         [          $];
  wr_job_t     wr_jobs           [          $];
  int          wr_cur;
  int          buf_cap_job;
  int          buf_cap_beat;
  int unsigned rd_lat_min;
  int unsigned rd_lat_max;
  int unsigned wr_lat_min;
  int unsigned wr_lat_max;
  int unsigned mem_ready_pct;

  // Core models
  cline_t      cache             [   NumCores] [line_addr_t];
  snp_knob_t   knob              [   NumCores];
  snp_msg_t    snp_log           [   NumCores] [          $];
  int unsigned snp_cycle         [   NumCores] [          $];
  int unsigned rsp_cycle         [   NumCores] [          $];

  // Agent outputs per port
  arsp_item_t  arsp_q            [   NumPorts] [          $];
  adat_item_t  adat_q            [   NumPorts] [          $];
  int          adat_cur          [   NumPorts];
  int          adat_beat         [   NumPorts];
  bit          adat_shown        [   NumPorts];
  int unsigned adat_valid_pct;
  int unsigned snp_ready_pct;
  // Port snoop register per core, which holds a snoop until a link credit,
  // the credits it holds and the slots the core has yet to return
  bit          link_full         [   NumCores];
  int unsigned link_credits      [   NumCores];
  int unsigned core_room         [   NumCores];
  snp_msg_t    link_msg          [   NumCores];
  int unsigned link_credit_pct   [   NumCores];
  snp_msg_t    link_log          [   NumCores] [          $];
  int unsigned link_cycle        [   NumCores] [          $];
  int unsigned race_mode;
  int unsigned wd_delay          [   NumPorts];
  int unsigned snp_data_in_cycle [   NumCores] [          $];

  // Requester models per port
  exp_cd_t     exp_cd            [   NumPorts] [   txn_id_t];
  exp_comp_t   exp_comp          [   NumPorts] [   txn_id_t];
  exp_wgo_t    exp_wgo           [   NumPorts] [   txn_id_t];
  req_op_e     sent_op           [   NumPorts] [   txn_id_t];
  cd_seen_t    cd_seen           [   NumPorts] [   txn_id_t];
  int unsigned comp_cycle        [   NumPorts] [   txn_id_t];
  bit          hdat_open         [   NumPorts];
  hdat_msg_t   hdat_first        [   NumPorts];
  int unsigned hdat_first_cycle  [   NumPorts];
  int unsigned hdat_ready_pct    [   NumPorts];
  bit          hdat_block        [   NumPorts];
  bit          hrsp_block        [   NumPorts];
  int unsigned ack_delay;
  int unsigned bypass_beats;
  bit          snp_taken_last    [   NumCores];
  trk_idx_t    snp_taken_trk     [   NumCores];
  bit          snp_taken_beat    [   NumCores];
  bit          snp_prev          [   NumCores];
  trk_idx_t    snp_prev_trk      [   NumCores];
  bit          snp_prev_beat     [   NumCores];
  int unsigned slot_beats;

  // Stage D model
  trk_alloc_t  alloc_q           [          $];
  int          alloc_on_handover [          $];
  trk_mask_t   handover_seen;
  trk_idx_t    handover_to       [NumTrackers];
  int unsigned release_cycle     [NumTrackers];
  int unsigned retire_count;
  trk_idx_t    woken_q           [          $];
  int unsigned alloc_cycle       [NumTrackers];
  trk_gen_t    last_gen          [NumTrackers];

  // Line CAM and wait list model
  bit          tb_cam            [NumTrackers];
  line_addr_t  tb_addr           [NumTrackers];
  sf_set_t     tb_set            [NumTrackers];
  sf_way_t     tb_way            [NumTrackers];
  bit          tb_wv             [NumTrackers];
  int          tb_list           [NumTrackers] [          $];
  bit          tb_parked         [NumTrackers];
  req_info_t   tb_req            [NumTrackers];
  bit          tb_busy           [NumTrackers];
  int          snp_open          [NumTrackers];
  bit          ack_seen          [NumTrackers];
  bit          tmo_line          [line_addr_t];
  bit          victim_free       [NumTrackers];
  line_data_t  mem_expect        [line_addr_t];

  // Held trackers: page wait and suspension queues in parking order, whether
  // the gate was seen open while each was held, and trackers that give up
  // their line without leaving
  int          tb_page_q         [          $];
  int          tb_susp_q         [          $];
  bit          tb_gate_seen      [NumTrackers];
  bit          tb_yield          [NumTrackers];
  bit          tb_woken          [NumTrackers];
  bit          page_clean;
  bit          susp_clean;
  int unsigned last_retire_cycle;
  int unsigned hold_wakes;

  // Trackers whose line is marked: a failed write's from the cycle after its
  // done event, a writer's on a poisoned line from the cycle after its
  // allocation, every tracker's while it sends its mark. Each mark lasts until
  // release, or until the cycle after a good write's done event once no
  // repair or mark of the tracker is in flight.
  bit          mark_owed         [NumTrackers];
  bit          marked_seen       [NumTrackers];
  bit          mark_sent         [NumTrackers];
  bit          released_last     [NumTrackers];
  bit          poisoned_writer   [NumTrackers];
  bit          written_well      [NumTrackers];
  bit          repair_fly        [NumTrackers];
  int unsigned written_cycles;
  int unsigned marked_lives;
  int unsigned marked_cycles;
  int unsigned writer_lives;

  // Drain status model
  bit          prev_busy;
  bit          prev_quiet;
  int unsigned drain_high_checks;
  int unsigned drain_low_checks;

  // Cache flush model per core
  bit          flush_out         [   NumCores];
  bit          flush_sent_exp    [   NumCores];
  bit          flush_done_exp    [   NumCores];
  bit          flush_req_prev    [   NumCores];
  bit          flush_auto;
  int unsigned flush_done_delay;
  int          pend_snp          [   NumCores] [          $];
  int          flush_ahead       [   NumCores] [          $];
  int unsigned flush_ahead_n     [   NumCores];
  int unsigned flush_start_cycle [   NumCores];
  int unsigned flush_port_cycle  [   NumCores] [          $];
  int unsigned flush_link_cycle  [   NumCores] [          $];
  int unsigned flush_done_count  [   NumCores];
  int unsigned snp_after_flush   [   NumCores];

  // Poison marks: taken by the pipeline, done in order, and expected lines.
  // A sequencer mark asked for with seq_mark_req is driven from the next cycle
  // until it is taken.
  int unsigned mark_due          [          $];
  bit          mark_due_seq      [          $];
  line_addr_t  mark_log          [          $];
  line_addr_t  exp_mark          [          $];
  bit          mark_block;
  bit          seq_mark_req;
  line_mark_t  seq_mark_next;
  bit          seq_mark_taken;
  int unsigned seq_mark_dones;
  line_mark_t  seq_mark_log      [          $];

  // Abandoned snoop model. Each answer field holds the cycle from which the
  // answer counts, 0 while it is owed. A snoop moves from the current to the
  // kept record at its timeout.
  bit          cur_sent          [NumTrackers] [   NumCores];
  bit          cur_dat_need      [NumTrackers] [   NumCores];
  int unsigned cur_rsp_at        [NumTrackers] [   NumCores];
  int unsigned cur_dat_at        [NumTrackers] [   NumCores];
  trk_gen_t    cur_gen           [NumTrackers];
  int unsigned tmo_at            [NumTrackers];
  bit          kept_m            [NumTrackers] [   NumCores];
  bit          kept_dat_need     [NumTrackers] [   NumCores];
  trk_gen_t    kept_gen_m        [NumTrackers] [   NumCores];
  line_addr_t  kept_addr_m       [NumTrackers] [   NumCores];
  int unsigned kept_rsp_at       [NumTrackers] [   NumCores];
  int unsigned kept_dat_at       [NumTrackers] [   NumCores];
  int unsigned kept_mark_from    [NumTrackers] [   NumCores];
  int unsigned kept_mark_to      [NumTrackers] [   NumCores];
  line_addr_t  mark_fly          [          $];
  core_mask_t  fence_exp;
  core_mask_t  fence_pend;
  core_mask_t  fence_on_alloc;
  int unsigned fence_count       [   NumCores];
  int unsigned fence_cycle       [   NumCores];
  int unsigned kept_made;
  int unsigned kept_dropped;

  // Errors and repairs
  err_report_t exp_err           [          $];
  exp_rep_t    exp_rep           [          $];
  int unsigned repair_delay;
  int unsigned repair_done_cycle [NumTrackers];
  int          rep_pending_trk   [          $];
  int unsigned rep_pending_due   [          $];
  int unsigned wake_ready_pct;

  // Outcomes logged instead of matched while free_outcome is set
  bit          free_outcome;
  free_cd_t    free_cd           [          $];
  err_report_t free_err          [          $];
  exp_rep_t    free_rep          [          $];

  // ------------------------------------------------------------------------
  // Checks and utilities
  // ------------------------------------------------------------------------

  task automatic fail(string msg);
    errors++;
    $display("[%0d] TEST FAILED: %s: %s", cycle, test_name, msg);
    $error("%s", msg);
  endtask

  task automatic check(bit cond, string msg);
    if (!cond) fail(msg);
  endtask

  function automatic trk_alloc_t mk_alloc(trk_idx_t trk, req_op_e op, line_addr_t addr,
                                          port_idx_t port, txn_id_t txn, flow_e flow);
    trk_alloc_t a;
    a             = '0;
    a.trk         = trk;
    a.kind        = AllocActive;
    a.req.op      = op;
    a.req.addr    = addr;
    a.req.keyid   = keyid_t'(port + 8);
    a.req.txn_id  = txn;
    a.req.port    = port;
    a.req.mask    = '1;
    a.flow        = flow;
    a.snp_op      = SnpInvalidate;
    a.grant_state = StateI;
    a.set         = line_set(addr);
    a.way         = sf_way_t'(trk % SfWays);
    a.way_valid   = 1'b1;
    return a;
  endfunction

  // Queue an allocation for the next free cycle
  task automatic push_alloc(trk_alloc_t a);
    alloc_q.push_back(a);
    alloc_on_handover.push_back(-1);
    sent_op[a.req.port][a.req.txn_id] = a.req.op;
  endtask

  // Queue an allocation for the cycle in which a line is handed to a tracker
  task automatic push_alloc_on_handover(trk_alloc_t a, trk_idx_t new_owner);
    alloc_q.push_back(a);
    alloc_on_handover.push_back(int'(new_owner));
    sent_op[a.req.port][a.req.txn_id] = a.req.op;
  endtask

  // Queue an allocation for a cycle in which some tracker retires
  task automatic push_alloc_on_retire(trk_alloc_t a);
    alloc_q.push_back(a);
    alloc_on_handover.push_back(-2);
    sent_op[a.req.port][a.req.txn_id] = a.req.op;
  endtask

  task automatic expect_cd(port_idx_t p, txn_id_t txn, cache_state_e state, bit poison,
                           line_data_t data);
    exp_cd[p][txn] = '{valid: 1'b1, state: state, poison: poison, data: data};
  endtask

  task automatic expect_comp(port_idx_t p, txn_id_t txn, cache_state_e state, bit err_bit);
    exp_comp[p][txn] = '{valid: 1'b1, state: state, err: err_bit};
  endtask

  // A WriteBack whose WriteData comes flagged invalid marks its line poisoned
  task automatic expect_lost_data_mark(trk_idx_t t, line_addr_t addr, keyid_t owner);
    repair_info_t info;
    info       = '0;
    info.owner = owner;
    exp_rep.push_back('{trk: t, addr: addr, info: info});
  endtask

  task automatic expect_wgo(port_idx_t p, txn_id_t txn, line_data_t data, bit data_valid);
    exp_wgo[p][txn] = '{valid: 1'b1, data: data, data_valid: data_valid};
  endtask

  task automatic expect_err(err_class_e cls, line_addr_t addr, keyid_t keyid, port_idx_t port);
    exp_err.push_back('{cls: cls, addr: addr, keyid: keyid, port: port});
  endtask

  task automatic set_line(int core, line_addr_t addr, cache_state_e state, line_data_t data);
    cache[core][addr] = '{state: state, data: data};
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until a tracker was released
  task automatic wait_release(trk_idx_t t, int unsigned after);
    int unsigned start;
    start = cycle;
    while (release_cycle[t] <= after) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        fail($sformatf("tracker %0d never released", t));
        return;
      end
    end
  endtask

  task automatic wait_woken(trk_idx_t t);
    int unsigned start;
    start = cycle;
    forever begin
      foreach (woken_q[i]) begin
        if (woken_q[i] == t) begin
          woken_q.delete(i);
          return;
        end
      end
      @(posedge clk);
      if (cycle - start > WatchdogCycles) begin
        fail($sformatf("tracker %0d never woken", t));
        return;
      end
    end
  endtask

  function automatic bit models_quiet();
    if (alloc_q.size() != 0 || rd_jobs.size() != 0 || rd_done_q.size() != 0) return 0;
    if (wr_jobs.size() != 0 || rep_pending_trk.size() != 0) return 0;
    if (mark_due.size() != 0 || seq_mark_valid || seq_mark_req) return 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (arsp_q[p].size() != 0 || adat_q[p].size() != 0 || hdat_open[p]) return 0;
    end
    return 1;
  endfunction

  // Wait for the unit and every model to drain, then check what is left
  task automatic drain();
    int unsigned start;
    int unsigned quiet;
    start = cycle;
    quiet = 0;
    while (quiet < IdleQuietCycles) begin
      @(posedge clk);
      quiet = (idle && models_quiet()) ? quiet + 1 : 0;
      if (cycle - start > WatchdogCycles) begin
        fail("watchdog: unit did not drain");
        break;
      end
    end
    foreach (exp_cd[p, t]) fail($sformatf("CompData to port %0d txn %0d missing", p, t));
    foreach (exp_comp[p, t]) fail($sformatf("Comp to port %0d txn %0d missing", p, t));
    foreach (exp_wgo[p, t]) fail($sformatf("WriteGo to port %0d txn %0d missing", p, t));
    for (int p = 0; p < NumPorts; p++) begin
      exp_cd[p].delete();
      exp_comp[p].delete();
      exp_wgo[p].delete();
    end
    $display("[%0d] drained, %0d retirements, %0d CompData beats forwarded, %0d from slots", cycle,
             retire_count, bypass_beats, slot_beats);
    foreach (exp_err[i]) begin
      fail($sformatf("error report class %0d addr %h missing", exp_err[i].cls, exp_err[i].addr));
    end
    exp_err.delete();
    foreach (exp_rep[i]) fail($sformatf("repair of tracker %0d missing", exp_rep[i].trk));
    exp_rep.delete();
    foreach (exp_mark[i]) fail($sformatf("poison mark of line %h missing", exp_mark[i]));
    exp_mark.delete();
  endtask

  task automatic check_mem(line_addr_t addr, line_data_t data, string what);
    if (!mem.exists(addr) || mem[addr] !== data) begin
      fail($sformatf("%s: memory line %h differs", what, addr));
    end
  endtask

  function automatic int unsigned writes_of(line_addr_t addr);
    return mwr_count.exists(addr) ? mwr_count[addr] : 0;
  endfunction

  function automatic int unsigned reads_of(line_addr_t addr);
    return mrd_count.exists(addr) ? mrd_count[addr] : 0;
  endfunction

  // Reads of a line that carried the poisoned flag
  function automatic int unsigned poisoned_reads_of(line_addr_t addr);
    return mrd_poisoned.exists(addr) ? mrd_poisoned[addr] : 0;
  endfunction

  // ------------------------------------------------------------------------
  // Core models: snoop answers
  // ------------------------------------------------------------------------

  task automatic queue_line(int p, int unsigned due, adat_msg_t hdr, line_data_t data);
    adat_q[p].push_back('{due: due, hdr: hdr, data: data});
  endtask

  task automatic core_snoop(int c, snp_msg_t s);
    cline_t       line;
    bit           holds;
    bit           dirty;
    bit           send_data;
    cache_state_e final_state;
    arsp_msg_t    rsp;
    adat_msg_t    hdr;
    int unsigned  rsp_due;
    int unsigned  dat_due;

    holds = cache[c].exists(s.addr) && cache[c][s.addr].state != StateI;
    if (holds) line = cache[c][s.addr];
    else line = '{state: StateI, data: '0};
    dirty = holds && line.state == StateM;

    // Final state and data by snoop type
    send_data = 1'b0;
    final_state = StateI;
    case (s.op)
      SnpShared: begin
        send_data   = holds;
        final_state = holds ? StateS : StateI;
      end
      SnpUnique: begin
        send_data = holds;
      end
      SnpOnce: begin
        send_data   = holds;
        final_state = line.state;
      end
      SnpCleanInvalid: begin
        send_data = dirty;
      end
      default: ;
    endcase

    rsp       = '0;
    rsp.op    = ArspSnpResp;
    rsp.trk   = s.trk;
    rsp.gen   = s.gen;
    rsp.state = final_state;
    rsp.fwd   = send_data;
    rsp.dirty = send_data && dirty;
    hdr       = '0;
    hdr.op    = AdatSnpData;
    hdr.trk   = s.trk;
    hdr.gen   = s.gen;
    hdr.state = final_state;
    hdr.dirty = dirty;

    dat_due   = cycle + knob[c].delay + (knob[c].data_first ? 0 : 2);
    rsp_due   = cycle + knob[c].delay + (knob[c].data_first ? 3 : 0) + knob[c].late;
    if (send_data && !knob[c].drop_data) queue_line(c, dat_due, hdr, line.data);
    if (!knob[c].drop_resp) arsp_q[c].push_back('{due: rsp_due, msg: rsp});

    // Update the cache: a dirty line shared with the requester is written home
    if (holds) begin
      if (final_state == StateI) cache[c].delete(s.addr);
      else if (s.op == SnpShared) cache[c][s.addr].state = StateS;
    end
  endtask

  // ------------------------------------------------------------------------
  // Abandoned snoops, from the snoop timeout rules of the specification
  // ------------------------------------------------------------------------

  function automatic bit owed_at(int unsigned at, int unsigned now);
    return at == 0 || at > now;
  endfunction

  // A kept snoop still counts as owed while its answers are missing or the
  // poison mark of its late dirty answer has not been written
  function automatic bit kept_owes(int t, int c, int unsigned now);
    if (!kept_m[t][c]) return 1'b0;
    if (owed_at(kept_rsp_at[t][c], now)) return 1'b1;
    if (kept_dat_need[t][c] && owed_at(kept_dat_at[t][c], now)) return 1'b1;
    return kept_mark_from[t][c] != 0 && kept_mark_from[t][c] <= now && owed_at(
        kept_mark_to[t][c], now
    );
  endfunction

  function automatic core_mask_t model_gone();
    return fenced | fence_pend;
  endfunction

  // A snoop handed to a port: its generation is none that its tracker keeps
  task automatic model_snoop(int c, snp_msg_t s);
    int t;
    t = int'(s.trk);
    for (int k = 0; k < NumCores; k++) begin
      if (kept_owes(
              t, k, cycle
          ) || (kept_m[t][k] && kept_mark_from[t][k] != 0 && owed_at(
              kept_mark_to[t][k], cycle
          ))) begin
        check(s.gen != kept_gen_m[t][k], $sformatf(
              "tracker %0d snoops core %0d with generation %0d, kept for core %0d", t, c, s.gen, k
              ));
      end
    end
    check(!model_gone() [c], $sformatf("snoop to fenced core %0d", c));
    cur_sent[t][c]     = 1'b1;
    cur_gen[t]         = s.gen;
    cur_rsp_at[t][c]   = 0;
    cur_dat_at[t][c]   = 0;
    cur_dat_need[t][c] = s.op != SnpInvalidate;
  endtask

  // A SnpResp counts from the next cycle, a SnpData beat from the second
  task automatic model_answer(int c, bit is_rsp, trk_idx_t trk, trk_gen_t gen, bit fwd, bit dirty,
                              bit last_beat);
    int t;
    int unsigned at;
    t  = int'(trk);
    at = cycle + (is_rsp ? 1 : 2);
    if (model_gone() [c]) return;
    if (cur_sent[t][c] && gen == cur_gen[t]) begin
      if (is_rsp && cur_rsp_at[t][c] == 0) begin
        cur_rsp_at[t][c] = at;
        if (!fwd && cur_dat_at[t][c] == 0) cur_dat_at[t][c] = at;
      end
      if (!is_rsp && last_beat && cur_dat_at[t][c] == 0) cur_dat_at[t][c] = at;
    end else if (kept_m[t][c] && gen == kept_gen_m[t][c]) begin
      if (is_rsp && kept_rsp_at[t][c] == 0) begin
        kept_rsp_at[t][c] = at;
        if (!fwd && kept_dat_at[t][c] == 0) kept_dat_at[t][c] = at;
        if (dirty) begin
          kept_mark_from[t][c] = at;
          kept_mark_to[t][c]   = 0;
        end
      end
      if (!is_rsp && last_beat && kept_dat_need[t][c] && kept_dat_at[t][c] == 0) begin
        kept_dat_at[t][c] = at;
      end
    end
  endtask

  // A poison mark written in stage D ends the kept snoops waiting for it
  task automatic model_mark_done();
    line_addr_t a;
    if (mark_fly.size() == 0) return;
    a = mark_fly.pop_front();
    for (int t = 0; t < NumTrackers; t++) begin
      for (int c = 0; c < NumCores; c++) begin
        if (kept_m[t][c] && kept_mark_from[t][c] != 0 && kept_mark_to[t][c] == 0 &&
            kept_addr_m[t][c] == a) begin
          kept_mark_to[t][c] = cycle + 1;
        end
      end
    end
  endtask

  // Timeouts of this cycle: a core that owes both its current and its kept
  // snoop of one tracker is fenced, otherwise its current snoop is kept. A
  // core whose fence was decided last cycle is left out.
  task automatic model_timeouts(output core_mask_t expect_fence);
    core_mask_t gone;
    expect_fence = '0;
    gone = model_gone() | fence_exp;
    for (int t = 0; t < NumTrackers; t++) begin
      if (tmo_at[t] != cycle) continue;
      tmo_at[t] = 0;
      for (int c = 0; c < NumCores; c++) begin
        bit owes;
        if (!cur_sent[t][c]) continue;
        cur_sent[t][c] = 1'b0;
        if (gone[c]) continue;
        owes = owed_at(cur_rsp_at[t][c], cycle) ||
            (cur_dat_need[t][c] && owed_at(cur_dat_at[t][c], cycle));
        if (!owes) continue;
        if (kept_owes(t, c, cycle)) begin
          expect_fence[c] = 1'b1;
        end else begin
          if (kept_m[t][c]) kept_dropped++;
          kept_m[t][c]         = 1'b1;
          kept_gen_m[t][c]     = cur_gen[t];
          kept_addr_m[t][c]    = tb_addr[t];
          kept_rsp_at[t][c]    = cur_rsp_at[t][c];
          kept_dat_at[t][c]    = cur_dat_at[t][c];
          kept_dat_need[t][c]  = cur_dat_need[t][c];
          kept_mark_from[t][c] = 0;
          kept_mark_to[t][c]   = 0;
          kept_made++;
        end
      end
    end
  endtask

  // Compare the fence requests, which come a cycle after their timeout, with
  // the model, and fence the cores from the next cycle as the recovery
  // controller does
  task automatic observe_fence();
    core_mask_t expect_fence;
    model_timeouts(expect_fence);
    check(fence_req == fence_exp, $sformatf("fence request %b, expected %b", fence_req, fence_exp));
    fence_exp = expect_fence;
    for (int c = 0; c < NumCores; c++) begin
      if (fence_req[c]) begin
        fence_count[c]++;
        fence_cycle[c] = cycle;
        for (int t = 0; t < NumTrackers; t++) begin
          kept_rsp_at[t][c] = kept_m[t][c] && kept_rsp_at[t][c] == 0 ? cycle + 1 :
              kept_rsp_at[t][c];
          kept_dat_at[t][c] = kept_m[t][c] && kept_dat_at[t][c] == 0 ? cycle + 1 :
              kept_dat_at[t][c];
        end
      end
    end
    fence_pend = fence_pend | fence_req;
  endtask

  // ------------------------------------------------------------------------
  // Per-cycle drive, stage D, observe
  // ------------------------------------------------------------------------

  function automatic int pick_due_arsp(int p);
    int best;
    best = -1;
    foreach (arsp_q[p][i]) begin
      if (arsp_q[p][i].due <= cycle && (best < 0 || arsp_q[p][i].due < arsp_q[p][best].due)) begin
        best = i;
      end
    end
    return best;
  endfunction

  function automatic int pick_due_adat(int p);
    int best;
    best = -1;
    foreach (adat_q[p][i]) begin
      if (adat_q[p][i].due <= cycle && (best < 0 || adat_q[p][i].due < adat_q[p][best].due)) begin
        best = i;
      end
    end
    return best;
  endfunction

  int arsp_cur[NumPorts];

  task automatic drive_models();
    // Agent responses and data
    for (int p = 0; p < NumPorts; p++) begin
      arsp_cur[p]   = pick_due_arsp(p);
      arsp_valid[p] = arsp_cur[p] >= 0;
      arsp[p]       = arsp_cur[p] >= 0 ? arsp_q[p][arsp_cur[p]].msg : '0;

      if (adat_cur[p] < 0) begin
        adat_cur[p]  = pick_due_adat(p);
        adat_beat[p] = 0;
      end
      // A beat once offered stays until taken
      if (adat_cur[p] >= 0 && !adat_shown[p]) adat_shown[p] = $urandom_range(99) < adat_valid_pct;
      adat_valid[p] = adat_cur[p] >= 0 && adat_shown[p];
      adat[p]       = '0;
      if (adat_cur[p] >= 0) begin
        adat[p]      = adat_q[p][adat_cur[p]].hdr;
        adat[p].beat = adat_beat[p][0];
        adat[p].data = adat_q[p][adat_cur[p]].data[adat_beat[p]*BeatW+:BeatW];
      end

      hdat_ready[p] = !hdat_block[p] && ($urandom_range(99) < hdat_ready_pct[p]);
      hrsp_ready[p] = !hrsp_block[p] && ($urandom_range(99) < 90);
    end
    // Send a held snoop when the port holds a credit, and take the next one when
    // free. The core returns a credit for each snoop it has taken.
    for (int c = 0; c < NumCores; c++) begin
      snp_credit[c] = (core_room[c] != 0) && ($urandom_range(99) < link_credit_pct[c]);
      snp_link_valid[c] = link_full[c] && (link_credits[c] != 0);
      snp_link_trk[c] = link_msg[c].trk;
      snp_ready[c] = (!link_full[c] || snp_link_valid[c]) && ($urandom_range(99) < snp_ready_pct);
    end

    // Memory reads: requests, one beat, completions
    mrd_req_ready = $urandom_range(99) < mem_ready_pct;
    if (rd_cur < 0) begin
      int due[$];
      foreach (rd_jobs[i]) if (rd_jobs[i].due <= cycle) due.push_back(i);
      if (due.size() != 0) rd_cur = due[$urandom_range(due.size()-1)];
    end
    mrd_beat_valid = rd_cur >= 0;
    mrd_beat       = '0;
    if (rd_cur >= 0) begin
      mrd_beat.slot = rd_jobs[rd_cur].slot;
      mrd_beat.beat = rd_jobs[rd_cur].next_beat[0];
      mrd_beat.data = rd_jobs[rd_cur].data[rd_jobs[rd_cur].next_beat*BeatW+:BeatW];
    end
    mrd_done_valid = rd_done_q.size() != 0;
    mrd_done       = mrd_done_valid ? rd_done_q[0] : '0;

    // Memory writes: requests, buffer reads, completions
    mwr_req_ready  = $urandom_range(99) < mem_ready_pct;
    buf_rd_valid   = 1'b0;
    buf_rd         = '0;
    if (wr_cur < 0) begin
      foreach (wr_jobs[i]) begin
        if (wr_jobs[i].next_beat < 2) begin
          wr_cur = i;
          break;
        end
      end
    end
    if (wr_cur >= 0 && buf_cap_job < 0) begin
      buf_rd_valid = 1'b1;
      buf_rd.slot  = wr_jobs[wr_cur].slot;
      buf_rd.beat  = wr_jobs[wr_cur].next_beat[0];
    end
    mwr_done_valid = 1'b0;
    mwr_done       = '0;
    foreach (wr_jobs[i]) begin
      if (wr_jobs[i].next_beat == 2 && wr_jobs[i].due <= cycle) begin
        mwr_done_valid = 1'b1;
        mwr_done       = '{slot: wr_jobs[i].slot, err: wr_jobs[i].err, wfail: 1'b0, mp_fail: 1'b0};
        if (!wr_jobs[i].err) mem[wr_jobs[i].addr] = wr_jobs[i].data;
        mwr_done_cycle[wr_jobs[i].addr] = cycle;
        wr_jobs.delete(i);
        if (wr_cur > i) wr_cur--;
        if (buf_cap_job > i) buf_cap_job--;
        break;
      end
    end

    // Fences requested last cycle
    fenced           = fenced | fence_pend;
    fence_pend       = '0;

    // Stage D side
    page_lock_in     = page_lock;
    rcv_active_in    = rcv_active;
    flush_snp_req_in = flush_snp_req;
    wake_ready       = $urandom_range(99) < wake_ready_pct;
    repair_ready     = $urandom_range(99) < 70;
    mark_ready       = !mark_block && ($urandom_range(99) < 70);
    if (seq_mark_taken) begin
      seq_mark_valid = 1'b0;
      seq_mark_taken = 1'b0;
    end
    if (!seq_mark_valid && seq_mark_req) begin
      seq_mark_valid = 1'b1;
      seq_mark       = seq_mark_next;
      seq_mark_req   = 1'b0;
    end
    mark_done       = mark_due.size() != 0 && mark_due[0] <= cycle;
    repair_done     = 1'b0;
    repair_done_trk = '0;
    if (rep_pending_trk.size() != 0 && rep_pending_due[0] <= cycle) begin
      repair_done                        = 1'b1;
      repair_done_trk                    = trk_idx_t'(rep_pending_trk.pop_front());
      repair_done_cycle[repair_done_trk] = cycle;
      void'(rep_pending_due.pop_front());
    end
  endtask

  // Stage D: allocations from the script
  task automatic drive_alloc();
    alloc_valid = 1'b0;
    alloc       = '0;
    if (alloc_q.size() != 0) begin
      bit go;
      go = alloc_on_handover[0] == -1;
      if (alloc_on_handover[0] == -2) go = retire != '0;
      if (alloc_on_handover[0] >= 0) begin
        for (int t = 0; t < NumTrackers; t++) begin
          if (handover_valid[t] && handover_idx[t] == trk_idx_t'(alloc_on_handover[0])) go = 1'b1;
        end
      end
      if (go) begin
        alloc_valid = 1'b1;
        alloc       = alloc_q.pop_front();
        void'(alloc_on_handover.pop_front());
        alloc_cycle[alloc.trk] = cycle;

        // Fence cores in the cycle of the decision, after stage C read the entry
        fenced                 = fenced | fence_on_alloc;
        fence_on_alloc         = '0;
      end
    end
  endtask

  // A tracker leaves only with every snoop answered, its CompAck in and its
  // memory accesses complete
  task automatic check_release(int t);
    check(snp_open[t] == 0 || tmo_line.exists(tb_addr[t]), $sformatf(
          "tracker %0d released with %0d snoop responses outstanding", t, snp_open[t]));
    check(!acks(tb_req[t].op, tb_req[t].port) || ack_seen[t], $sformatf(
          "tracker %0d released before its CompAck", t));
    foreach (rd_jobs[i])
      check(rd_jobs[i].slot != t, $sformatf("tracker %0d released with a read", t));
    foreach (rd_done_q[i])
      check(rd_done_q[i].slot != t, $sformatf("tracker %0d released before its read done", t));
    foreach (wr_jobs[i])
      check(wr_jobs[i].slot != t, $sformatf("tracker %0d released with a write", t));
    foreach (rep_pending_trk[i])
      check(rep_pending_trk[i] != t, $sformatf("tracker %0d released before its repair", t));
    foreach (exp_rep[i])
      check(exp_rep[i].trk != t, $sformatf("tracker %0d released without its repair", t));
  endtask

  function automatic bit in_hold(int t);
    foreach (tb_page_q[i]) if (tb_page_q[i] == t) return 1'b1;
    foreach (tb_susp_q[i]) if (tb_susp_q[i] == t) return 1'b1;
    return 1'b0;
  endfunction

  // A held tracker leaves through the wake port in its queue's order, only after
  // its gate was open and only once it has given up its line
  task automatic observe_hold_wake(trk_idx_t t);
    foreach (tb_page_q[i]) begin
      if (tb_page_q[i] == int'(t)) begin
        check(i == 0, $sformatf("page-waiting tracker %0d woken ahead of %0d", t, tb_page_q[0]));
        check(tb_gate_seen[t], $sformatf("tracker %0d woken while the page stayed locked", t));
        check(!tb_cam[t], $sformatf("tracker %0d woken while it holds its line", t));
        tb_page_q.delete(i);
        hold_wakes++;
        return;
      end
    end
    foreach (tb_susp_q[i]) begin
      if (tb_susp_q[i] == int'(t)) begin
        check(i == 0, $sformatf("suspended tracker %0d woken ahead of %0d", t, tb_susp_q[0]));
        check(tb_gate_seen[t], $sformatf("tracker %0d woken during recovery", t));
        check(!tb_cam[t], $sformatf("tracker %0d woken while it holds its line", t));
        tb_susp_q.delete(i);
        hold_wakes++;
        return;
      end
    end
  endtask

  // Trackers the model counts as draining: active, waiting on a line, or woken
  // and not yet allocated again
  function automatic bit model_busy();
    for (int t = 0; t < NumTrackers; t++) begin
      if (tb_cam[t] || tb_list[t].size() != 0 || tb_woken[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // drain_busy is registered. It must be high the cycle after the model saw a
  // busy tracker, and low the cycle after a cycle in which nothing was busy,
  // allocated or able to leave a hold queue.
  task automatic observe_drain();
    bit busy;
    bit quiet;
    busy = model_busy();
    if (prev_busy) begin
      check(drain_busy, "drain_busy low the cycle after a busy tracker");
      drain_high_checks++;
    end
    if (prev_quiet) begin
      check(!drain_busy, "drain_busy high with every tracker free or held");
      drain_low_checks++;
    end

    // Note whether a held tracker could have been woken
    if (!page_lock_in) foreach (tb_page_q[i]) tb_gate_seen[tb_page_q[i]] = 1'b1;
    if (!rcv_active_in) foreach (tb_susp_q[i]) tb_gate_seen[tb_susp_q[i]] = 1'b1;
    if (tb_page_q.size() == 0) page_clean = 1'b1;
    else if (!page_lock_in) page_clean = 1'b0;
    if (tb_susp_q.size() == 0) susp_clean = 1'b1;
    else if (!rcv_active_in) susp_clean = 1'b0;

    quiet = !busy && !wake_valid && !alloc_valid && !alloc.victim.valid && page_clean && susp_clean;
    prev_busy = busy;
    prev_quiet = quiet;
  endtask

  // Pulses of the flush outputs one cycle after the link send and the FlushDone,
  // and the snoops queued for a core when its flush is requested
  task automatic observe_flush();
    for (int c = 0; c < NumCores; c++) begin
      check(flush_snp_sent[c] == flush_sent_exp[c], $sformatf(
            "core %0d: flush_snp_sent %0d, expected %0d", c, flush_snp_sent[c], flush_sent_exp[c]));
      check(flush_done[c] == flush_done_exp[c], $sformatf(
            "core %0d: flush_done %0d, expected %0d", c, flush_done[c], flush_done_exp[c]));
      if (flush_done[c]) flush_done_count[c]++;
      flush_sent_exp[c] = snp_link_valid[c] && link_msg[c].op == SnpFlushAll;
      flush_done_exp[c] = 1'b0;
      if (flush_snp_req_in[c] && !flush_req_prev[c]) begin
        flush_ahead[c] = pend_snp[c];
        flush_ahead_n[c] = pend_snp[c].size();
        flush_start_cycle[c] = cycle;
        snp_after_flush[c] = 0;
      end
      flush_req_prev[c] = flush_snp_req_in[c];
    end
  endtask

  // A core answers SnpFlushAll with FlushDone only. Its WriteBacks and Evicts
  // go through the request pipeline, which this testbench does not hold.
  task automatic core_flush(int c);
    arsp_msg_t a;
    flush_link_cycle[c].push_back(cycle);
    flush_out[c] = 1'b1;
    cache[c].delete();
    if (flush_auto) begin
      a    = '0;
      a.op = ArspFlushDone;
      arsp_q[c].push_back('{due: cycle + 1 + flush_done_delay, msg: a});
    end
  endtask

  // Check the marked trackers against their failed writes, marks, good writes
  // and releases
  task automatic observe_marked();
    for (int t = 0; t < NumTrackers; t++) begin
      bit unmarked;
      // A repair or mark in flight keeps the line marked past a good write
      if (repair_valid && repair_trk == trk_idx_t'(t)) repair_fly[t] = 1'b1;
      unmarked = written_well[t] && !repair_fly[t];
      if (released_last[t]) begin
        check(!cam_mark[t], $sformatf("tracker %0d still marked after its release", t));
        released_last[t] = 1'b0;
      end
      check(!mark_owed[t] || unmarked || cam_mark[t], $sformatf(
            "tracker %0d not marked after a failed write or on a poisoned line", t));
      check(!marked_seen[t] || unmarked || cam_mark[t], $sformatf(
            "tracker %0d lost its mark before its release or a good write", t));
      check(!unmarked || !cam_mark[t], $sformatf("tracker %0d marked after its good write", t));
      if (mark_owed[t] && unmarked && tb_cam[t]) written_cycles++;
      if (cam_mark[t]) begin
        check(tb_cam[t], $sformatf("tracker %0d marked outside the line CAM", t));
        marked_seen[t] = 1'b1;
        marked_cycles++;
      end
      if (repair_valid && repair_ready && repair_trk == trk_idx_t'(t) &&
          repair_kind == nhn_pipe_pkg::RepairMark) begin
        check(cam_mark[t], $sformatf("tracker %0d sends a mark while not marked", t));
        mark_sent[t] = 1'b1;
      end
      if (repair_done && repair_done_trk == trk_idx_t'(t)) repair_fly[t] = 1'b0;
      if (mwr_done_valid && mwr_done.slot == trk_idx_t'(t)) begin
        if (mwr_done.err) mark_owed[t] = 1'b1;
        else written_well[t] = 1'b1;
      end
      if (trk_release[t]) begin
        check(!marked_seen[t] || mark_sent[t] || poisoned_writer[t], $sformatf(
              "tracker %0d released marked without sending a mark", t));
        if (marked_seen[t]) marked_lives++;
        if (poisoned_writer[t]) writer_lives++;
        mark_owed[t]       = 1'b0;
        marked_seen[t]     = 1'b0;
        mark_sent[t]       = 1'b0;
        poisoned_writer[t] = 1'b0;
        written_well[t]    = 1'b0;
        repair_fly[t]      = 1'b0;
        released_last[t]   = 1'b1;
      end
    end

    // A WriteUnique or WriteBack decided on a poisoned line stands for the
    // line's mark, which its decision can have removed from the filter
    if (alloc_valid && alloc.kind == AllocActive && alloc.poison &&
        alloc.flow inside {FlowWriteUnique, FlowWriteBack}) begin
      mark_owed[alloc.trk]       = 1'b1;
      poisoned_writer[alloc.trk] = 1'b1;
    end
  endtask

  // Compare the CAM outputs with the model, then apply this cycle's changes
  task automatic observe_cam();
    bit any_retire;
    for (int t = 0; t < NumTrackers; t++) begin
      check(cam_valid[t] == tb_cam[t], $sformatf("tracker %0d CAM valid %0d", t, cam_valid[t]));
      if (tb_cam[t] && cam_valid[t]) begin
        check(cam_addr[t] == tb_addr[t], $sformatf("tracker %0d CAM address", t));
        check(way_valid[t] == tb_wv[t], $sformatf("tracker %0d way valid %0d", t, way_valid[t]));
        if (tb_wv[t]) begin
          check(trk_set[t] == tb_set[t] && trk_way[t] == tb_way[t], $sformatf(
                "tracker %0d set %0d way %0d", t, trk_set[t], trk_way[t]));
        end
      end
    end

    // Retirements and hand-overs
    any_retire = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (retire[t]) begin
        int head;
        any_retire = 1'b1;
        retire_count++;
        tb_yield[t] = 1'b0;
        check(tb_cam[t], $sformatf("tracker %0d retires without the line", t));
        head = tb_list[t].size() != 0 ? tb_list[t][0] : -1;
        check(handover_valid[t] == (head >= 0), $sformatf(
              "tracker %0d hand-over %0d, expected %0d", t, handover_valid[t], head));
        if (head >= 0) begin
          check(handover_idx[t] == trk_idx_t'(head), $sformatf(
                "tracker %0d hands over to %0d, expected %0d", t, handover_idx[t], head));
          handover_seen[t] = 1'b1;
          handover_to[t]   = trk_idx_t'(head);
          tb_cam[head]     = 1'b1;
          tb_addr[head]    = tb_addr[t];
          tb_set[head]     = tb_set[t];
          tb_way[head]     = tb_way[t];
          tb_wv[head]      = tb_wv[t];
          tb_list[head]    = tb_list[t][1:$];
        end
        tb_cam[t] = 1'b0;
        tb_list[t].delete();
      end
      if (trk_release[t]) begin
        check(!tb_yield[t] && !in_hold(t), $sformatf("held tracker %0d released", t));
        release_cycle[t] = cycle;
        tb_busy[t]       = 1'b0;
        check_release(t);
      end
    end
    if (any_retire) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (tb_parked[t]) tb_woken[t] = 1'b1;
        tb_parked[t] = 1'b0;
      end
      last_retire_cycle = cycle;
    end
    if (wake_valid && wake_ready) begin
      check(wake_req == tb_req[wake_trk], $sformatf(
            "tracker %0d wakes with another request", wake_trk));
      woken_q.push_back(wake_trk);
      tb_woken[wake_trk] = 1'b1;
      observe_hold_wake(wake_trk);
    end

    // Allocation, which starts the tracker's snoop timer
    if (alloc_valid) begin
      tmo_at[alloc.trk] = snp_timeout != 0 ? cycle + snp_timeout : 0;
      for (int c = 0; c < NumCores; c++) cur_sent[alloc.trk][c] = 1'b0;
      tb_req[alloc.trk]   = alloc.req;
      snp_open[alloc.trk] = 0;
      ack_seen[alloc.trk] = 1'b0;
      tb_woken[alloc.trk] = 1'b0;
      if (alloc.kind == AllocActive) begin
        for (int c = 0; c < NumCores; c++) begin
          if (alloc.snp_targets[c]) pend_snp[c].push_back(int'(alloc.trk));
        end
      end
      case (alloc.kind)
        AllocWait: begin
          check(tb_cam[alloc.line_trk], "wait behind a tracker that is not active");
          tb_list[alloc.line_trk].push_back(int'(alloc.trk));
        end
        AllocPageWait, AllocSuspend: begin
          check(!in_hold(alloc.trk), $sformatf("tracker %0d held twice", alloc.trk));
          tb_yield[alloc.trk] = tb_cam[alloc.trk];
          tb_gate_seen[alloc.trk] = 1'b0;
          if (alloc.kind == AllocPageWait) tb_page_q.push_back(int'(alloc.trk));
          else tb_susp_q.push_back(int'(alloc.trk));
        end
        AllocPark: begin
          // A retirement up to two cycles back wakes the tracker at once
          tb_parked[alloc.trk] = !any_retire && (cycle - last_retire_cycle > 2 || cycle < 3);
          tb_woken[alloc.trk]  = !tb_parked[alloc.trk];
          if (tb_cam[alloc.trk]) begin
            tb_set[alloc.trk] = alloc.set;
            tb_way[alloc.trk] = alloc.way;
            tb_wv[alloc.trk]  = alloc.way_valid;
          end
        end
        default: begin
          if (!tb_cam[alloc.trk]) begin
            tb_cam[alloc.trk]  = 1'b1;
            tb_addr[alloc.trk] = alloc.req.addr;
            tb_list[alloc.trk].delete();
          end
          tb_set[alloc.trk] = alloc.set;
          tb_way[alloc.trk] = alloc.way;
          tb_wv[alloc.trk]  = alloc.way_valid;
        end
      endcase
      if (alloc.victim.valid) begin
        tmo_at[alloc.victim.trk] = snp_timeout != 0 ? cycle + snp_timeout : 0;
        for (int c = 0; c < NumCores; c++) begin
          cur_sent[alloc.victim.trk][c] = 1'b0;
          if (alloc.victim.holders[c]) pend_snp[c].push_back(int'(alloc.victim.trk));
        end
        tb_req[alloc.victim.trk]    = '0;
        tb_req[alloc.victim.trk].op = ReqEvict;
        snp_open[alloc.victim.trk]  = 0;
        tb_cam[alloc.victim.trk]    = 1'b1;
        tb_addr[alloc.victim.trk]   = alloc.victim.addr;
        tb_set[alloc.victim.trk]    = line_set(alloc.victim.addr);
        tb_wv[alloc.victim.trk]     = 1'b0;
        tb_list[alloc.victim.trk].delete();
      end
    end
  endtask

  task automatic observe();
    observe_drain();
    observe_flush();

    // Error reports
    if (err_valid) begin
      if (err.cls == ErrSnpTimeout) tmo_line[err.addr] = 1'b1;
      bit found;
      found = 1'b0;
      foreach (exp_err[i]) begin
        if (!found && exp_err[i] == err) begin
          exp_err.delete(i);
          found = 1'b1;
        end
      end
      if (!found && free_outcome) begin
        free_err.push_back(err);
      end else if (!found) begin
        fail($sformatf(
             "unexpected error report class %0d addr %h keyid %0d port %0d",
             err.cls,
             err.addr,
             err.keyid,
             err.port
             ));
      end
    end

    observe_marked();
    observe_cam();

    // Credits, snoops taken by the port, and snoops delivered on the link
    for (int c = 0; c < NumCores; c++) begin
      if (snp_credit[c]) begin
        link_credits[c]++;
        core_room[c]--;
      end
      if (snp_link_valid[c]) begin
        link_credits[c]--;
        core_room[c]++;
      end
      if (snp_link_valid[c]) begin
        link_log[c].push_back(link_msg[c]);
        link_cycle[c].push_back(cycle);
        link_full[c] = 1'b0;
        if (link_msg[c].op == SnpFlushAll) core_flush(c);
        else core_snoop(c, link_msg[c]);
      end
      if (snp_valid[c] && snp_ready[c] && snp[c].op == SnpFlushAll) begin
        check(snp[c].addr == '0, $sformatf("SnpFlushAll to core %0d with an address", c));
        check(flush_ahead[c].size() == 0, $sformatf(
              "SnpFlushAll to core %0d ahead of %0d queued snoops", c, flush_ahead[c].size()));
        flush_port_cycle[c].push_back(cycle);
        snp_log[c].push_back(snp[c]);
        snp_cycle[c].push_back(cycle);
        link_full[c] = 1'b1;
        link_msg[c]  = snp[c];
      end else if (snp_valid[c] && snp_ready[c]) begin
        foreach (pend_snp[c][i]) begin
          if (pend_snp[c][i] == int'(snp[c].trk)) begin
            pend_snp[c].delete(i);
            break;
          end
        end
        foreach (flush_ahead[c][i]) begin
          if (flush_ahead[c][i] == int'(snp[c].trk)) begin
            flush_ahead[c].delete(i);
            break;
          end
        end
        if (flush_port_cycle[c].size() != 0 && flush_req_prev[c] && flush_ahead[c].size() == 0 &&
            flush_port_cycle[c][$] > flush_start_cycle[c]) begin
          snp_after_flush[c]++;
        end
        snp_log[c].push_back(snp[c]);
        snp_cycle[c].push_back(cycle);
        model_snoop(c, snp[c]);
        last_gen[snp[c].trk] = snp[c].gen;
        snp_open[snp[c].trk]++;
        link_full[c] = 1'b1;
        link_msg[c]  = snp[c];
      end
    end

    // Agent responses and data taken
    for (int p = 0; p < NumPorts; p++) begin
      if (arsp_valid[p] && arsp_ready[p]) begin
        if (p < NumCores && arsp[p].op == ArspSnpResp) begin
          rsp_cycle[p].push_back(cycle);
          model_answer(p, 1'b1, arsp[p].trk, arsp[p].gen, arsp[p].fwd, arsp[p].dirty, 1'b0);
          if (arsp[p].gen == last_gen[arsp[p].trk] && snp_open[arsp[p].trk] > 0) begin
            snp_open[arsp[p].trk]--;
          end
        end
        if (arsp[p].op == ArspCompAck) ack_seen[arsp[p].trk] = 1'b1;
        if (arsp[p].op == ArspFlushDone && p < NumCores && flush_out[p]) begin
          flush_out[p]      = 1'b0;
          flush_done_exp[p] = 1'b1;
        end
        arsp_q[p].delete(arsp_cur[p]);
      end
      if (adat_valid[p] && adat_ready[p]) begin
        adat_shown[p] = 1'b0;
        if (p < NumCores && adat[p].op == AdatSnpData && adat[p].beat == 1'b0) begin
          snp_data_in_cycle[p].push_back(cycle);
        end
        if (p < NumCores && adat[p].op == AdatSnpData) begin
          model_answer(p, 1'b0, adat[p].trk, adat[p].gen, 1'b0, 1'b0, adat[p].beat);
        end
        if (adat_beat[p] == 1) begin
          adat_q[p].delete(adat_cur[p]);
          adat_cur[p] = -1;
        end else begin
          adat_beat[p] = 1;
        end
      end
    end

    // Home responses; a data beat that leaves two cycles after its SnpData beat went through
    // the bypass
    for (int p = 0; p < NumPorts; p++) begin
      if (hrsp_valid[p] && hrsp_ready[p]) observe_hrsp(p, hrsp[p]);
      if (hdat_valid[p] && hdat_ready[p]) begin
        bit bypassed;
        bypassed = 1'b0;
        for (int c = 0; c < NumCores; c++) begin
          if (snp_prev[c] && snp_prev_trk[c] == hdat[p].trk && snp_prev_beat[c] == hdat[p].beat) begin
            bypassed = 1'b1;
          end
        end
        if (bypassed) bypass_beats++;
        else slot_beats++;
        observe_hdat(p, hdat[p]);
      end
    end

    // The unit holds an agent beat for one cycle and registers its CompData output, so a
    // forwarded beat leaves two cycles after its SnpData beat was taken
    for (int c = 0; c < NumCores; c++) begin
      snp_prev[c]       = snp_taken_last[c];
      snp_prev_trk[c]   = snp_taken_trk[c];
      snp_prev_beat[c]  = snp_taken_beat[c];
      snp_taken_last[c] = adat_valid[c] && adat_ready[c] && adat[c].op == AdatSnpData;
      snp_taken_trk[c]  = adat[c].trk;
      snp_taken_beat[c] = adat[c].beat;
    end

    // Memory port
    if (mrd_req_valid && mrd_req_ready) begin
      line_addr_t a;
      a = mrd_req.req.addr[PhysAddrW-1:LineOffsetW];
      check(mrd_req.req.addr == line_axi_addr(a), "read address not line aligned");
      mrd_count[a] = reads_of(a) + 1;
      if (mrd_req.poisoned) mrd_poisoned[a] = poisoned_reads_of(a) + 1;
      if (!mem.exists(a)) mem[a] = random_line();
      rd_jobs.push_back(
          '{slot: mrd_req.req.slot, addr: a,
          due: (race_mode == 2) ? HeldDue : cycle + $urandom_range(rd_lat_max, rd_lat_min),
          next_beat: 0, err: mem_rd_err.exists(a) || mem_rd_wfail.exists(a),
          wfail: mem_rd_wfail.exists(a), fails: mem_rd_fails.exists(a) ? mem_rd_fails[a] : 0,
          retried: 1'b0, data: mem_rd_fails.exists(a) ? ErrLine : mem[a]});
    end
    // Race modes: one source of a WriteUnique merge lands the cycle after the other
    if (race_mode == 1 && mrd_beat_valid && mrd_beat_ready) begin
      for (int p = 0; p < NumPorts; p++) begin
        foreach (adat_q[p][i]) begin
          if (adat_q[p][i].due == HeldDue && adat_q[p][i].hdr.trk == mrd_beat.slot) begin
            adat_q[p][i].due = cycle + 1;
          end
        end
      end
    end
    if (race_mode == 2) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (adat_valid[p] && adat_ready[p] && adat[p].op == AdatWriteData) begin
          foreach (rd_jobs[i]) begin
            if (rd_jobs[i].due == HeldDue && rd_jobs[i].slot == adat[p].trk) begin
              rd_jobs[i].due = cycle + 1;
            end
          end
        end
      end
    end
    if (mrd_beat_valid && mrd_beat_ready) begin
      if (rd_jobs[rd_cur].retried) begin
        foreach (wr_jobs[i]) begin
          check(wr_jobs[i].addr != rd_jobs[rd_cur].addr, $sformatf(
                "retried read of line %h overlaps a write to it", rd_jobs[rd_cur].addr));
        end
      end
      if (rd_jobs[rd_cur].next_beat == 1 && rd_jobs[rd_cur].fails != 0 &&
          !rd_jobs[rd_cur].retried) begin
        // Retry a failed read once from the same address, as the memory port
        // does after the second beat of an error response
        line_addr_t a;
        a = rd_jobs[rd_cur].addr;
        foreach (wr_jobs[i]) begin
          check(wr_jobs[i].addr != a, $sformatf(
                "read of line %h retried while a write to it waits for its response", a));
        end
        rd_retries++;
        rd_jobs[rd_cur].retried   = 1'b1;
        rd_jobs[rd_cur].next_beat = 0;
        rd_jobs[rd_cur].due       = cycle + rd_retry_lat;
        rd_jobs[rd_cur].err       = rd_jobs[rd_cur].err || rd_jobs[rd_cur].fails > 1;
        rd_jobs[rd_cur].data      = (rd_jobs[rd_cur].fails > 1) ? ErrLine : mem[a];
      end else if (rd_jobs[rd_cur].next_beat == 1) begin
        rd_done_q.push_back('{slot: rd_jobs[rd_cur].slot, err: rd_jobs[rd_cur].err,
                            wfail: rd_jobs[rd_cur].wfail, mp_fail: 1'b0});
        rd_jobs.delete(rd_cur);
      end else begin
        rd_jobs[rd_cur].next_beat = 1;
      end
      rd_cur = -1;
    end
    if (mrd_done_valid) void'(rd_done_q.pop_front());

    if (mwr_req_valid && mwr_req_ready) begin
      line_addr_t a;
      a = mwr_req.addr[PhysAddrW-1:LineOffsetW];
      check(mwr_req.addr == line_axi_addr(a), "write address not line aligned");
      mwr_count[a] = writes_of(a) + 1;
      wr_jobs.push_back('{slot: mwr_req.slot, addr: a, next_beat: 0, due: 0, data: '0,
                        err: mem_wr_err.exists(a)});
    end
    if (buf_cap_job >= 0) begin
      wr_jobs[buf_cap_job].data[buf_cap_beat*BeatW+:BeatW] = buf_rd_data;
      if (buf_cap_beat == 1) begin
        wr_jobs[buf_cap_job].next_beat = 2;
        wr_jobs[buf_cap_job].due       = cycle + $urandom_range(wr_lat_max, wr_lat_min);
        wr_cur                         = -1;
      end else begin
        wr_jobs[buf_cap_job].next_beat = 1;
      end
      buf_cap_job = -1;
    end
    if (buf_rd_valid && buf_rd_ready) begin
      buf_cap_job  = wr_cur;
      buf_cap_beat = buf_rd.beat;
    end

    // Poison marks, checked against the lines the test expects. A done goes
    // back to the source of the oldest mark in flight.
    if (mark_done) begin
      void'(mark_due.pop_front());
      check(seq_mark_done == mark_due_seq.pop_front(), "mark done routed to the wrong source");
      if (seq_mark_done) seq_mark_dones++;
      else model_mark_done();
    end else begin
      check(!seq_mark_done, "sequencer mark done without a pipeline done");
    end
    if (seq_mark_valid && seq_mark_ready) begin
      check(mark_valid && mark_ready && mark == seq_mark, $sformatf(
            "sequencer mark of line %h not passed on as it is", seq_mark.addr));
      seq_mark_log.push_back(seq_mark);
      seq_mark_taken = 1'b1;
      mark_due_seq.push_back(1'b1);
      mark_due.push_back(cycle + 4);
    end else if (mark_valid && mark_ready) begin
      bit found;
      found = 1'b0;
      if (mark.check || mark.keyid != '0 || mark.port != '0)
        fail($sformatf("poison mark of line %h carries a check, key ID or port", mark_addr));
      mark_log.push_back(mark_addr);
      mark_fly.push_back(mark_addr);
      foreach (exp_mark[i]) begin
        if (!found && exp_mark[i] == mark_addr) begin
          found = 1'b1;
          exp_mark.delete(i);
        end
      end
      if (!found && !free_outcome) fail($sformatf("unexpected poison mark of line %h", mark_addr));
      mark_due_seq.push_back(1'b0);
      mark_due.push_back(cycle + 4);
    end

    // Filter repairs
    if (repair_valid && repair_ready) begin
      bit found;
      found = 1'b0;
      foreach (exp_rep[i]) begin
        if (!found && exp_rep[i].trk == repair_trk) begin
          found = 1'b1;
          check(exp_rep[i].addr == repair_addr, "repair address");
          check(exp_rep[i].info == repair, $sformatf(
                "repair of tracker %0d: way %0d presence %b unique %b owner %0d",
                repair_trk,
                repair.way,
                repair.presence,
                repair.is_unique,
                repair.owner
                ));
          exp_rep.delete(i);
        end
      end
      if (!found && free_outcome)
        free_rep.push_back('{trk: repair_trk, addr: repair_addr, info: repair});
      else if (!found)
        fail($sformatf(
             "unexpected repair for tracker %0d, line %h, %p", repair_trk, repair_addr, repair));
      rep_pending_trk.push_back(int'(repair_trk));
      rep_pending_due.push_back(cycle + repair_delay);
    end

    observe_fence();
  endtask

  // Home response at a port
  task automatic observe_hrsp(int p, hrsp_msg_t h);
    case (h.op)
      HrspWriteGo: begin
        if (!exp_wgo[p].exists(h.txn_id)) begin
          fail($sformatf("unexpected WriteGo to port %0d txn %0d", p, h.txn_id));
        end else begin
          adat_msg_t hdr;
          hdr       = '0;
          hdr.op    = AdatWriteData;
          hdr.trk   = h.trk;
          hdr.valid = exp_wgo[p][h.txn_id].data_valid;
          // In race mode 1 the write data waits for the slot's first memory beat
          queue_line(p, (race_mode == 1) ? HeldDue : cycle + 1 + wd_delay[p] + $urandom_range(3),
                     hdr, exp_wgo[p][h.txn_id].data);
          exp_wgo[p].delete(h.txn_id);
        end
      end
      HrspComp: begin
        comp_cycle[p][h.txn_id] = cycle;
        if (!exp_comp[p].exists(h.txn_id)) begin
          fail($sformatf("unexpected Comp to port %0d txn %0d", p, h.txn_id));
        end else begin
          check(h.state == exp_comp[p][h.txn_id].state && h.err == exp_comp[p][h.txn_id].err,
                $sformatf("Comp to port %0d txn %0d: state %0d err %0d", p, h.txn_id, h.state, h.err
                ));
          exp_comp[p].delete(h.txn_id);
          send_ack(p, h.txn_id, h.trk);
        end
      end
      default: fail($sformatf("unexpected response op %0d at port %0d", h.op, p));
    endcase
  endtask

  task automatic send_ack(int p, txn_id_t txn, trk_idx_t trk);
    if (sent_op[p].exists(txn) && acks(sent_op[p][txn], port_idx_t'(p))) begin
      arsp_msg_t a;
      a     = '0;
      a.op  = ArspCompAck;
      a.trk = trk;
      arsp_q[p].push_back('{due: cycle + 1 + ack_delay, msg: a});
    end
  endtask

  // Home data beat at a port: lines arrive whole, beat 0 first
  task automatic observe_hdat(int p, hdat_msg_t d);
    if (!hdat_open[p]) begin
      check(d.beat == 1'b0, $sformatf("port %0d: line starts with beat 1", p));
      hdat_open[p]        = 1'b1;
      hdat_first[p]       = d;
      hdat_first_cycle[p] = cycle;
      return;
    end
    check(d.beat == 1'b1 && d.trk == hdat_first[p].trk && d.txn_id == hdat_first[p].txn_id,
          $sformatf("port %0d: beat of another line inside a line", p));
    hdat_open[p] = 1'b0;
    cd_seen[p][d.txn_id] = '{
        first_cycle: hdat_first_cycle[p],
        last_cycle: cycle,
        trk: d.trk,
        txn_id: d.txn_id
    };
    if (free_outcome && !exp_cd[p].exists(d.txn_id)) begin
      free_cd.push_back('{port: port_idx_t'(p), txn_id: d.txn_id, trk: d.trk,
                        state: hdat_first[p].state, poison0: hdat_first[p].poison,
                        poison1: d.poison, data: {d.data, hdat_first[p].data}});
      send_ack(p, d.txn_id, d.trk);
    end else if (!exp_cd[p].exists(d.txn_id)) begin
      fail($sformatf("unexpected CompData to port %0d txn %0d", p, d.txn_id));
    end else begin
      exp_cd_t e;
      e = exp_cd[p][d.txn_id];
      check(hdat_first[p].state == e.state && d.state == e.state, $sformatf(
            "CompData to port %0d txn %0d: state %0d, expected %0d",
            p,
            d.txn_id,
            hdat_first[p].state,
            e.state
            ));
      check(hdat_first[p].poison == e.poison && d.poison == e.poison, $sformatf(
            "CompData to port %0d txn %0d: poison %0d", p, d.txn_id, d.poison));
      check({d.data, hdat_first[p].data} == (e.poison ? '0 : e.data), $sformatf(
            "CompData to port %0d txn %0d: data differs", p, d.txn_id));
      exp_cd[p].delete(d.txn_id);
      send_ack(p, d.txn_id, d.trk);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      drive_models();
      #1;
      drive_alloc();
      #1;
      observe();
    end
  end

  // ------------------------------------------------------------------------
  // Reset and defaults
  // ------------------------------------------------------------------------

  task automatic reset_all();
    rst_n            = 1'b0;
    page_lock        = 1'b0;
    rcv_active       = 1'b0;
    flush_snp_req    = '0;
    page_lock_in     = 1'b0;
    rcv_active_in    = 1'b0;
    flush_snp_req_in = '0;
    alloc_valid      = 1'b0;
    alloc            = '0;
    arsp_valid       = '0;
    arsp             = '0;
    adat_valid       = '0;
    adat             = '0;
    snp_ready        = '1;
    snp_credit       = '0;
    snp_link_valid   = '0;
    snp_link_trk     = '0;
    fenced           = '0;
    fence_exp        = '0;
    fence_pend       = '0;
    fence_on_alloc   = '0;
    kept_made        = 0;
    kept_dropped     = 0;
    mark_fly.delete();
    for (int t = 0; t < NumTrackers; t++) begin
      tmo_at[t] = 0;
      for (int c = 0; c < NumCores; c++) begin
        cur_sent[t][c] = 1'b0;
        kept_m[t][c]   = 1'b0;
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      fence_count[c] = 0;
      fence_cycle[c] = 0;
    end
    rcv_err_valid  = 1'b0;
    rcv_err        = '0;
    seq_mark_valid = 1'b0;
    seq_mark       = '0;
    mark_ready     = 1'b0;
    mark_done      = 1'b0;
    mark_block     = 1'b0;
    seq_mark_req   = 1'b0;
    seq_mark_next  = '0;
    seq_mark_taken = 1'b0;
    seq_mark_dones = 0;
    mark_due.delete();
    mark_due_seq.delete();
    mark_log.delete();
    exp_mark.delete();
    seq_mark_log.delete();
    hrsp_ready      = '1;
    hdat_ready      = '1;
    mrd_req_ready   = 1'b0;
    mrd_beat_valid  = 1'b0;
    mrd_beat        = '0;
    mrd_done_valid  = 1'b0;
    mrd_done        = '0;
    mwr_req_ready   = 1'b0;
    buf_rd_valid    = 1'b0;
    buf_rd          = '0;
    mwr_done_valid  = 1'b0;
    mwr_done        = '0;
    wake_ready      = 1'b0;
    repair_ready    = 1'b0;
    repair_done     = 1'b0;
    repair_done_trk = '0;
    snp_timeout     = '0;
    rd_cur          = -1;
    wr_cur          = -1;
    buf_cap_job     = -1;
    rd_retry_lat    = 10;
    rd_retries      = 0;
    free_outcome    = 1'b0;
    rd_lat_min      = 20;
    rd_lat_max      = 60;
    wr_lat_min      = 10;
    wr_lat_max      = 40;
    mem_ready_pct   = 80;
    ack_delay       = 2;
    repair_delay    = 5;
    wake_ready_pct  = 80;
    adat_valid_pct  = 100;
    snp_ready_pct   = 100;
    handover_seen   = '0;
    retire_count    = 0;
    for (int p = 0; p < NumPorts; p++) wd_delay[p] = 0;
    tb_page_q.delete();
    tb_susp_q.delete();
    page_clean        = 1'b1;
    susp_clean        = 1'b1;
    last_retire_cycle = 0;
    prev_busy         = 1'b0;
    prev_quiet        = 1'b0;
    flush_auto        = 1'b1;
    flush_done_delay  = 6;
    for (int t = 0; t < NumTrackers; t++) begin
      tb_yield[t]     = 1'b0;
      tb_woken[t]     = 1'b0;
      tb_gate_seen[t] = 1'b0;
      tb_cam[t]       = 1'b0;
      tb_wv[t]        = 1'b0;
      tb_parked[t]    = 1'b0;
      tb_list[t].delete();
    end
    for (int c = 0; c < NumCores; c++) begin
      flush_out[c]      = 1'b0;
      flush_sent_exp[c] = 1'b0;
      flush_done_exp[c] = 1'b0;
      flush_req_prev[c] = 1'b0;
      pend_snp[c].delete();
      flush_ahead[c].delete();
      flush_port_cycle[c].delete();
      flush_link_cycle[c].delete();
      flush_done_count[c] = 0;
      snp_after_flush[c] = 0;
      snp_taken_last[c] = 1'b0;
      snp_prev[c] = 1'b0;
      link_full[c] = 1'b0;
      link_msg[c] = '0;
      link_credit_pct[c] = 100;
      link_credits[c] = 0;
      core_room[c] = LinkSnpCredits;
      link_log[c].delete();
      link_cycle[c].delete();
      knob[c] = '{delay: 3, data_first: 1'b1, drop_resp: 1'b0, drop_data: 1'b0, late: 0};
      cache[c].delete();
      snp_log[c].delete();
      snp_cycle[c].delete();
      rsp_cycle[c].delete();
      snp_data_in_cycle[c].delete();
    end
    for (int p = 0; p < NumPorts; p++) begin
      adat_cur[p]       = -1;
      adat_beat[p]      = 0;
      adat_shown[p]     = 1'b0;
      hdat_open[p]      = 1'b0;
      hdat_ready_pct[p] = 100;
      hdat_block[p]     = 1'b0;
      hrsp_block[p]     = 1'b0;
      arsp_q[p].delete();
      adat_q[p].delete();
    end
    for (int t = 0; t < NumTrackers; t++) begin
      mark_owed[t]         = 1'b0;
      poisoned_writer[t]   = 1'b0;
      marked_seen[t]       = 1'b0;
      mark_sent[t]         = 1'b0;
      written_well[t]      = 1'b0;
      repair_fly[t]        = 1'b0;
      released_last[t]     = 1'b0;
      release_cycle[t]     = 0;
      repair_done_cycle[t] = 0;
      tb_busy[t]           = 1'b0;
      snp_open[t]          = 0;
    end
    alloc_q.delete();
    alloc_on_handover.delete();
    rd_jobs.delete();
    rd_done_q.delete();
    wr_jobs.delete();
    rep_pending_trk.delete();
    rep_pending_due.delete();
    woken_q.delete();
    exp_err.delete();
    exp_rep.delete();
    free_cd.delete();
    free_err.delete();
    free_rep.delete();
    for (int p = 0; p < NumPorts; p++) begin
      exp_cd[p].delete();
      exp_comp[p].delete();
      exp_wgo[p].delete();
    end
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
  endtask

  // ------------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------------

  `include "txn_tests.svh"

  initial begin
    int unsigned seed;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_mem";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("Transaction unit test %s", test_name);
    reset_all();
    run_test(test_name);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("%0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 400000);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
