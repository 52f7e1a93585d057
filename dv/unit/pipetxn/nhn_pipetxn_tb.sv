// Request pipeline with trackers, unit testbench

module nhn_pipetxn_tb;

  import nhn_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StagesAfterA = 4;

  // Clock and reset
  logic                                           clk;
  logic                                           rst_n;

  // Ports to stage A and the tracker supply
  port_mask_t                                     port_req_valid;
  req_info_t                    [   NumPorts-1:0] port_req;
  port_mask_t                                     port_req_granted;
  port_mask_t                                     port_req_ready;
  port_mask_t                                     new_ok;
  port_mask_t                                     grant_ok;
  port_mask_t                                     retry;
  port_mask_t                                     wb_wait;
  port_mask_t                                     credit_grant;
  logic                         [      TrkIdxW:0] free_count;

  // Stage A and D to the supply
  logic                                           a_new_avail;
  trk_idx_t                                       a_trk_idx;
  logic                                           a_take;
  logic                                           a_take_granted;
  port_idx_t                                      a_take_port;
  logic                                           d_rsv_avail;
  trk_idx_t                                       d_rsv_idx;
  logic                                           d_take_rsv;

  // Pipeline and trackers
  logic                                           wake_valid;
  trk_idx_t                                       wake_trk;
  req_info_t                                      wake_req;
  logic                                           wake_ready;
  logic                                           repair_valid;
  trk_idx_t                                       repair_trk;
  line_addr_t                                     repair_addr;
  repair_info_t                                   repair;
  nhn_pipe_pkg::repair_kind_e                     repair_kind;
  logic                                           repair_ready;
  logic                                           repair_done;
  trk_idx_t                                       repair_done_trk;
  trk_mask_t                                      cam_valid;
  line_addr_t                   [NumTrackers-1:0] cam_addr;
  trk_mask_t                                      cam_mark;
  trk_mask_t                                      way_valid;
  sf_set_t                      [NumTrackers-1:0] trk_set;
  sf_way_t                      [NumTrackers-1:0] trk_way;
  trk_mask_t                                      retire;
  trk_mask_t                                      handover_valid;
  trk_idx_t                     [NumTrackers-1:0] handover_idx;
  logic                                           alloc_valid;
  trk_alloc_t                                     alloc;
  trk_mask_t                                      trk_release;

  // Snoop filter
  logic                                           sf_rd_en;
  sf_set_t                                        sf_rd_set;
  sf_set_entries_t                                sf_rd_entries;
  sf_way_mask_t                                   sf_rd_ce;
  sf_way_mask_t                                   sf_rd_ue;
  logic                                           sf_wr_en;
  sf_set_t                                        sf_wr_set;
  sf_set_entries_t                                sf_wr_entries;
  nhn_pipe_pkg::sf_set_checks_t                   sf_wr_check;
  logic                                           sf_busy;
  logic                                           scrub_req;
  sf_set_t                                        scrub_set;
  logic                                           scrub_ack;

  // Agent channels
  port_mask_t                                     arsp_valid;
  arsp_msg_t                    [   NumPorts-1:0] arsp;
  port_mask_t                                     arsp_ready;
  port_mask_t                                     adat_valid;
  adat_msg_t                    [   NumPorts-1:0] adat;
  port_mask_t                                     adat_ready;
  core_mask_t                                     snp_valid;
  snp_msg_t                     [   NumCores-1:0] snp;
  core_mask_t                                     snp_ready;
  core_mask_t                                     snp_link_valid;
  core_mask_t                                     snp_credit;
  logic                                           mark_valid;
  line_mark_t                                     mark;
  logic                                           mark_ready;
  logic                                           mark_done;
  trk_idx_t                     [   NumCores-1:0] snp_link_trk;
  port_mask_t                                     hrsp_valid;
  hrsp_msg_t                    [   NumPorts-1:0] hrsp;
  port_mask_t                                     hrsp_ready;
  port_mask_t                                     hdat_valid;
  hdat_msg_t                    [   NumPorts-1:0] hdat;
  port_mask_t                                     hdat_ready;

  // Memory
  logic                                           mrd_req_valid;
  trk_rd_req_t                                    mrd_req;
  logic                                           mrd_req_ready;
  logic                                           mrd_beat_valid;
  mem_rd_beat_t                                   mrd_beat;
  logic                                           mrd_beat_ready;
  logic                                           mrd_done_valid;
  mem_done_t                                      mrd_done;
  logic                                           mwr_req_valid;
  mem_req_t                                       mwr_req;
  logic                                           mwr_req_ready;
  logic                                           buf_rd_valid;
  buf_rd_req_t                                    buf_rd;
  logic                                           buf_rd_ready;
  beat_t                                          buf_rd_data;
  logic                                           mwr_done_valid;
  mem_done_t                                      mwr_done;

  // Errors and status
  logic                                           pipe_err_valid;
  err_report_t                                    pipe_err;
  logic                         [       SfWayW:0] ce_extra;
  logic                                           pipe_idle;
  logic                                           pipe_empty;
  logic                                           txn_err_valid;
  err_report_t                                    txn_err;
  logic                                           txn_idle;

  // Page lock and recovery sequence
  logic                                           page_lock;
  nhn_mp_pkg::page_addr_t                         page_lock_page;
  logic                                           rcv_start;
  logic                                           rcv_kick;
  logic                                           rcv_active;
  logic                                           drain_busy;
  core_mask_t                                     flush_snp_req;
  core_mask_t                                     flush_snp_sent;
  core_mask_t                                     flush_done;
  logic                                           sf_clear;

  nhn_trk_supply u_supply (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .trk_release_i   (trk_release),
      .a_new_avail_o   (a_new_avail),
      .a_trk_idx_o     (a_trk_idx),
      .a_take_i        (a_take),
      .a_take_granted_i(a_take_granted),
      .a_take_port_i   (a_take_port),
      .d_rsv_avail_o   (d_rsv_avail),
      .d_rsv_idx_o     (d_rsv_idx),
      .d_take_rsv_i    (d_take_rsv),
      .new_ok_o        (new_ok),
      .grant_ok_o      (grant_ok),
      .retry_i         (retry),
      .wb_wait_i       (wb_wait),
      .credit_grant_o  (credit_grant),
      .seq_active_i    (1'b0),
      .seq_avail_o     (),
      .seq_idx_o       (),
      .seq_take_i      (1'b0),
      .seq_release_i   ('0),
      .flush_mode_i    (rcv_active),
      .free_count_o    (free_count)
  );

  nhn_req_pipe u_pipe (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .port_req_valid_i  (port_req_valid),
      .port_req_i        (port_req),
      .port_req_granted_i(port_req_granted),
      .port_req_ready_o  (port_req_ready),
      .a_new_avail_i     (a_new_avail),
      .a_trk_idx_i       (a_trk_idx),
      .a_take_o          (a_take),
      .a_take_granted_o  (a_take_granted),
      .a_take_port_o     (a_take_port),
      .d_rsv_avail_i     (d_rsv_avail),
      .d_rsv_idx_i       (d_rsv_idx),
      .d_take_rsv_o      (d_take_rsv),
      .wake_valid_i      (wake_valid),
      .wake_trk_i        (wake_trk),
      .wake_req_i        (wake_req),
      .wake_ready_o      (wake_ready),
      .repair_valid_i    (repair_valid),
      .repair_trk_i      (repair_trk),
      .repair_addr_i     (repair_addr),
      .repair_i          (repair),
      .repair_kind_i     (repair_kind),
      .repair_ready_o    (repair_ready),
      .repair_done_o     (repair_done),
      .repair_done_trk_o (repair_done_trk),
      .mark_valid_i      (mark_valid),
      .mark_i            (mark),
      .mark_ready_o      (mark_ready),
      .mark_done_o       (mark_done),
      .page_lock_valid_i (page_lock),
      .page_lock_page_i  (page_lock_page),
      .rcv_start_o       (rcv_start),
      .rcv_active_i      (rcv_active),
      .cam_valid_i       (cam_valid),
      .cam_addr_i        (cam_addr),
      .cam_mark_i        (cam_mark),
      .way_valid_i       (way_valid),
      .trk_set_i         (trk_set),
      .trk_way_i         (trk_way),
      .retire_i          (retire),
      .handover_valid_i  (handover_valid),
      .handover_idx_i    (handover_idx),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc),
      .sf_rd_en_o        (sf_rd_en),
      .sf_rd_set_o       (sf_rd_set),
      .sf_rd_entries_i   (sf_rd_entries),
      .sf_rd_ce_i        (sf_rd_ce),
      .sf_rd_ue_i        (sf_rd_ue),
      .sf_wr_en_o        (sf_wr_en),
      .sf_wr_set_o       (sf_wr_set),
      .sf_wr_entries_o   (sf_wr_entries),
      .sf_wr_check_o     (sf_wr_check),
      .sf_busy_i         (sf_busy),
      .scrub_req_i       (scrub_req),
      .scrub_set_i       (scrub_set),
      .scrub_ack_o       (scrub_ack),
      .purge_req_i       (1'b0),
      .purge_set_i       ('0),
      .purge_region_i    ('0),
      .purge_ack_o       (),
      .purge_done_o      (),
      .purge_more_o      (),
      .region_mode_i     ('{default: ModePlain}),
      .region_locked_i   ('0),
      .region_init_i     ('0),
      .fenced_i          ('0),
      .fence_req_o       (),
      .keyid_locked_i    ('0),
      .err_valid_o       (pipe_err_valid),
      .err_o             (pipe_err),
      .ce_extra_o        (ce_extra),
      .lock_refused_o    (),
      .poison_lock_o     (),
      .idle_o            (pipe_idle),
      .empty_o           (pipe_empty)
  );

  nhn_sf u_sf (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_req_i     (sf_clear),
      .clear_keep_i    (sf_clear),
      .fenced_i        ('0),
      .busy_o          (sf_busy),
      .rd_en_i         (sf_rd_en),
      .rd_set_i        (sf_rd_set),
      .rd_entries_o    (sf_rd_entries),
      .rd_ce_o         (sf_rd_ce),
      .rd_ue_o         (sf_rd_ue),
      .wr_en_i         (sf_wr_en),
      .wr_set_i        (sf_wr_set),
      .wr_entries_i    (sf_wr_entries),
      .wr_check_valid_i(1'b1),
      .wr_check_i      (sf_wr_check),
      .scrub_interval_i('0),
      .scrub_req_o     (scrub_req),
      .scrub_set_o     (scrub_set),
      .scrub_ack_i     (scrub_ack)
  );

  nhn_txn u_txn (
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
      .page_lock_valid_i(page_lock),
      .rcv_active_i     (rcv_active),
      .drain_busy_o     (drain_busy),
      .flush_snp_req_i  (flush_snp_req),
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
      .fenced_i         ('0),
      .rcv_err_valid_i  (1'b0),
      .rcv_err_i        ('0),
      .seq_mark_valid_i (1'b0),
      .seq_mark_i       ('0),
      .seq_mark_ready_o (),
      .seq_mark_done_o  (),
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
      .snp_timeout_i    ('0),
      .err_valid_o      (txn_err_valid),
      .err_o            (txn_err),
      .idle_o           (txn_idle)
  );

  // A test can start the recovery sequence as an uncorrectable filter way would
  nhn_recovery u_recovery (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rcv_start_i     (rcv_start || rcv_kick),
      .rcv_active_o    (rcv_active),
      .rcv_event_o     (),
      .drain_busy_i    (drain_busy),
      .pipe_idle_i     (pipe_empty),
      .flush_snp_req_o (flush_snp_req),
      .flush_snp_sent_i(flush_snp_sent),
      .flush_done_i    (flush_done),
      .flush_timeout_i ('0),
      .fence_req_i     ('0),
      .fenced_o        (),
      .err_valid_o     (),
      .err_o           (),
      .clear_req_o     (sf_clear),
      .sf_busy_i       (sf_busy),
      .purge_busy_i    (1'b0),
      .purge_restart_o ()
  );

  // --------------------------------------------------------------------------
  // Models

  typedef struct {
    req_info_t req;
    bit        granted;
  } port_item_t;

  // One agent request from issue to completion
  typedef struct {
    req_op_e      op;
    line_addr_t   addr;
    byte_mask_t   mask;
    line_data_t   wdata;
    int           beats;
    line_data_t   rdata;
    cache_state_e state;
    bit           poison;
    longint       alloc_cycle;
  } txn_t;

  typedef struct {
    line_data_t data;
    bit         taken;
  } wb_t;

  // Values a line has held and the cycle each one became current
  typedef struct {
    line_data_t value;
    longint     since;
  } hist_t;

  typedef struct {
    snp_msg_t msg;
    longint   ready;
  } snoop_job_t;

  typedef struct {
    trk_idx_t   slot;
    line_addr_t addr;
    int         next_beat;
    longint     due;
    line_data_t data;
  } mem_job_t;

  // Ports and agents
  port_item_t   port_q            [   NumPorts] [          $];
  port_item_t   retried_q         [   NumPorts] [          $];
  txn_t         txns              [   NumPorts] [   txn_id_t];
  bit           line_pend         [   NumPorts] [line_addr_t];
  txn_id_t      next_id           [   NumPorts];
  arsp_msg_t    arsp_q            [   NumPorts] [          $];
  adat_msg_t    adat_q            [   NumPorts] [          $];
  snoop_job_t   snoop_q           [   NumCores] [          $];
  cache_state_e cst               [   NumCores] [line_addr_t];
  line_data_t   cdat              [   NumCores] [line_addr_t];
  wb_t          wbuf              [   NumCores] [line_addr_t];
  int unsigned  store_count;

  // CompAcks held back by a directed test, per tracker
  bit           ack_hold          [NumTrackers];
  arsp_msg_t    ack_held          [NumTrackers];
  bit           ack_is_held       [NumTrackers];

  // Reference of line values, memory and the trackers
  hist_t        hist              [line_addr_t] [          $];
  line_data_t   mem               [line_addr_t];
  mem_job_t     rd_jobs           [          $];
  mem_job_t     wr_jobs           [          $];
  mem_done_t    rd_done_q         [          $];
  int           rd_cur;
  int           wr_cur;
  int           cap_job;
  int           cap_beat;
  int           m_owner           [line_addr_t];
  int           m_wait            [line_addr_t] [          $];
  line_addr_t   m_line            [NumTrackers];
  bit           m_active          [NumTrackers];
  bit           m_busy            [NumTrackers];
  req_info_t    m_req             [NumTrackers];
  bit           m_victim          [NumTrackers];
  bit           m_way_valid       [NumTrackers];
  sf_set_t      m_set             [NumTrackers];
  sf_way_t      m_way             [NumTrackers];
  int           inherit_check     [          $];
  bit           m_held            [NumTrackers];

  // Cores that owe FlushDone once their WriteBacks and Evicts are done
  bit           flush_owed        [   NumCores];
  longint       lock_since;
  longint       rcv_since;

  // Knobs
  int           max_out;
  int           ready_pct;
  int           snp_delay_max;
  int           mem_lat_min;
  int           mem_lat_max;

  // Results
  longint       cycle;
  bit           started;
  int unsigned  errors;
  int unsigned  completed;
  int unsigned  handovers;
  int unsigned  waits;
  int unsigned  victims;
  int unsigned  retries;
  int unsigned  data_checks;
  int unsigned  same_cycle_retire;
  int unsigned  hit_moves;
  int unsigned  hit_drops;
  int unsigned  page_holds;
  int unsigned  suspends;
  int unsigned  recoveries;
  int unsigned  flushes;
  int unsigned  held_handovers;
  longint       pick_cycle        [   NumPorts];
  int           pick_trk          [   NumPorts];
  longint       retire_cycle      [NumTrackers];
  string        test_name;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    wait (cycle == WatchdogCycles);
    dump_state();
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", msg, cycle);
    $error("%s", msg);
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Reference of line values

  function automatic line_data_t initial_value(line_addr_t addr);
    line_data_t v;
    for (int i = 0; i < LineW / 32; i++) v[i*32+:32] = 32'(addr) ^ (32'h5a5a_0000 + 32'(i));
    return v;
  endfunction

  function automatic void touch(line_addr_t addr);
    if (!hist.exists(addr)) begin
      hist[addr].push_back('{value: initial_value(addr), since: 0});
      mem[addr] = initial_value(addr);
    end
  endfunction

  function automatic line_data_t current(line_addr_t addr);
    touch(addr);
    return hist[addr][$].value;
  endfunction

  function automatic void push_value(line_addr_t addr, line_data_t value);
    touch(addr);
    hist[addr].push_back('{value: value, since: cycle});
  endfunction

  // A value is acceptable for a request decided at 'from' if it was still current at that cycle
  // or became current later
  function automatic int value_index(line_addr_t addr, line_data_t value, longint from);
    touch(addr);
    for (int i = hist[addr].size() - 1; i >= 0; i--) begin
      if (i + 1 < hist[addr].size() && hist[addr][i+1].since <= from) break;
      if (hist[addr][i].value == value) return i;
    end
    return -1;
  endfunction

  function automatic line_data_t merge_line(line_data_t take, line_data_t keep, byte_mask_t mask);
    line_data_t result;
    for (int i = 0; i < LineBytes; i++) result[i*8+:8] = mask[i] ? take[i*8+:8] : keep[i*8+:8];
    return result;
  endfunction

  // One writer or many readers among the cores
  task automatic check_single_writer(line_addr_t addr, int core, string why);
    for (int c = 0; c < NumCores; c++) begin
      if (c == core) continue;
      if (cst[c].exists(addr) && cst[c][addr] != StateI) begin
        fail($sformatf(
             "%s: core %0d holds %h in state %0d next to core %0d", why, c, addr, cst[c][addr], core
             ));
      end
      if (wbuf[c].exists(addr) && !wbuf[c][addr].taken) begin
        fail($sformatf("%s: core %0d holds %h dirty in its writeback buffer", why, c, addr));
      end
    end
  endtask

  task automatic check_no_writer(line_addr_t addr, int core, string why);
    for (int c = 0; c < NumCores; c++) begin
      if (c == core) continue;
      if (cst[c].exists(addr) && cst[c][addr] inside {StateE, StateM}) begin
        fail($sformatf("%s: core %0d holds %h in state %0d", why, c, addr, cst[c][addr]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Agents

  function automatic cache_state_e state_of(int core, line_addr_t addr);
    return cst[core].exists(addr) ? cst[core][addr] : StateI;
  endfunction

  function automatic int outstanding(int port);
    return txns[port].num();
  endfunction

  // Queue a request at its port
  task automatic issue(int port, req_op_e op, line_addr_t addr, byte_mask_t mask = '1);
    txn_t      t;
    req_info_t r;
    touch(addr);
    while (txns[port].exists(next_id[port])) next_id[port]++;
    r        = '0;
    r.op     = op;
    r.addr   = addr;
    r.keyid  = keyid_t'(port + 1);
    r.txn_id = next_id[port]++;
    r.port   = port_idx_t'(port);
    r.mask   = mask;
    t        = '{op: op, addr: addr, mask: mask, state: StateI, alloc_cycle: -1, default: '0};
    if (op == ReqWriteUnique) t.wdata = {$urandom, $urandom, $urandom, $urandom} << (port * 7);
    if (port < NumCores) begin
      if (op == ReqWriteBack) begin
        wbuf[port][addr] = '{data: cdat[port][addr], taken: 1'b0};
        cst[port][addr]  = StateI;
      end else if (op == ReqEvict) begin
        cst[port][addr] = StateI;
      end
    end
    txns[port][r.txn_id]  = t;
    line_pend[port][addr] = 1'b1;
    port_q[port].push_back('{req: r, granted: 1'b0});
  endtask

  // Store into an owned line with a value that no other store uses
  task automatic store(int core, line_addr_t addr);
    line_data_t v;
    check_single_writer(addr, core, "store");
    store_count++;
    v = cdat[core][addr];
    v[63:0] = {32'(addr), 32'(store_count)};
    v[LineW-1-:32] = 32'(store_count);
    cdat[core][addr] = v;
    cst[core][addr] = StateM;
    push_value(addr, v);
  endtask

  // Pick a request for a core from its cache state
  task automatic core_step(int core, line_addr_t addr);
    int pick;
    if (line_pend[core].exists(addr) || outstanding(core) >= max_out) return;
    pick = $urandom_range(99);
    case (state_of(
        core, addr
    ))
      StateI: begin
        if (pick < 45) issue(core, ReqReadShared, addr);
        else if (pick < 85) issue(core, ReqReadUnique, addr);
        else issue(core, ReqReadOnce, addr);
      end
      StateS: begin
        if (pick < 35) issue(core, ReqCleanUnique, addr);
        else if (pick < 55) issue(core, ReqReadUnique, addr);
        else if (pick < 85) issue(core, ReqEvict, addr);
      end
      StateE: begin
        if (pick < 60) store(core, addr);
        else if (pick < 85) issue(core, ReqEvict, addr);
      end
      default: begin
        if (pick < 50) store(core, addr);
        else issue(core, ReqWriteBack, addr);
      end
    endcase
  endtask

  task automatic io_step(int port, line_addr_t addr);
    if (line_pend[port].exists(addr) || outstanding(port) >= max_out) return;
    if ($urandom_range(1)) issue(port, ReqReadOnce, addr);
    else
      issue(port, ReqWriteUnique, addr, $urandom_range(1
            ) ? '1 : byte_mask_t'({$urandom, $urandom}));
  endtask

  task automatic finish_txn(int port, txn_id_t id);
    line_pend[port].delete(txns[port][id].addr);
    txns[port].delete(id);
    completed++;
  endtask

  task automatic send_ack(int port, trk_idx_t trk);
    arsp_msg_t r;
    r     = '0;
    r.op  = ArspCompAck;
    r.trk = trk;
    if (ack_hold[trk]) begin
      ack_held[trk]    = r;
      ack_is_held[trk] = 1'b1;
    end else begin
      arsp_q[port].push_back(r);
    end
  endtask

  task automatic send_line(int port, adat_op_e op, trk_idx_t trk, trk_gen_t gen, bit valid,
                           cache_state_e state, bit dirty, line_data_t data);
    for (int b = 0; b < BeatsPerLine; b++) begin
      adat_msg_t m;
      m       = '0;
      m.op    = op;
      m.trk   = trk;
      m.gen   = gen;
      m.valid = valid;
      m.state = state;
      m.dirty = dirty;
      m.beat  = b[0];
      m.data  = data[b*BeatW+:BeatW];
      adat_q[port].push_back(m);
    end
  endtask

  // Response to an agent
  task automatic take_hrsp(int port, hrsp_msg_t m);
    txn_t t;
    if (!txns[port].exists(m.txn_id))
      fail($sformatf("port %0d: response for unknown id %0d", port, m.txn_id));
    t = txns[port][m.txn_id];
    if (m.err) fail($sformatf("port %0d: error Comp for op %0d line %h", port, t.op, t.addr));
    case (m.op)
      HrspWriteGo: begin
        if (t.op == ReqWriteBack) begin
          wb_t e;
          e = wbuf[port][t.addr];
          send_line(port, AdatWriteData, m.trk, '0, !e.taken, StateI, 1'b1, e.data);
          wbuf[port].delete(t.addr);
          finish_txn(port, m.txn_id);
        end else if (t.op == ReqWriteUnique) begin
          send_line(port, AdatWriteData, m.trk, '0, 1'b1, StateI, 1'b1, t.wdata);
        end else begin
          fail($sformatf("port %0d: WriteGo for op %0d", port, t.op));
        end
      end
      HrspComp: begin
        case (t.op)
          ReqCleanUnique: begin
            if (state_of(port, t.addr) != StateS) begin
              fail($sformatf("core %0d: CleanUnique Comp without the line %h", port, t.addr));
            end
            check_single_writer(t.addr, port, "CleanUnique");
            cst[port][t.addr] = StateE;
            send_ack(port, m.trk);
          end
          ReqWriteBack: wbuf[port].delete(t.addr);
          ReqEvict, ReqWriteUnique: ;
          default: fail($sformatf("port %0d: Comp for op %0d", port, t.op));
        endcase
        finish_txn(port, m.txn_id);
      end
      default: fail($sformatf("port %0d: unexpected response %0d", port, m.op));
    endcase
  endtask

  // CompData beat to an agent
  task automatic take_hdat(int port, hdat_msg_t m);
    txn_t t;
    int   i;
    if (!txns[port].exists(m.txn_id))
      fail($sformatf("port %0d: data for unknown id %0d", port, m.txn_id));
    t = txns[port][m.txn_id];
    t.rdata[m.beat*BeatW+:BeatW] = m.data;
    t.beats++;
    t.poison = t.poison | m.poison;
    t.state = m.state;
    txns[port][m.txn_id] = t;
    if (t.beats < BeatsPerLine) return;
    if (t.poison) fail($sformatf("port %0d: poisoned data for %h", port, t.addr));

    // The data was current when the request was decided, or became so later
    i = value_index(t.addr, t.rdata, t.alloc_cycle);
    if (i < 0) begin
      fail($sformatf(
           "port %0d: op %0d line %h returned data that was stale at cycle %0d",
           port,
           t.op,
           t.addr,
           t.alloc_cycle
           ));
    end
    data_checks++;
    if (port < NumCores && t.op != ReqReadOnce) begin
      if (t.state == StateS) check_no_writer(t.addr, port, "shared fill");
      else check_single_writer(t.addr, port, "unique fill");
      cst[port][t.addr]  = t.state;
      cdat[port][t.addr] = t.rdata;
      if (t.rdata != current(t.addr))
        fail($sformatf("core %0d: fill of %h is not the latest value", port, t.addr));
      send_ack(port, m.trk);
    end
    finish_txn(port, m.txn_id);
  endtask

  // Answer one snoop
  task automatic answer_snoop(int core, snp_msg_t sn);
    bit           held;
    bit           in_wb;
    cache_state_e st;
    cache_state_e final_state;
    line_data_t   d;
    bit           send_data;
    arsp_msg_t    r;
    if (sn.op == SnpFlushAll) begin
      core_flush(core);
      return;
    end
    held  = 1'b0;
    in_wb = 1'b0;
    st    = StateI;
    if (state_of(core, sn.addr) != StateI) begin
      held = 1'b1;
      st   = cst[core][sn.addr];
      d    = cdat[core][sn.addr];
    end else if (wbuf[core].exists(sn.addr) && !wbuf[core][sn.addr].taken) begin
      held  = 1'b1;
      in_wb = 1'b1;
      st    = StateM;
      d     = wbuf[core][sn.addr].data;
    end
    send_data   = 1'b0;
    final_state = StateI;
    if (held) begin
      case (sn.op)
        SnpShared: begin
          final_state = StateS;
          send_data   = 1'b1;
        end
        SnpUnique: send_data = 1'b1;
        SnpOnce: begin
          final_state = st;
          send_data   = 1'b1;
        end
        SnpInvalidate: begin
          if (st == StateM)
            fail($sformatf("core %0d: SnpInvalidate of dirty line %h", core, sn.addr));
        end
        SnpCleanInvalid: send_data = st == StateM;
        default: fail($sformatf("core %0d: snoop %0d", core, sn.op));
      endcase
      if (in_wb) begin
        if (sn.op != SnpOnce) wbuf[core][sn.addr].taken = 1'b1;
      end else begin
        cst[core][sn.addr] = final_state;
      end
    end
    r       = '0;
    r.op    = ArspSnpResp;
    r.trk   = sn.trk;
    r.gen   = sn.gen;
    r.state = held ? final_state : StateI;
    r.fwd   = send_data;
    r.dirty = send_data && st == StateM;
    if (send_data) send_line(core, AdatSnpData, sn.trk, sn.gen, 1'b1, final_state, st == StateM, d);
    arsp_q[core].push_back(r);
  endtask

  // Give up every line: WriteBack for dirty ones, Evict for clean ones, and
  // drop a clean line that has its own request outstanding. FlushDone follows
  // once every WriteBack and Evict of the core is done.
  task automatic core_flush(int core);
    line_addr_t addr;
    line_addr_t lines[$];
    if (flush_owed[core]) fail($sformatf("core %0d: second SnpFlushAll before FlushDone", core));
    if (!rcv_active) fail($sformatf("core %0d: SnpFlushAll outside recovery", core));
    if (cst[core].first(addr)) begin
      do lines.push_back(addr); while (cst[core].next(addr));
    end
    foreach (lines[i]) begin
      addr = lines[i];
      if (cst[core][addr] == StateI) continue;
      if (line_pend[core].exists(addr)) begin
        if (cst[core][addr] == StateM)
          fail($sformatf("core %0d: dirty %h with a request", core, addr));
        cst[core][addr] = StateI;
      end else if (cst[core][addr] == StateM) begin
        issue(core, ReqWriteBack, addr);
      end else begin
        issue(core, ReqEvict, addr);
      end
    end
    flush_owed[core] = 1'b1;
    flushes++;
  endtask

  task automatic flush_done_check();
    for (int c = 0; c < NumCores; c++) begin
      bit busy;
      txn_id_t id;
      if (!flush_owed[c]) continue;
      busy = adat_q[c].size() != 0;
      if (txns[c].first(id)) begin
        do if (txns[c][id].op inside {ReqWriteBack, ReqEvict}) busy = 1'b1;
            while (txns[c].next(id));
      end
      if (!busy) begin
        arsp_msg_t r;
        r    = '0;
        r.op = ArspFlushDone;
        arsp_q[c].push_back(r);
        flush_owed[c] = 1'b0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Tracker reference: line owners, wait lists, hand-overs and victims

  task automatic check_cam();
    for (int t = 0; t < NumTrackers; t++) begin
      if (cam_valid[t] != m_active[t] || (m_active[t] && cam_addr[t] != m_line[t])) begin
        fail($sformatf(
             "tracker %0d: CAM %0b line %h, expected %0b line %h",
             t,
             cam_valid[t],
             cam_addr[t],
             m_active[t],
             m_line[t]
             ));
      end
    end
    // A handed-over waiter holds the retiring tracker's set and way
    foreach (inherit_check[i]) begin
      int t;
      t = inherit_check[i];
      if (way_valid[t] != m_way_valid[t] ||
          (m_way_valid[t] && (trk_set[t] != m_set[t] || trk_way[t] != m_way[t]))) begin
        fail($sformatf(
             "tracker %0d: inherited way %0b %0d/%0d, expected %0b %0d/%0d",
             t,
             way_valid[t],
             trk_set[t],
             trk_way[t],
             m_way_valid[t],
             m_set[t],
             m_way[t]
             ));
      end
    end
    inherit_check.delete();
  endtask

  task automatic apply_retirements();
    for (int t = 0; t < NumTrackers; t++) begin
      if (!retire[t]) continue;
      retire_cycle[t] = cycle;
      if (!m_active[t]) fail($sformatf("tracker %0d retired while not active", t));
      if (m_held[t]) held_handovers++;
      if (m_wait.exists(m_line[t]) && m_wait[m_line[t]].size() != 0) begin
        int w;
        w = m_wait[m_line[t]].pop_front();
        if (!handover_valid[t] || handover_idx[t] != trk_idx_t'(w)) begin
          fail($sformatf(
               "tracker %0d: hand-over to %0d (valid %0b), expected head waiter %0d",
               t,
               handover_idx[t],
               handover_valid[t],
               w
               ));
        end
        m_active[w]        = 1'b1;
        m_line[w]          = m_line[t];
        m_way_valid[w]     = m_way_valid[t];
        m_set[w]           = m_set[t];
        m_way[w]           = m_way[t];
        m_owner[m_line[t]] = w;
        inherit_check.push_back(w);
        handovers++;
      end else begin
        if (handover_valid[t]) fail($sformatf("tracker %0d: hand-over without a waiter", t));
        m_owner.delete(m_line[t]);
        m_wait.delete(m_line[t]);
      end
      m_active[t] = 1'b0;
    end
  endtask

  task automatic check_alloc();
    line_addr_t line;
    int         t;
    if (alloc.victim.valid) begin
      int v;
      v = int'(alloc.victim.trk);
      if (!d_take_rsv || !d_rsv_avail) fail("victim without a reserve tracker");
      if (m_busy[v]) fail($sformatf("victim tracker %0d is busy", v));
      if (m_owner.exists(alloc.victim.addr)) begin
        fail($sformatf(
             "victim line %h has active tracker %0d", alloc.victim.addr, m_owner[alloc.victim.addr]
             ));
      end
      m_busy[v]                  = 1'b1;
      m_active[v]                = 1'b1;
      m_victim[v]                = 1'b1;
      m_line[v]                  = alloc.victim.addr;
      m_req[v]                   = '0;
      m_req[v].addr              = alloc.victim.addr;
      m_way_valid[v]             = 1'b0;
      m_owner[alloc.victim.addr] = v;
      victims++;
    end
    if (!alloc_valid) return;
    t    = int'(alloc.trk);
    line = alloc.req.addr;
    if (!m_busy[t]) fail($sformatf("allocation of free tracker %0d", t));
    m_held[t]   = 1'b0;
    m_req[t]    = alloc.req;
    m_victim[t] = 1'b0;
    case (alloc.kind)
      AllocWait: begin
        if (!m_owner.exists(
                line
            ) || m_owner[line] != int'(alloc.line_trk) || m_owner[line] == t) begin
          fail($sformatf(
               "tracker %0d waits behind %0d on %h, owner %0d",
               t,
               alloc.line_trk,
               line,
               m_owner.exists(
                   line
               ) ? m_owner[line] : -1
               ));
        end
        m_wait[line].push_back(t);
        waits++;
      end
      AllocPark: ;
      AllocPageWait, AllocSuspend: begin
        // A woken head waiter gives its line to the next waiter when it retires
        if (m_owner.exists(line) && m_owner[line] == t && !m_active[t]) begin
          fail($sformatf("held tracker %0d owns %h without the CAM", t, line));
        end
        if (alloc.kind == AllocPageWait) begin
          if (!page_lock || nhn_mp_pkg::line_page(line) != page_lock_page) begin
            fail($sformatf("tracker %0d waits for a page lock on %h that is not held", t, line));
          end
          page_holds++;
        end else begin
          if (!rcv_active) fail($sformatf("tracker %0d suspended outside recovery", t));
          if (alloc.req.op inside {ReqWriteBack, ReqEvict}) begin
            fail($sformatf("%s of %h suspended", alloc.req.op.name(), line));
          end
          suspends++;
        end
        m_held[t] = 1'b1;
      end
      default: begin
        // Nothing becomes active on a page locked for a while, and only WriteBack
        // and Evict during a recovery
        if (page_lock && cycle - lock_since > StagesAfterA + 1 && nhn_mp_pkg::line_page(
                line
            ) == page_lock_page) begin
          fail($sformatf("tracker %0d active on %h of the locked page", t, line));
        end
        if (rcv_active && cycle - rcv_since > StagesAfterA + 1 &&
            !(alloc.req.op inside {ReqWriteBack, ReqEvict})) begin
          fail($sformatf("tracker %0d active on %h during recovery", t, line));
        end
        if (m_owner.exists(line) && m_owner[line] != t) begin
          fail($sformatf("tracker %0d active on %h while tracker %0d is", t, line, m_owner[line]));
        end
        if (retire != '0 && m_owner.exists(line) == 0) begin
          for (int r = 0; r < NumTrackers; r++)
          if (retire[r] && m_line[r] == line) same_cycle_retire++;
        end
        m_owner[line]  = t;
        m_active[t]    = 1'b1;
        m_line[t]      = line;
        m_way_valid[t] = alloc.way_valid;
        m_set[t]       = alloc.set;
        m_way[t]       = alloc.way;
        if (txns[alloc.req.port].exists(alloc.req.txn_id)) begin
          txns[alloc.req.port][alloc.req.txn_id].alloc_cycle = cycle;
        end
      end
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Monitor

  always @(posedge clk) begin
    if (started) begin
      check_cam();

      // Stage A takes and releases against the supply
      if (a_take) begin
        int t;
        t = int'(a_trk_idx);
        if (m_busy[t]) fail($sformatf("tracker %0d taken while busy", t));
        if (!a_take_granted && free_count <= (TrkIdxW + 1)'(InternalReserve)) begin
          fail("a port took a tracker of the internal reserve");
        end
        m_busy[t] = 1'b1;
        pick_cycle[a_take_port] = cycle;
        pick_trk[a_take_port] = t;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (port_req_valid[p] && port_req_ready[p]) void'(port_q[p].pop_front());
        else if (retry[p]) begin
          retried_q[p].push_back(port_q[p].pop_front());
          retries++;
        end
        if (credit_grant[p]) begin
          port_item_t g;
          if (retried_q[p].size() == 0)
            fail($sformatf("port %0d: grant without a retried request", p));
          g = retried_q[p].pop_front();
          g.granted = 1'b1;
          port_q[p].push_front(g);
        end
      end

      // Carried hits: the retirement of a hit tracker while the request is after A
      if (alloc_valid && alloc.kind != AllocPark) begin
        for (int r = 0; r < NumTrackers; r++) begin
          if (retire_cycle[r] >= cycle - StagesAfterA && m_line[r] == alloc.req.addr && r != alloc.trk &&
              !m_active[r]) begin
            if (alloc.kind == AllocWait) hit_moves++;
            else hit_drops++;
          end
        end
      end

      apply_retirements();
      check_alloc();
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_release[t]) begin
          if (!m_busy[t]) fail($sformatf("release of free tracker %0d", t));
          if (m_held[t]) fail($sformatf("release of held tracker %0d", t));
          m_busy[t] = 1'b0;
        end
      end

      // Agent inputs taken
      for (int p = 0; p < NumPorts; p++) begin
        if (arsp_valid[p] && arsp_ready[p]) void'(arsp_q[p].pop_front());
        if (adat_valid[p] && adat_ready[p]) void'(adat_q[p].pop_front());
        if (hrsp_valid[p] && hrsp_ready[p]) take_hrsp(p, hrsp[p]);
        if (hdat_valid[p] && hdat_ready[p]) take_hdat(p, hdat[p]);
      end
      for (int c = 0; c < NumCores; c++) begin
        if (snp_valid[c] && snp_ready[c]) begin
          snoop_q[c].push_back('{msg: snp[c], ready: cycle + $urandom_range(snp_delay_max)});
        end
        while (snoop_q[c].size() != 0 && snoop_q[c][0].ready <= cycle) begin
          answer_snoop(c, snoop_q[c].pop_front().msg);
        end
      end
      flush_done_check();
      if (rcv_start) fail("recovery started without an uncorrectable entry");
      if (!page_lock) lock_since = cycle;
      if (!rcv_active) rcv_since = cycle;

      // Memory
      if (mrd_req_valid && mrd_req_ready) begin
        line_addr_t a;
        a = mrd_req.req.addr[PhysAddrW-1:LineOffsetW];
        touch(a);
        rd_jobs.push_back('{slot: mrd_req.req.slot, addr: a, next_beat: 0,
                          due: cycle + $urandom_range(mem_lat_max, mem_lat_min), data: mem[a]});
      end
      if (mrd_beat_valid && mrd_beat_ready) begin
        if (rd_jobs[rd_cur].next_beat == 1) begin
          rd_done_q.push_back('{slot: rd_jobs[rd_cur].slot, default: '0});
          rd_jobs.delete(rd_cur);
        end else begin
          rd_jobs[rd_cur].next_beat = 1;
        end
        rd_cur = -1;
      end
      if (mrd_done_valid) void'(rd_done_q.pop_front());
      if (mwr_req_valid && mwr_req_ready) begin
        wr_jobs.push_back('{slot: mwr_req.slot, addr: mwr_req.addr[PhysAddrW-1:LineOffsetW],
                          next_beat: 0, due: 0, data: '0});
      end
      if (cap_job >= 0) begin
        wr_jobs[cap_job].data[cap_beat*BeatW+:BeatW] = buf_rd_data;
        if (cap_beat == 1) begin
          check_write(wr_jobs[cap_job]);
          wr_jobs[cap_job].next_beat = 2;
          wr_jobs[cap_job].due = cycle + $urandom_range(mem_lat_max, mem_lat_min);
          wr_cur = -1;
        end else begin
          wr_jobs[cap_job].next_beat = 1;
        end
        cap_job = -1;
      end
      if (buf_rd_valid && buf_rd_ready) begin
        cap_job  = wr_cur;
        cap_beat = int'(buf_rd.beat);
      end
      if (mwr_done_valid) begin
        foreach (wr_jobs[i]) begin
          if (wr_jobs[i].slot == mwr_done.slot && wr_jobs[i].next_beat == 2) begin
            mem[wr_jobs[i].addr] = wr_jobs[i].data;
            wr_jobs.delete(i);
            if (wr_cur > i) wr_cur--;
            if (cap_job > i) cap_job--;
            break;
          end
        end
      end
      if (pipe_err_valid || txn_err_valid) fail("error report without an injected fault");
      if (flush_done != '0 && !rcv_active) fail("FlushDone reported outside recovery");
    end
    cycle <= cycle + 1;
  end

  // A memory write carries the latest value, or for a WriteUnique its bytes over a value that was
  // current when it was decided
  task automatic check_write(mem_job_t j);
    int t;
    t = int'(j.slot);
    if (!m_victim[t] && m_req[t].op == ReqWriteUnique) begin
      txn_t w;
      bit   found;
      int   p;
      p = int'(m_req[t].port);
      if (!txns[p].exists(m_req[t].txn_id)) fail("WriteUnique data for a finished request");
      w = txns[p][m_req[t].txn_id];
      found = 1'b0;
      for (int i = 0; i < hist[j.addr].size(); i++) begin
        if (merge_line(
                w.wdata, hist[j.addr][i].value, w.mask
            ) == j.data &&
                (i + 1 == hist[j.addr].size() || hist[j.addr][i+1].since > w.alloc_cycle)) begin
          found = 1'b1;
        end
      end
      if (!found)
        fail($sformatf("WriteUnique of %h wrote a line not merged over a current value", j.addr));
      push_value(j.addr, j.data);
    end else if (j.data != current(j.addr)) begin
      fail($sformatf("tracker %0d wrote a stale value of %h to memory", t, j.addr));
    end
    data_checks++;
  endtask

  // --------------------------------------------------------------------------
  // Driver

  always @(negedge clk) begin
    if (started) begin
      // A WriteBack or Evict at a head waits for a tracker and is never retried
      for (int p = 0; p < NumPorts; p++) begin
        wb_wait[p] = port_q[p].size() != 0 &&
            port_q[p][0].req.op inside {ReqWriteBack, ReqEvict} &&
            !(port_q[p][0].granted && grant_ok[p]);
      end
      #1;
      for (int p = 0; p < NumPorts; p++) begin
        bit may;
        may = port_q[p].size() != 0 && (new_ok[p] || (port_q[p][0].granted && grant_ok[p]));
        port_req_valid[p] = may;
        port_req[p] = port_q[p].size() != 0 ? port_q[p][0].req : '0;
        port_req_granted[p] = may && port_q[p][0].granted && grant_ok[p];
        retry[p] = port_q[p].size() != 0 && !may && !port_q[p][0].granted && !wb_wait[p];
        arsp_valid[p] = arsp_q[p].size() != 0;
        arsp[p] = arsp_valid[p] ? arsp_q[p][0] : '0;
        adat_valid[p] = adat_q[p].size() != 0;
        adat[p] = adat_valid[p] ? adat_q[p][0] : '0;
        hrsp_ready[p] = $urandom_range(99) < ready_pct;
        hdat_ready[p] = $urandom_range(99) < ready_pct;
      end
      for (int c = 0; c < NumCores; c++) snp_ready[c] = $urandom_range(99) < ready_pct;

      mrd_req_ready = $urandom_range(99) < ready_pct;
      if (rd_cur < 0) begin
        foreach (rd_jobs[i]) begin
          if (rd_jobs[i].due <= cycle) begin
            rd_cur = i;
            break;
          end
        end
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

      mwr_req_ready  = $urandom_range(99) < ready_pct;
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
      if (wr_cur >= 0 && cap_job < 0) begin
        buf_rd_valid = 1'b1;
        buf_rd.slot  = wr_jobs[wr_cur].slot;
        buf_rd.beat  = wr_jobs[wr_cur].next_beat[0];
      end
      mwr_done_valid = 1'b0;
      mwr_done       = '0;
      foreach (wr_jobs[i]) begin
        if (wr_jobs[i].next_beat == 2 && wr_jobs[i].due <= cycle) begin
          mwr_done_valid = 1'b1;
          mwr_done.slot  = wr_jobs[i].slot;
          break;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test helpers

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic bit quiet();
    for (int p = 0; p < NumPorts; p++) begin
      if (port_q[p].size() != 0 || retried_q[p].size() != 0 || txns[p].num() != 0 ||
          arsp_q[p].size() != 0 || adat_q[p].size() != 0)
        return 1'b0;
    end
    for (int c = 0; c < NumCores; c++) if (snoop_q[c].size() != 0) return 1'b0;
    return pipe_empty && txn_idle && rd_jobs.size() == 0 && wr_jobs.size() == 0;
  endfunction

  task automatic dump_state();
    txn_id_t id;
    for (int p = 0; p < NumPorts; p++) begin
      $display("  port %0d: %0d queued, %0d retried, %0d outstanding", p, port_q[p].size(),
               retried_q[p].size(), txns[p].num());
      if (txns[p].first(id)) begin
        do begin
          $display("    id %0d op %0d line %h beats %0d", id, txns[p][id].op, txns[p][id].addr,
                   txns[p][id].beats);
        end while (txns[p].next(
            id
        ));
      end
    end
    for (int t = 0; t < NumTrackers; t++) begin
      if (m_busy[t]) $display("  tracker %0d: active %0b line %h", t, m_active[t], m_line[t]);
    end
  endtask

  task automatic wait_quiet(int limit = 50000);
    int waited;
    waited = 0;
    while (!quiet()) begin
      tick();
      if (++waited > limit) begin
        dump_state();
        fail("the unit did not settle");
      end
    end
  endtask

  // Write back or evict every cached line, then compare memory with the latest values
  task automatic flush_and_check();
    for (int c = 0; c < NumCores; c++) begin
      line_addr_t addr;
      if (cst[c].first(addr)) begin
        do begin
          if (cst[c][addr] == StateM) issue(c, ReqWriteBack, addr);
          else if (cst[c][addr] != StateI) issue(c, ReqEvict, addr);
        end while (cst[c].next(
            addr
        ));
      end
    end
    wait_quiet();
    foreach (hist[addr]) begin
      if (mem[addr] != current(addr)) fail($sformatf("memory of %h is not the latest value", addr));
    end
    for (int t = 0; t < NumTrackers; t++)
      if (m_busy[t]) fail($sformatf("tracker %0d still busy", t));
    $display("[%0d] flush: memory holds the latest value of %0d lines", cycle, hist.num());
  endtask

  task automatic start_dut();
    started = 1'b0;
    rst_n = 1'b0;
    port_req_valid = '0;
    port_req = '0;
    port_req_granted = '0;
    retry = '0;
    wb_wait = '0;
    arsp_valid = '0;
    arsp = '0;
    adat_valid = '0;
    adat = '0;
    snp_ready = '1;
    hrsp_ready = '1;
    hdat_ready = '1;
    mrd_req_ready = 1'b0;
    mrd_beat_valid = 1'b0;
    mrd_beat = '0;
    mrd_done_valid = 1'b0;
    mrd_done = '0;
    mwr_req_ready = 1'b0;
    buf_rd_valid = 1'b0;
    buf_rd = '0;
    mwr_done_valid = 1'b0;
    mwr_done = '0;
    rd_cur = -1;
    wr_cur = -1;
    cap_job = -1;
    page_lock = 1'b0;
    page_lock_page = '0;
    rcv_kick = 1'b0;
    lock_since = 0;
    rcv_since = 0;
    for (int c = 0; c < NumCores; c++) flush_owed[c] = 1'b0;
    for (int p = 0; p < NumPorts; p++) next_id[p] = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      m_held[t] = 1'b0;
      retire_cycle[t] = -100;
      ack_hold[t] = 1'b0;
      ack_is_held[t] = 1'b0;
    end
    max_out       = 6;
    ready_pct     = 90;
    snp_delay_max = 4;
    mem_lat_min   = 8;
    mem_lat_max   = 30;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    started = 1'b1;
    while (sf_busy) tick();
    tick();
    $display("[%0d] filter clear done", cycle);
  endtask

  function automatic line_addr_t line_of(int tag, int set);
    return {sf_tag_t'(tag), sf_set_t'(set)};
  endfunction

  // --------------------------------------------------------------------------
  // Tests

  // Random traffic from every agent on a pool of lines
  task automatic run_random(line_addr_t pool[$], int cycles);
    for (int c = 0; c < cycles; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if ($urandom_range(3) == 0 || max_out > 8) begin
          line_addr_t a;
          a = pool[$urandom_range(pool.size()-1)];
          if (p < NumCores) core_step(p, a);
          else io_step(p, a);
        end
      end
      if (c % 5000 == 0) begin
        $display("[%0d] %0d completed, %0d waits, %0d hand-overs, %0d victims, %0d retries", cycle,
                 completed, waits, handovers, victims, retries);
      end
      tick();
    end
    wait_quiet();
  endtask

  task automatic test_random(int lines, int sets, int cycles);
    line_addr_t pool[$];
    for (int i = 0; i < lines; i++) pool.push_back(line_of(32'h40 + i * 3, 5 + (i % sets) * 9));
    run_random(pool, cycles);
  endtask

  // More requests than trackers, so that ports are answered Retry and served by grants.
  // Memory answers slowly enough that the trackers run out whatever the timing of
  // the outputs, which at 40 to 80 cycles depended on the seed.
  task automatic test_saturate();
    line_addr_t pool[$];
    for (int i = 0; i < 120; i++) pool.push_back(line_of(32'h300 + i, 20 + (i % 3)));
    max_out = 16;
    mem_lat_min = 100;
    mem_lat_max = 160;
    run_random(pool, 30000);
    if (retries == 0 || victims == 0) fail("saturation reached no Retry or no victim");
  endtask

  // Every agent on a handful of lines of one set
  task automatic test_same_line();
    line_addr_t pool[$];
    for (int i = 0; i < 3; i++) pool.push_back(line_of(32'h90 + i, 77));
    ready_pct = 70;
    snp_delay_max = 12;
    run_random(pool, 20000);
    if (waits < 100 || handovers < 100) fail("one-line traffic built no wait lists");
  endtask

  // Many lines of two sets, so that misses take victims from the reserve
  task automatic test_victims();
    line_addr_t pool[$];
    for (int i = 0; i < 40; i++) pool.push_back(line_of(32'h200 + i, (i % 2) ? 300 : 301));
    run_random(pool, 20000);
    if (victims < 20) fail($sformatf("only %0d victims", victims));
  endtask

  // Retire a line's owner while a later request to the line is in R, E, C or D
  task automatic test_carried_hits();
    int covered[StagesAfterA][2];
    int n;
    n = 0;
    for (int with_waiter = 0; with_waiter < 2; with_waiter++) begin
      for (int delay = -4; delay < 4; delay++) begin
        for (int again = 0; again < 3; again++) begin
          line_addr_t line;
          int         owner;
          int         stage;
          line = line_of(32'h500 + n, 400 + n);
          n++;

          // Core 0 owns the line and holds its CompAck
          for (int t = 0; t < NumTrackers; t++) ack_hold[t] = 1'b1;
          issue(0, ReqReadShared, line);
          while (txns[0].num() != 0) tick();
          owner = pick_trk[0];
          for (int t = 0; t < NumTrackers; t++) ack_hold[t] = (t == owner);
          if (with_waiter != 0) begin
            issue(1, ReqReadShared, line);
            tick(8);
          end

          // Core 2 asks, and the CompAck goes a chosen number of cycles before or after
          if (delay >= 0) begin
            issue(2, ReqReadUnique, line);
            tick(delay);
          end
          ack_hold[owner] = 1'b0;
          if (ack_is_held[owner]) begin
            arsp_q[0].push_back(ack_held[owner]);
            ack_is_held[owner] = 1'b0;
          end
          if (delay < 0) begin
            tick(-delay);
            issue(2, ReqReadUnique, line);
          end
          wait_quiet();
          stage = int'(retire_cycle[owner] - pick_cycle[2]) - 1;
          $display("[%0d] carried hits: delay %0d, owner %0d retired %0d cycles after the pick",
                   cycle, delay, owner, stage + 1);
          if (stage >= 0 && stage < StagesAfterA) covered[stage][with_waiter]++;
          for (int c = 0; c < 3; c++) begin
            if (state_of(c, line) == StateM) issue(c, ReqWriteBack, line);
            else if (state_of(c, line) != StateI) issue(c, ReqEvict, line);
          end
          wait_quiet();
        end
      end
    end
    for (int t = 0; t < NumTrackers; t++) ack_hold[t] = 1'b0;
    for (int s = 0; s < StagesAfterA; s++) begin
      $display("[%0d] carried hits: retirement in stage %0d: %0d without a waiter, %0d with one",
               cycle, s, covered[s][0], covered[s][1]);
      if (covered[s][0] == 0 || covered[s][1] == 0) fail($sformatf("stage %0d not reached", s));
    end
  endtask

  // One cycle of random requests on a pool of lines
  task automatic random_step(line_addr_t pool[$]);
    for (int p = 0; p < NumPorts; p++) begin
      if ($urandom_range(3) == 0) begin
        line_addr_t a;
        a = pool[$urandom_range(pool.size()-1)];
        if (p < NumCores) core_step(p, a);
        else io_step(p, a);
      end
    end
  endtask

  // Traffic on the lines of one page and of other pages while the page is locked
  // and unlocked in turns, as a re-encryption would do it
  task automatic test_page_lock();
    line_addr_t pool[$];
    for (int i = 0; i < 12; i++) pool.push_back(line_addr_t'(32'h0012_3400 + i * 5));
    for (int i = 0; i < 12; i++) pool.push_back(line_of(32'h600 + i, 30 + i * 7));
    page_lock_page = nhn_mp_pkg::line_page(pool[0]);
    for (int c = 0; c < 30000; c++) begin
      random_step(pool);
      if (c % 1500 == 300) begin
        page_lock = 1'b1;
        $display("[%0d] page %h locked, %0d completed, %0d page waits so far", cycle,
                 page_lock_page, completed, page_holds);
      end
      if (c % 1500 == 1300) page_lock = 1'b0;
      tick();
    end
    page_lock = 1'b0;
    wait_quiet();
    if (page_holds < 20) fail($sformatf("only %0d page waits", page_holds));
  endtask

  // Traffic with recovery sequences started while it runs: requests are
  // suspended, cores flush on SnpFlushAll, the filter is cleared, and the
  // suspended requests complete afterwards
  task automatic test_recovery();
    line_addr_t pool       [$];
    bit         was_active;
    for (int i = 0; i < 48; i++) pool.push_back(line_of(32'h700 + i * 3, 11 + (i % 6) * 13));
    was_active = 1'b0;
    for (int c = 0; c < 40000; c++) begin
      random_step(pool);
      rcv_kick = (c % 6000 == 3000) && !rcv_active;
      if (rcv_active && !was_active) begin
        recoveries++;
        $display("[%0d] recovery %0d begins, %0d completed", cycle, recoveries, completed);
      end
      if (!rcv_active && was_active) begin
        $display("[%0d] recovery ends, %0d flushes, %0d suspensions so far", cycle, flushes,
                 suspends);
      end
      was_active = rcv_active;
      tick();
    end
    rcv_kick = 1'b0;
    while (rcv_active) tick();
    wait_quiet();
    if (recoveries < 5 || flushes != NumCores * recoveries || suspends == 0) begin
      fail($sformatf("%0d recoveries, %0d flushes, %0d suspensions", recoveries, flushes, suspends
           ));
    end
  endtask

  initial begin
    cycle   = 0;
    started = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("[0] pipeline and tracker test %s", test_name);
    start_dut();
    case (test_name)
      "random": test_random(48, 6, 40000);
      "random_wide": test_random(200, 40, 40000);
      "same_line": test_same_line();
      "victims": test_victims();
      "saturate": test_saturate();
      "carried_hits": test_carried_hits();
      "page_lock": test_page_lock();
      "recovery": test_recovery();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    flush_and_check();
    $display("[%0d] %0d requests, %0d data checks, %0d waits, %0d hand-overs, %0d victims", cycle,
             completed, data_checks, waits, handovers, victims);
    $display("[%0d] %0d retries, %0d carried hits moved, %0d dropped, %0d same-cycle retirements",
             cycle, retries, hit_moves, hit_drops, same_cycle_retire);
    $display("[%0d] %0d page waits, %0d suspensions, %0d recoveries, %0d cache flushes", cycle,
             page_holds, suspends, recoveries, flushes);
    $display("[%0d] %0d held trackers gave up their line", cycle, held_handovers);
    if (errors == 0 && completed != 0 && data_checks != 0) $display("TEST PASSED");
    else fail("nothing was checked");
    $finish;
  end

  // Send every snoop on its link the cycle after the port takes it, and
  // return its credit in the cycle after that, four credits after reset. This
  // process stays last to keep the random streams of the processes above.
  int unsigned init_credits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_link_valid <= '0;
      snp_link_trk   <= '0;
      snp_credit     <= '0;
      init_credits   <= 4;
    end else begin
      snp_link_valid <= snp_valid & snp_ready;
      for (int c = 0; c < NumCores; c++) snp_link_trk[c] <= snp[c].trk;
      snp_credit <= (init_credits != 0) ? '1 : snp_link_valid;
      if (init_credits != 0) init_credits <= init_credits - 1;
    end
  end

endmodule
