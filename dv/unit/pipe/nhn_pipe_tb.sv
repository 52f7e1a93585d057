// Request pipeline unit testbench

module nhn_pipe_tb;

  import nhn_pkg::*;
  import nhn_pipe_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned StageDelayD = 3;
  localparam int unsigned ReserveTrackers = InternalReserve;

  // Clock and reset
  logic                                              clk;
  logic                                              rst_n;

  // Ports
  port_mask_t                                        port_req_valid;
  req_info_t                    [      NumPorts-1:0] port_req;
  port_mask_t                                        port_req_granted;
  port_mask_t                                        port_req_ready;

  // Tracker supply
  logic                                              a_new_avail;
  trk_idx_t                                          a_trk_idx;
  logic                                              a_take;
  logic                                              a_take_granted;
  port_idx_t                                         a_take_port;
  logic                                              d_rsv_avail;
  trk_idx_t                                          d_rsv_idx;
  logic                                              d_take_rsv;

  // Trackers
  logic                                              wake_valid;
  trk_idx_t                                          wake_trk;
  req_info_t                                         wake_req;
  logic                                              wake_ready;
  logic                                              repair_valid;
  trk_idx_t                                          repair_trk;
  line_addr_t                                        repair_addr;
  repair_info_t                                      repair;
  nhn_pipe_pkg::repair_kind_e                        repair_kind;
  logic                                              repair_ready;
  logic                                              repair_done;
  trk_idx_t                                          repair_done_trk;
  trk_mask_t                                         cam_valid;
  line_addr_t                   [   NumTrackers-1:0] cam_addr;
  trk_mask_t                                         cam_mark;
  trk_mask_t                                         way_valid;
  sf_set_t                      [   NumTrackers-1:0] trk_set_out;
  sf_way_t                      [   NumTrackers-1:0] trk_way_out;
  trk_mask_t                                         retire;
  trk_mask_t                                         handover_valid;
  trk_idx_t                     [   NumTrackers-1:0] handover_idx;
  logic                                              alloc_valid;
  trk_alloc_t                                        alloc;

  // Snoop filter
  logic                                              sf_rd_en;
  sf_set_t                                           sf_rd_set;
  sf_set_entries_t                                   sf_rd_entries;
  sf_way_mask_t                                      sf_rd_ce;
  sf_way_mask_t                                      sf_rd_ue;
  logic                                              sf_wr_en;
  sf_set_t                                           sf_wr_set;
  sf_set_entries_t                                   sf_wr_entries;
  nhn_pipe_pkg::sf_set_checks_t                      sf_wr_check;
  logic                                              sf_busy;
  logic                                              scrub_req;
  sf_set_t                                           scrub_set;
  logic                                              scrub_ack;
  logic                         [ScrubIntervalW-1:0] scrub_interval;

  // Region purge
  logic                                              purge_req;
  sf_set_t                                           purge_set;
  region_t                                           purge_region;
  logic                                              purge_ack;
  logic                                              purge_done;
  logic                                              purge_more;

  // Poison marks, page lock and recovery
  logic                                              mark_valid;
  line_mark_t                                        mark;
  line_addr_t                                        mark_addr;
  logic                                              mark_ready;
  logic                                              mark_done;
  logic                                              page_lock_valid;
  nhn_mp_pkg::page_addr_t                            page_lock_page;
  logic                                              rcv_start;
  logic                                              rcv_active;
  logic                                              sf_clear_req;

  // Region and key ID state
  region_mode_e                 [    NumRegions-1:0] region_mode;
  logic                         [    NumRegions-1:0] region_locked;
  logic                         [    NumRegions-1:0] region_init;
  core_mask_t                                        fenced;
  core_mask_t                                        fence_req;
  logic                         [     NumKeyIds-1:0] keyid_locked;

  // Errors and status
  logic                                              err_valid;
  logic                         [          SfWayW:0] ce_extra;
  int unsigned                                       ce_ways_total;
  int unsigned                                       ce_extra_total;
  err_report_t                                       err;
  logic                                              set_err_valid;
  err_report_t                                       set_err;
  int unsigned                                       pair_cycles;
  logic                                              idle;
  logic                                              empty;
  logic                                              lock_refused;
  logic                         [    NumRegions-1:0] poison_lock;
  longint                                            lock_refusals;
  longint                                            lock_pulses;

  nhn_req_pipe u_dut (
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
      .page_lock_valid_i (page_lock_valid),
      .page_lock_page_i  (page_lock_page),
      .rcv_start_o       (rcv_start),
      .rcv_active_i      (rcv_active),
      .fenced_i          (fenced),
      .fence_req_o       (fence_req),
      .cam_valid_i       (cam_valid),
      .cam_addr_i        (cam_addr),
      .cam_mark_i        (cam_mark),
      .way_valid_i       (way_valid),
      .trk_set_i         (trk_set_out),
      .trk_way_i         (trk_way_out),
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
      .purge_req_i       (purge_req),
      .purge_set_i       (purge_set),
      .purge_region_i    (purge_region),
      .purge_ack_o       (purge_ack),
      .purge_done_o      (purge_done),
      .purge_more_o      (purge_more),
      .region_mode_i     (region_mode),
      .region_locked_i   (region_locked),
      .region_init_i     (region_init),
      .keyid_locked_i    (keyid_locked),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .set_err_valid_o   (set_err_valid),
      .set_err_o         (set_err),
      .ce_extra_o        (ce_extra),
      .lock_refused_o    (lock_refused),
      .poison_lock_o     (poison_lock),
      .idle_o            (idle),
      .empty_o           (empty)
  );

  nhn_sf u_sf (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_req_i     (sf_clear_req),
      .clear_keep_i    (sf_clear_req),
      .fenced_i        (fenced),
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
      .scrub_interval_i(scrub_interval),
      .scrub_req_o     (scrub_req),
      .scrub_set_o     (scrub_set),
      .scrub_ack_i     (scrub_ack)
  );

  // Encoder for writing whole sets behind the pipeline's back
  sf_set_entries_t              preload_data;
  logic            [SfRowW-1:0] preload_row;

  for (genvar w = 0; w < SfWays; w++) begin : g_preload_enc
    nhn_secded_enc #(
        .DataW(SfEntryW)
    ) u_enc (
        .data_i(preload_data[w]),
        .code_o(preload_row[w*SfCodeW+:SfCodeW])
    );
  end

  // --------------------------------------------------------------------------
  // Models

  typedef enum int {
    TrkFree,
    TrkPipe,
    TrkActive,
    TrkWait,
    TrkPark,
    TrkWoken,
    TrkPageWait,
    TrkSuspend
  } trk_state_e;

  // Recovery as the recovery controller runs it: drain, clear with every candidate held, end
  typedef enum int {
    RcvIdle,
    RcvDrain,
    RcvClearing
  } rcv_phase_e;

  typedef struct {
    pipe_src_e    src;
    int           trk;
    sf_set_t      set;
    req_info_t    req;
    repair_info_t repair;
    longint       pick_cycle;
    longint       read_cycle;
    sf_way_mask_t ce;
    sf_way_mask_t ue;
    bit           purge;
    bit           mark;
    bit           check;
    bit           table_repair;
    region_t      region;
  } flight_t;

  typedef struct {
    bit          valid;
    err_report_t report;
  } expected_report_t;

  typedef struct {
    bit          seen;
    alloc_kind_e kind;
    trk_idx_t    line_trk;
    flow_e flow;
    bit          victim;
    sf_way_t     way;
    bit          way_valid;
    longint      cycle;
  } last_alloc_t;

  // Trackers
  trk_state_e             trk_state      [NumTrackers];
  bit                     trk_cam        [NumTrackers];
  line_addr_t             trk_line       [NumTrackers];
  req_info_t              trk_req        [NumTrackers];
  bit                     trk_way_valid  [NumTrackers];
  sf_set_t                trk_set        [NumTrackers];
  sf_way_t                trk_way        [NumTrackers];
  longint                 trk_retire_at  [NumTrackers];
  bit                     trk_repairing  [NumTrackers];
  bit                     trk_victim     [NumTrackers];
  // A failed write or a lost WriteBack has marked the tracker's line, or will mark it
  bit                     trk_marked     [NumTrackers];
  bit                     wake_hold      [NumTrackers];
  last_alloc_t            last_alloc     [NumTrackers];
  longint                 trk_read_cycle [NumTrackers];
  int                     waiters        [NumTrackers] [$];
  int                     wake_q         [          $];
  bit                     wake_shown;

  // Trackers held by the page lock or the recovery. A woken head waiter that is held
  // leaves its line at the next cycle, as a retiring tracker does.
  bit                     trk_leaving    [NumTrackers];
  int                     page_wait_q    [          $];
  int                     suspend_q      [          $];

  // Ports and supply
  req_info_t              port_q         [   NumPorts] [$];
  bit                     port_granted_q [   NumPorts] [$];
  bit                     port_hold      [   NumPorts];
  longint                 port_pick_cycle[   NumPorts];
  int                     port_pick_trk  [   NumPorts];
  int                     promise        [   NumPorts];
  int                     promised_total;
  bit                     rsv_block;

  // Poison marks and MAC mismatch checks of the re-encryption sequencer
  line_mark_t             mark_q         [          $];
  bit                     mark_shown;

  // Page lock and recovery
  bit                     lock_on;
  nhn_mp_pkg::page_addr_t lock_page;
  rcv_phase_e             rcv_phase;
  longint                 rcv_min_end;
  int                     rcv_min_cycles;
  bit                     rcv_keep;
  bit                     clear_now;

  // Repairs
  typedef struct {
    int           trk;
    repair_info_t info;
    bit           to_table;
  } repair_req_t;
  repair_req_t repair_q     [$];
  bit          repair_shown;

  // Purge sequencer: sets to send, sets sent and not done, and what was purged
  typedef struct {
    sf_set_t set;
    region_t region;
  } purge_req_t;
  purge_req_t                              purge_q            [            $];
  purge_req_t                              purge_sent         [            $];
  bit                                      purge_shown;
  longint                                  purge_shown_at;
  longint                                  purge_wait_max;
  bit                                      purge_hold;
  int unsigned                             purges_done;
  int unsigned                             purges_more;
  int unsigned                             purged_lines;
  int unsigned                             purged_table_lines;
  int unsigned                             purge_tracked_seen;
  int unsigned                             fenced_flushes;
  core_mask_t                              fence_req_due;
  int unsigned                             init_fences;
  int unsigned                             overflow_fences;
  int unsigned                             late_fences;
  int unsigned                             table_repairs;
  int unsigned                             table_takeovers;
  longint                                  cam_left_at        [  line_addr_t];
  int unsigned                             purge_no_reserve;
  int unsigned                             purge_busy_seen;
  core_mask_t                              purged_holders     [  line_addr_t];

  // Filter model and injected faults per set
  sf_set_entries_t                         model              [       SfSets];
  sf_way_mask_t                            inj_ce             [       SfSets];
  sf_way_mask_t                            inj_ue             [       SfSets];

  // Table of poisoned lines, and the region locks due from a full table
  sf_entry_t                               poison_table       [  line_addr_t];
  logic                   [NumRegions-1:0] poison_lock_due;
  int unsigned                             table_entered;
  int unsigned                             table_hits;
  int unsigned                             table_overflows;

  // Operations between A and D
  flight_t                                 flight             [            $];
  bit                                      read_last;
  sf_set_t                                 read_last_set;
  flight_t                                 read_last_op;
  expected_report_t                        report_due;
  expected_report_t                        set_report_due;

  // Inputs seen by the pipeline in recent cycles
  bit                                      hist_retire        [ HistoryDepth];
  trk_mask_t                               hist_way_valid     [ HistoryDepth];
  sf_set_t                                 hist_set           [ HistoryDepth] [NumTrackers];
  sf_way_t                                 hist_way           [ HistoryDepth] [NumTrackers];
  trk_mask_t                               hist_cam_valid     [ HistoryDepth];
  line_addr_t                              hist_cam_addr      [ HistoryDepth] [NumTrackers];
  trk_mask_t                               hist_cam_mark      [ HistoryDepth];
  logic                   [ NumKeyIds-1:0] hist_keyid_lock    [ HistoryDepth];
  logic                   [NumRegions-1:0] hist_region_lock   [ HistoryDepth];
  core_mask_t                              hist_fenced        [ HistoryDepth];
  region_mode_e           [NumRegions-1:0] hist_mode          [ HistoryDepth];
  bit                                      hist_lock_valid    [ HistoryDepth];
  nhn_mp_pkg::page_addr_t                  hist_lock_page     [ HistoryDepth];

  // Knobs
  int                                      life_min;
  int                                      life_max;

  // Results
  longint                                  cycle;
  bit                                      started;
  int unsigned                             errors;
  int unsigned                             checks;
  int unsigned                             picks;
  int unsigned                             stall_cycles;
  int unsigned                             reports_seen;
  int unsigned                             allocs_active;
  int unsigned                             allocs_wait;
  int unsigned                             allocs_park;
  int unsigned                             victims;
  int unsigned                             writebacks_ce;
  int unsigned                             repairs_done;
  int unsigned                             removals_done;
  int unsigned                             page_waits;
  int unsigned                             suspends;
  int unsigned                             flushes;
  int unsigned                             rcv_starts;
  int unsigned                             rcv_clears;
  int unsigned                             marks_done;
  int unsigned                             checks_done;
  int unsigned                             check_reports;
  int unsigned                             checks_marked;
  int unsigned                             lock_avoided;
  int unsigned                             count_by_class     [NumErrClasses];
  string                                   test_name;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    wait (cycle == WatchdogCycles);
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", msg, cycle);
    $error("%s", msg);
    $finish;
  endtask

  task automatic expect_equal(string what, longint actual, longint expected);
    if (actual != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
    end
  endtask

  // --------------------------------------------------------------------------
  // Tracker helpers

  function automatic int cam_owner(line_addr_t line);
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_cam[t] && trk_line[t] == line) return t;
    end
    return -1;
  endfunction

  function automatic int free_count();
    int count;
    count = 0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] == TrkFree) count++;
    end
    return count;
  endfunction

  function automatic int lowest_free();
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] == TrkFree) return t;
    end
    return 0;
  endfunction

  function automatic int highest_free();
    for (int t = NumTrackers - 1; t >= 0; t--) begin
      if (trk_state[t] == TrkFree) return t;
    end
    return 0;
  endfunction

  function automatic longint pick_life();
    return cycle + 1 + longint'($urandom_range(life_max, life_min));
  endfunction

  // Make a tracker active on a line without the pipeline, for tests that need busy ways
  function automatic int fake_active(line_addr_t line, bit has_way, sf_way_t way,
                                     longint retire_at);
    int t;
    t = highest_free();
    if (trk_state[t] != TrkFree) return -1;
    trk_state[t]     = TrkActive;
    trk_cam[t]       = 1'b1;
    trk_line[t]      = line;
    trk_req[t]       = '0;
    trk_req[t].addr  = line;
    trk_way_valid[t] = has_way;
    trk_set[t]       = line_set(line);
    trk_way[t]       = way;
    trk_retire_at[t] = retire_at;
    trk_victim[t]    = 1'b0;
    return t;
  endfunction

  // Remove a tracker from every state, as a retirement without the pipeline would
  function automatic void free_tracker(int t);
    trk_state[t]     = TrkFree;
    trk_cam[t]       = 1'b0;
    trk_way_valid[t] = 1'b0;
    trk_victim[t]    = 1'b0;
    trk_marked[t]    = 1'b0;
    trk_repairing[t] = 1'b0;
    trk_retire_at[t] = -1;
    wake_hold[t]     = 1'b0;
    trk_leaving[t]   = 1'b0;
  endfunction

  // Page of a line, and whether the lock of a past cycle covers it
  function automatic nhn_mp_pkg::page_addr_t page_of(line_addr_t line);
    return line[LineAddrW-1:PageLineW];
  endfunction

  function automatic bit locked_at(longint at, line_addr_t line);
    int h;
    h = int'(at % HistoryDepth);
    return hist_lock_valid[h] && hist_lock_page[h] == page_of(line);
  endfunction

  // --------------------------------------------------------------------------
  // Filter model helpers

  function automatic sf_way_mask_t valid_ways(sf_set_t set);
    sf_way_mask_t mask;
    for (int w = 0; w < SfWays; w++) mask[w] = model[set][w].valid && !inj_ue[set][w];
    return mask;
  endfunction

  // Find a line's entry, ignoring uncorrectable ways
  function automatic int find_way(line_addr_t line);
    sf_set_t set;
    set = line_set(line);
    for (int w = 0; w < SfWays; w++) begin
      if (model[set][w].valid && !inj_ue[set][w] && model[set][w].tag == line_tag(line)) return w;
    end
    return -1;
  endfunction

  // Keep a table line while it is poisoned or lists a core
  // A line of an initializing region is written without its mark
  function automatic sf_entry_t table_unmark(line_addr_t line, sf_entry_t entry);
    sf_entry_t kept;
    kept = entry;
    if (region_init[line_region(line)]) kept.poison = 1'b0;
    return kept;
  endfunction

  function automatic bit table_keeps(sf_entry_t entry);
    return entry.valid && (entry.poison || entry.presence != '0);
  endfunction

  function automatic void table_write(line_addr_t line, sf_entry_t entry);
    sf_entry_t kept;
    kept = table_unmark(line, entry);
    if (table_keeps(kept)) poison_table[line] = kept;
    else poison_table.delete(line);
  endfunction

  // Enter a new line, or lock its region down when the table is full
  function automatic void table_enter(line_addr_t line, sf_entry_t entry);
    if (!table_keeps(table_unmark(line, entry))) return;
    if (poison_table.size() < nhn_pipe_pkg::PoisonEntries) begin
      table_write(line, entry);
      table_entered++;
    end else begin
      poison_lock_due[line_region(line)] = 1'b1;
      table_overflows++;
    end
  endfunction

  function automatic int hist_index(longint at);
    return int'(at % HistoryDepth);
  endfunction

  // Ways held by other trackers in the inputs of a past cycle
  function automatic sf_way_mask_t busy_at(longint at, sf_set_t set, int own);
    sf_way_mask_t busy;
    int           h;
    busy = '0;
    h    = hist_index(at);
    for (int t = 0; t < NumTrackers; t++) begin
      if (t != own && hist_way_valid[h][t] && hist_set[h][t] == set) busy[hist_way[h][t]] = 1'b1;
    end
    return busy;
  endfunction

  // Whether a tracker worked on a line of a set and region in the inputs of a past cycle
  function automatic bit region_tracked_at(longint at, sf_set_t set, region_t region);
    int h;
    h = hist_index(at);
    for (int t = 0; t < NumTrackers; t++) begin
      if (hist_cam_valid[h][t] && line_set(
              hist_cam_addr[h][t]
          ) == set && line_region(
              hist_cam_addr[h][t]
          ) == region) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic core_mask_t entry_holders(int way, sf_set_t set);
    return (way >= 0) ? model[set][way].presence : '0;
  endfunction

  // Write a whole set into the RAM behind the pipeline, between cycles
  task automatic preload_set(sf_set_t set, sf_set_entries_t entries);
    int row;
    row          = int'(set) / SfBanks;
    preload_data = entries;
    #1;
    case (set_bank(
        set
    ))
      2'd0: u_sf.g_bank[0].u_ram.g_flop.mem_q[row] = preload_row;
      2'd1: u_sf.g_bank[1].u_ram.g_flop.mem_q[row] = preload_row;
      2'd2: u_sf.g_bank[2].u_ram.g_flop.mem_q[row] = preload_row;
      default: u_sf.g_bank[3].u_ram.g_flop.mem_q[row] = preload_row;
    endcase
    model[set]  = entries;
    inj_ce[set] = '0;
    inj_ue[set] = '0;
  endtask

  // Flip stored bits of one way: one bit is correctable, two are not
  task automatic inject(sf_set_t set, int way, int flips);
    int row;
    int first;
    int second;
    row   = int'(set) / SfBanks;
    first = $urandom_range(SfCodeW - 1);
    do second = $urandom_range(SfCodeW - 1); while (second == first);
    for (int f = 0; f < flips; f++) begin
      int bit_index;
      bit_index = way * SfCodeW + (f == 0 ? first : second);
      case (set_bank(
          set
      ))
        2'd0: u_sf.g_bank[0].u_ram.flip_bit(row, bit_index);
        2'd1: u_sf.g_bank[1].u_ram.flip_bit(row, bit_index);
        2'd2: u_sf.g_bank[2].u_ram.flip_bit(row, bit_index);
        default: u_sf.g_bank[3].u_ram.flip_bit(row, bit_index);
      endcase
      // Let the RAM model apply the flip, because it keeps only the last request of a time step
      #0;
    end
    if (flips == 1) inj_ce[set][way] = 1'b1;
    else inj_ue[set][way] = 1'b1;
  endtask

  function automatic bit set_in_flight(sf_set_t set);
    foreach (flight[i]) begin
      if (flight[i].set == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Monitor: check each cycle's outputs against the models, then update them

  function automatic bit retired_since(longint from);
    for (longint at = from; at <= cycle; at++) begin
      if (hist_retire[hist_index(at)]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Record the inputs that the pipeline saw in this cycle
  task automatic take_snapshot();
    int h;
    h                   = hist_index(cycle);
    hist_retire[h]      = retire != '0;
    hist_way_valid[h]   = way_valid;
    hist_keyid_lock[h]  = keyid_locked;
    hist_region_lock[h] = region_locked;
    hist_fenced[h]      = fenced;
    hist_mode[h]        = region_mode;
    hist_lock_valid[h]  = page_lock_valid;
    hist_lock_page[h]   = page_lock_page;
    hist_cam_valid[h]   = cam_valid;
    hist_cam_mark[h]    = cam_mark;
    for (int t = 0; t < NumTrackers; t++) begin
      hist_set[h][t]      = trk_set_out[t];
      hist_way[h][t]      = trk_way_out[t];
      hist_cam_addr[h][t] = cam_addr[t];
    end
  endtask

  // Check the pick against every operation still in R to D
  task automatic check_interlock(sf_set_t set, string who);
    foreach (flight[i]) begin
      if (flight[i].set == set) begin
        fail($sformatf("%s picked for set %0d while an operation of that set is in flight", who, set
             ));
      end
    end
  endtask

  // Retire the trackers that the model retired in this cycle
  task automatic apply_retirements();
    bit any;
    any = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (retire[t]) begin
        if (trk_state[t] != TrkActive && !trk_leaving[t]) begin
          fail($sformatf("tracker %0d retired while not active", t));
        end
        if (waiters[t].size() != 0) begin
          int w;
          w                = waiters[t].pop_front();
          trk_cam[w]       = 1'b1;
          trk_line[w]      = trk_line[t];
          trk_way_valid[w] = trk_way_valid[t];
          trk_set[w]       = trk_set[t];
          trk_way[w]       = trk_way[t];
          trk_state[w]     = TrkWoken;
          waiters[w]       = waiters[t];
          waiters[t].delete();
          wake_q.push_back(w);
        end
        cam_left_at[trk_line[t]] = cycle;
        if (trk_leaving[t]) begin
          trk_leaving[t]   = 1'b0;
          trk_cam[t]       = 1'b0;
          trk_way_valid[t] = 1'b0;
        end else begin
          free_tracker(t);
        end
        any = 1'b1;
      end
    end
    if (any) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_state[t] == TrkPark) begin
          trk_state[t] = TrkWoken;
          wake_q.push_back(t);
        end
      end
    end
  endtask

  // Check the operation in D
  task automatic check_d_stage();
    flight_t          op;
    bit               changed;
    expected_report_t op_report;
    expected_report_t due;

    due = '{valid: 1'b0, report: '0};
    fence_req_due = '0;
    if (flight.size() == 0 || flight[0].read_cycle < 0 ||
        flight[0].read_cycle + StageDelayD != cycle) begin
      if (alloc_valid) fail("allocation without an operation in D");
      if (repair_done) fail("repair done without an operation in D");
      if (sf_wr_en) fail("filter write without an operation in D");
      if (d_take_rsv) fail("reserve taken without an operation in D");
      if (alloc.victim.valid) fail("victim without an operation in D");
      if (purge_done) fail("purge done without an operation in D");
      if (mark_done) fail("mark done without an operation in D");
      if (rcv_start) fail("recovery started without an operation in D");
      report_due     = due;
      set_report_due = due;
      return;
    end
    op = flight.pop_front();
    ce_ways_total += $countones(op.ce & ~op.ue);
    changed   = 1'b0;
    op_report = due;
    checks++;

    // Start the recovery on an uncorrectable way unless it runs already
    if (rcv_start != (op.ue != '0 && !rcv_active)) begin
      fail($sformatf(
           "rcv_start %0b for an operation of set %0d with uncorrectable ways %h, active %0b",
           rcv_start,
           op.set,
           op.ue,
           rcv_active
           ));
    end
    if (mark_done != op.mark) fail($sformatf("mark_done %0b in D", mark_done));

    // Report an uncorrectable way before anything else, else the lowest corrected way
    if (op.ue != '0) begin
      due.valid       = 1'b1;
      due.report.cls  = ErrSfUncorrectable;
      due.report.addr = {sf_tag_t'(0), op.set};
    end else if (op.ce != '0) begin
      int lowest;
      lowest = 0;
      for (int w = SfWays - 1; w >= 0; w--) if (op.ce[w]) lowest = w;
      due.valid       = 1'b1;
      due.report.cls  = ErrCorrectable;
      due.report.addr = {model[op.set][lowest].tag, op.set};
    end

    // An uncorrectable way counts as invalid from its first read on
    for (int w = 0; w < SfWays; w++) begin
      if (op.ue[w]) model[op.set][w] = '0;
    end

    case (op.src)
      OpPort, OpWake: check_alloc(op, changed, op_report);
      OpRepair: begin
        if (alloc_valid) fail("allocation for a repair");
        if (op.check) begin
          check_check(op, op_report);
        end else if (op.mark) begin
          check_mark(op, changed);
        end else begin
          if (!repair_done || repair_done_trk != trk_idx_t'(op.trk)) begin
            fail($sformatf("repair of tracker %0d not done in D", op.trk));
          end
          check_repair(op, changed);
        end
      end
      default: begin
        if (op.purge) begin
          check_purge(op, changed);
        end else begin
          if (alloc_valid) fail("allocation for a scrub");
          if (d_take_rsv || alloc.victim.valid) fail("victim for a scrub");
        end
      end
    endcase
    if (op.src != OpRepair && repair_done) fail("repair done for another operation");
    if (op.mark && repair_done) fail("repair done for a mark");
    if (!op.purge && purge_done) fail("purge done for another operation");
    finish_d_stage(op, changed, op_report, due);
  endtask

  // Apply a repair or removal of a tracker to the models. A repair lists no fenced core, and
  // a timed-out victim of an initializing region fences its silent cores.
  task automatic check_repair(input flight_t op, inout bit changed);
    sf_entry_t  entry;
    int         way;
    core_mask_t seen;
    core_mask_t now;
    core_mask_t silenced;
    begin
      seen = hist_fenced[hist_index(cycle-1)];
      now = hist_fenced[hist_index(cycle)];
      silenced = (op.table_repair && trk_victim[op.trk] && region_init[line_region(op.req.addr)]) ?
          op.repair.presence : '0;
      if (silenced != '0) init_fences++;
      fence_req_due = silenced;
      if (op.table_repair) begin
        // Enter a victim whose back-invalidation timed out, with its silent cores
        entry           = '0;
        entry.valid     = 1'b1;
        entry.presence  = op.repair.presence & ~(seen | silenced);
        entry.is_unique = op.repair.is_unique && entry.presence != '0;
        entry.owner     = op.repair.owner;
        entry.poison    = 1'b1;
        entry.tag       = line_tag(op.req.addr);
        entry           = written_without(entry, now);
        way             = find_way(op.req.addr);
        if (way >= 0) begin
          model[op.set][way] = entry;
          changed            = 1'b1;
        end else if (poison_table.exists(op.req.addr)) begin
          table_write(op.req.addr, entry);
        end else begin
          // A line that finds the table full fences the cores it would have listed
          if (table_keeps(
                  table_unmark(op.req.addr, entry)
              ) && poison_table.size() >= nhn_pipe_pkg::PoisonEntries) begin
            fence_req_due = fence_req_due | entry.presence;
            if (entry.presence != '0) overflow_fences++;
          end
          table_enter(op.req.addr, entry);
        end
        table_repairs++;
      end else if (op.repair.remove) begin
        // Take one core out of the line's entry, wherever the entry is
        way = find_way(op.req.addr);
        if (way >= 0) begin
          model[op.set][way] = written_without(
              without_core(
                  without_fenced(model[op.set][way], seen), port_idx_t'(op.repair.core)
              ),
              now
          );
          changed = 1'b1;
        end else if (poison_table.exists(op.req.addr)) begin
          table_write(op.req.addr, written_without(
                      without_core(
                          without_fenced(
                              poison_table[op.req.addr], seen
                          ),
                          port_idx_t'(op.repair.core)
                      ),
                      now
                      ));
        end
        removals_done++;
      end else begin
        entry           = '0;
        entry.valid     = 1'b1;
        entry.presence  = op.repair.presence & ~seen;
        entry.is_unique = op.repair.is_unique && entry.presence != '0;
        entry.owner     = op.repair.owner;
        entry.poison    = 1'b1;
        entry.tag       = line_tag(op.req.addr);
        // Take over a table line entered since the tracker's decision, so that the line is
        // never in a way and in the table at once
        if (poison_table.exists(op.req.addr)) begin
          sf_entry_t  table_line;
          core_mask_t table_only;
          table_line = without_fenced(poison_table[op.req.addr], seen);
          table_only = table_line.presence & ~entry.presence;
          if (table_only != '0) begin
            entry.is_unique = entry.presence == '0 && table_line.is_unique;
            if (entry.presence == '0) entry.owner = table_line.owner;
          end
          entry.presence = entry.presence | table_line.presence;
          poison_table.delete(op.req.addr);
          table_takeovers++;
        end
        model[op.set][op.repair.way] = written_without(entry, now);
        changed                      = 1'b1;
      end
      trk_repairing[op.trk] = 1'b0;
      trk_retire_at[op.trk] = pick_life();
      repairs_done++;
    end
  endtask

  // Poison a line for the re-encryption sequencer: the flag of its entry, else the table
  task automatic check_mark(input flight_t op, inout bit changed);
    int         way;
    sf_entry_t  entry;
    core_mask_t seen;
    core_mask_t now;
    seen = hist_fenced[hist_index(cycle-1)];
    now  = hist_fenced[hist_index(cycle)];
    if (repair_done) fail("repair done for a mark");
    way = find_way(op.req.addr);
    if (way >= 0) begin
      entry = without_fenced(model[op.set][way], seen);
      entry.poison = 1'b1;
      model[op.set][way] = written_without(entry, now);
      changed = 1'b1;
    end else if (poison_table.exists(op.req.addr)) begin
      entry = without_fenced(poison_table[op.req.addr], seen);
      entry.poison = 1'b1;
      table_write(op.req.addr, written_without(entry, now));
    end else begin
      entry        = '0;
      entry.valid  = 1'b1;
      entry.poison = 1'b1;
      entry.tag    = line_tag(op.req.addr);
      table_enter(op.req.addr, entry);
    end
    marks_done++;
  endtask

  // Whether a tracker in the line CAM had marked a line, or was to mark it, in a past cycle
  function automatic bit line_marked_at(longint at, line_addr_t line);
    int h;
    h = hist_index(at);
    for (int t = 0; t < NumTrackers; t++) begin
      if (hist_cam_valid[h][t] && hist_cam_mark[h][t] && hist_cam_addr[h][t] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check a line for the re-encryption sequencer: a data MAC report unless the line is poisoned,
  // as C reads it or as a tracker's mark makes it when R reads the set, or its region was locked
  // or initializing then, and no write
  task automatic check_check(input flight_t op, output expected_report_t op_report);
    int        way;
    int        h;
    bit        marked;
    ref_line_t line;
    op_report = '{valid: 1'b0, report: '0};
    h = hist_index(cycle - 1);
    marked = line_marked_at(op.read_cycle, op.req.addr);
    if (repair_done) fail("repair done for a check");
    if (u_dut.table_wr) fail($sformatf("check of line %h wrote the table", op.req.addr));
    way = find_way(op.req.addr);
    line.found = way >= 0 || poison_table.exists(op.req.addr);
    line.entry = (way >= 0) ? model[op.set][way] : line.found ? poison_table[op.req.addr] :
        sf_entry_t'(0);
    if (check_reports_line(
            line, hist_fenced[h], hist_region_lock[h][line_region(op.req.addr)], marked
        )) begin
      op_report.valid       = 1'b1;
      op_report.report.cls  = ErrDataMac;
      op_report.report.addr = op.req.addr;
      check_reports++;
    end
    if (marked) checks_marked++;
    marks_done++;
    checks_done++;
  endtask

  // Check the error report and the set write of the operation in D
  task automatic finish_d_stage(input flight_t op, input bit changed,
                                input expected_report_t op_report, input expected_report_t due_in);
    expected_report_t due;
    expected_report_t set_due;
    due     = op_report;
    set_due = due_in;
    if (due.valid) begin
      due.report.keyid = op.req.keyid;
      due.report.port  = op.req.port;
    end
    if (set_due.valid) begin
      set_due.report.keyid = op.req.keyid;
      set_due.report.port  = op.req.port;
    end
    report_due     = due;
    set_report_due = set_due;

    // Check the whole-set write, which also clears an uncorrectable way
    if (changed || op.ce != '0 || op.ue != '0) begin
      if (!sf_wr_en || sf_wr_set != op.set) begin
        fail($sformatf(
             "set %0d not written in D (change %0b, corrected ways %h, uncorrectable ways %h)",
             op.set,
             changed,
             op.ce,
             op.ue
             ));
      end
      for (int w = 0; w < SfWays; w++) begin
        if (!same_entry(sf_wr_entries[w], model[op.set][w])) begin
          fail($sformatf(
               "set %0d way %0d written %s, expected %s",
               op.set,
               w,
               entry_text(
                   sf_wr_entries[w]
               ),
               entry_text(
                   model[op.set][w]
               )
               ));
        end
      end
      if (op.ce != '0) writebacks_ce++;
      inj_ce[op.set] = '0;
      inj_ue[op.set] = '0;
    end else if (sf_wr_en) begin
      fail($sformatf("set %0d written in D without a change or a correction", sf_wr_set));
    end
  endtask

  // Check an allocation against the reference outcome and update the models
  task automatic check_alloc(input flight_t op, output bit changed,
                             output expected_report_t op_report);
    int           owner;
    int           way;
    int           h;
    ref_line_t    line;
    ref_outcome_t want;
    bit           in_table;
    sf_entry_t    replaced;
    alloc_kind_e  kind;
    bit           victim;
    int           new_way;
    bit           new_way_valid;
    sf_way_mask_t busy;
    sf_way_mask_t valid;
    sf_way_mask_t free_ways;
    sf_way_mask_t victim_ways;
    region_t      region;
    string        who;
    bit           recovery;
    bit           exempt;
    sf_way_mask_t locked;

    changed = 1'b0;
    op_report = '{valid: 1'b0, report: '0};
    who = $sformatf("tracker %0d op %0d port %0d line %h", op.trk, op.req.op, op.req.port,
                    op.req.addr);
    if (!alloc_valid) fail($sformatf("no allocation in D for %s", who));
    if (alloc.trk != trk_idx_t'(op.trk))
      fail($sformatf("allocation names tracker %0d for %s", alloc.trk, who));
    if (alloc.req != op.req) fail($sformatf("allocation carries another request for %s", who));
    if (alloc.set != op.set) fail($sformatf("allocation set %0d for %s", alloc.set, who));

    // Wait behind the line's active tracker after this cycle's retirements
    owner = cam_owner(op.req.addr);
    if (owner >= 0 && owner != op.trk) begin
      if (alloc.kind != AllocWait || alloc.line_trk != trk_idx_t'(owner)) begin
        fail($sformatf(
             "%s: kind %0d behind %0d, expected a wait behind tracker %0d",
             who,
             alloc.kind,
             alloc.line_trk,
             owner
             ));
      end
      if (d_take_rsv || alloc.victim.valid) fail($sformatf("%s: victim while waiting", who));
      if (alloc.way_valid) fail($sformatf("%s: way reported while waiting", who));
      trk_state[op.trk] = TrkWait;
      waiters[owner].push_back(op.trk);
      last_alloc[op.trk] = '{1'b1, AllocWait, trk_idx_t'(owner), alloc.flow, 1'b0, '0, 1'b0, cycle};
      allocs_wait++;
      return;
    end

    // Hold a request on the locked page, then every request but WriteBack and Evict in recovery
    recovery = rcv_active || op.ue != '0;
    exempt   = op.req.op inside {ReqWriteBack, ReqEvict};
    if (locked_at(cycle, op.req.addr) || (recovery && !exempt)) begin
      kind = locked_at(cycle, op.req.addr) ? AllocPageWait : AllocSuspend;
      if (alloc.kind != kind) fail($sformatf("%s: kind %0d, expected %0d", who, alloc.kind, kind));
      if (d_take_rsv || alloc.victim.valid) fail($sformatf("%s: victim while held", who));
      if (alloc.way_valid) fail($sformatf("%s: way reported while held", who));
      if (lock_refused) fail($sformatf("%s: lock refusal counted while held", who));
      hold_tracker(op.trk, kind);
      return;
    end
    if (recovery) begin
      check_flush(op, who, op_report);
      return;
    end

    // Decide on the filter state with the locks that C saw, reading a table line
    // as the line's entry when the filter misses
    way = find_way(op.req.addr);
    in_table = way < 0 && poison_table.exists(op.req.addr);
    line.found = way >= 0 || in_table;
    line.entry = (way >= 0) ? model[op.set][way] : in_table ? poison_table[op.req.addr] :
        sf_entry_t'(0);
    if (in_table) table_hits++;
    region = line_region(op.req.addr);
    h = hist_index(cycle - 1);
    want = decide_fenced(
        op.req,
        line,
        hist_keyid_lock[h][op.req.keyid],
        hist_region_lock[h][region],
        hist_mode[h][region],
        hist_fenced[h],
        hist_fenced[hist_index(
            cycle)]
    );
    if ((core_bit(op.req.port) & hist_fenced[hist_index(cycle)] & ~hist_fenced[h]) != '0) begin
      late_fences++;
    end
    // The decision reports the entry as C read it, without the cores fenced then
    if (line.found) line.entry = without_fenced(line.entry, hist_fenced[h]);

    kind = AllocActive;
    victim = 1'b0;
    new_way = way;
    new_way_valid = way >= 0;
    if (want.needs_way) begin
      busy        = busy_at(cycle - 2, op.set, op.trk);
      valid       = valid_ways(op.set);
      locked      = locked_ways(cycle - 3, op.set);
      free_ways   = ~valid & ~busy;
      victim_ways = valid & ~busy & ~locked;
      if ((valid & ~busy & locked) != '0 && free_ways == '0) lock_avoided++;
      if (free_ways != '0) begin
        if (!alloc.way_valid || !free_ways[alloc.way]) begin
          fail($sformatf(
               "%s: way %0d (valid %0b) is not one of the free ways %h",
               who,
               alloc.way,
               alloc.way_valid,
               free_ways
               ));
        end
        new_way       = alloc.way;
        new_way_valid = 1'b1;
      end else if (victim_ways != '0 && d_rsv_avail && victim_ways[alloc.way] && locked_at(
              cycle, {model[op.set][alloc.way].tag, op.set}
          )) begin
        // A victim line locked after C chose it parks the request
        kind          = AllocPark;
        new_way_valid = 1'b0;
      end else if (victim_ways != '0 && d_rsv_avail) begin
        if (!alloc.way_valid || !victim_ways[alloc.way]) begin
          fail($sformatf(
               "%s: victim way %0d is not one of %h (busy %h)", who, alloc.way, victim_ways, busy));
        end
        victim        = 1'b1;
        new_way       = alloc.way;
        new_way_valid = 1'b1;
      end else begin
        kind          = AllocPark;
        new_way_valid = 1'b0;
      end
    end

    if (alloc.kind != kind) begin
      fail($sformatf(
           "%s: kind %0d, expected %0d (entry %s)", who, alloc.kind, kind, entry_text(line.entry)));
    end
    if (alloc.victim.valid != victim || d_take_rsv != victim) begin
      fail($sformatf(
           "%s: victim %0b take %0b, expected %0b", who, alloc.victim.valid, d_take_rsv, victim));
    end
    last_alloc[op.trk] = '{
        1'b1,
        kind,
        alloc.line_trk,
        alloc.flow,
        victim,
        alloc.way,
        alloc.way_valid,
        cycle
    };

    // Park, woken at once by a retirement since the operation was in E
    if (kind == AllocPark) begin
      if (alloc.way_valid) fail($sformatf("%s: way reported while parked", who));
      if (retired_since(cycle - 2)) begin
        trk_state[op.trk] = TrkWoken;
        wake_q.push_back(op.trk);
      end else begin
        trk_state[op.trk] = TrkPark;
      end
      allocs_park++;
      return;
    end

    // Outcome
    if (lock_refused !== want.lock_refused) begin
      fail($sformatf("%s: lock_refused %b, expected %b", who, lock_refused, want.lock_refused));
    end
    if (lock_refused) lock_refusals++;
    if (alloc.flow != want.flow) begin
      fail($sformatf(
           "%s: flow %0d, expected %0d (entry %s)",
           who,
           alloc.flow,
           want.flow,
           entry_text(
               line.entry
           )
           ));
    end
    if (alloc.snp_targets != want.targets) begin
      fail($sformatf(
           "%s: snoop targets %b, expected %b (entry %s)",
           who,
           alloc.snp_targets,
           want.targets,
           entry_text(
               line.entry
           )
           ));
    end
    if (want.targets != '0 && alloc.snp_op != want.snp_op) begin
      fail($sformatf("%s: snoop %0d, expected %0d", who, alloc.snp_op, want.snp_op));
    end
    if (alloc.fwd != want.fwd) fail($sformatf("%s: forward %0b", who, alloc.fwd));
    if ((want.fwd || (want.targets != '0 && want.snp_op == SnpCleanInvalid)) &&
        alloc.owner != want.holder) begin
      fail($sformatf("%s: holder %0d, expected %0d", who, alloc.owner, want.holder));
    end
    if (alloc.mem_read != want.mem_read)
      fail($sformatf("%s: memory read %0b", who, alloc.mem_read));
    if (alloc.grant_state != want.grant) begin
      fail($sformatf("%s: grant %0d, expected %0d", who, alloc.grant_state, want.grant));
    end
    if (alloc.poison != want.poison) fail($sformatf("%s: poison %0b", who, alloc.poison));
    if (alloc.err != want.err) fail($sformatf("%s: error %0b", who, alloc.err));
    if (alloc.way_valid != new_way_valid || (new_way_valid && alloc.way != sf_way_t'(new_way))) begin
      fail($sformatf(
           "%s: way %0d valid %0b, expected %0d valid %0b",
           who,
           alloc.way,
           alloc.way_valid,
           new_way,
           new_way_valid
           ));
    end
    if (alloc.holders_before != (line.found ? line.entry.presence : '0) ||
        alloc.unique_before != (line.found && line.entry.is_unique) ||
        alloc.owner_before != (line.found ? line.entry.owner : '0)) begin
      fail($sformatf("%s: entry before the decision reported wrongly", who));
    end

    // Hand the victim to the reserve tracker, keeping the mark of a poisoned one in the table
    if (victim) begin
      replaced = victim_view(model[op.set][new_way], 1'b0);
      take_victim(who, op.set, new_way);
      if (replaced.poison) begin
        sf_entry_t marked;
        marked        = '0;
        marked.valid  = 1'b1;
        marked.owner  = replaced.owner;
        marked.poison = 1'b1;
        marked.tag    = replaced.tag;
        table_enter({replaced.tag, op.set}, marked);
      end
    end

    // Update the filter or the table line, and the tracker
    if (want.writes && in_table) begin
      table_write(op.req.addr, want.entry);
    end else if (want.writes) begin
      model[op.set][new_way] = want.entry;
      changed = 1'b1;
    end
    trk_state[op.trk]     = TrkActive;
    trk_cam[op.trk]       = 1'b1;
    trk_line[op.trk]      = op.req.addr;
    trk_way_valid[op.trk] = new_way_valid;
    trk_set[op.trk]       = op.set;
    trk_way[op.trk]       = sf_way_t'(new_way);
    trk_retire_at[op.trk] = pick_life();
    allocs_active++;

    // Keep the line of a writer decided on a poisoned line marked until it retires, as the
    // trackers do
    trk_marked[op.trk] = want.poison && (want.flow inside {FlowWriteUnique, FlowWriteBack});

    if (want.report) begin
      op_report.valid       = 1'b1;
      op_report.report.cls  = want.report_cls;
      op_report.report.addr = op.req.addr;
    end
  endtask

  // Ways whose line the lock of a past cycle covers, ignoring uncorrectable ways
  function automatic sf_way_mask_t locked_ways(longint at, sf_set_t set);
    sf_way_mask_t mask;
    for (int w = 0; w < SfWays; w++) begin
      mask[w] = model[set][w].valid && !inj_ue[set][w] && locked_at(at, {model[set][w].tag, set});
    end
    return mask;
  endfunction

  // Hold a tracker on the page lock or in recovery. A woken head waiter leaves its line at the
  // next cycle and hands it to its own head waiter.
  task automatic hold_tracker(int t, alloc_kind_e kind);
    last_alloc[t] = '{1'b1, kind, alloc.line_trk, alloc.flow, 1'b0, '0, 1'b0, cycle};
    if (trk_cam[t]) trk_leaving[t] = 1'b1;
    if (kind == AllocPageWait) begin
      trk_state[t] = TrkPageWait;
      page_wait_q.push_back(t);
      page_waits++;
    end else begin
      trk_state[t] = TrkSuspend;
      suspend_q.push_back(t);
      suspends++;
    end
  endtask

  // Check a WriteBack or Evict served in recovery without the filter
  task automatic check_flush(input flight_t op, input string who,
                             inout expected_report_t op_report);
    flow_e want;
    bit    illegal;
    bit    dropped;
    illegal = !is_core(op.req.port);
    want = illegal ? FlowErrorComp : (op.req.op == ReqWriteBack ? FlowFlushWriteBack : FlowEvict);
    // A fenced core's WriteBack drops its data
    dropped = want == FlowFlushWriteBack &&
        (core_bit(op.req.port) & hist_fenced[hist_index(cycle)]) != '0;
    if (alloc.kind != AllocActive) fail($sformatf("%s: kind %0d in flush mode", who, alloc.kind));
    if (alloc.flow != want) fail($sformatf("%s: flow %0d, expected %0d", who, alloc.flow, want));
    if (alloc.err != (illegal || dropped)) begin
      fail($sformatf("%s: error %0b in flush mode", who, alloc.err));
    end
    if (dropped) fenced_flushes++;
    if (alloc.snp_targets != '0 || alloc.fwd || alloc.mem_read || alloc.poison ||
        alloc.grant_state != StateI) begin
      fail($sformatf("%s: flush mode with snoops, a memory read, poison or a grant", who));
    end
    if (alloc.way_valid || d_take_rsv || alloc.victim.valid) begin
      fail($sformatf("%s: way or victim in flush mode", who));
    end
    if (lock_refused) fail($sformatf("%s: lock refusal in flush mode", who));
    last_alloc[op.trk]    = '{1'b1, AllocActive, alloc.line_trk, alloc.flow, 1'b0, '0, 1'b0, cycle};
    trk_state[op.trk]     = TrkActive;
    trk_cam[op.trk]       = 1'b1;
    trk_line[op.trk]      = op.req.addr;
    trk_way_valid[op.trk] = 1'b0;
    trk_set[op.trk]       = op.set;
    trk_retire_at[op.trk] = pick_life();
    allocs_active++;
    flushes++;
    if (illegal) begin
      op_report.valid       = 1'b1;
      op_report.report.cls  = ErrProtocol;
      op_report.report.addr = op.req.addr;
    end
  endtask

  // Check a victim hand-off against the entry it replaces and start the victim tracker
  // Victim as D hands it over: the cores fenced when C read the way are gone and those fenced
  // since are dropped in D, and a fenced Unique holder leaves the line poisoned. A table line
  // taken by the purge is read in C as it is.
  function automatic sf_entry_t victim_view(sf_entry_t old, bit from_table);
    sf_entry_t  seen;
    core_mask_t now;
    now  = hist_fenced[hist_index(cycle)];
    seen = from_table ? old : without_fenced(old, hist_fenced[hist_index(cycle-1)]);
    if (seen.is_unique && (seen.presence & now) != '0) seen.poison = 1'b1;
    seen.presence = seen.presence & ~now;
    return seen;
  endfunction

  function automatic bit same_victim(sf_entry_t want);
    return alloc.victim.holders == want.presence && alloc.victim.is_unique == want.is_unique &&
        alloc.victim.owner == want.owner && alloc.victim.poison == want.poison;
  endfunction

  task automatic take_victim(string who, sf_set_t set, int way);
    sf_entry_t old;
    int        vt;
    old = model[set][way];
    vt  = int'(d_rsv_idx);
    if (alloc.victim.trk != d_rsv_idx)
      fail($sformatf("%s: victim tracker %0d", who, alloc.victim.trk));
    if (alloc.victim.addr != {old.tag, set} || !same_victim(victim_view(old, 1'b0))) begin
      fail($sformatf("%s: victim info does not match %s", who, entry_text(old)));
    end
    if (cam_owner(alloc.victim.addr) >= 0) begin
      fail($sformatf(
           "%s: victim line %h has tracker %0d in flight",
           who,
           alloc.victim.addr,
           cam_owner(
               alloc.victim.addr
           )
           ));
    end
    if (trk_state[vt] != TrkFree) fail($sformatf("victim tracker %0d not free", vt));
    trk_state[vt]     = TrkActive;
    trk_cam[vt]       = 1'b1;
    trk_line[vt]      = alloc.victim.addr;
    trk_req[vt]       = '0;
    trk_req[vt].addr  = alloc.victim.addr;
    trk_way_valid[vt] = 1'b0;
    trk_victim[vt]    = 1'b1;
    trk_retire_at[vt] = pick_life();
    victims++;
  endtask

  // Hand a table line to the reserve tracker as a purge victim
  task automatic take_table_victim(string who, line_addr_t line);
    int vt;
    vt = int'(d_rsv_idx);
    if (!d_take_rsv || alloc.victim.trk != d_rsv_idx)
      fail($sformatf("%s: table victim tracker %0d", who, alloc.victim.trk));
    if (trk_state[vt] != TrkFree) fail($sformatf("victim tracker %0d not free", vt));
    trk_state[vt]     = TrkActive;
    trk_cam[vt]       = 1'b1;
    trk_line[vt]      = line;
    trk_req[vt]       = '0;
    trk_req[vt].addr  = line;
    trk_way_valid[vt] = 1'b0;
    trk_victim[vt]    = 1'b1;
    trk_retire_at[vt] = pick_life();
    victims++;
  endtask

  // Ways of a set whose line lies in a region, ignoring uncorrectable ways
  function automatic sf_way_mask_t region_ways(sf_set_t set, region_t region);
    sf_way_mask_t mask;
    for (int w = 0; w < SfWays; w++) begin
      mask[w] = model[set][w].valid && !inj_ue[set][w] &&
          line_region({model[set][w].tag, set}) == region;
    end
    return mask;
  endfunction

  // Check a purge in D: the lowest unheld way of the region becomes a victim and is cleared
  task automatic check_purge(input flight_t op, output bit changed);
    sf_way_mask_t mine;
    sf_way_mask_t busy;
    sf_way_mask_t free_ways;
    bit           more;
    int           way;
    line_addr_t   cleared   [$];
    line_addr_t   candidates[$];
    string        who;
    changed = 1'b0;
    who     = $sformatf("purge of set %0d region %0d", op.set, op.region);
    if (alloc_valid) fail($sformatf("%s: allocation", who));
    if (!purge_done) fail($sformatf("%s: not done in D", who));
    if (purge_sent.size() == 0 || purge_sent[0].set != op.set) begin
      fail($sformatf("%s: done out of order", who));
    end
    busy      = busy_at(cycle - 2, op.set, -1);
    mine      = region_ways(op.set, op.region);
    free_ways = mine & ~busy;
    more      = (mine & busy) != '0;
    way       = -1;
    for (int w = SfWays - 1; w >= 0; w--) if (free_ways[w]) way = w;
    if (more) purge_busy_seen++;
    // A purge that starts the recovery ends without a victim and asks for the set again
    // A purge that finds a way to take comes back, also after taking it as a victim
    if (way >= 0) begin
      more = 1'b1;
      if (op.ue != '0 && !rcv_active) begin
        if (d_take_rsv || alloc.victim.valid)
          fail($sformatf("%s: victim while starting recovery", who));
        more = 1'b1;
      end else if (d_rsv_avail) begin
        line_addr_t line;
        if (!d_take_rsv || !alloc.victim.valid)
          fail($sformatf("%s: no victim for way %0d", who, way));
        line = {model[op.set][way].tag, op.set};
        take_victim(who, op.set, way);
        purged_holders[line] = victim_view(model[op.set][way], 1'b0).presence;
        model[op.set][way]   = '0;
        changed              = 1'b1;
        purged_lines++;
      end else begin
        if (d_take_rsv || alloc.victim.valid) fail($sformatf("%s: victim without a reserve", who));
        more = 1'b1;
        purge_no_reserve++;
      end
    end
    // With no filter way to take, take a table line of the region that lists cores, unless a
    // tracker holds it or held it when the purge was in E
    candidates.delete();
    foreach (poison_table[line]) begin
      if (line_set(
              line
          ) == op.set && line_region(
              line
          ) == op.region && poison_table[line].presence != '0) begin
        candidates.push_back(line);
      end
    end
    if (way < 0 && candidates.size() == 0 && (d_take_rsv || alloc.victim.valid)) begin
      fail($sformatf("%s: victim with no region line left (busy %h)", who, busy));
    end
    if (way < 0 && candidates.size() != 0 && alloc.victim.valid) begin
      line_addr_t line;
      sf_entry_t  old;
      line = alloc.victim.addr;
      if (!poison_table.exists(line) || !(line inside {candidates})) begin
        fail($sformatf("%s: victim %h is not a table line of the region with cores", who, line));
      end else begin
        old = poison_table[line];
        if (!same_victim(victim_view(old, 1'b1))) begin
          fail($sformatf("%s: table victim info does not match %s", who, entry_text(old)));
        end
        if (cam_owner(line) >= 0)
          fail($sformatf("%s: table victim %h held by a tracker", who, line));
        if (op.ue != '0 && !rcv_active)
          fail($sformatf("%s: table victim while starting recovery", who));
        take_table_victim(who, line);
        purged_holders[line] = victim_view(old, 1'b1).presence;
        poison_table.delete(line);
        purged_lines++;
        purged_table_lines++;
      end
    end else if (way < 0 && candidates.size() != 0 && d_rsv_avail && (op.ue == '0 || rcv_active)) begin
      bit held;
      held = 1'b0;
      foreach (candidates[i]) begin
        if (cam_owner(
                candidates[i]
            ) >= 0 || (cam_left_at.exists(
                candidates[i]
            ) && cam_left_at[candidates[i]] >= cycle - 3)) begin
          held = 1'b1;
        end
      end
      if (!held) fail($sformatf("%s: table line with cores left without a victim", who));
    end
    more = more || (candidates.size() != 0);

    // Visit the set again while a tracker works on a line of the region there, because a victim
    // of the region can still time out and enter its line in the table
    if (region_tracked_at(cycle - 2, op.set, op.region)) begin
      more = 1'b1;
      purge_tracked_seen++;
    end

    if (purge_more != more) begin
      fail($sformatf(
           "%s: more %0b, expected %0b (region ways %h, busy %h)", who, purge_more, more, mine, busy
           ));
    end

    // Clear the marks of the region's lines of this set that list no core
    cleared.delete();
    foreach (poison_table[line]) begin
      if (line_set(
              line
          ) == op.set && line_region(
              line
          ) == op.region && poison_table[line].presence == '0) begin
        cleared.push_back(line);
      end
    end
    foreach (cleared[i]) poison_table.delete(cleared[i]);

    // Send the set again while a line of the region may be left
    void'(purge_sent.pop_front());
    purges_done++;
    if (more) begin
      purges_more++;
      purge_q.push_back('{set: op.set, region: op.region});
    end
  endtask

  // Check the set read in the cycle before
  task automatic check_read();
    if (!read_last) return;
    for (int w = 0; w < SfWays; w++) begin
      if (read_last_op.ue[w]) begin
        if (!sf_rd_ue[w])
          fail($sformatf("set %0d way %0d: uncorrectable error not flagged", read_last_set, w));
      end else begin
        if (sf_rd_ue[w])
          fail($sformatf("set %0d way %0d: unexpected uncorrectable flag", read_last_set, w));
        if (sf_rd_ce[w] != read_last_op.ce[w]) begin
          fail($sformatf(
               "set %0d way %0d: correctable flag %0b, expected %0b",
               read_last_set,
               w,
               sf_rd_ce[w],
               read_last_op.ce[w]
               ));
        end
        if (!same_entry(sf_rd_entries[w], model[read_last_set][w])) begin
          fail($sformatf(
               "set %0d way %0d reads %s, model holds %s",
               read_last_set,
               w,
               entry_text(
                   sf_rd_entries[w]
               ),
               entry_text(
                   model[read_last_set][w]
               )
               ));
        end
      end
    end
  endtask

  // Give this cycle's read to the operation in R
  task automatic note_read();
    read_last = 1'b0;
    if (!sf_rd_en) return;
    foreach (flight[i]) begin
      if (flight[i].read_cycle < 0) begin
        if (flight[i].set != sf_rd_set) begin
          fail($sformatf("read of set %0d, operation in R has set %0d", sf_rd_set, flight[i].set));
        end
        flight[i].read_cycle = cycle;
        if (flight[i].src != OpScrub && !flight[i].mark) trk_read_cycle[flight[i].trk] = cycle;
        flight[i].ce = inj_ce[sf_rd_set] & ~inj_ue[sf_rd_set];
        flight[i].ue = inj_ue[sf_rd_set];
        stall_cycles += int'(cycle - flight[i].pick_cycle - 1);
        read_last     = 1'b1;
        read_last_set = sf_rd_set;
        read_last_op  = flight[i];
        return;
      end
    end
    fail("filter read without an operation in R");
  endtask

  function automatic flight_t new_flight(pipe_src_e src, int trk, sf_set_t set, req_info_t req);
    flight_t op;
    op            = '{src: src, default: '0};
    op.trk        = trk;
    op.set        = set;
    op.req        = req;
    op.pick_cycle = cycle;
    op.read_cycle = -1;
    return op;
  endfunction

  // Check the pick of this cycle against every operation in R to D
  task automatic check_pick_interlock();
    if (wake_ready) check_interlock(line_set(wake_req.addr), "woken waiter");
    if (repair_ready) check_interlock(line_set(repair_addr), "repair");
    if (mark_ready) check_interlock(line_set(mark_addr), "mark");
    if ((scrub_ack || purge_ack) && (rcv_active || rcv_start)) begin
      fail("scrub or purge picked in recovery");
    end
    if (scrub_ack) check_interlock(scrub_set, "scrub");
    if (purge_ack) check_interlock(purge_set, "purge");
    for (int p = 0; p < NumPorts; p++) begin
      if (port_req_ready[p]) check_interlock(line_set(port_req[p].addr), "port request");
    end
    if (($countones(
            port_req_ready
        ) + wake_ready + repair_ready + mark_ready + scrub_ack + purge_ack) > 1) begin
      fail("more than one operation picked in a cycle");
    end
    if (sf_busy && (port_req_ready != '0 || wake_ready || repair_ready || mark_ready || scrub_ack ||
                    purge_ack))
    begin
      fail("operation picked while the filter is busy");
    end
  endtask

  // Move the picked candidate into the pipeline models
  task automatic note_picks();
    if (wake_ready) begin
      int t;
      if (!wake_valid) fail("wake ready without valid");
      t = wake_q.pop_front();
      if (trk_idx_t'(t) != wake_trk) fail("woken tracker out of order");
      trk_state[t] = TrkPipe;
      wake_shown   = 1'b0;
      flight.push_back(new_flight(OpWake, t, line_set(trk_req[t].addr), trk_req[t]));
      picks++;
    end
    if (repair_ready) begin
      repair_req_t r;
      req_info_t   req;
      flight_t     op;
      if (!repair_valid) fail("repair ready without valid");
      r               = repair_q.pop_front();
      repair_shown    = 1'b0;
      req             = '0;
      req.addr        = trk_line[r.trk];
      op              = new_flight(OpRepair, r.trk, line_set(req.addr), req);
      op.repair       = r.info;
      op.table_repair = r.to_table;
      flight.push_back(op);
      picks++;
    end
    if (mark_ready) begin
      flight_t    op;
      req_info_t  req;
      line_mark_t m;
      if (!mark_valid) fail("mark ready without valid");
      m          = mark_q.pop_front();
      req        = '0;
      req.addr   = m.addr;
      req.keyid  = m.keyid;
      req.port   = m.port;
      mark_shown = 1'b0;
      op         = new_flight(OpRepair, 0, line_set(req.addr), req);
      op.mark    = 1'b1;
      op.check   = m.check;
      flight.push_back(op);
      picks++;
    end
    if (scrub_ack) begin
      if (!scrub_req) fail("scrub acknowledged without a request");
      flight.push_back(new_flight(OpScrub, 0, scrub_set, '0));
      picks++;
    end
    if (purge_ack) begin
      flight_t op;
      if (!purge_req || !purge_shown) fail("purge acknowledged without a request");
      if (purge_set != purge_q[0].set || purge_region != purge_q[0].region) begin
        fail("purge acknowledged for another set");
      end
      purge_wait_max = (cycle - purge_shown_at > purge_wait_max) ? cycle - purge_shown_at :
          purge_wait_max;
      purge_sent.push_back(purge_q.pop_front());
      purge_shown = 1'b0;
      op          = new_flight(OpScrub, 0, purge_set, '0);
      op.purge    = 1'b1;
      op.region   = purge_region;
      flight.push_back(op);
      picks++;
    end
    if (port_req_ready != '0) begin
      int p;
      int t;
      p = 0;
      for (int i = 0; i < NumPorts; i++) if (port_req_ready[i]) p = i;
      if (!port_req_valid[p]) fail($sformatf("port %0d picked without a request", p));
      if (!a_take || a_take_port != port_idx_t'(p)) fail("pick without the matching tracker take");
      if (a_take_granted != port_req_granted[p]) fail("granted flag of the take is wrong");
      t = int'(a_trk_idx);
      if (trk_state[t] != TrkFree) fail($sformatf("tracker %0d taken while busy", t));
      if (a_take_granted) begin
        promise[p]--;
        promised_total--;
      end else if (!a_new_avail) begin
        fail("new tracker taken while none is offered");
      end
      trk_state[t] = TrkPipe;
      trk_req[t]   = port_req[p];
      void'(port_q[p].pop_front());
      void'(port_granted_q[p].pop_front());
      port_pick_cycle[p] = cycle;
      port_pick_trk[p]   = t;
      last_alloc[t].seen = 1'b0;
      flight.push_back(new_flight(OpPort, t, line_set(port_req[p].addr), port_req[p]));
      picks++;
    end else if (a_take) begin
      fail("tracker taken without a port pick");
    end
  endtask

  // Compare one registered error report with the one due from D
  task automatic check_one_report(string which, logic valid, err_report_t report,
                                  expected_report_t want);
    if (valid != want.valid) begin
      fail($sformatf(
           "%s error report valid %0b, expected %0b (class %0d)",
           which,
           valid,
           want.valid,
           want.report.cls
           ));
    end
    if (valid) begin
      if (report != want.report) begin
        fail($sformatf(
             "%s error report class %0d addr %h keyid %0d port %0d, expected %0d %h %0d %0d",
             which,
             report.cls,
             report.addr,
             report.keyid,
             report.port,
             want.report.cls,
             want.report.addr,
             want.report.keyid,
             want.report.port
             ));
      end
      reports_seen++;
      count_by_class[report.cls]++;
    end
  endtask

  // Check the operation's own report and the set's report of this cycle
  task automatic check_report();
    ce_extra_total += ce_extra;
    check_one_report("operation", err_valid, err, report_due);
    check_one_report("set", set_err_valid, set_err, set_report_due);
    if (err_valid && set_err_valid) pair_cycles++;
  endtask

  // The pipeline is empty with no operation in R to D, and idle when only scrubs are there,
  // none of them starts the recovery and no port offers a request
  task automatic check_idle();
    bit busy;
    busy = rcv_start || port_req_valid != '0;
    foreach (flight[i]) if (flight[i].src != OpScrub || flight[i].purge) busy = 1'b1;
    if (empty != (flight.size() == 0)) begin
      fail($sformatf("empty %0b with %0d operations in R to D", empty, flight.size()));
    end
    if (idle != !busy) begin
      fail($sformatf(
           "idle %0b with %0d operations in R to D, recovery start %0b",
           idle,
           flight.size(),
           rcv_start
           ));
    end
  endtask

  always @(posedge clk) begin
    if (started) begin
      check_idle();
      if (lock_refused) lock_pulses++;
      take_snapshot();
      check_report();
      check_pick_interlock();
      apply_retirements();
      if (poison_lock != poison_lock_due) begin
        fail($sformatf("poison lock %b, expected %b", poison_lock, poison_lock_due));
      end
      poison_lock_due = '0;
      check_d_stage();
      if (fence_req !== fence_req_due) begin
        fail($sformatf("fence request %b, expected %b", fence_req, fence_req_due));
      end
      // Fence as the recovery controller does, from the next cycle
      fenced = fenced | fence_req_due;
      if (rcv_start) begin
        rcv_phase   = RcvDrain;
        rcv_min_end = cycle + rcv_min_cycles;
        rcv_starts++;
        $display("[%0d] recovery started", cycle);
      end
      check_read();
      note_read();
      note_picks();
    end
    cycle <= cycle + 1;
  end

  // --------------------------------------------------------------------------
  // Driver: present this cycle's inputs from the models

  task automatic drive_inputs();
    int count;
    for (int t = 0; t < NumTrackers; t++) begin
      cam_valid[t]   = trk_cam[t];
      cam_addr[t]    = trk_line[t];
      cam_mark[t]    = trk_marked[t];
      way_valid[t]   = trk_way_valid[t];
      trk_set_out[t] = trk_set[t];
      trk_way_out[t] = trk_way[t];
    end

    // Retire active trackers whose time has come, handing the line to the head waiter
    retire         = '0;
    handover_valid = '0;
    handover_idx   = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_leaving[t] || (trk_state[t] == TrkActive && !trk_repairing[t] &&
                             trk_retire_at[t] >= 0 && trk_retire_at[t] <= cycle)) begin
        retire[t] = 1'b1;
        if (waiters[t].size() != 0) begin
          handover_valid[t] = 1'b1;
          handover_idx[t]   = trk_idx_t'(waiters[t][0]);
        end
      end
    end

    // Offer the lowest free tracker to A and the highest to D
    count       = free_count();
    a_trk_idx   = trk_idx_t'(lowest_free());
    d_rsv_idx   = trk_idx_t'(highest_free());
    a_new_avail = count > int'(ReserveTrackers) + promised_total;
    d_rsv_avail = !rsv_block && count > promised_total;

    // Run the recovery: clear the filter once nothing is active, holding every
    // new candidate in that cycle, then wake the suspended trackers in order
    clear_now   = 1'b0;
    if (rcv_phase == RcvDrain && !rcv_keep && cycle >= rcv_min_end && rcv_drained() && !wake_shown &&
        !repair_shown && !mark_shown) begin
      clear_now   = 1'b1;
      rcv_phase   = RcvClearing;
      rcv_min_end = cycle + 2;
      clear_model();
    end else if (rcv_phase == RcvClearing && cycle >= rcv_min_end && !sf_busy) begin
      end_recovery();
    end
    sf_clear_req    = clear_now;
    rcv_active      = rcv_phase != RcvIdle;
    page_lock_valid = lock_on;
    page_lock_page  = lock_page;

    // Present the head of the wake queue and keep it until taken
    if (!wake_shown && !clear_now && wake_q.size() != 0 && !wake_hold[wake_q[0]] &&
        !trk_leaving[wake_q[0]]) begin
      wake_shown = 1'b1;
    end
    wake_valid = wake_shown;
    wake_trk   = wake_shown ? trk_idx_t'(wake_q[0]) : '0;
    wake_req   = wake_shown ? trk_req[wake_q[0]] : '0;

    // Present the head purge and keep it until taken
    if (!purge_shown && purge_q.size() != 0 && !purge_hold) begin
      purge_shown    = 1'b1;
      purge_shown_at = cycle;
    end
    purge_req    = purge_shown;
    purge_set    = purge_shown ? purge_q[0].set : '0;
    purge_region = purge_shown ? purge_q[0].region : '0;

    if (!mark_shown && !clear_now && mark_q.size() != 0) mark_shown = 1'b1;
    mark_valid = mark_shown;
    mark       = mark_shown ? mark_q[0] : '0;
    mark_addr  = mark.addr;

    if (!repair_shown && !clear_now && repair_q.size() != 0) repair_shown = 1'b1;
    repair_valid = repair_shown;
    repair_trk = repair_shown ? trk_idx_t'(repair_q[0].trk) : '0;
    repair_addr = repair_shown ? trk_line[repair_q[0].trk] : '0;
    repair = repair_shown ? repair_q[0].info : '0;
    repair_kind  = (repair_shown && repair_q[0].to_table) ? nhn_pipe_pkg::RepairTable :
        nhn_pipe_pkg::RepairEntry;

    for (int p = 0; p < NumPorts; p++) begin
      port_req_valid[p]   = port_q[p].size() != 0 && !port_hold[p] && !clear_now;
      port_req[p]         = port_req_valid[p] ? port_q[p][0] : '0;
      port_req_granted[p] = port_req_valid[p] && port_granted_q[p][0] && promise[p] > 0;
    end
  endtask

  always @(negedge clk) begin
    if (started) drive_inputs();
  end

  // Nothing is active, waiting or on its way through the pipeline
  function automatic bit rcv_drained();
    if (flight.size() != 0) return 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] inside {TrkActive, TrkWait, TrkWoken, TrkPipe}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Clear the filter model as the recovery's clear does. An entry that is poisoned, or whose
  // Unique holder is fenced, and reads without an uncorrectable error keeps its line, owner and
  // a mark and lists no core. The table of poisoned lines stays.
  function automatic void clear_model();
    int kept_count;
    kept_count = 0;
    for (int s = 0; s < SfSets; s++) begin
      for (int w = 0; w < SfWays; w++) begin
        sf_entry_t kept;
        logic      fenced_holder;
        kept = '0;
        fenced_holder = model[s][w].is_unique && ((model[s][w].presence & fenced) != '0);
        if (model[s][w].valid && (model[s][w].poison || fenced_holder) && !inj_ue[s][w]) begin
          kept.valid  = 1'b1;
          kept.owner  = model[s][w].owner;
          kept.poison = 1'b1;
          kept.tag    = model[s][w].tag;
          kept_count++;
        end
        model[s][w] = kept;
      end
      inj_ce[s] = '0;
      inj_ue[s] = '0;
    end
    rcv_clears++;
    $display("[%0d] recovery clears the filter, keeping %0d marked entries", cycle, kept_count);
  endfunction

  function automatic void end_recovery();
    rcv_phase = RcvIdle;
    foreach (suspend_q[i]) begin
      trk_state[suspend_q[i]] = TrkWoken;
      wake_q.push_back(suspend_q[i]);
    end
    $display("[%0d] recovery ends, %0d suspended trackers woken", cycle, suspend_q.size());
    suspend_q.delete();
  endfunction

  // Lock a page, or unlock it and wake its waiting trackers in order
  task automatic lock_set(nhn_mp_pkg::page_addr_t page);
    lock_on   = 1'b1;
    lock_page = page;
  endtask

  task automatic lock_release();
    lock_on = 1'b0;
    foreach (page_wait_q[i]) begin
      trk_state[page_wait_q[i]] = TrkWoken;
      wake_q.push_back(page_wait_q[i]);
    end
    page_wait_q.delete();
  endtask

  // --------------------------------------------------------------------------
  // Test helpers

  // Let the monitor run, then act between the clock edge and the driver
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_models();
    for (int t = 0; t < NumTrackers; t++) begin
      free_tracker(t);
      waiters[t].delete();
      last_alloc[t] = '{kind: AllocActive, flow: FlowRead, default: '0};
      trk_line[t]   = '0;
      trk_req[t]    = '0;
      trk_set[t]    = '0;
      trk_way[t]    = '0;
    end
    wake_q.delete();
    repair_q.delete();
    flight.delete();
    page_wait_q.delete();
    suspend_q.delete();
    mark_q.delete();
    mark_shown     = 1'b0;
    lock_on        = 1'b0;
    lock_page      = '0;
    rcv_phase      = RcvIdle;
    rcv_min_end    = 0;
    rcv_min_cycles = 20;
    rcv_keep       = 1'b0;
    clear_now      = 1'b0;
    wake_shown     = 1'b0;
    repair_shown   = 1'b0;
    purge_q.delete();
    purge_sent.delete();
    purged_holders.delete();
    cam_left_at.delete();
    purged_table_lines = 0;
    purge_tracked_seen = 0;
    fenced_flushes = 0;
    table_repairs = 0;
    table_takeovers = 0;
    poison_table.delete();
    poison_lock_due = '0;
    purge_shown     = 1'b0;
    purge_hold      = 1'b0;
    purge_wait_max  = 0;
    for (int p = 0; p < NumPorts; p++) begin
      port_q[p].delete();
      port_granted_q[p].delete();
      port_hold[p] = 1'b0;
      promise[p]   = 0;
    end
    promised_total = 0;
    rsv_block      = 1'b0;
    for (int s = 0; s < SfSets; s++) begin
      model[s]  = '0;
      inj_ce[s] = '0;
      inj_ue[s] = '0;
    end
    for (int h = 0; h < HistoryDepth; h++) begin
      hist_retire[h]      = 1'b0;
      hist_way_valid[h]   = '0;
      hist_cam_valid[h]   = '0;
      hist_cam_mark[h]    = '0;
      hist_keyid_lock[h]  = '0;
      hist_region_lock[h] = '0;
      hist_fenced[h]      = '0;
      hist_mode[h]        = '{default: ModePlain};
      hist_lock_valid[h]  = 1'b0;
      hist_lock_page[h]   = '0;
    end
    read_last       = 1'b0;
    report_due      = '{valid: 1'b0, report: '0};
    set_report_due  = '{valid: 1'b0, report: '0};
    keyid_locked    = '0;
    region_locked   = '0;
    region_init     = '0;
    fenced          = '0;
    fence_req_due   = '0;
    init_fences     = 0;
    overflow_fences = 0;
    late_fences     = 0;
    region_mode     = '{default: ModePlain};
    scrub_interval  = '0;
    life_min        = 2;
    life_max        = 12;
  endtask

  // Reset the pipeline and wait for the filter clear
  task automatic start_dut();
    started = 1'b0;
    reset_models();
    drive_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    started = 1'b1;
    while (sf_busy) tick();
    tick();
    $display("[%0d] filter clear done", cycle);
  endtask

  function automatic line_addr_t line_of(int tag, sf_set_t set);
    return {sf_tag_t'(tag), set};
  endfunction

  // A poison mark of the sequencer carries the line's key ID and the writer's port, which a mark
  // does not use
  function automatic line_mark_t mark_of(line_addr_t line);
    return
    '{
        addr: line,
        check: 1'b0,
        keyid: keyid_t'($urandom()),
        port: port_idx_t'($urandom_range(NumPorts - 1))
    }
    ;
  endfunction

  function automatic line_mark_t check_of(line_addr_t line, keyid_t keyid, port_idx_t port);
    return '{addr: line, check: 1'b1, keyid: keyid, port: port};
  endfunction

  task automatic send(int port, req_op_e op, line_addr_t addr, int keyid = 1, byte_mask_t mask = '1,
                      bit granted = 1'b0);
    req_info_t req;
    req        = '0;
    req.op     = op;
    req.addr   = addr;
    req.keyid  = keyid_t'(keyid);
    req.txn_id = txn_id_t'($urandom);
    req.port   = port_idx_t'(port);
    req.mask   = mask;
    if (granted) begin
      promise[port]++;
      promised_total++;
    end
    port_q[port].push_back(req);
    port_granted_q[port].push_back(granted);
  endtask

  function automatic bit ports_empty();
    for (int p = 0; p < NumPorts; p++) begin
      if (port_q[p].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic dump_state();
    for (int p = 0; p < NumPorts; p++) begin
      if (port_q[p].size() != 0) begin
        $display("  port %0d: %0d queued, head line %h", p, port_q[p].size(), port_q[p][0].addr);
      end
    end
    $display("  %0d in flight, %0d to wake (shown %0b), %0d repairs", flight.size(), wake_q.size(),
             wake_shown, repair_q.size());
    foreach (wake_q[i])
      $display("  wake %0d: tracker %0d hold %0b", i, wake_q[i], wake_hold[wake_q[i]]);
    foreach (flight[i]) begin
      $display("  in flight %0d: source %0d set %0d picked at %0d read at %0d purge %0b mark %0b",
               i, flight[i].src, flight[i].set, flight[i].pick_cycle, flight[i].read_cycle,
               flight[i].purge, flight[i].mark);
    end
    $display("  recovery phase %0d, lock %0b, %0d purges queued, %0d sent", rcv_phase, lock_on,
             purge_q.size(), purge_sent.size());
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] != TrkFree) begin
        $display("  tracker %0d: state %0d cam %0b line %h way %0b/%0d retire at %0d", t,
                 trk_state[t], trk_cam[t], trk_line[t], trk_way_valid[t], trk_way[t],
                 trk_retire_at[t]);
      end
    end
  endtask

  // Wait until nothing is queued or in flight
  task automatic wait_quiet(int limit = 20000);
    int waited;
    waited = 0;
    do begin
      tick();
      if (++waited > limit) begin
        dump_state();
        fail("the pipeline did not settle");
      end
    end while (!ports_empty() || flight.size() != 0 || wake_q.size() != 0 || repair_q.size() != 0 ||
               mark_q.size() != 0 || purge_q.size() != 0 || purge_sent.size() != 0);
  endtask

  // Wait until a running recovery has ended and its suspended requests are served
  task automatic wait_recovery(int limit = 40000);
    int waited;
    waited = 0;
    while (rcv_phase != RcvIdle) begin
      tick();
      if (++waited > limit) begin
        dump_state();
        fail("the recovery did not end");
      end
    end
    wait_quiet();
  endtask

  // Retire every held tracker and wait until all are free
  task automatic drain(int limit = 40000);
    int waited;
    waited = 0;
    if (lock_on) lock_release();
    forever begin
      wait_quiet(limit);
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_state[t] == TrkActive && (trk_retire_at[t] < 0 || trk_retire_at[t] > cycle)) begin
          trk_retire_at[t] = cycle;
        end
      end
      if (free_count() == NumTrackers && ports_empty() && flight.size() == 0 && wake_q.size() == 0)
        break;
      if (parked_only()) kick();
      tick();
      if (++waited > limit) fail("trackers did not drain");
    end
  endtask

  function automatic bit parked_only();
    bit parked;
    parked = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] == TrkActive) return 1'b0;
      if (trk_state[t] == TrkPark) parked = 1'b1;
    end
    return parked;
  endfunction

  // Wake parked trackers with a retirement that the pipeline does not see otherwise
  task automatic kick();
    int t;
    t = fake_active(line_of(32'h7ffff, 0), 1'b0, '0, cycle);
    if (t < 0) fail("no tracker left to kick parked trackers");
  endtask

  // Wait for the next pick of a port and return its tracker
  task automatic await_pick(int port, output int trk, output longint at);
    int waited;
    waited = 0;
    while (port_q[port].size() != 0) begin
      tick();
      if (++waited > 2000) fail($sformatf("port %0d never picked", port));
    end
    trk = port_pick_trk[port];
    at  = port_pick_cycle[port];
  endtask

  task automatic await_alloc(int trk);
    int waited;
    waited = 0;
    while (!last_alloc[trk].seen) begin
      tick();
      if (++waited > 2000) fail($sformatf("tracker %0d never allocated", trk));
    end
  endtask

  task automatic hold_all_active();
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] == TrkActive) trk_retire_at[t] = -1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Every request in every filter state

  typedef enum int {
    StAbsent,
    StFullVictim,
    StFullNoReserve,
    StFullBusy,
    StFullInvalidBusy,
    StUniqueMine,
    StUniqueOther,
    StSharedMine,
    StSharedMineOther,
    StSharedOthers,
    StEmptyPoisoned,
    StEmptyClean,
    StUniqueMinePoisoned,
    StUniqueOtherPoisoned,
    StSharedMineOtherPoisoned,
    StSharedOthersPoisoned,
    NumStates
  } table_state_e;

  typedef enum int {
    ModNone,
    ModKeyLocked,
    ModRegionLocked,
    ModEncryptSameOwner,
    ModIntegrityForeign,
    NumMods
  } table_mod_e;

  localparam int unsigned TableKeyId = 5;
  localparam int unsigned ForeignKeyId = 9;

  sf_set_t table_next_set;
  int      table_fakes    [$];

  function automatic sf_entry_t table_entry(line_addr_t line, bit is_unique, core_mask_t cores,
                                            bit poison, int owner);
    sf_entry_t entry;
    entry           = '0;
    entry.valid     = 1'b1;
    entry.is_unique = is_unique;
    entry.presence  = cores;
    entry.owner     = keyid_t'(owner);
    entry.poison    = poison;
    entry.tag       = line_tag(line);
    return entry;
  endfunction

  // Build the set for one case and the trackers that hold its ways
  task automatic table_setup(table_state_e state, int port, line_addr_t line, int owner);
    sf_set_entries_t entries;
    sf_set_t         set;
    core_mask_t      mine;
    core_mask_t      other;
    core_mask_t      third;
    int              way;

    set     = line_set(line);
    mine    = core_mask_t'(1 << (port % NumCores));
    other   = core_mask_t'(1 << ((port + 1) % NumCores));
    third   = core_mask_t'(1 << ((port + 2) % NumCores));
    entries = '0;
    way     = $urandom_range(SfWays - 1);

    case (state)
      StFullVictim, StFullNoReserve, StFullBusy, StFullInvalidBusy: begin
        for (int w = 0; w < SfWays; w++) begin
          entries[w] =
              table_entry(line_of(32'h300 + w, set), 1'b1, core_mask_t'(1 << (w % 4)), 1'b0, owner);
        end
        if (state == StFullInvalidBusy) entries[way] = '0;
      end
      StUniqueMine: entries[way] = table_entry(line, 1'b1, mine, 1'b0, owner);
      StUniqueOther: entries[way] = table_entry(line, 1'b1, other, 1'b0, owner);
      StSharedMine: entries[way] = table_entry(line, 1'b0, mine, 1'b0, owner);
      StSharedMineOther: entries[way] = table_entry(line, 1'b0, mine | other, 1'b0, owner);
      StSharedOthers: entries[way] = table_entry(line, 1'b0, other | third, 1'b0, owner);
      StEmptyPoisoned: entries[way] = table_entry(line, 1'b0, '0, 1'b1, owner);
      StEmptyClean: entries[way] = table_entry(line, 1'b0, '0, 1'b0, owner);
      StUniqueMinePoisoned: entries[way] = table_entry(line, 1'b1, mine, 1'b1, owner);
      StUniqueOtherPoisoned: entries[way] = table_entry(line, 1'b1, other, 1'b1, owner);
      StSharedMineOtherPoisoned: entries[way] = table_entry(line, 1'b0, mine | other, 1'b1, owner);
      StSharedOthersPoisoned: entries[way] = table_entry(line, 1'b0, other | third, 1'b1, owner);
      default: ;
    endcase

    // Fill the other ways of a hit case with unrelated lines, some of them held
    if (state >= StUniqueMine) begin
      for (int w = 0; w < SfWays; w++) begin
        if (w != way && $urandom_range(1)) begin
          entries[w] = table_entry(line_of(32'h400 + w, set), 1'b0, other, 1'b0, owner);
        end
      end
    end
    preload_set(set, entries);

    // Hold ways with trackers that the pipeline sees as busy
    table_fakes.delete();
    if (state == StFullBusy) begin
      for (int w = 0; w < SfWays; w++) begin
        table_fakes.push_back(fake_active(line_of(32'h300 + w, set), 1'b1, sf_way_t'(w), -1));
      end
    end else if (state == StFullInvalidBusy) begin
      table_fakes.push_back(fake_active(line_of(32'h3ff, set), 1'b1, sf_way_t'(way), -1));
    end else if (state >= StUniqueMine) begin
      for (int w = 0; w < SfWays; w++) begin
        if (w != way && entries[w].valid && $urandom_range(1)) begin
          table_fakes.push_back(fake_active(line_of(entries[w].tag, set), 1'b1, sf_way_t'(w), -1));
        end
      end
    end
    rsv_block = state == StFullNoReserve;
  endtask

  task automatic table_case(table_state_e state, table_mod_e mod, int port, req_op_e op,
                            bit partial);
    line_addr_t line;
    region_t    region;
    int         owner;
    byte_mask_t mask;

    table_next_set = table_next_set + 1'b1;
    line           = line_of(32'h100 + (int'(table_next_set) % 64) * 32'h800, table_next_set);
    region         = line_region(line);
    owner          = (mod == ModIntegrityForeign) ? ForeignKeyId : TableKeyId;
    mask           = partial ? byte_mask_t'({$urandom, $urandom}) & ~byte_mask_t'(1) : '1;

    table_setup(state, port, line, owner);
    case (mod)
      ModKeyLocked: keyid_locked[TableKeyId] = 1'b1;
      ModRegionLocked: region_locked[region] = 1'b1;
      ModEncryptSameOwner: region_mode[region] = ModeEncrypt;
      ModIntegrityForeign: region_mode[region] = ModeIntegrity;
      default: ;
    endcase
    tick(2);

    send(port, op, line, TableKeyId, mask);
    wait_quiet();

    // Let parked requests finish once the ways are free and the reserve is back
    rsv_block = 1'b0;
    foreach (table_fakes[i]) trk_retire_at[table_fakes[i]] = cycle;
    if (state == StFullNoReserve) kick();
    wait_quiet();
    keyid_locked  = '0;
    region_locked = '0;
    region_mode   = '{default: ModePlain};
    tick(2);
  endtask

  task automatic test_table();
    req_op_e ops   [8];
    int      ports [4];
    int      cases;
    ops = '{
        ReqReadShared,
        ReqReadUnique,
        ReqCleanUnique,
        ReqReadOnce,
        ReqWriteUnique,
        ReqWriteBack,
        ReqEvict,
        ReqReserved
    };
    ports = '{0, 3, PortDma, PortDebug};
    cases = 0;
    table_next_set = '0;

    foreach (ports[i]) begin
      for (int st = 0; st < NumStates; st++) begin
        foreach (ops[o]) begin
          table_case(table_state_e'(st), ModNone, ports[i], ops[o], 1'b0);
          cases++;
          if (ops[o] == ReqWriteUnique) begin
            table_case(table_state_e'(st), ModNone, ports[i], ops[o], 1'b1);
            cases++;
          end
        end
      end
      $display("[%0d] table: port %0d done, %0d cases so far", cycle, ports[i], cases);
    end

    // Lockdown and ownership on a miss, a Unique and a Shared entry
    foreach (ports[i]) begin
      for (int md = 1; md < NumMods; md++) begin
        foreach (ops[o]) begin
          table_case(StAbsent, table_mod_e'(md), ports[i], ops[o], 1'b0);
          table_case(StUniqueOther, table_mod_e'(md), ports[i], ops[o], 1'b0);
          table_case(StSharedMineOther, table_mod_e'(md), ports[i], ops[o], 1'b1);
          table_case(StEmptyPoisoned, table_mod_e'(md), ports[i], ops[o], 1'b1);
          cases += 4;
        end
      end
    end
    $display("[%0d] table: %0d cases, %0d active, %0d parked, %0d victims", cycle, cases,
             allocs_active, allocs_park, victims);
    drain();
    if (count_by_class[ErrProtocol] == 0 || count_by_class[ErrOwnership] == 0 || victims == 0 ||
        allocs_park == 0 || lock_refusals == 0) begin
      fail("the table did not reach every outcome");
    end
    $display("[%0d] table: %0d lock refusals", cycle, lock_refusals);
    if (lock_pulses != lock_refusals) begin
      fail($sformatf("%0d lock_refused pulses for %0d refusals", lock_pulses, lock_refusals));
    end
  endtask

  // --------------------------------------------------------------------------
  // Operations on one set and one line

  task automatic test_interlock();
    sf_set_t    set;
    line_addr_t line;
    longint     first;
    int         picks_before;

    // Different lines of one set from every port at once
    set = sf_set_t'(17);
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NumPorts; p++) begin
        req_op_e op;
        op = (p < NumCores) ? ReqReadShared : ReqReadOnce;
        send(p, op, line_of(32'h500 + round * NumPorts + p, set), p);
      end
    end
    picks_before = picks;
    first = cycle;
    wait_quiet();
    $display("[%0d] interlock: %0d operations on one set took %0d cycles", cycle,
             picks - picks_before, cycle - first);
    if (cycle - first < (picks - picks_before) * (StageDelayD + 2)) begin
      fail("operations of one set overlapped in R to D");
    end

    // One line from every port: the first goes active, the rest wait behind it in pick order
    life_min = 40;
    life_max = 60;
    line     = line_of(32'h600, sf_set_t'(18));
    for (int p = 0; p < NumPorts; p++) begin
      send(p, (p < NumCores) ? ReqReadShared : ReqReadOnce, line, 3);
      send(p, (p < NumCores) ? ReqReadUnique : ReqWriteUnique, line, 3);
    end
    wait_quiet();
    if (allocs_wait < 2 * NumPorts - 1) fail("requests to one busy line did not wait");
    life_min = 2;
    life_max = 12;
    drain();

    // Two sets interleaved keep one operation per cycle when the banks differ
    picks_before = picks;
    first = cycle;
    for (int i = 0; i < 40; i++) begin
      send(0, ReqReadShared, line_of(32'h700 + i, sf_set_t'(40 + 2 * i)), 1);
      send(1, ReqReadShared, line_of(32'h700 + i, sf_set_t'(41 + 2 * i)), 1);
    end
    wait_quiet();
    $display("[%0d] interlock: %0d operations on distinct sets took %0d cycles", cycle,
             picks - picks_before, cycle - first);
    drain();
  endtask

  // A carried hit whose tracker retires while the request is in R, E, C or D
  task automatic test_retire_stages();
    int coverage[4][2];
    int tag;
    tag      = 32'h800;
    life_min = 5000;
    life_max = 5000;
    for (int stage = 0; stage < 4; stage++) begin
      for (int with_waiter = 0; with_waiter < 2; with_waiter++) begin
        for (int repeat_case = 0; repeat_case < 3; repeat_case++) begin
          line_addr_t line;
          int         owner;
          int         waiter;
          int         late;
          longint     at;
          line = line_of(tag++, sf_set_t'(100 + stage * 8 + with_waiter * 4 + repeat_case));

          // Make the line busy, optionally with a waiter behind it
          send(0, ReqReadShared, line, 1);
          await_pick(0, owner, at);
          wait_quiet();
          trk_retire_at[owner] = -1;
          waiter = -1;
          if (with_waiter != 0) begin
            send(1, ReqReadShared, line, 1);
            await_pick(1, waiter, at);
            wait_quiet();
            if (last_alloc[waiter].kind != AllocWait) fail("second request did not wait");
          end

          // Retire the owner while the third request is in the chosen stage
          send(2, ReqReadUnique, line, 1);
          await_pick(2, late, at);
          trk_retire_at[owner] = at + 1 + stage;
          wait_quiet();
          if (trk_read_cycle[late] == at + 1) begin
            coverage[stage][with_waiter]++;
          end
          if (with_waiter != 0) begin
            if (last_alloc[late].kind != AllocWait || last_alloc[late].line_trk != waiter) begin
              fail($sformatf("stage %0d: hit did not move to waiter %0d", stage, waiter));
            end
          end else if (last_alloc[late].kind != AllocActive) begin
            fail($sformatf("stage %0d: request with a dropped hit did not become active", stage));
          end
          life_min = 2;
          life_max = 4;
          drain();
          life_min = 5000;
          life_max = 5000;
        end
      end
    end
    life_min = 2;
    life_max = 12;
    for (int stage = 0; stage < 4; stage++) begin
      $display("[%0d] retire in stage %0d: %0d without waiter, %0d with waiter", cycle, stage,
               coverage[stage][0], coverage[stage][1]);
      if (coverage[stage][0] == 0 || coverage[stage][1] == 0) begin
        fail($sformatf("retirement in stage %0d not reached", stage));
      end
    end
  endtask

  // A handed-over waiter keeps its line's way out of victim choice
  task automatic test_handover_way();
    sf_set_t         set;
    sf_set_entries_t entries;
    line_addr_t      line;
    line_addr_t      others  [SfWays];
    int              fakes   [SfWays];
    int              wb;
    int              first;
    int              second;
    int              late;
    int              xway;
    longint          at;

    for (int variant = 0; variant < 2; variant++) begin
      set = sf_set_t'(300 + variant);
      line = line_of(32'h900, set);
      xway = 6;

      // Fifteen held lines and the line itself, Unique in core 0
      entries = '0;
      for (int w = 0; w < SfWays; w++) begin
        others[w] = line_of(32'ha00 + w, set);
        if (w == xway) entries[w] = table_entry(line, 1'b1, 4'b0001, 1'b0, 1);
        else entries[w] = table_entry(others[w], 1'b0, 4'b0010, 1'b0, 1);
      end
      preload_set(set, entries);
      for (int w = 0; w < SfWays; w++) begin
        fakes[w] = -1;
        if (w != xway && !(variant == 1 && w == 11)) begin
          fakes[w] = fake_active(others[w], 1'b1, sf_way_t'(w), -1);
        end
      end

      // The WriteBack removes the line, two readers wait behind it
      life_min = 5000;
      life_max = 5000;
      send(0, ReqWriteBack, line, 1);
      await_pick(0, wb, at);
      wait_quiet();
      send(1, ReqReadShared, line, 1);
      await_pick(1, first, at);
      send(2, ReqReadShared, line, 1);
      await_pick(2, second, at);
      wait_quiet();

      // The first reader allocates the freed way, then hands over to the second, held at A
      trk_retire_at[wb] = cycle;
      wait_quiet();
      if (last_alloc[first].kind != AllocActive || !last_alloc[first].way_valid) begin
        fail("first reader did not allocate");
      end
      wake_hold[second]    = 1'b1;
      trk_retire_at[first] = cycle;
      tick(3);
      if (!trk_cam[second] || !trk_way_valid[second] ||
          trk_way[second] != last_alloc[first].way) begin
        fail("the waiter did not inherit set and way");
      end

      // A miss in the set must not take the line's way
      send(3, ReqReadShared, line_of(32'hb00, set), 1);
      await_pick(3, late, at);
      await_alloc(late);
      if (variant == 0) begin
        if (last_alloc[late].kind != AllocPark) fail("miss in a fully held set did not park");
      end else if (last_alloc[late].kind != AllocActive || last_alloc[late].way != 11) begin
        fail($sformatf("miss took way %0d, expected the only unheld way 11", last_alloc[late].way));
      end
      $display("[%0d] handover: variant %0d, the miss got kind %0d way %0d", cycle, variant,
               last_alloc[late].kind, last_alloc[late].way);

      // Let the waiter in: it finds the line Unique in core 1 and forwards from it
      wake_hold[second] = 1'b0;
      wait_quiet();
      if (last_alloc[second].kind != AllocActive || last_alloc[second].flow != FlowRead) begin
        fail("handed-over waiter was not served");
      end
      for (int w = 0; w < SfWays; w++) if (fakes[w] >= 0) trk_retire_at[fakes[w]] = cycle;
      life_min = 2;
      life_max = 12;
      drain();
    end
  endtask

  // Victim choice around held ways, parking and the reserve
  task automatic test_victim();
    for (int iter = 0; iter < 60; iter++) begin
      sf_set_t         set;
      sf_set_entries_t entries;
      int              fakes   [$];
      int              late;
      int              freed;
      longint          at;
      int              mode;

      set  = sf_set_t'(500 + iter);
      mode = iter % 4;
      for (int w = 0; w < SfWays; w++) begin
        entries[w] = table_entry(line_of(32'hc00 + w, set), w % 3 == 0, core_mask_t'(1 << (w % 4)),
                                 w == 5, 2);
      end
      preload_set(set, entries);

      // Hold a random subset, every way, or none with the reserve blocked
      fakes.delete();
      freed = -1;
      for (int w = 0; w < SfWays; w++) begin
        if (mode == 1 || (mode == 0 && $urandom_range(3) != 0)) begin
          fakes.push_back(fake_active(line_of(32'hc00 + w, set), 1'b1, sf_way_t'(w), -1));
        end
      end
      if (mode == 0 && fakes.size() == SfWays) begin
        freed = SfWays - 1;
        trk_retire_at[fakes.pop_back()] = cycle;
        tick(4);
      end
      rsv_block = mode == 2;

      send(iter % NumCores, ReqReadUnique, line_of(32'hd00 + iter, set), 2);
      await_pick(iter % NumCores, late, at);
      wait_quiet();
      if (mode == 1 || mode == 2) begin
        if (last_alloc[late].kind != AllocPark) fail("miss did not park");
        // Free one way or the reserve, then wake the parked request
        rsv_block = 1'b0;
        if (mode == 1) begin
          freed = $urandom_range(SfWays - 1);
          trk_retire_at[fakes[freed]] = cycle;
        end else begin
          kick();
        end
        wait_quiet();
        if (last_alloc[late].kind != AllocActive || !last_alloc[late].victim) begin
          fail("parked request did not take a victim after the wake");
        end
        if (mode == 1 && last_alloc[late].way != freed) begin
          fail($sformatf("victim way %0d, expected the freed way %0d", last_alloc[late].way, freed
               ));
        end
      end else if (!last_alloc[late].victim) begin
        fail("miss in a full set took no victim");
      end

      // A request to the victim line waits behind the victim tracker
      if (mode == 3) begin
        send(3, ReqReadShared, line_of(32'hc00 + last_alloc[late].way, set), 2);
        wait_quiet();
      end
      foreach (fakes[i]) trk_retire_at[fakes[i]] = cycle;
      drain();
    end
    $display("[%0d] victim: %0d victims, %0d parks", cycle, victims, allocs_park);
  endtask

  // --------------------------------------------------------------------------
  // One operation per cycle across sets

  localparam int unsigned MeasureCycles = 20000;
  localparam real OpsPerCycleTarget = 0.80;

  task automatic stream(int ports, bit random_sets, bit evicts, int cycles, output real rate,
                        output int stalls);
    line_addr_t held          [NumCores][$];
    int         tag;
    int         next_set;
    longint     start;
    int         picks_before;
    int         stalls_before;
    tag           = 32'h1000;
    next_set      = 0;
    start         = cycle;
    picks_before  = picks;
    stalls_before = stall_cycles;
    for (int c = 0; c < cycles; c++) begin
      for (int p = 0; p < ports; p++) begin
        while (port_q[p].size() < 2) begin
          line_addr_t line;
          if (evicts && held[p].size() >= 16 && $urandom_range(1) == 1) begin
            send(p, ReqEvict, held[p].pop_front(), p);
          end else begin
            line = line_of(tag, sf_set_t'(random_sets ? $urandom_range(SfSets - 1) : next_set));
            tag++;
            next_set++;
            send(p, ReqReadShared, line, p);
            if (evicts) held[p].push_back(line);
          end
        end
      end
      tick();
    end
    rate   = real'(picks - picks_before) / real'(cycle - start);
    stalls = stall_cycles - stalls_before;
    for (int p = 0; p < ports; p++) port_q[p].delete();
  endtask

  task automatic test_throughput();
    real rate;
    int  stalls;
    life_min = 8;
    life_max = 24;

    stream(NumCores, 1'b1, 1'b1, MeasureCycles, rate, stalls);
    $display(
        "[%0d] throughput: four cores, random sets: %0.3f operations per cycle, %0d R stalls (target %0.2f)",
        cycle, rate, stalls, OpsPerCycleTarget);
    if (rate < OpsPerCycleTarget) fail($sformatf("%0.3f operations per cycle", rate));
    drain();

    // Reads from one port to consecutive sets never meet a write to their bank
    stream(1, 1'b0, 1'b0, MeasureCycles / 4, rate, stalls);
    $display(
        "[%0d] throughput: one core, reads to consecutive sets: %0.3f operations per cycle, %0d R stalls",
        cycle, rate, stalls);
    if (stalls != 0 || rate < 0.99)
      fail($sformatf("%0.3f operations per cycle from one port", rate));
    drain();

    // One port alone cannot steer around the bank of its own Evicts
    stream(1, 1'b1, 1'b1, MeasureCycles / 4, rate, stalls);
    $display(
        "[%0d] throughput: one core, reads and Evicts to random sets: %0.3f operations per cycle, %0d R stalls",
        cycle, rate, stalls);
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Requests a port may not send

  task automatic test_protocol();
    req_op_e     core_only      [5];
    int unsigned records_before;
    int          sent;
    core_only      = '{ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqEvict};
    records_before = count_by_class[ErrProtocol];
    sent           = 0;
    for (int p = PortDma; p <= PortDebug; p++) begin
      foreach (core_only[i]) begin
        send(p, core_only[i], line_of(32'he00 + sent, sf_set_t'(800 + sent)), p);
        sent++;
      end
      send(p, ReqReserved, line_of(32'he00 + sent, sf_set_t'(800 + sent)), p);
      sent++;
      send(p, ReqReadOnce, line_of(32'he80 + p, sf_set_t'(900 + p)), p);
      send(p, ReqWriteUnique, line_of(32'he90 + p, sf_set_t'(910 + p)), p, '1);
    end
    for (int p = 0; p < NumCores; p++) begin
      send(p, ReqReserved, line_of(32'he00 + sent, sf_set_t'(800 + sent)), p);
      sent++;
    end
    wait_quiet();
    drain();
    $display("[%0d] protocol: %0d error Comps with a protocol record", cycle,
             count_by_class[ErrProtocol] - records_before);
    expect_equal("protocol records", count_by_class[ErrProtocol] - records_before, sent);
  endtask

  // --------------------------------------------------------------------------
  // Correctable and uncorrectable filter errors

  task automatic ecc_case(sf_set_t set, sf_way_mask_t ce_ways, sf_way_mask_t ue_ways, int port,
                          req_op_e op, line_addr_t line);
    sf_set_entries_t entries;
    for (int w = 0; w < SfWays; w++) begin
      entries[w] = (w % 2 == 0) ? table_entry(line_of(32'hf00 + w, set), 1'b1, 4'b0100, 1'b0, 3) :
          sf_entry_t'(0);
    end
    preload_set(set, entries);
    for (int w = 0; w < SfWays; w++) begin
      if (ce_ways[w]) inject(set, w, 1);
      if (ue_ways[w]) inject(set, w, 2);
    end
    send(port, op, line, 7);
    wait_quiet();
    wait_recovery();
  endtask

  task automatic test_ecc();
    int unsigned ce_before;
    int unsigned ue_before;
    int unsigned wb_before;
    sf_set_t     scrub_next;
    ce_before = count_by_class[ErrCorrectable];
    ue_before = count_by_class[ErrSfUncorrectable];
    wb_before = writebacks_ce;

    ecc_case(sf_set_t'(1000), 16'h0010, 16'h0000, 2, ReqReadShared, line_of(32'h1, 1000));
    ecc_case(sf_set_t'(1001), 16'h0204, 16'h0000, 1, ReqReadShared, line_of(32'hf02, 1001));
    ecc_case(sf_set_t'(1002), 16'h0000, 16'h0040, 2, ReqReadShared, line_of(32'hf06, 1002));
    ecc_case(sf_set_t'(1003), 16'h0002, 16'h0000, PortDma, ReqReadShared, line_of(32'h3, 1003));
    ecc_case(sf_set_t'(1004), 16'h0080, 16'h0010, 0, ReqReadUnique, line_of(32'hf04, 1004));
    ecc_case(sf_set_t'(1005), 16'h1000, 16'h0000, PortDebug, ReqReadOnce, line_of(32'h5, 1005));
    ecc_case(sf_set_t'(1006), 16'h0000, 16'h0008, 3, ReqReadOnce, line_of(32'h6, 1006));
    drain();

    // Read each set again: the corrected ways read clean, and the recovery's clear has removed
    // every uncorrectable way
    for (int s = 1000; s <= 1006; s++) send(0, ReqReadOnce, line_of(32'h77, sf_set_t'(s)), 7);
    wait_quiet();
    drain();
    $display("[%0d] ecc: %0d correctable and %0d uncorrectable records, %0d write-backs", cycle,
             count_by_class[ErrCorrectable] - ce_before,
             count_by_class[ErrSfUncorrectable] - ue_before, writebacks_ce - wb_before);
    // Set 1004 reports its uncorrectable way and counts the corrected one without a report
    expect_equal("correctable records", count_by_class[ErrCorrectable] - ce_before, 4);
    expect_equal("uncorrectable records", count_by_class[ErrSfUncorrectable] - ue_before, 3);
    expect_equal("recoveries", rcv_starts, 3);
    expect_equal("correction write-backs", writebacks_ce - wb_before, 5);

    // Let the scrubber find correctable errors in the sets it visits next
    ce_before      = count_by_class[ErrCorrectable];
    scrub_interval = ScrubIntervalW'(4);
    tick(2);
    scrub_next = scrub_set;
    for (int k = 2; k < 6; k++) begin
      sf_set_t set;
      set = scrub_next + sf_set_t'(k);
      if (!set_in_flight(set)) inject(set, $urandom_range(SfWays - 1), 1);
    end
    tick(100);
    scrub_interval = '0;
    wait_quiet();
    $display("[%0d] ecc: the scrubber corrected %0d sets", cycle,
             count_by_class[ErrCorrectable] - ce_before);
    expect_equal("scrub records", count_by_class[ErrCorrectable] - ce_before, 4);
  endtask

  // The set's error and the operation's own error of one cycle reach both report ports
  task automatic test_error_pair();
    int unsigned pairs_before;
    int unsigned ue_before;
    int unsigned ce_before;
    int unsigned protocol_before;
    int unsigned ownership_before;
    line_addr_t  line;
    pairs_before     = pair_cycles;
    ue_before        = count_by_class[ErrSfUncorrectable];
    ce_before        = count_by_class[ErrCorrectable];
    protocol_before  = count_by_class[ErrProtocol];
    ownership_before = count_by_class[ErrOwnership];

    // A WriteBack that the DMA port may not send meets an uncorrectable way
    ecc_case(sf_set_t'(1010), 16'h0000, 16'h0010, PortDma, ReqWriteBack, line_of(32'h11, 1010));
    drain();

    // A key ID mismatch in an encrypted region meets a corrected way
    line = line_of(32'hf02, 1011);
    region_mode[line_region(line)] = ModeEncrypt;
    ecc_case(sf_set_t'(1011), 16'h0100, 16'h0000, 1, ReqReadShared, line);
    drain();
    region_mode[line_region(line)] = ModePlain;

    $display("[%0d] error pair: %0d cycles with both reports", cycle, pair_cycles - pairs_before);
    expect_equal("cycles with both reports", pair_cycles - pairs_before, 2);
    expect_equal("uncorrectable records", count_by_class[ErrSfUncorrectable] - ue_before, 1);
    expect_equal("protocol records", count_by_class[ErrProtocol] - protocol_before, 1);
    expect_equal("correctable records", count_by_class[ErrCorrectable] - ce_before, 1);
    expect_equal("ownership records", count_by_class[ErrOwnership] - ownership_before, 1);
  endtask

  // Requests of a fenced core are refused and never add it to an entry
  task automatic test_fenced();
    sf_set_entries_t entries;
    line_addr_t      unique_line;
    line_addr_t      shared_line;
    line_addr_t      absent;
    flow_e           flow;
    bit              way_valid;
    int unsigned     records_before;
    req_op_e         ops            [7];
    line_addr_t      lines          [7];
    flow_e           expected       [7];

    unique_line = line_of(32'h3100, sf_set_t'(310));
    shared_line = line_of(32'h3110, sf_set_t'(311));
    absent      = line_of(32'h3120, sf_set_t'(312));
    entries     = '0;
    entries[3]  = table_entry(unique_line, 1'b1, 4'b0100, 1'b0, 3);
    preload_set(sf_set_t'(310), entries);
    entries    = '0;
    entries[9] = table_entry(shared_line, 1'b0, 4'b0101, 1'b0, 3);
    preload_set(sf_set_t'(311), entries);
    records_before = reports_seen;

    fenced[1] = 1'b1;
    tick(2);
    ops = '{
        ReqReadShared,
        ReqReadUnique,
        ReqReadOnce,
        ReqCleanUnique,
        ReqWriteUnique,
        ReqWriteBack,
        ReqEvict
    };
    lines = '{absent, unique_line, shared_line, shared_line, absent, absent, shared_line};
    expected = '{
        FlowPoisonData,
        FlowPoisonData,
        FlowPoisonData,
        FlowErrorComp,
        FlowErrorComp,
        FlowFlushWriteBack,
        FlowEvict
    };
    foreach (ops[i]) begin
      request_flow(1, ops[i], lines[i], flow, way_valid);
      if (flow != expected[i] || (way_valid && lines[i] == absent)) begin
        fail($sformatf(
             "fenced core: op %0d got flow %0d way %0b, expected flow %0d",
             ops[i],
             flow,
             way_valid,
             expected[i]
             ));
      end
    end
    if (find_way(absent) >= 0) fail("a fenced core's read added an entry");
    if (model[310][3].presence != 4'b0100 || model[311][9].presence != 4'b0101) begin
      fail("a fenced core's request changed an entry");
    end
    expect_equal("records for a fenced core", reports_seen - records_before, 0);

    // Other cores are served as usual
    request_flow(0, ReqReadShared, absent, flow, way_valid);
    if (flow != FlowRead || !way_valid) fail("a core beside the fenced one was not served");

    // In recovery a fenced core's WriteBack is served in flush mode without its data
    ecc_case(sf_set_t'(313), 16'h0000, 16'h0020, 1, ReqWriteBack, line_of(32'h3130, 313));
    drain();
    expect_equal("fenced flush-mode WriteBacks", fenced_flushes, 1);
    fenced = '0;
    $display("[%0d] fenced: every request of the fenced core refused", cycle);
  endtask

  // Entries that list a fenced core: written without it, poisoned when it was the Unique holder
  task automatic test_fence_entries();
    sf_set_entries_t entries;
    line_addr_t      unique_line;
    line_addr_t      shared_line;
    line_addr_t      lone_line;
    line_addr_t      refused_line;
    line_addr_t      victim_line;
    int              vt;
    int              way;
    flow_e           flow;
    bit              way_valid;

    unique_line  = line_of(32'h3200, sf_set_t'(320));
    shared_line  = line_of(32'h3210, sf_set_t'(321));
    lone_line    = line_of(32'h3220, sf_set_t'(322));
    refused_line = line_of(32'h3230, sf_set_t'(323));
    victim_line  = line_of(32'h3240, sf_set_t'(324));
    entries      = '0;
    entries[2]   = table_entry(unique_line, 1'b1, 4'b0100, 1'b0, 3);
    preload_set(sf_set_t'(320), entries);
    entries    = '0;
    entries[4] = table_entry(shared_line, 1'b0, 4'b0101, 1'b0, 3);
    preload_set(sf_set_t'(321), entries);
    entries    = '0;
    entries[6] = table_entry(lone_line, 1'b0, 4'b0100, 1'b0, 3);
    preload_set(sf_set_t'(322), entries);
    entries    = '0;
    entries[8] = table_entry(refused_line, 1'b0, 4'b0110, 1'b0, 3);
    preload_set(sf_set_t'(323), entries);
    fenced[2] = 1'b1;
    tick(2);

    // A fenced Unique holder may have held dirty data, so a read from memory gets poison
    $display("[%0d] fence entries: read of a line whose Unique holder is fenced", cycle);
    request_flow(1, ReqReadShared, unique_line, flow, way_valid);
    if (flow != FlowPoisonData)
      fail($sformatf("read of the fenced holder's line got flow %0d", flow));
    way = find_way(unique_line);
    if (way < 0 || !model[320][way].poison || model[320][way].presence != '0) begin
      fail("the fenced holder's entry was not left poisoned without cores");
    end

    // A Shared entry only loses the fenced core, which gets no snoop
    $display("[%0d] fence entries: ReadUnique of a line shared with a fenced core", cycle);
    request_flow(1, ReqReadUnique, shared_line, flow, way_valid);
    if (flow != FlowRead) fail($sformatf("ReadUnique of the shared line got flow %0d", flow));
    way = find_way(shared_line);
    if (way < 0 || model[321][way].presence != 4'b0010 || !model[321][way].is_unique ||
        model[321][way].poison) begin
      fail("the shared line is not Unique {1} after the ReadUnique");
    end

    // An entry left with nothing is removed by a request that writes no entry of its own
    $display("[%0d] fence entries: ReadOnce of a line listed only by a fenced core", cycle);
    request_flow(3, ReqReadOnce, lone_line, flow, way_valid);
    if (flow != FlowReadOnce) fail($sformatf("ReadOnce of the lone line got flow %0d", flow));
    if (find_way(lone_line) >= 0) fail("an entry listing only a fenced core was kept");

    // A refused request leaves the entry as it is
    $display("[%0d] fence entries: a refused request leaves the entry", cycle);
    keyid_locked[3] = 1'b1;
    tick(2);
    request_flow(0, ReqReadShared, refused_line, flow, way_valid);
    keyid_locked[3] = 1'b0;
    tick(2);
    if (flow != FlowPoisonData) fail($sformatf("request with a locked key ID got flow %0d", flow));
    way = find_way(refused_line);
    if (way < 0 || model[323][way].presence != 4'b0110) fail("a refused request changed the entry");

    // A victim whose Unique holder is fenced sends no snoop and keeps its line poisoned
    $display("[%0d] fence entries: victim of a line whose Unique holder is fenced", cycle);
    victimize(sf_set_t'(324), victim_line, table_entry(victim_line, 1'b1, 4'b0100, 1'b0, 3), vt);
    if (vt < 0) fail("no victim for the fenced holder's line");
    drain();
    if (!poison_table.exists(
            victim_line
        ) || !poison_table[victim_line].poison || poison_table[victim_line].presence != '0) begin
      fail("the fenced holder's victim line is not in the table with its mark alone");
    end
    request_flow(0, ReqReadShared, victim_line, flow, way_valid);
    if (flow != FlowPoisonData) fail($sformatf("read of the victim line got flow %0d", flow));
    fenced = '0;
    $display("[%0d] fence entries: every entry written without the fenced core", cycle);
  endtask

  // Wait until a tracker's operation is in stage D, so that what changes now is seen by D and not C
  task automatic await_stage_d(int trk);
    int waited;
    waited = 0;
    forever begin
      foreach (flight[i]) begin
        if (flight[i].trk == trk && flight[i].src inside {OpPort, OpWake} &&
            flight[i].read_cycle >= 0 && flight[i].read_cycle + StageDelayD == cycle) begin
          return;
        end
      end
      tick();
      if (++waited > 2000) begin
        fail($sformatf("tracker %0d never reached stage D", trk));
        return;
      end
    end
  endtask

  // Fences that take effect in the cycle of the decision, one cycle after C read the entry
  task automatic test_fence_order();
    sf_set_entries_t entries;
    line_addr_t      absent;
    line_addr_t      shared_line;
    line_addr_t      evicted_line;
    int              t;
    int              way;
    longint          at;

    absent       = line_of(32'h3300, sf_set_t'(330));
    shared_line  = line_of(32'h3310, sf_set_t'(331));
    evicted_line = line_of(32'h3320, sf_set_t'(332));
    entries      = '0;
    entries[1]   = table_entry(shared_line, 1'b0, 4'b0101, 1'b0, 3);
    preload_set(sf_set_t'(331), entries);
    entries    = '0;
    entries[3] = table_entry(evicted_line, 1'b0, 4'b1001, 1'b0, 3);
    preload_set(sf_set_t'(332), entries);
    tick(2);

    // The requester's own fence, read in D, refuses a request that C decided unfenced
    $display("[%0d] fence order: core 1 fenced in the cycle of its ReadShared's decision", cycle);
    send(1, ReqReadShared, absent, 3);
    await_pick(1, t, at);
    await_stage_d(t);
    fenced[1] = 1'b1;
    wait_quiet();
    if (last_alloc[t].flow != FlowPoisonData) begin
      fail($sformatf("request decided as its core was fenced got flow %0d", last_alloc[t].flow));
    end
    if (find_way(absent) >= 0) fail("a request decided as its core was fenced added an entry");
    drain();
    expect_equal("requests fenced at the decision", late_fences, 1);

    // A listed core fenced in the cycle of the decision is left out of the written entry
    $display("[%0d] fence order: core 2 fenced as a ReadShared adds core 3 to its entry", cycle);
    send(3, ReqReadShared, shared_line, 3);
    await_pick(3, t, at);
    await_stage_d(t);
    fenced[2] = 1'b1;
    wait_quiet();
    drain();
    way = find_way(shared_line);
    if (way < 0 || model[331][way].presence != 4'b1001) begin
      fail("the entry written in the cycle of the fence still lists the fenced core");
    end

    // An entry left with no core by that is removed
    $display("[%0d] fence order: core 3 fenced as core 0 evicts their shared line", cycle);
    send(0, ReqEvict, evicted_line, 3);
    await_pick(0, t, at);
    await_stage_d(t);
    fenced[3] = 1'b1;
    wait_quiet();
    drain();
    if (find_way(evicted_line) >= 0) fail("an entry left with only a fenced core was kept");
    fenced = '0;
    $display("[%0d] fence order: fences read in D", cycle);
  endtask

  // Victims that time out in an initializing region fence their silent cores, and a line that
  // finds the table of poisoned lines full fences the cores it would have listed
  task automatic test_fence_victims();
    region_t    region;
    line_addr_t init_line;
    line_addr_t plain_line;
    line_addr_t full_line;
    line_addr_t line;
    int         vt;

    region     = region_t'(9);
    init_line  = region_line(region, 1, sf_set_t'(340));
    plain_line = line_of(32'h3410, sf_set_t'(341));
    full_line  = line_of(32'h3420, sf_set_t'(342));

    // A victim of an initializing region: the silent cores are fenced and nothing is entered
    $display("[%0d] fence victims: victim of an initializing region times out", cycle);
    region_locked[region] = 1'b1;
    region_init[region]   = 1'b1;
    tick(2);
    victimize(sf_set_t'(340), init_line, table_entry(init_line, 1'b0, 4'b1010, 1'b0, 3), vt);
    if (vt < 0) fail("no victim in the initializing region");
    else time_out_victim(vt, 4'b1010, 1'b0);
    drain();
    if (fenced != 4'b1010) fail($sformatf("fenced %b, expected 1010", fenced));
    if (poison_table.exists(init_line)) fail("the initializing region's victim entered the table");
    region_init[region]   = 1'b0;
    region_locked[region] = 1'b0;
    fenced                = '0;
    tick(2);

    // The same timeout outside an initialization fences nobody and enters the line
    $display("[%0d] fence victims: victim of an active region times out", cycle);
    victimize(sf_set_t'(341), plain_line, table_entry(plain_line, 1'b0, 4'b1010, 1'b0, 3), vt);
    if (vt < 0) fail("no victim in the active region");
    else time_out_victim(vt, 4'b0010, 1'b0);
    drain();
    if (fenced != '0) fail($sformatf("fenced %b outside an initialization", fenced));
    if (!poison_table.exists(plain_line) || poison_table[plain_line].presence != 4'b0010) begin
      fail("the active region's victim is not in the table with its silent core");
    end

    // Fill the table, then a timed-out victim that cannot enter fences its silent core
    $display("[%0d] fence victims: victim times out with the table full", cycle);
    for (int i = 0; poison_table.size() < nhn_pipe_pkg::PoisonEntries; i++) begin
      poison_victim(sf_set_t'(900 + i), i % NumCores, line);
    end
    victimize(sf_set_t'(342), full_line, table_entry(full_line, 1'b1, 4'b0100, 1'b0, 3), vt);
    if (vt < 0) fail("no victim with the table full");
    else time_out_victim(vt, 4'b0100, 1'b1);
    drain();
    if (fenced != 4'b0100) fail($sformatf("fenced %b with the table full, expected 0100", fenced));
    if (poison_table.exists(full_line)) fail("a line entered the full table");
    expect_equal("initialization fences", init_fences, 1);
    expect_equal("full table fences", overflow_fences, 1);
    expect_equal("table overflows", table_overflows, 1);
    fenced = '0;
    $display("[%0d] fence victims: silent cores fenced", cycle);
  endtask

  // --------------------------------------------------------------------------
  // Filter repair after a snoop timeout

  task automatic test_repair();
    for (int i = 0; i < 24; i++) begin
      line_addr_t   line;
      int           t;
      longint       at;
      repair_info_t info;
      core_mask_t   cores;
      line     = line_of(32'h1100 + i, sf_set_t'(1100 + i));
      life_min = 5000;
      life_max = 5000;
      send(i % NumCores, (i % 3 == 0) ? ReqReadUnique : ReqReadShared, line, 4);
      await_pick(i % NumCores, t, at);
      wait_quiet();
      trk_retire_at[t] = -1;

      // Rewrite the entry as poisoned with the holders before the snoop
      case (i % 4)
        0: cores = '0;
        1: cores = core_mask_t'(1 << ((i + 1) % NumCores));
        default: cores = core_mask_t'($urandom_range(15));
      endcase
      info           = '0;
      info.way       = trk_way[t];
      info.presence  = cores;
      info.is_unique = (i % 4 == 1);
      info.owner     = keyid_t'(4);
      repair_q.push_back('{t, info, 1'b0});
      trk_repairing[t] = 1'b1;

      // A later request finds the poisoned entry
      send((i + 2) % NumPorts, (i % 2 == 0) ? ReqReadShared : ReqReadOnce, line, 4);
      life_min = 2;
      life_max = 12;
      wait_quiet();
      drain();
    end
    expect_equal("repairs", repairs_done, 24);
  endtask

  // --------------------------------------------------------------------------
  // Removal of a poisoned requester from its line's entry

  task automatic removal_case(line_addr_t line, sf_entry_t found_entry, int core,
                              sf_entry_t left_entry);
    sf_set_entries_t entries;
    sf_set_t         set;
    int              t;
    set        = line_set(line);
    entries    = '0;
    entries[3] = table_entry(line_of(32'h0333, set), 1'b0, 4'b1111, 1'b0, 2);
    entries[9] = found_entry;
    preload_set(set, entries);
    t = fake_active(line, 1'b1, 4'd9, -1);
    if (t < 0) fail("no tracker for a removal");
    trk_req[t].port = port_idx_t'(core);
    repair_q.push_back('{t, '{remove: 1'b1, core: core_idx_t'(core), default: '0}, 1'b0});
    trk_repairing[t] = 1'b1;
    wait_quiet();
    if (!same_entry(model[set][9], left_entry)) begin
      fail($sformatf(
           "removal of core %0d: entry %s, expected %s",
           core,
           entry_text(
               model[set][9]
           ),
           entry_text(
               left_entry
           )
           ));
    end
    if (!same_entry(model[set][3], entries[3])) fail("removal changed another way");
    drain();
  endtask

  task automatic test_removal();
    line_addr_t line;
    sf_entry_t  found_entry;
    sf_entry_t  left_entry;

    $display("[%0d] removal: one of two sharers leaves", cycle);
    line = line_of(32'h0401, sf_set_t'(401));
    found_entry = table_entry(line, 1'b0, 4'b0101, 1'b0, 3);
    left_entry = table_entry(line, 1'b0, 4'b0001, 1'b0, 3);
    removal_case(line, found_entry, 2, left_entry);

    $display("[%0d] removal: the only holder leaves, the entry is freed", cycle);
    line = line_of(32'h0402, sf_set_t'(402));
    removal_case(line, table_entry(line, 1'b1, 4'b1000, 1'b0, 4), 3, '0);

    $display("[%0d] removal: the only holder of a poisoned entry leaves, the entry stays", cycle);
    line = line_of(32'h0403, sf_set_t'(403));
    removal_case(line, table_entry(line, 1'b1, 4'b0010, 1'b1, 5), 1, table_entry(
                 line, 1'b0, 4'b0000, 1'b1, 5));

    $display("[%0d] removal: a poisoned shared entry keeps its other holder", cycle);
    line = line_of(32'h0404, sf_set_t'(404));
    removal_case(line, table_entry(line, 1'b0, 4'b0011, 1'b1, 6), 0, table_entry(
                 line, 1'b0, 4'b0010, 1'b1, 6));

    $display("[%0d] removal: a core that is not listed changes nothing", cycle);
    line = line_of(32'h0405, sf_set_t'(405));
    removal_case(line, table_entry(line, 1'b0, 4'b0110, 1'b0, 7), 0, table_entry(
                 line, 1'b0, 4'b0110, 1'b0, 7));

    $display("[%0d] removal: the line has no entry, nothing is written", cycle);
    line = line_of(32'h0406, sf_set_t'(406));
    removal_case(line, '0, 1, '0);

    $display("[%0d] removal: a later read of the freed line misses", cycle);
    line = line_of(32'h0402, sf_set_t'(402));
    send(0, ReqReadShared, line, 4);
    wait_quiet();
    drain();
    expect_equal("removals", removals_done, 6);
  endtask

  // --------------------------------------------------------------------------
  // Region purge

  // Cycles from a purge request to its pick while every port streams, from the
  // purge's own wait limit plus a held set and a bank stall
  localparam int unsigned PurgeWaitBound = 12;

  function automatic line_addr_t region_line(region_t region, int low, sf_set_t set);
    return {region, (SfTagW - RegionW)'(low), set};
  endfunction

  task automatic purge_all_sets(region_t region);
    for (int s = 0; s < SfSets; s++) purge_q.push_back('{set: sf_set_t'(s), region: region});
  endtask

  task automatic check_region_gone(region_t region);
    for (int s = 0; s < SfSets; s++) begin
      if (region_ways(sf_set_t'(s), region) != '0) begin
        fail($sformatf(
             "set %0d still holds lines of region %0d (ways %h)",
             s,
             region,
             region_ways(
                 sf_set_t'(s), region
             )
             ));
      end
    end
  endtask

  task automatic test_purge();
    region_t     region;
    region_t     other;
    line_addr_t  pool          [$];
    line_addr_t  filled        [$];
    int          fakes         [$];
    int unsigned purged_before;
    int unsigned more_before;
    longint      start;
    longint      block_until;
    int          removed;

    region = region_t'(5);
    other  = region_t'(9);

    // Fill a spread of sets with lines of the region, of another region and free ways
    for (int i = 0; i < 96; i++) begin
      sf_set_t         set;
      sf_set_entries_t entries;
      set     = sf_set_t'((i * 37 + 3) % SfSets);
      entries = '0;
      for (int w = 0; w < SfWays; w++) begin
        int         kind;
        bit         is_unique;
        core_mask_t cores;
        line_addr_t line;
        kind = $urandom_range(3);
        if (kind == 0) continue;
        line = region_line(kind == 1 ? other : region, i * SfWays + w, set);
        is_unique = $urandom_range(1);
        cores = is_unique ? core_mask_t'(1 << $urandom_range(NumCores - 1)) :
            core_mask_t'($urandom_range(15));
        entries[w] = table_entry(line, is_unique, cores, $urandom_range(7) == 0, $urandom_range(3));
        pool.push_back(line);
        if (kind != 1) filled.push_back(line);
        if (kind != 1 && fakes.size() < 16 && $urandom_range(9) == 0) begin
          fakes.push_back(fake_active(line, 1'b1, sf_way_t'(w), cycle + $urandom_range(3000, 300)));
        end
      end
      preload_set(set, entries);
      if ($urandom_range(3) == 0) inject(set, $urandom_range(SfWays - 1), 1);
    end
    $display("[%0d] purge: %0d lines filled, %0d of region %0d, %0d held by trackers", cycle,
             pool.size(), filled.size(), region, fakes.size());

    // Purge every set while every port sends requests to the filled lines. The region is
    // initializing, so the pipeline refuses new entries in it.
    region_locked[region] = 1'b1;
    tick(2);
    purge_all_sets(region);
    start       = cycle;
    block_until = 0;
    while (purge_q.size() != 0 || purge_sent.size() != 0) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_q[p].size() < 2 && $urandom_range(3) == 0) begin
          req_op_e op;
          op = req_op_e'($urandom_range(ReqEvict));
          if (p >= NumCores && $urandom_range(3) != 0)
            op = $urandom_range(1) ? ReqReadOnce : ReqWriteUnique;
          send(p, op, pool[$urandom_range(pool.size()-1)], $urandom_range(3), $urandom_range(1
               ) ? '1 : byte_mask_t'({$urandom, $urandom}));
        end
      end
      if (rsv_block && cycle >= block_until) rsv_block = 1'b0;
      if (!rsv_block && $urandom_range(199) == 0) begin
        rsv_block   = 1'b1;
        block_until = cycle + $urandom_range(60, 10);
      end
      purge_hold = $urandom_range(7) == 0;
      if (cycle % 4000 == 0) begin
        $display("[%0d] purge: %0d purges done, %0d again, %0d lines purged, %0d sets left", cycle,
                 purges_done, purges_more, purged_lines, purge_q.size());
      end
      if (cycle - start > 100000) begin
        dump_state();
        fail("the purge did not finish");
      end
      tick();
    end
    purge_hold = 1'b0;
    rsv_block  = 1'b0;
    wait_quiet();
    drain();
    $display(
        "[%0d] purge: region %0d in %0d cycles, %0d purges, %0d again (%0d held ways, %0d without reserve), %0d lines purged",
        cycle, region, cycle - start, purges_done, purges_more, purge_busy_seen, purge_no_reserve,
        purged_lines);

    // Every line of the region is gone, each purged one handed to a victim with all its holders
    check_region_gone(region);
    removed = 0;
    foreach (filled[i]) begin
      if (!purged_holders.exists(filled[i])) removed++;
    end
    $display("[%0d] purge: %0d region lines went to victims, %0d were removed by requests first",
             cycle, filled.size() - removed, removed);
    if (purged_lines == 0 || purge_busy_seen == 0 || purge_no_reserve == 0) begin
      fail("the purge missed a case: lines purged, held ways, no reserve");
    end
    foreach (purged_holders[line]) begin
      if (line_region(line) != region) fail($sformatf("line %h purged outside the region", line));
    end

    // A second pass reads every set through the pipeline and finds nothing
    purged_before = purged_lines;
    more_before   = purges_more;
    purge_all_sets(region);
    wait_quiet();
    expect_equal("lines purged by a second pass", purged_lines - purged_before, 0);
    expect_equal("sets sent again by a second pass", purges_more - more_before, 0);
    region_locked[region] = 1'b0;

    // Purges keep a slot while every port streams requests
    life_min              = 8;
    life_max              = 24;
    purge_wait_max        = 0;
    purged_before         = purges_done;
    start                 = cycle;
    purge_all_sets(other);
    while (purge_q.size() != 0 || purge_sent.size() != 0) begin
      for (int p = 0; p < NumPorts; p++) begin
        while (port_q[p].size() < 2) begin
          send(p, p < NumCores ? ReqReadShared : ReqReadOnce, line_of(
               $urandom_range(32'hffff, 32'h1000), sf_set_t'($urandom_range(SfSets - 1))), p);
        end
      end
      if (cycle - start > 100000) fail("the purge under streaming did not finish");
      tick();
    end
    for (int p = 0; p < NumPorts; p++) port_q[p].delete();
    $display(
        "[%0d] purge: region %0d under streaming ports, %0d purges in %0d cycles, longest wait %0d cycles (bound %0d)",
        cycle, other, purges_done - purged_before, cycle - start, purge_wait_max, PurgeWaitBound);
    if (purge_wait_max > PurgeWaitBound)
      fail($sformatf("a purge waited %0d cycles", purge_wait_max));
    life_min = 2;
    life_max = 12;
    drain();
    check_region_gone(other);
  endtask

  // Find the victim tracker of a line
  function automatic int victim_of(line_addr_t line);
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] == TrkActive && trk_victim[t] && trk_line[t] == line) return t;
    end
    return -1;
  endfunction

  // Make a region line the victim of a ReadUnique from core 0 and keep its tracker
  task automatic victimize(sf_set_t set, line_addr_t line, sf_entry_t entry, output int vt);
    sf_set_entries_t entries;
    int              fakes   [$];
    int              t;
    longint          at;
    for (int w = 0; w < SfWays; w++) begin
      entries[w] = table_entry(line_of(32'he00 + w, set), 1'b0, 4'b1000, 1'b0, 3);
    end
    entries[5] = entry;
    preload_set(set, entries);
    for (int w = 0; w < SfWays; w++) begin
      if (w != 5) fakes.push_back(fake_active(line_of(32'he00 + w, set), 1'b1, sf_way_t'(w), -1));
    end
    life_min = 5000;
    life_max = 5000;
    send(0, ReqReadUnique, line_of(32'hf00, set), 3);
    await_pick(0, t, at);
    wait_quiet();
    vt = victim_of(line);
    foreach (fakes[i]) trk_retire_at[fakes[i]] = cycle;
    life_min = 2;
    life_max = 12;
  endtask

  // Time out a victim's back-invalidation: the tracker enters the line in the table
  task automatic time_out_victim(int vt, core_mask_t silent, bit is_unique);
    repair_info_t info;
    info           = '0;
    info.presence  = silent;
    info.is_unique = is_unique;
    info.owner     = keyid_t'(3);
    repair_q.push_back('{vt, info, 1'b1});
    trk_repairing[vt] = 1'b1;
    wait_quiet();
  endtask

  task automatic purge_sets(sf_set_t sets[$], region_t region);
    longint start;
    start = cycle;
    foreach (sets[i]) purge_q.push_back('{set: sets[i], region: region});
    while (purge_q.size() != 0 || purge_sent.size() != 0) begin
      if (cycle - start > 20000) fail("the purge did not finish");
      tick();
    end
    wait_quiet();
  endtask

  // Lines of an initializing region in the table of poisoned lines
  task automatic test_purge_table();
    region_t         region;
    line_addr_t      listed;
    line_addr_t      second;
    line_addr_t      marked;
    line_addr_t      late;
    line_addr_t      quiet;
    int              vt;
    flow_e           flow;
    bit              way_valid;
    sf_set_t         sets      [$];
    sf_set_entries_t entries;

    region = region_t'(6);
    listed = region_line(region, 1, sf_set_t'(120));
    second = region_line(region, 5, sf_set_t'(120));
    marked = region_line(region, 2, sf_set_t'(121));
    late   = region_line(region, 3, sf_set_t'(122));
    quiet  = region_line(region, 4, sf_set_t'(123));

    // Before the initialization, a victim of the region times out with core 1 silent, and a
    // poisoned victim of the region leaves only its mark
    victimize(sf_set_t'(120), listed, table_entry(listed, 1'b1, 4'b0010, 1'b0, 3), vt);
    if (vt < 0) fail("no victim for the listed line");
    else time_out_victim(vt, 4'b0010, 1'b1);
    drain();
    victimize(sf_set_t'(120), second, table_entry(second, 1'b0, 4'b1100, 1'b0, 3), vt);
    if (vt < 0) fail("no victim for the second listed line");
    else time_out_victim(vt, 4'b1000, 1'b0);
    victimize(sf_set_t'(121), marked, table_entry(marked, 1'b0, 4'b0000, 1'b1, 3), vt);
    drain();
    if (!poison_table.exists(
            listed
        ) || poison_table[listed].presence != 4'b0010 || !poison_table[listed].poison) begin
      fail("the timed-out victim is not in the table with its silent core and mark");
    end
    if (!poison_table.exists(marked)) fail("the poisoned victim left no mark");

    // The purge back-invalidates the listed line from the table and clears both marks
    region_locked[region] = 1'b1;
    region_init[region]   = 1'b1;
    tick(2);
    sets = '{sf_set_t'(120), sf_set_t'(121)};
    purge_sets(sets, region);
    if (!purged_holders.exists(listed) || purged_holders[listed] != 4'b0010) begin
      fail("the purge did not back-invalidate the table line with its core");
    end
    if (!purged_holders.exists(second) || purged_holders[second] != 4'b1000) begin
      fail("the purge did not back-invalidate the second table line of the set");
    end
    if (poison_table.exists(listed) || poison_table.exists(second)) begin
      fail("a purged table line is still in the table");
    end
    if (poison_table.exists(marked)) fail("the purge left the mark of a region line");
    drain();

    // After the initialization a read of the region's lines is not poisoned
    region_init[region]   = 1'b0;
    region_locked[region] = 1'b0;
    tick(2);
    request_flow(1, ReqReadShared, marked, flow, way_valid);
    if (flow == FlowPoisonData) fail("a read after the initialization got poison");
    $display("[%0d] purge table: %0d table lines purged, %0d table repairs", cycle,
             purged_table_lines, table_repairs);
    expect_equal("table lines purged", purged_table_lines, 2);
  endtask

  // Purge victims that time out after the purge has passed their set
  task automatic test_purge_late_victim();
    region_t         region;
    line_addr_t      late;
    line_addr_t      quiet;
    int              late_trk;
    int              quiet_trk;
    int              visits;
    sf_set_entries_t entries;
    repair_info_t    info;
    longint          start;

    region = region_t'(6);
    late   = region_line(region, 3, sf_set_t'(122));
    quiet  = region_line(region, 4, sf_set_t'(123));
    region_locked[region] = 1'b1;
    region_init[region]   = 1'b1;
    entries    = '0;
    entries[5] = table_entry(late, 1'b0, 4'b0101, 1'b1, 3);
    preload_set(sf_set_t'(122), entries);
    entries    = '0;
    entries[7] = table_entry(quiet, 1'b1, 4'b1000, 1'b0, 3);
    preload_set(sf_set_t'(123), entries);
    tick(2);

    // Purge both sets and keep their victims in flight
    $display("[%0d] purge late victim: purge sets 122 and 123 of region %0d", cycle, region);
    life_min = 100000;
    life_max = 100000;
    purge_q.push_back('{set: sf_set_t'(122), region: region});
    purge_q.push_back('{set: sf_set_t'(123), region: region});
    start = cycle;
    do begin
      tick();
      late_trk  = victim_of(late);
      quiet_trk = victim_of(quiet);
      if (cycle - start > 2000) fail("the purge took no victims");
    end while ((late_trk < 0 || quiet_trk < 0) && cycle - start <= 2000);
    life_min = 2;
    life_max = 12;
    if (!purged_holders.exists(late) || purged_holders[late] != 4'b0101) begin
      fail("the purge did not back-invalidate the filter line");
    end

    // The purge keeps visiting both sets while their victims are in flight
    visits = purges_done;
    tick(500);
    $display("[%0d] purge late victim: %0d visits while the victims were in flight", cycle,
             purges_done - visits);
    if (purge_q.size() == 0 && purge_sent.size() == 0) begin
      fail("the purge ended while its victims were in flight");
    end
    if (purges_done - visits < 4) fail("the purge did not come back to the victims' sets");

    // Time both victims out, one with a silent core and one without
    info          = '0;
    info.presence = 4'b0100;
    info.owner    = keyid_t'(3);
    repair_q.push_back('{late_trk, info, 1'b1});
    trk_repairing[late_trk] = 1'b1;
    info.presence = '0;
    info.is_unique = 1'b0;
    repair_q.push_back('{quiet_trk, info, 1'b1});
    trk_repairing[quiet_trk] = 1'b1;

    // The silent core is fenced, so the line does not enter the table and the purge ends
    // without visiting it again
    purged_holders.delete(late);
    wait_quiet();
    if (fenced != 4'b0100) fail($sformatf("fenced %b after the timeout, expected 0100", fenced));
    if (purged_holders.exists(late)) fail("the purge back-invalidated the late victim again");
    if (poison_table.exists(late)) fail("the late victim's line entered the table");
    if (poison_table.exists(quiet)) fail("a victim with no silent core entered the table");
    drain();
    if (poison_table.size() != 0) fail("the table is not empty after the purge");
    region_init[region]   = 1'b0;
    region_locked[region] = 1'b0;
    tick(2);
    $display("[%0d] purge late victim: %0d table lines purged, %0d visits for trackers", cycle,
             purged_table_lines, purge_tracked_seen);
    expect_equal("table lines purged", purged_table_lines, 0);
    expect_equal("victim repairs that fenced", init_fences, 1);
    fenced = '0;
  endtask

  // --------------------------------------------------------------------------
  // Random traffic on a few hot sets

  task automatic test_random();
    int      cycles;
    int      hot_sets;
    int      tags;
    bit      with_ue;
    bit      with_locks;
    bit      with_marks;
    bit      with_checks;
    bit      with_fences;
    sf_set_t sets        [$];
    longint  block_until;
    longint  lock_until;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    if (!$value$plusargs("sets=%d", hot_sets)) hot_sets = 12;
    if (!$value$plusargs("tags=%d", tags)) tags = 40;
    with_ue    = $test$plusargs("ue");
    with_locks = $test$plusargs("locks");
    with_marks = $test$plusargs("marks");
    with_checks = $test$plusargs("checks");
    with_fences = $test$plusargs("fences");
    lock_until = 0;
    for (int i = 0; i < hot_sets; i++) sets.push_back(sf_set_t'($urandom_range(SfSets - 1)));
    life_min       = 2;
    life_max       = 40;
    scrub_interval = ScrubIntervalW'(25);
    block_until    = 0;

    for (int c = 0; c < cycles; c++) begin
      // New requests
      for (int p = 0; p < NumPorts; p++) begin
        if (port_q[p].size() < 3 && $urandom_range(3) == 0) begin
          req_op_e    op;
          line_addr_t line;
          byte_mask_t mask;
          int         pick;
          pick = $urandom_range(99);
          if (p >= NumCores && pick < 85) op = (pick % 2 == 0) ? ReqReadOnce : ReqWriteUnique;
          else if (pick < 2) op = ReqReserved;
          else if (pick < 35) op = ReqReadShared;
          else if (pick < 50) op = ReqReadUnique;
          else if (pick < 58) op = ReqCleanUnique;
          else if (pick < 68) op = ReqReadOnce;
          else if (pick < 76) op = ReqWriteUnique;
          else if (pick < 86) op = ReqWriteBack;
          else op = ReqEvict;
          line = line_of($urandom_range(tags - 1) * 32'h2001 % (1 << SfTagW),
                         sets[$urandom_range(hot_sets-1)]);
          mask = $urandom_range(1) ? '1 : byte_mask_t'({$urandom, $urandom});
          send(p, op, line, $urandom_range(3), mask, promised_total < 4 && $urandom_range(15) == 0);
        end
      end

      // Reserve, locks and region modes
      if (rsv_block && cycle >= block_until) rsv_block = 1'b0;
      if (!rsv_block && $urandom_range(99) == 0) begin
        rsv_block   = 1'b1;
        block_until = cycle + $urandom_range(40, 5);
      end
      if ($urandom_range(299) == 0) keyid_locked[$urandom_range(3)] ^= 1'b1;
      if ($urandom_range(299) == 0) region_locked[$urandom_range(NumRegions-1)] ^= 1'b1;
      if ($urandom_range(199) == 0) begin
        region_mode[line_region(line_of($urandom_range(tags-1)*32'h2001%(1<<SfTagW), 0))] =
            region_mode_e'($urandom_range(2));
      end

      // Repairs of trackers that hold their line's way
      if ($urandom_range(149) == 0) begin
        int t;
        t = $urandom_range(NumTrackers - 1);
        if (trk_state[t] == TrkActive && trk_way_valid[t] && !trk_victim[t] && !trk_repairing[t] &&
            trk_retire_at[t] > cycle + 2 &&
            (!model[trk_set[t]][trk_way[t]].valid ||
             model[trk_set[t]][trk_way[t]].tag == line_tag(
                trk_line[t]
            ))) begin
          repair_info_t info;
          info = '0;
          info.way = trk_way[t];
          info.is_unique = $urandom_range(1);
          info.presence = info.is_unique ? core_mask_t'(1 << $urandom_range(3)) :
              core_mask_t'($urandom_range(15));
          info.owner = keyid_t'($urandom_range(3));
          repair_q.push_back('{t, info, 1'b0});
          trk_repairing[t] = 1'b1;
        end
      end

      // Fence up to two cores, and time out victims with random silent cores
      if (with_fences && $countones(fenced) < 2 && $urandom_range(4999) == 0) begin
        fenced[$urandom_range(NumCores-1)] = 1'b1;
        $display("[%0d] random: cores %b fenced", cycle, fenced);
      end
      if (with_fences && $urandom_range(99) == 0) begin
        int t;
        t = $urandom_range(NumTrackers - 1);
        if (trk_state[t] == TrkActive && trk_victim[t] && !trk_repairing[t] &&
            trk_retire_at[t] > cycle + 2) begin
          repair_info_t info;
          info           = '0;
          info.presence  = core_mask_t'($urandom_range(15));
          info.is_unique = $countones(info.presence) == 1 && $urandom_range(1);
          info.owner     = keyid_t'($urandom_range(3));
          repair_q.push_back('{t, info, 1'b1});
          trk_repairing[t] = 1'b1;
        end
      end

      // Removals of a requester whose caching read ended in poison
      if ($urandom_range(149) == 0) begin
        int t;
        t = $urandom_range(NumTrackers - 1);
        if (trk_state[t] == TrkActive && !trk_victim[t] && !trk_repairing[t] &&
            trk_retire_at[t] > cycle + 2 && trk_req[t].port < NumCores &&
            trk_req[t].op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}) begin
          repair_q.push_back(
              '{t, '{remove: 1'b1, core: core_idx_t'(trk_req[t].port), default: '0}, 1'b0});
          trk_repairing[t] = 1'b1;
        end
      end

      // Lock the page of a hot line for a while, then unlock it and wait
      if (with_locks && cycle >= lock_until) begin
        if (lock_on) begin
          lock_release();
          lock_until = cycle + $urandom_range(300, 20);
        end else begin
          lock_set(page_of(
                   line_of(
                       $urandom_range(
                           tags - 1
                       ) * 32'h2001 % (1 << SfTagW),
                       sets[$urandom_range(
                           hot_sets-1)])
                   ));
          lock_until = cycle + $urandom_range(400, 30);
        end
      end

      // Poison marks of hot lines
      if (with_marks && $urandom_range(199) == 0) begin
        mark_q.push_back(mark_of(
                         line_of(
                             $urandom_range(
                                 tags - 1
                             ) * 32'h2001 % (1 << SfTagW),
                             sets[$urandom_range(
                                 hot_sets-1)])
                         ));
      end

      // MAC mismatch checks of hot lines, some of them lines just marked
      if (with_checks && $urandom_range(149) == 0) begin
        line_addr_t line;
        line = line_of($urandom_range(tags - 1) * 32'h2001 % (1 << SfTagW),
                       sets[$urandom_range(hot_sets-1)]);
        mark_q.push_back(check_of(
                         line, keyid_t'($urandom()), port_idx_t'($urandom_range(NumPorts - 1))));
        if ($urandom_range(3) == 0) mark_q.push_back(mark_of(line));
      end

      // Trackers whose line gets a mark of theirs, some of them checked at once
      if (with_checks && $urandom_range(99) == 0) begin
        int t;
        t = $urandom_range(NumTrackers - 1);
        if (trk_state[t] == TrkActive && trk_cam[t] && !trk_marked[t]) begin
          trk_marked[t] = 1'b1;
          if ($urandom_range(1) == 0) begin
            keyid_t    keyid;
            port_idx_t port;
            keyid = keyid_t'($urandom());
            port  = port_idx_t'($urandom_range(NumPorts - 1));
            mark_q.push_back(check_of(trk_line[t], keyid, port));
          end
        end
      end

      // Faults in sets that no operation holds
      if ($urandom_range(99) == 0) begin
        sf_set_t set;
        int      way;
        set = sets[$urandom_range(hot_sets-1)];
        way = $urandom_range(SfWays - 1);
        if (!set_in_flight(
                set
            ) && !inj_ce[set][way] && !inj_ue[set][way] && rcv_phase != RcvClearing) begin
          inject(set, way, (with_ue && $urandom_range(19) == 0) ? 2 : 1);
        end
      end

      if (c % 5000 == 0) begin
        $display(
            "[%0d] random: %0d picks, %0d active, %0d waits, %0d parks, %0d victims, %0d reports",
            cycle, picks, allocs_active, allocs_wait, allocs_park, victims, reports_seen);
      end
      tick();
    end
    rsv_block      = 1'b0;
    scrub_interval = '0;
    keyid_locked   = '0;
    region_locked  = '0;
    drain();
    if (allocs_wait == 0 || allocs_park == 0 || victims == 0 || repairs_done == 0 ||
        removals_done == 0 || writebacks_ce == 0) begin
      fail($sformatf(
           "random traffic missed an event: %0d waits, %0d parks, %0d victims, %0d repairs, %0d corrections",
           allocs_wait,
           allocs_park,
           victims,
           repairs_done,
           writebacks_ce
           ));
    end
    if (with_fences && (fenced == '0 || table_repairs == 0)) begin
      fail($sformatf(
           "random traffic missed an event: fenced %b, %0d victim timeouts", fenced, table_repairs
           ));
    end
    fenced = '0;
    if ((with_locks && (page_waits == 0 || lock_avoided == 0)) || (with_marks && marks_done == 0) ||
        (with_ue && (rcv_starts == 0 || suspends == 0 || flushes == 0))) begin
      fail($sformatf(
           "random traffic missed an event: %0d page waits, %0d locked victims avoided, %0d marks, %0d recoveries, %0d suspensions, %0d flush-mode decisions",
           page_waits,
           lock_avoided,
           marks_done,
           rcv_starts,
           suspends,
           flushes
           ));
    end
    if (with_checks && (check_reports == 0 || check_reports == checks_done || checks_marked == 0))
    begin
      fail($sformatf(
           "random traffic missed an event: %0d checks, %0d of them reported, %0d of marked lines",
           checks_done,
           check_reports,
           checks_marked
           ));
    end
    if (with_checks)
      $display(
          "[%0d] %0d checks, %0d of them reported, %0d of lines a tracker marked",
          cycle,
          checks_done,
          check_reports,
          checks_marked
      );
  endtask

  // --------------------------------------------------------------------------
  // Table of poisoned lines

  // Evict a poisoned line as the only victim way left, and return its address
  task automatic poison_victim(sf_set_t set, int port, output line_addr_t poisoned);
    sf_set_entries_t entries;
    int              fakes   [$];
    int              late;
    longint          at;
    int              way;

    way = $urandom_range(SfWays - 1);
    for (int w = 0; w < SfWays; w++) begin
      entries[w] = table_entry(line_of(32'he00 + w, set), 1'b0, '0, w == way, 3);
    end
    preload_set(set, entries);
    poisoned = line_of(32'he00 + way, set);

    // Hold every other way so the poisoned line is the victim
    for (int w = 0; w < SfWays; w++) begin
      if (w != way) fakes.push_back(fake_active(line_of(32'he00 + w, set), 1'b1, sf_way_t'(w), -1));
    end
    send(port, ReqReadUnique, line_of(32'hf00, set), 3);
    await_pick(port, late, at);
    wait_quiet();
    if (last_alloc[late].kind != AllocActive || !last_alloc[late].victim ||
        last_alloc[late].way != sf_way_t'(way)) begin
      fail($sformatf("set %0d: the poisoned way %0d was not the victim", set, way));
    end
    foreach (fakes[i]) trk_retire_at[fakes[i]] = cycle;
    drain();
  endtask

  // Send one request to a line and return the flow it was given
  task automatic request_flow(int port, req_op_e op, line_addr_t line, output flow_e flow,
                              output bit way_valid);
    int     t;
    longint at;
    send(port, op, line, 3);
    await_pick(port, t, at);
    wait_quiet();
    if (last_alloc[t].kind != AllocActive) fail($sformatf("request to %h did not go active", line));
    flow      = last_alloc[t].flow;
    way_valid = last_alloc[t].way_valid;
    drain();
  endtask

  task automatic test_poison_table();
    line_addr_t lines     [$];
    line_addr_t line;
    flow_e      flow;
    bit         way_valid;

    // A poisoned victim keeps its mark: a read is poisoned without a filter way
    for (int i = 0; i < 8; i++) begin
      poison_victim(sf_set_t'(700 + i), i % NumCores, line);
      lines.push_back(line);
      if (!poison_table.exists(line)) fail($sformatf("victim line %h is not in the table", line));
      request_flow((i + 1) % NumCores, (i % 2 == 0) ? ReqReadShared : ReqReadOnce, line, flow,
                   way_valid);
      if (flow != FlowPoisonData || way_valid) begin
        fail($sformatf(
             "read of the poisoned victim line %h got flow %0d way %0b", line, flow, way_valid));
      end
    end

    // A partial WriteUnique leaves the mark, a full-mask one clears it
    foreach (lines[i]) begin
      if (i % 2 == 0) begin
        send(NumCores, ReqWriteUnique, lines[i], 3, byte_mask_t'(64'h00ff));
        drain();
        if (!poison_table.exists(lines[i])) fail($sformatf("partial write cleared %h", lines[i]));
      end
      send(NumCores + i % 2, ReqWriteUnique, lines[i], 3);
      drain();
      if (poison_table.exists(lines[i])) fail($sformatf("full write left %h poisoned", lines[i]));
      request_flow(i % NumCores, ReqReadShared, lines[i], flow, way_valid);
      if (flow != FlowRead || !way_valid) begin
        fail($sformatf(
             "read of %h after a full write got flow %0d way %0b", lines[i], flow, way_valid));
      end
    end

    // Fill the table, then a seventeenth poisoned victim locks its region down
    for (int i = 0; i <= nhn_pipe_pkg::PoisonEntries; i++) begin
      poison_victim(sf_set_t'(800 + i), i % NumCores, line);
    end
    expect_equal("lines in the table", poison_table.size(), nhn_pipe_pkg::PoisonEntries);
    expect_equal("table overflows", table_overflows, 1);
    expect_equal("lines entered", table_entered, 8 + nhn_pipe_pkg::PoisonEntries);
    $display("[%0d] poison table: %0d lines entered, %0d reads from the table, %0d overflow",
             cycle, table_entered, table_hits, table_overflows);
  endtask


  // --------------------------------------------------------------------------
  // Page lock

  function automatic line_addr_t page_line(nhn_mp_pkg::page_addr_t page, int index);
    return {page, PageLineW'(index)};
  endfunction

  task automatic expect_kind(int trk, alloc_kind_e kind, string what);
    await_alloc(trk);
    if (last_alloc[trk].kind != kind) begin
      fail($sformatf(
           "%s: tracker %0d got kind %0d, expected %0d", what, trk, last_alloc[trk].kind, kind));
    end
    $display("[%0d] %s: tracker %0d kind %0d", cycle, what, trk, kind);
  endtask

  task automatic test_page_lock();
    nhn_mp_pkg::page_addr_t page;
    line_addr_t             miss;
    line_addr_t             busy_line;
    line_addr_t             wb_line;
    line_addr_t             other;
    sf_set_entries_t        entries;
    sf_set_t                set;
    int                     holder;
    int                     reader;
    int                     writer;
    int                     late;
    int                     fakes     [$];
    int                     lock_way;
    int                     open_way;
    longint                 at;

    page      = nhn_mp_pkg::page_addr_t'(32'h2_3456);
    miss      = page_line(page, 5);
    busy_line = page_line(page, 9);
    wb_line   = page_line(page, 12);

    // Make a line of the page busy before the lock, and give the page a Unique line in core 0
    life_min  = 5000;
    life_max  = 5000;
    send(1, ReqReadUnique, busy_line, 2);
    await_pick(1, holder, at);
    wait_quiet();
    trk_retire_at[holder] = -1;
    entries = '0;
    entries[3] = table_entry(wb_line, 1'b1, 4'b0001, 1'b0, 2);
    preload_set(line_set(wb_line), entries);
    life_min = 2;
    life_max = 12;
    lock_set(page);
    tick(2);

    // A miss, a WriteBack and a request hitting the CAM on the locked page
    send(0, ReqReadShared, miss, 2);
    await_pick(0, late, at);
    expect_kind(late, AllocPageWait, "page lock: miss");
    send(0, ReqWriteBack, wb_line, 2);
    await_pick(0, writer, at);
    expect_kind(writer, AllocPageWait, "page lock: WriteBack");
    send(2, ReqReadShared, busy_line, 2);
    await_pick(2, reader, at);
    expect_kind(reader, AllocWait, "page lock: CAM hit");
    send(3, ReqWriteBack, busy_line, 2);
    await_pick(3, late, at);
    expect_kind(late, AllocWait, "page lock: WriteBack behind the CAM hit");

    // The woken head waiter page-waits and hands the line to the WriteBack, which page-waits too
    last_alloc[reader].seen = 1'b0;
    last_alloc[late].seen   = 1'b0;
    trk_retire_at[holder]   = cycle;
    expect_kind(reader, AllocPageWait, "page lock: woken head waiter");
    expect_kind(late, AllocPageWait, "page lock: waiter handed the line");
    wait_quiet();

    // Unlock: every page-waiting tracker comes back in order and is decided as usual
    expect_equal("trackers waiting on the page", page_wait_q.size(), 4);
    lock_release();
    wait_quiet();
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_state[t] == TrkPageWait) fail($sformatf("tracker %0d still waits on the page", t));
    end
    drain();
    lock_set(page);
    tick(2);

    // A request on another page goes on, and its victim is never a line of the locked page
    for (int variant = 0; variant < 3; variant++) begin
      other    = line_of(32'h5000 + variant, sf_set_t'(0));
      set      = line_set(page_line(page, 20 + variant));
      other    = {line_tag(other), set};
      lock_way = 4 + variant;
      open_way = 11;
      entries  = '0;
      for (int w = 0; w < SfWays; w++) begin
        entries[w] = table_entry(line_of(32'h5100 + w, set), 1'b0, 4'b0010, 1'b0, 2);
      end
      entries[lock_way] = table_entry(page_line(page, 20 + variant), 1'b1, 4'b0100, 1'b0, 2);
      preload_set(set, entries);
      fakes.delete();
      for (int w = 0; w < SfWays; w++) begin
        if (w != lock_way && (variant == 0 || w != open_way) && variant != 2) begin
          fakes.push_back(fake_active(line_of(32'h5100 + w, set), 1'b1, sf_way_t'(w), -1));
        end
      end
      send(variant, ReqReadUnique, other, 2);
      await_pick(variant, late, at);
      await_alloc(late);
      case (variant)
        0:
        if (last_alloc[late].kind != AllocPark)
          fail("page lock: set of held ways and a page line did not park");
        1:
        if (last_alloc[late].kind != AllocActive || !last_alloc[late].victim ||
               last_alloc[late].way != sf_way_t'(open_way)) begin
          fail($sformatf(
               "page lock: victim way %0d, expected way %0d", last_alloc[late].way, open_way));
        end
        default:
        if (last_alloc[late].kind != AllocActive || !last_alloc[late].victim ||
                     last_alloc[late].way == sf_way_t'(lock_way)) begin
          fail("page lock: the victim is the line of the locked page");
        end
      endcase
      $display("[%0d] page lock: victim case %0d kind %0d way %0d", cycle, variant,
               last_alloc[late].kind, last_alloc[late].way);

      // Unlock for the parked case: the next retirement wakes it and it may take the page line
      if (variant == 0) begin
        lock_release();
        wait_quiet();
        trk_retire_at[fakes[0]] = cycle;
        wait_quiet();
        if (last_alloc[late].kind != AllocActive || !last_alloc[late].victim) begin
          fail("page lock: parked request did not take a victim after the unlock");
        end
        lock_set(page);
      end
      foreach (fakes[i]) if (trk_state[fakes[i]] == TrkActive) trk_retire_at[fakes[i]] = cycle;
      wait_quiet();
    end

    // The page is locked after C chose its line as the victim: D parks the request instead
    lock_release();
    wait_quiet();
    set      = line_set(page_line(page, 30));
    lock_way = 9;
    entries  = '0;
    for (int w = 0; w < SfWays; w++) begin
      entries[w] = table_entry(line_of(32'h5200 + w, set), 1'b0, 4'b0010, 1'b0, 2);
    end
    entries[lock_way] = table_entry(page_line(page, 30), 1'b1, 4'b0100, 1'b0, 2);
    preload_set(set, entries);
    fakes.delete();
    for (int w = 0; w < SfWays; w++) begin
      if (w != lock_way) begin
        fakes.push_back(fake_active(line_of(32'h5200 + w, set), 1'b1, sf_way_t'(w), -1));
      end
    end
    send(0, ReqReadUnique, {line_tag(line_of(32'h5300, set)), set}, 2);
    await_pick(0, late, at);
    tick(3);
    lock_set(page);
    await_alloc(late);
    if (last_alloc[late].kind != AllocPark) begin
      fail("page lock: a victim locked between C and D was taken");
    end
    lock_release();
    trk_retire_at[fakes[0]] = cycle;
    wait_quiet();
    if (last_alloc[late].kind != AllocActive || !last_alloc[late].victim) begin
      fail("page lock: parked request did not take its victim after the unlock");
    end
    foreach (fakes[i]) if (trk_state[fakes[i]] == TrkActive) trk_retire_at[fakes[i]] = cycle;
    wait_quiet();

    // A region purge takes the page's lines as usual while the page is locked
    lock_set(page);
    set = line_set(page_line(page, 40));
    entries = '0;
    entries[2] = table_entry(page_line(page, 40), 1'b1, 4'b1000, 1'b0, 2);
    entries[8] = table_entry({line_region(page_line(page, 40)), (SfTagW - RegionW)'(77), set}, 1'b0,
                             4'b0011, 1'b0, 2);
    preload_set(set, entries);
    tick(2);
    purge_q.push_back('{set: set, region: line_region(page_line(page, 40))});
    wait_quiet();
    if (!purged_holders.exists(page_line(page, 40)))
      fail("page lock: the purge skipped the page line");
    if (region_ways(set, line_region(page_line(page, 40))) != '0)
      fail("page lock: purge left a line");
    lock_release();
    drain();
    $display("[%0d] page lock: %0d page waits, %0d victim choices around the page", cycle,
             page_waits, lock_avoided);
    if (lock_avoided == 0) fail("page lock: no victim choice met a line of the locked page");
  endtask

  // --------------------------------------------------------------------------
  // Poison marks of the re-encryption sequencer

  task automatic test_marks();
    line_addr_t      held;
    line_addr_t      loose;
    line_addr_t      lines     [$];
    sf_set_entries_t entries;
    flow_e           flow;
    bit              way_valid;

    // A line with a filter entry gets its poison flag, and a read from memory is poisoned
    held       = line_of(32'h6001, sf_set_t'(600));
    entries    = '0;
    entries[7] = table_entry(held, 1'b0, 4'b0110, 1'b0, 3);
    preload_set(sf_set_t'(600), entries);
    mark_q.push_back(mark_of(held));
    wait_quiet();
    if (!model[600][7].poison) fail("marks: the filter entry was not poisoned");
    request_flow(0, ReqReadShared, held, flow, way_valid);
    if (flow != FlowPoisonData) fail($sformatf("marks: read of a marked line got flow %0d", flow));

    // A line without an entry enters the table, and a read of it is poisoned without a way
    loose = line_of(32'h6002, sf_set_t'(601));
    mark_q.push_back(mark_of(loose));
    wait_quiet();
    if (!poison_table.exists(loose)) fail("marks: the line did not enter the table");
    request_flow(1, ReqReadUnique, loose, flow, way_valid);
    if (flow != FlowPoisonData || way_valid) fail("marks: read of a table line was not poisoned");

    // Marks back to back, one of them twice, under traffic from the ports
    for (int i = 0; i < nhn_pipe_pkg::PoisonEntries - 1; i++) begin
      lines.push_back(line_of(32'h6100 + i, sf_set_t'(610 + i)));
      mark_q.push_back(mark_of(lines[i]));
      send(i % NumPorts, (i % NumPorts < NumCores) ? ReqReadShared : ReqReadOnce, line_of(
           32'h6200 + i, sf_set_t'(610 + i)), 3);
    end
    mark_q.push_back(mark_of(lines[0]));
    wait_quiet();
    expect_equal("marked lines in the table", poison_table.size(), nhn_pipe_pkg::PoisonEntries);

    // A mark that finds the table full locks its region down
    mark_q.push_back(mark_of(line_of(32'h6300, sf_set_t'(640))));
    wait_quiet();
    tick(2);
    expect_equal("table overflows", table_overflows, 1);
    drain();
    expect_equal("marks", marks_done, nhn_pipe_pkg::PoisonEntries + 3);
  endtask

  // --------------------------------------------------------------------------
  // MAC mismatch checks of the re-encryption sequencer

  // Send a check and expect its report, or none, with nothing written
  task automatic expect_check(string what, line_addr_t line, keyid_t keyid, port_idx_t port,
                              bit reported);
    int unsigned     reports_before;
    int unsigned     data_mac_before;
    int unsigned     table_before;
    sf_set_entries_t set_before;
    reports_before  = check_reports;
    data_mac_before = count_by_class[ErrDataMac];
    table_before    = poison_table.size();
    set_before      = model[line_set(line)];
    mark_q.push_back(check_of(line, keyid, port));
    wait_quiet();
    tick(2);
    expect_equal({what, ": reports"}, check_reports - reports_before, reported);
    expect_equal({what, ": data MAC reports seen"}, count_by_class[ErrDataMac] - data_mac_before,
                 reported);
    expect_equal({what, ": lines in the table"}, poison_table.size(), table_before);
    if (model[line_set(line)] != set_before) fail({what, ": the check changed the set"});
    if (dut_table_holds(line) != poison_table.exists(line))
      fail({what, ": the pipeline's table disagrees with the model"});
  endtask

  task automatic test_checks();
    line_addr_t      listed;
    line_addr_t      poisoned;
    line_addr_t      absent;
    line_addr_t      tabled;
    line_addr_t      twice;
    line_addr_t      closed;
    sf_set_entries_t entries;
    flow_e           flow;
    bit              way_valid;
    region_t         region;
    int unsigned     marks_before;

    // A line with a filter entry that lists cores and no poison is reported, and the entry stays
    listed     = line_of(32'h6401, sf_set_t'(650));
    entries    = '0;
    entries[3] = table_entry(listed, 1'b0, 4'b0110, 1'b0, 3);
    entries[9] = table_entry(line_of(32'h6402, sf_set_t'(650)), 1'b1, 4'b0001, 1'b0, 3);
    preload_set(sf_set_t'(650), entries);
    expect_check("listed line", listed, 6'd17, 3'd5, 1'b1);

    // Its ordinary mark still poisons the entry, and a check then reports nothing
    marks_before = marks_done;
    mark_q.push_back(mark_of(listed));
    wait_quiet();
    expect_equal("marks of the listed line", marks_done - marks_before, 1);
    if (!model[650][3].poison) fail("checks: the mark did not poison the entry");
    expect_check("marked entry", listed, 6'd17, 3'd5, 1'b0);

    // A poisoned entry that lists no core is not reported
    poisoned   = line_of(32'h6411, sf_set_t'(651));
    entries    = '0;
    entries[0] = table_entry(poisoned, 1'b0, 4'b0000, 1'b1, 4);
    preload_set(sf_set_t'(651), entries);
    expect_check("poisoned entry", poisoned, 6'd4, 3'd2, 1'b0);

    // A line without entry or table line is reported, and does not enter the table
    absent = line_of(32'h6421, sf_set_t'(652));
    expect_check("absent line", absent, 6'd63, 3'd0, 1'b1);
    if (poison_table.exists(absent) || dut_table_holds(absent))
      fail("checks: the absent line entered the table");
    request_flow(0, ReqReadShared, absent, flow, way_valid);
    if (flow == FlowPoisonData) fail("checks: a read of the checked line was poisoned");

    // A line whose mark is in the table of poisoned lines is not reported
    tabled = line_of(32'h6431, sf_set_t'(653));
    mark_q.push_back(mark_of(tabled));
    wait_quiet();
    if (!poison_table.exists(tabled)) fail("checks: the marked line did not enter the table");
    expect_check("table line", tabled, 6'd9, 3'd3, 1'b0);

    // A check and a mark of one line back to back: the check finds no mark yet
    twice = line_of(32'h6441, sf_set_t'(654));
    mark_q.push_back(check_of(twice, 6'd21, 3'd4));
    mark_q.push_back(mark_of(twice));
    wait_quiet();
    tick(2);
    expect_equal("reports of the line checked before its mark", check_reports, 3);
    if (!poison_table.exists(twice)) fail("checks: the mark after the check was lost");
    expect_check("line marked after its check", twice, 6'd21, 3'd4, 1'b0);

    // A locked key ID is still reported
    keyid_locked[6'd21] = 1'b1;
    expect_check("locked key ID", line_of(32'h6451, sf_set_t'(655)), 6'd21, 3'd1, 1'b1);
    keyid_locked = '0;

    // A line of a locked or initializing region is not reported
    closed = line_of(32'h6461, sf_set_t'(656));
    region = line_region(closed);
    region_locked[region] = 1'b1;
    tick(2);
    expect_check("locked region", closed, 6'd5, 3'd2, 1'b0);
    region_init[region] = 1'b1;
    expect_check("initializing region", closed, 6'd5, 3'd2, 1'b0);
    region_init[region]   = 1'b0;
    region_locked[region] = 1'b0;
    tick(2);
    expect_check("unlocked region", closed, 6'd5, 3'd2, 1'b1);

    // Checks back to back under traffic from the ports, in sets apart from the traffic
    for (int i = 0; i < 12; i++) begin
      mark_q.push_back(
          check_of(line_of(32'h6500 + i, sf_set_t'(660 + i)), keyid_t'(i), port_idx_t'(i % NumPorts)
          ));
      send(i % NumPorts, (i % NumPorts < NumCores) ? ReqReadShared : ReqReadOnce, line_of(
           32'h6600 + i, sf_set_t'(680 + i)), 3);
    end
    wait_quiet();
    tick(2);
    drain();
    expect_equal("data MAC reports", count_by_class[ErrDataMac], 17);
    expect_equal("checks", checks_done, 23);
  endtask

  // A line whose tracker has marked it, or will mark it, counts as poisoned for a check
  task automatic test_check_marked();
    line_addr_t      listed;
    line_addr_t      removed;
    line_addr_t      neighbour;
    sf_set_entries_t entries;
    int              holder;
    int              writer;

    // A line whose entry lists cores without poison, held by a tracker whose mark is pending
    listed     = line_of(32'h6701, sf_set_t'(700));
    entries    = '0;
    entries[5] = table_entry(listed, 1'b0, 4'b0011, 1'b0, 3);
    preload_set(sf_set_t'(700), entries);
    holder = fake_active(listed, 1'b1, sf_way_t'(5), -1);
    if (holder < 0) fail("check marked: no free tracker");
    trk_marked[holder] = 1'b1;
    expect_check("line with a marking tracker", listed, 6'd12, 3'd1, 1'b0);

    // The same tracker without a mark leaves the line unpoisoned
    trk_marked[holder] = 1'b0;
    expect_check("line with a tracker that marks nothing", listed, 6'd12, 3'd1, 1'b1);

    // A failed write whose decision removed the entry, before and after its mark is pending
    removed = line_of(32'h6711, sf_set_t'(701));
    writer  = fake_active(removed, 1'b0, '0, -1);
    if (writer < 0) fail("check marked: no free tracker");
    expect_check("removed line before its mark", removed, 6'd30, 3'd4, 1'b1);
    trk_marked[writer] = 1'b1;
    expect_check("removed line with its mark pending", removed, 6'd30, 3'd4, 1'b0);
    if (poison_table.exists(removed) || dut_table_holds(removed))
      fail("check marked: the check entered the line in the table");

    // A mark covers its own line only, not another line of the set
    neighbour = line_of(32'h6712, sf_set_t'(701));
    expect_check("other line of the marked line's set", neighbour, 6'd30, 3'd4, 1'b1);

    // Checks of both lines back to back with port traffic on other sets
    trk_marked[holder] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      mark_q.push_back(check_of((i % 2 == 0) ? listed : removed, 6'd7, 3'd2));
      send(i % NumPorts, ReqReadShared, line_of(32'h6720 + i, sf_set_t'(710 + i)), 3);
    end
    wait_quiet();
    tick(2);

    trk_retire_at[holder] = cycle;
    trk_retire_at[writer] = cycle;
    drain();
    expect_equal("checks of marked lines", checks_marked, 6);
    expect_equal("data MAC reports", count_by_class[ErrDataMac], 3);
    expect_equal("checks", checks_done, 9);
  endtask

  // A WriteUnique of any mask or a WriteBack that finds its line poisoned is told so, and its
  // tracker keeps the line marked. A check of the line then makes no report while the writer is
  // active, although a full-mask WriteUnique and a WriteBack remove the line's mark from the
  // filter or the table.
  task automatic test_check_writers();
    line_addr_t      in_filter;
    line_addr_t      in_table;
    line_addr_t      partial;
    line_addr_t      written_back;
    line_addr_t      clean;
    sf_set_entries_t entries;
    int              writer         [5];
    int unsigned     checks_before;
    int unsigned     reports_before;
    life_min = 5000;
    life_max = 5000;

    // Poison lines in the filter, in the table and in a Unique holder's entry, beside a clean one
    in_filter  = line_of(32'h6801, sf_set_t'(720));
    entries    = '0;
    entries[2] = table_entry(in_filter, 1'b0, 4'b0000, 1'b1, 4);
    preload_set(sf_set_t'(720), entries);
    in_table = line_of(32'h6811, sf_set_t'(721));
    mark_q.push_back(mark_of(in_table));
    wait_quiet();
    if (!poison_table.exists(in_table)) fail("check writers: the mark did not enter the table");
    partial    = line_of(32'h6821, sf_set_t'(722));
    entries    = '0;
    entries[7] = table_entry(partial, 1'b0, 4'b0000, 1'b1, 4);
    preload_set(sf_set_t'(722), entries);
    written_back = line_of(32'h6831, sf_set_t'(723));
    entries      = '0;
    entries[4]   = table_entry(written_back, 1'b1, 4'b0010, 1'b1, 4);
    preload_set(sf_set_t'(723), entries);
    clean      = line_of(32'h6841, sf_set_t'(724));
    entries    = '0;
    entries[1] = table_entry(clean, 1'b0, 4'b0000, 1'b0, 4);
    preload_set(sf_set_t'(724), entries);

    // Start a writer of each line, which stays active
    $display("[%0d] check writers: WriteUniques and a WriteBack on poisoned lines", cycle);
    send(NumCores, ReqWriteUnique, in_filter, 4);
    send(NumCores + 1, ReqWriteUnique, in_table, 4);
    send(NumCores, ReqWriteUnique, partial, 4, byte_mask_t'(64'hff00));
    send(1, ReqWriteBack, written_back, 4);
    send(NumCores + 1, ReqWriteUnique, clean, 4);
    wait_quiet();
    writer[0] = cam_owner(in_filter);
    writer[1] = cam_owner(in_table);
    writer[2] = cam_owner(partial);
    writer[3] = cam_owner(written_back);
    writer[4] = cam_owner(clean);
    foreach (writer[i]) if (writer[i] < 0) fail("check writers: a writer is not active");
    if (find_way(in_filter) >= 0 || poison_table.exists(in_table) || find_way(written_back) >= 0)
      fail("check writers: a writer left its line's entry");
    if (find_way(partial) < 0 || !model[722][find_way(partial)].poison)
      fail("check writers: the partial write removed the poisoned entry");

    // Check the lines while their writers are active
    $display("[%0d] check writers: checks of the written lines", cycle);
    checks_before  = checks_marked;
    reports_before = count_by_class[ErrDataMac];
    expect_check("full-mask write of a filter line", in_filter, 6'd4, 3'd4, 1'b0);
    expect_check("full-mask write of a table line", in_table, 6'd4, 3'd5, 1'b0);
    expect_check("partial write of a poisoned line", partial, 6'd4, 3'd4, 1'b0);
    expect_check("WriteBack of a poisoned line", written_back, 6'd4, 3'd1, 1'b0);
    expect_check("write of a clean line", clean, 6'd4, 3'd5, 1'b1);
    expect_equal("checks of lines that writers mark", checks_marked - checks_before, 4);

    // Retire two writers, whose lines are then written, so that a mismatch is reported again
    $display("[%0d] check writers: checks after the writers retire", cycle);
    trk_retire_at[writer[0]] = cycle;
    trk_retire_at[writer[3]] = cycle;
    tick(4);
    if (cam_owner(in_filter) >= 0 || cam_owner(written_back) >= 0)
      fail("check writers: a writer did not retire");
    expect_check("line after its full-mask write", in_filter, 6'd4, 3'd4, 1'b1);
    expect_check("line after its WriteBack", written_back, 6'd4, 3'd1, 1'b1);

    drain();
    life_min = 2;
    life_max = 12;
    expect_equal("data MAC reports", count_by_class[ErrDataMac] - reports_before, 3);
  endtask

  // --------------------------------------------------------------------------
  // Recovery

  // Make a set hold an uncorrectable way among valid lines
  task automatic break_set(sf_set_t set, int way);
    sf_set_entries_t entries;
    entries = '0;
    for (int w = 0; w < SfWays; w += 2) begin
      entries[w] = table_entry(line_of(32'h7000 + w, set), 1'b0, 4'b0100, 1'b0, 3);
    end
    preload_set(set, entries);
    inject(set, way, 2);
  endtask

  task automatic test_recovery();
    line_addr_t      line;
    line_addr_t      held;
    line_addr_t      wb_line;
    line_addr_t      evict_line;
    sf_set_entries_t entries;
    int              holder;
    int              reader;
    int              writer;
    int              failing;
    int              t;
    longint          at;
    int unsigned     ue_before;

    // A line kept busy through the recovery, with lines cached by cores 2 and 3
    life_min = 5000;
    life_max = 5000;
    held = line_of(32'h7100, sf_set_t'(710));
    send(1, ReqReadShared, held, 3);
    await_pick(1, holder, at);
    wait_quiet();
    trk_retire_at[holder] = -1;
    life_min = 2;
    life_max = 12;
    wb_line = line_of(32'h7200, sf_set_t'(720));
    evict_line = line_of(32'h7201, sf_set_t'(721));
    entries = '0;
    entries[2] = table_entry(wb_line, 1'b1, 4'b0100, 1'b0, 3);
    preload_set(sf_set_t'(720), entries);
    entries = '0;
    entries[5] = table_entry(evict_line, 1'b0, 4'b1001, 1'b0, 3);
    preload_set(sf_set_t'(721), entries);

    // A ReadUnique meets the uncorrectable way while every port streams behind it
    break_set(sf_set_t'(700), 6);
    rcv_keep = 1'b1;
    line = line_of(32'h7006, sf_set_t'(700));
    send(0, ReqReadUnique, line, 3);
    for (int i = 0; i < 3; i++) begin
      for (int p = 1; p < NumPorts; p++) begin
        send(p, (p < NumCores) ? ReqReadShared : ReqReadOnce, line_of(
             32'h7300 + i * NumPorts + p, sf_set_t'(730 + i * NumPorts + p)), 3);
      end
    end
    await_pick(0, failing, at);
    expect_kind(failing, AllocSuspend, "recovery: failing request");
    if (rcv_starts != 1) fail("recovery: not started by the failing request");
    wait_quiet();
    $display("[%0d] recovery: %0d requests suspended", cycle, suspends);
    if (suspends < 2) fail("recovery: the requests behind the failing one were not suspended");

    // WriteBack, Evict and a WriteBack the DMA port may not send, in flush mode
    send(2, ReqWriteBack, wb_line, 3);
    await_pick(2, t, at);
    expect_kind(t, AllocActive, "recovery: WriteBack");
    if (last_alloc[t].flow != FlowFlushWriteBack) fail("recovery: WriteBack not in flush mode");
    if (!model[720][2].valid) fail("recovery: the flush-mode WriteBack changed the filter");
    send(3, ReqEvict, evict_line, 3);
    await_pick(3, t, at);
    expect_kind(t, AllocActive, "recovery: Evict");
    if (last_alloc[t].flow != FlowEvict) fail("recovery: Evict not in flush mode");
    send(PortDma, ReqWriteBack, line_of(32'h7202, sf_set_t'(722)), 3);
    await_pick(PortDma, t, at);
    expect_kind(t, AllocActive, "recovery: WriteBack from the DMA port");
    if (last_alloc[t].flow != FlowErrorComp) fail("recovery: DMA WriteBack without an error Comp");

    // Requests hitting the CAM join the wait list, and the WriteBack passes the suspended reader
    send(2, ReqReadShared, held, 3);
    await_pick(2, reader, at);
    expect_kind(reader, AllocWait, "recovery: CAM hit");
    send(0, ReqWriteBack, held, 3);
    await_pick(0, writer, at);
    expect_kind(writer, AllocWait, "recovery: WriteBack behind the CAM hit");
    last_alloc[reader].seen = 1'b0;
    last_alloc[writer].seen = 1'b0;
    trk_retire_at[holder]   = cycle;
    expect_kind(reader, AllocSuspend, "recovery: woken head waiter");
    expect_kind(writer, AllocActive, "recovery: WriteBack handed the line");
    if (last_alloc[writer].flow != FlowFlushWriteBack)
      fail("recovery: handed WriteBack not flushed");

    // The page lock comes first: a WriteBack on the locked page waits for the unlock
    lock_set(page_of(line_of(32'h7500, sf_set_t'(750))));
    tick(2);
    send(1, ReqWriteBack, line_of(32'h7500, sf_set_t'(750)), 3);
    await_pick(1, t, at);
    expect_kind(t, AllocPageWait, "recovery: WriteBack on the locked page");
    lock_release();
    last_alloc[t].seen = 1'b0;
    expect_kind(t, AllocActive, "recovery: WriteBack after the unlock");
    if (last_alloc[t].flow != FlowFlushWriteBack) fail("recovery: unlocked WriteBack not flushed");

    // A second uncorrectable way is recorded and starts nothing
    ue_before = count_by_class[ErrSfUncorrectable];
    break_set(sf_set_t'(740), 8);
    send(PortDebug, ReqReadOnce, line_of(32'h7400, sf_set_t'(740)), 3);
    await_pick(PortDebug, t, at);
    expect_kind(t, AllocSuspend, "recovery: second uncorrectable set");
    wait_quiet();
    tick(2);
    expect_equal("uncorrectable records during recovery",
                 count_by_class[ErrSfUncorrectable] - ue_before, 1);
    expect_equal("recoveries", rcv_starts, 1);

    // End the recovery: the clear, then the suspended requests replay in order
    rcv_keep = 1'b0;
    wait_recovery();
    drain();
    expect_equal("recoveries", rcv_starts, 1);
    expect_equal("clears", rcv_clears, 1);
    $display("[%0d] recovery: %0d suspensions, %0d flush-mode decisions", cycle, suspends, flushes);

    // A WriteBack that finds the uncorrectable way itself is decided in flush mode
    break_set(sf_set_t'(750), 2);
    entries = model[750];
    send(1, ReqWriteBack, line_of(32'h7002, sf_set_t'(750)), 3);
    await_pick(1, t, at);
    expect_kind(t, AllocActive, "recovery: WriteBack that starts it");
    if (last_alloc[t].flow != FlowFlushWriteBack) fail("recovery: starting WriteBack not flushed");
    wait_recovery();
    drain();
    expect_equal("recoveries", rcv_starts, 2);
  endtask

  // Scrubs and purges wait in recovery, and each can start it
  task automatic test_recovery_maintenance();
    sf_set_t scrub_next;
    region_t region;

    // The scrubber finds the uncorrectable way and starts the recovery
    scrub_interval = ScrubIntervalW'(2);
    tick(2);
    scrub_next = scrub_set + sf_set_t'(3);
    break_set(scrub_next, 4);
    rcv_keep = 1'b1;
    while (rcv_starts == 0) tick();
    $display("[%0d] maintenance: the scrubber started the recovery", cycle);

    // Nothing is scrubbed or purged while it runs
    region = line_region(line_of(32'h7000, sf_set_t'(0)));
    for (int s = 0; s < 8; s++) purge_q.push_back('{set: sf_set_t'(800 + s), region: region});
    break_set(sf_set_t'(803), 6);
    tick(300);
    expect_equal("purges done in recovery", purges_done, 0);
    if (!scrub_req) fail("maintenance: no scrub waited through the recovery");
    scrub_interval = '0;
    rcv_keep       = 1'b0;
    wait_recovery();
    expect_equal("purges done", purges_done, 8);
    check_region_gone(region);

    // A purge that meets an uncorrectable way starts the recovery, ends and asks again
    break_set(sf_set_t'(820), 3);
    purge_q.push_back('{set: sf_set_t'(820), region: region});
    while (rcv_starts < 2) tick();
    wait_recovery();
    wait_quiet();
    drain();
    check_region_gone(region);
    expect_equal("recoveries", rcv_starts, 2);
    $display("[%0d] maintenance: %0d purges, %0d again", cycle, purges_done, purges_more);
  endtask

  // --------------------------------------------------------------------------
  // Repair of a way whose line entered the table meanwhile

  // Tell whether the pipeline's own table holds a line
  function automatic bit dut_table_holds(line_addr_t line);
    for (int e = 0; e < nhn_pipe_pkg::PoisonEntries; e++) begin
      if (u_dut.u_poison.valid_q[e] && u_dut.u_poison.line_q[e].addr == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_repair_table();
    for (int i = 0; i < 4; i++) begin
      line_addr_t      line;
      sf_set_t         set;
      sf_set_entries_t entries;
      repair_info_t    info;
      int              t;
      longint          at;
      flow_e           flow;
      bit              way_valid;

      // Core 0 holds the line Unique in way 5
      set        = sf_set_t'(520 + i);
      line       = line_of(32'h5200 + i, set);
      entries    = '0;
      entries[2] = table_entry(line_of(32'h5300 + i, set), 1'b0, 4'b0110, 1'b0, 2);
      entries[5] = table_entry(line, 1'b1, 4'b0001, 1'b0, 2);
      preload_set(set, entries);

      // A full-mask WriteUnique of the DMA port empties the way and keeps it
      $display("[%0d] repair table: case %0d, WriteUnique of line %h", cycle, i, line);
      life_min = 5000;
      life_max = 5000;
      send(NumCores, ReqWriteUnique, line, 2);
      await_pick(NumCores, t, at);
      wait_quiet();
      trk_retire_at[t] = -1;
      if (!trk_way_valid[t] || trk_way[t] != sf_way_t'(5)) fail("the WriteUnique holds no way 5");
      if (find_way(line) >= 0) fail("the WriteUnique left the line's entry");

      // A late dirty answer marks the line, which finds no entry and enters the table
      mark_q.push_back(mark_of(line));
      wait_quiet();
      if (!poison_table.exists(line) || !dut_table_holds(line))
        fail("the mark did not enter the table");

      // The WriteUnique times out and repairs its way, listing core 0 or no core
      info           = '0;
      info.way       = trk_way[t];
      info.presence  = (i % 2 == 0) ? 4'b0001 : 4'b0000;
      info.is_unique = i % 2 == 0;
      info.owner     = keyid_t'(2);
      repair_q.push_back('{t, info, 1'b0});
      trk_repairing[t] = 1'b1;
      wait_quiet();
      life_min = 2;
      life_max = 12;
      drain();
      if (dut_table_holds(line)) fail($sformatf("line %h is in way 5 and in the table", line));
      if (find_way(line) != 5 || !model[set][5].poison) fail("the repair left no poisoned way");

      // A read that takes memory's data is poisoned until a full-mask WriteUnique
      request_flow(NumCores + 1, ReqReadOnce, line, flow, way_valid);
      if (i % 2 == 1 && flow != FlowPoisonData) begin
        fail($sformatf("ReadOnce of the repaired line got flow %0d", flow));
      end
      send(NumCores, ReqWriteUnique, line, 2);
      drain();
      request_flow(NumCores + 1, ReqReadOnce, line, flow, way_valid);
      if (flow != FlowReadOnce) begin
        fail($sformatf("ReadOnce after a full-mask WriteUnique got flow %0d", flow));
      end
      if (dut_table_holds(line) || poison_table.exists(line)) fail("the line stayed in the table");
    end
    expect_equal("table lines taken over by repairs", table_takeovers, 4);
  endtask

  // --------------------------------------------------------------------------
  // Idle while only the scrubber runs

  // Count the cycles that show the pipeline not idle
  task automatic busy_cycles(input int unsigned cycles, output int unsigned low);
    low = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      tick();
      if (!idle) low++;
    end
  endtask

  task automatic test_scrub_idle();
    int unsigned scrubs;
    int unsigned low;
    int unsigned full;
    sf_set_t     next;
    line_addr_t  line;
    region_t     region;

    // Scrub a set every cycle with nothing else to do
    scrub_interval = ScrubIntervalW'(1);
    scrubs = 0;
    low    = 0;
    full   = 0;
    for (int c = 0; c < 2000; c++) begin
      tick();
      if (scrub_ack) scrubs++;
      if (!idle) low++;
      if (!empty) full++;
    end
    $display("[%0d] scrub idle: %0d scrubs, %0d cycles with a stage full, %0d not idle", cycle,
             scrubs, full, low);
    if (scrubs < 500 || full == 0) fail("the scrubber did not keep the pipeline busy");
    expect_equal("cycles not idle while only scrubs run", low, 0);

    // A request and a purge count while they are in the pipeline among the scrubs
    line = line_of(32'h5400, sf_set_t'(540));
    send(0, ReqReadShared, line, 3);
    busy_cycles(40, low);
    if (low == 0) fail("a request in the pipeline left it idle");
    region = line_region(line);
    purge_q.push_back('{set: sf_set_t'(541), region: region});
    busy_cycles(40, low);
    if (low == 0) fail("a purge in the pipeline left it idle");
    scrub_interval = '0;
    drain();

    // A scrub that finds an uncorrectable way counts when it starts the recovery
    scrub_interval = ScrubIntervalW'(2);
    tick(2);
    next = scrub_set + sf_set_t'(3);
    break_set(next, 4);
    while (rcv_starts == 0) begin
      if (rcv_start && idle) fail("idle while a scrub starts the recovery");
      tick();
    end
    scrub_interval = '0;
    wait_recovery();
  endtask

  // A request offered to stage A is in flight, also while a scrub of its set holds it there
  task automatic test_idle_offer();
    int unsigned offered;
    int unsigned held;
    int unsigned low;

    scrub_interval = ScrubIntervalW'(1);
    tick(20);
    offered = 0;
    held    = 0;
    low     = 0;
    for (int i = 0; i < 16; i++) begin
      // Offer a request for the set of the scrub in stage R
      while (!(u_dut.r_q.valid && u_dut.r_q.op.src == OpScrub)) tick();
      send(NumCores, ReqReadOnce, line_of(32'h5600 + i, u_dut.r_q.set), 1);
      for (int c = 0; c < 30; c++) begin
        // Sample the cycle that ends at this edge
        @(posedge clk);
        if (port_req_valid != '0) begin
          offered++;
          if ((port_req_valid & port_req_ready) == '0) held++;
          if (idle) low++;
        end
        #1;
      end
    end
    scrub_interval = '0;
    drain();
    $display("[%0d] idle offer: %0d cycles with a request offered, %0d of them held, %0d idle",
             cycle, offered, held, low);
    if (offered < 16 || held == 0) fail("no request waited at stage A behind a scrub");
    expect_equal("idle cycles with a request offered", low, 0);
  endtask

  // --------------------------------------------------------------------------
  // Test selection

  initial begin
    cycle   = 0;
    started = 1'b0;
    rst_n   = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "table";
    $display("[0] pipeline test %s", test_name);
    start_dut();
    case (test_name)
      "table": test_table();
      "interlock": test_interlock();
      "retire_stages": test_retire_stages();
      "handover_way": test_handover_way();
      "victim": test_victim();
      "throughput": test_throughput();
      "protocol": test_protocol();
      "ecc": test_ecc();
      "error_pair": test_error_pair();
      "repair": test_repair();
      "removal": test_removal();
      "random": test_random();
      "purge": test_purge();
      "purge_table": test_purge_table();
      "purge_late_victim": test_purge_late_victim();
      "fenced": test_fenced();
      "fence_entries": test_fence_entries();
      "fence_order": test_fence_order();
      "fence_victims": test_fence_victims();
      "poison_table": test_poison_table();
      "page_lock": test_page_lock();
      "marks": test_marks();
      "checks": test_checks();
      "check_marked": test_check_marked();
      "check_writers": test_check_writers();
      "recovery": test_recovery();
      "recovery_maintenance": test_recovery_maintenance();
      "repair_table": test_repair_table();
      "scrub_idle": test_scrub_idle();
      "idle_offer": test_idle_offer();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    tick(4);
    if (count_by_class[ErrCorrectable] + ce_extra_total != ce_ways_total) begin
      fail($sformatf(
           "%0d corrected ways, but %0d reports and %0d counted apart",
           ce_ways_total,
           count_by_class[ErrCorrectable],
           ce_extra_total
           ));
    end
    $display("[%0d] %0d checks, %0d picks, %0d active, %0d waits, %0d parks, %0d victims", cycle,
             checks, picks, allocs_active, allocs_wait, allocs_park, victims);
    $display("[%0d] %0d reports, %0d correction write-backs, %0d repairs, %0d R stall cycles",
             cycle, reports_seen, writebacks_ce, repairs_done, stall_cycles);
    $display(
        "[%0d] %0d page waits, %0d suspensions, %0d flush-mode decisions, %0d recoveries, %0d marks",
        cycle, page_waits, suspends, flushes, rcv_starts, marks_done);
    if (errors == 0 && checks != 0) $display("TEST PASSED");
    else fail("no operation was checked");
    $finish;
  end

endmodule
