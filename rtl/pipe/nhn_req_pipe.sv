// Request pipeline

`include "nhn_assert.svh"

module nhn_req_pipe
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
  import nhn_mp_pkg::page_addr_t;
  import nhn_mp_pkg::line_page;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Ports
    input  port_mask_t                        port_req_valid_i,
    input  req_info_t       [   NumPorts-1:0] port_req_i,
    input  port_mask_t                        port_req_granted_i,
    input  port_mask_t                        port_fenced_i,
    output port_mask_t                        port_req_ready_o,
    // Tracker supply
    input  logic                              a_new_avail_i,
    input  trk_idx_t                          a_trk_idx_i,
    output logic                              a_take_o,
    output logic                              a_take_granted_o,
    output port_idx_t                         a_take_port_o,
    input  logic                              d_rsv_avail_i,
    input  trk_idx_t                          d_rsv_idx_i,
    output logic                              d_take_rsv_o,
    // Woken waiters and filter repairs from the trackers
    input  logic                              wake_valid_i,
    input  trk_idx_t                          wake_trk_i,
    input  req_info_t                         wake_req_i,
    output logic                              wake_ready_o,
    input  logic                              repair_valid_i,
    input  trk_idx_t                          repair_trk_i,
    input  line_addr_t                        repair_addr_i,
    input  repair_info_t                      repair_i,
    input  repair_kind_e                      repair_kind_i,
    output logic                              repair_ready_o,
    output logic                              repair_done_o,
    output trk_idx_t                          repair_done_trk_o,
    // Poison marks of the re-encryption sequencer
    input  logic                              mark_valid_i,
    input  line_addr_t                        mark_addr_i,
    output logic                              mark_ready_o,
    output logic                              mark_done_o,
    // Page locked for re-encryption
    input  logic                              page_lock_valid_i,
    input  page_addr_t                        page_lock_page_i,
    // Recovery sequence
    output logic                              rcv_start_o,
    input  logic                              rcv_active_i,
    // Line CAM and busy ways from the trackers
    input  trk_mask_t                         cam_valid_i,
    input  line_addr_t      [NumTrackers-1:0] cam_addr_i,
    input  trk_mask_t                         way_valid_i,
    input  sf_set_t         [NumTrackers-1:0] trk_set_i,
    input  sf_way_t         [NumTrackers-1:0] trk_way_i,
    input  trk_mask_t                         retire_i,
    input  trk_mask_t                         handover_valid_i,
    input  trk_idx_t        [NumTrackers-1:0] handover_idx_i,
    // Stage D to the trackers
    output logic                              alloc_valid_o,
    output trk_alloc_t                        alloc_o,
    // Snoop filter
    output logic                              sf_rd_en_o,
    output sf_set_t                           sf_rd_set_o,
    input  sf_set_entries_t                   sf_rd_entries_i,
    input  sf_way_mask_t                      sf_rd_ce_i,
    input  sf_way_mask_t                      sf_rd_ue_i,
    output logic                              sf_wr_en_o,
    output sf_set_t                           sf_wr_set_o,
    output sf_set_entries_t                   sf_wr_entries_o,
    output sf_set_checks_t                    sf_wr_check_o,
    input  logic                              sf_busy_i,
    input  logic                              scrub_req_i,
    input  sf_set_t                           scrub_set_i,
    output logic                              scrub_ack_o,
    // Region purge
    input  logic                              purge_req_i,
    input  sf_set_t                           purge_set_i,
    input  region_t                           purge_region_i,
    output logic                              purge_ack_o,
    output logic                              purge_done_o,
    output logic                              purge_more_o,
    // Region and key ID state
    input  region_mode_e    [ NumRegions-1:0] region_mode_i,
    input  logic            [ NumRegions-1:0] region_locked_i,
    input  logic            [ NumRegions-1:0] region_init_i,
    input  logic            [  NumKeyIds-1:0] keyid_locked_i,
    // Errors and status
    output logic                              err_valid_o,
    output err_report_t                       err_o,
    output logic                              set_err_valid_o,
    output err_report_t                       set_err_o,
    output logic            [       SfWayW:0] ce_extra_o,
    output logic                              lock_refused_o,
    output logic            [ NumRegions-1:0] poison_lock_o,
    output logic                              idle_o
);

  // Stage registers
  stage_op_t                           r_q;
  stage_op_t                           e_q;
  stage_op_t                           c_q;
  // The repair kind is used up in C
  /* verilator lint_off UNUSEDSIGNAL */
  stage_op_t                           d_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cam_hit_t                            e_hit_q;
  cam_hit_t                            c_hit_q;
  cam_hit_t                            d_hit_q;
  trk_mask_t                           d_hit_mask_q;
  logic                                d_self_q;
  sf_way_mask_t                        d_wr_sel_q;
  sf_set_entries_t                     c_entries_q;
  sf_way_mask_t                        c_ce_q;
  sf_way_mask_t                        c_ue_q;
  sf_way_mask_t                        c_busy_q;
  logic                                c_free_q;
  sf_way_t                             c_free_way_q;
  logic                                c_victim_q;
  sf_way_t                             c_victim_way_q;
  sf_set_entries_t                     d_entries_q;
  decision_t                           d_dec_q;
  set_report_t                         d_report_q;
  logic                                d_ce_any_q;
  logic            [         SfWayW:0] d_ce_count_q;
  logic            [         SfWayW:0] ce_extra_q;
  logic                                d_may_write_q;
  sf_way_t                             start_way_q;
  logic                                err_valid_q;
  err_report_t                         err_q;
  logic                                set_err_valid_q;
  err_report_t                         set_err_q;
  logic                                lock_valid_q;
  page_addr_t                          lock_page_q;

  // Stage A
  logic            [NumHeldStages-1:0] held_valid;
  sf_set_t         [NumHeldStages-1:0] held_set;
  sf_bank_t                            r_bank;
  sf_bank_t                            d_bank;
  logic                                r_stall;
  logic                                r_advance;
  logic                                r_open;
  logic                                c_writes;
  stage_op_t                           pick;

  // Stage R
  stage_op_t                           r_pass;
  logic                                r_lookup;
  trk_mask_t                           r_cam_match;
  cam_hit_t                            r_hit;

  // Stage E
  logic                                e_tracked;
  sf_way_mask_t                        e_busy;
  sf_way_mask_t                        e_locked_ways;
  logic                                e_free;
  sf_way_t                             e_free_way;
  logic                                e_victim;
  sf_way_t                             e_victim_way;
  // The line's own way is found in C
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                e_hit;
  sf_way_t                             e_hit_way;
  /* verilator lint_on UNUSEDSIGNAL */
  sf_set_entries_t                     e_entries;

  // Stage C
  decision_t                           c_dec;
  sf_way_mask_t                        c_ce;
  logic            [         SfWayW:0] c_ce_count;
  logic            [         SfWayW:0] ce_extra_d;
  set_report_t                         c_report;

  // Stage D
  logic                                d_alloc_op;
  logic                                d_purge;
  cam_hit_t                            c_hit_next;
  trk_mask_t                           c_hit_mask;
  sf_way_mask_t                        c_wr_sel;
  logic                                d_hit_leaves;
  logic                                d_hit_moves;
  logic                                d_hit_comes;
  trk_idx_t                            d_moved_to;
  cam_hit_t                            d_hit;
  logic                                d_active;
  logic                                d_uncorrectable;
  logic                                d_recovery;
  logic                                d_on_locked_page;
  logic                                d_victim_locked;
  logic                                d_exempt;
  logic                                d_page_wait;
  logic                                d_suspend;
  logic                                d_flush;
  logic                                d_decided;
  logic                                d_purge_stop;
  logic                                d_place;
  logic                                d_park;
  logic                                d_take_victim;
  logic                                d_apply;
  flow_e                               flush_flow;
  trk_alloc_t                          alloc;
  sf_code_t                            new_code;
  sf_code_t        [       SfWays-1:0] kept_code;
  logic                                err_valid_d;
  err_report_t                         err_d;
  logic                                set_err_valid_d;
  err_report_t                         set_err_d;

  // Table of poisoned lines
  logic                                table_hit;
  poison_idx_t                         table_slot;
  sf_entry_t                           table_entry;
  logic                                table_wr;
  logic                                table_new;
  line_addr_t                          table_addr;
  sf_entry_t                           table_wr_entry;
  logic                                victim_mark;
  logic                                table_take;
  logic                                e_scan_hit;
  logic                                e_scan_more;
  poison_idx_t                         e_scan_slot;
  victim_info_t                        e_scan_line;
  logic                                e_scan_held;
  logic                                c_scan_hit_q;
  logic                                c_scan_more_q;
  poison_idx_t                         c_scan_slot_q;
  victim_info_t                        c_scan_line_q;
  logic                                c_scan_held_q;

  // Take the check bits of an entry's code, whose data bits are the entry itself
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sf_check_t code_check(sf_code_t code);
    return code[SfCodeW-1:SfEntryW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Move a carried hit to the waiter that takes over its line, or drop it
  function automatic cam_hit_t follow_line(cam_hit_t hit, trk_mask_t retire,
                                           trk_mask_t handover_valid,
                                           trk_idx_t [NumTrackers-1:0] handover_idx);
    cam_hit_t moved;
    moved = hit;
    if (hit.valid && retire[hit.trk]) begin
      moved.valid = handover_valid[hit.trk];
      moved.trk   = handover_idx[hit.trk];
    end
    return moved;
  endfunction

  // Operations that hold their set
  assign held_valid = {r_q.valid, e_q.valid, c_q.valid, d_q.valid};
  assign held_set = {r_q.set, e_q.set, c_q.set, d_q.set};

  // Stall R and A for a write in D to the bank that R reads, from registered state only
  assign r_bank = set_bank(r_q.set);
  assign d_bank = set_bank(d_q.set);
  assign r_stall = r_q.valid && d_q.valid && d_may_write_q && (r_bank == d_bank);
  assign r_advance = r_q.valid && !r_stall;
  assign r_open = !r_q.valid || !r_stall;

  // Prefer another bank than C when C will likely write
  assign c_writes = c_q.valid && ((c_ce_q | c_ue_q) != '0 || c_q.op.src == OpRepair || c_q.purge ||
      (c_q.op.src inside {OpPort, OpWake} && c_q.op.req.op != ReqReadOnce));

  nhn_pipe_pick u_pick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enter_i           (r_open && !sf_busy_i),
      .held_valid_i      (held_valid),
      .held_set_i        (held_set),
      .c_writes_i        (c_writes),
      .c_bank_i          (set_bank(c_q.set)),
      .port_req_valid_i  (port_req_valid_i),
      .port_req_i        (port_req_i),
      .port_req_granted_i(port_req_granted_i),
      .port_req_ready_o  (port_req_ready_o),
      .a_new_avail_i     (a_new_avail_i),
      .a_trk_idx_i       (a_trk_idx_i),
      .a_take_o          (a_take_o),
      .a_take_granted_o  (a_take_granted_o),
      .a_take_port_o     (a_take_port_o),
      .wake_valid_i      (wake_valid_i),
      .wake_trk_i        (wake_trk_i),
      .wake_req_i        (wake_req_i),
      .wake_ready_o      (wake_ready_o),
      .repair_valid_i    (repair_valid_i),
      .repair_trk_i      (repair_trk_i),
      .repair_addr_i     (repair_addr_i),
      .repair_i          (repair_i),
      .repair_kind_i     (repair_kind_i),
      .repair_ready_o    (repair_ready_o),
      .mark_valid_i      (mark_valid_i),
      .mark_addr_i       (mark_addr_i),
      .mark_ready_o      (mark_ready_o),
      .scrub_req_i       (scrub_req_i),
      .scrub_set_i       (scrub_set_i),
      .scrub_ack_o       (scrub_ack_o),
      .purge_req_i       (purge_req_i),
      .purge_set_i       (purge_set_i),
      .purge_region_i    (purge_region_i),
      .purge_ack_o       (purge_ack_o),
      .rcv_hold_i        (rcv_active_i || rcv_start_o),
      .pick_o            (pick)
  );

  // Read the filter in R
  assign sf_rd_en_o  = r_advance;
  assign sf_rd_set_o = r_q.set;

  always_comb begin
    r_pass       = r_q;
    r_pass.valid = r_advance;
  end

  // Compare the line with every active tracker
  assign r_lookup = r_q.op.src inside {OpPort, OpWake};

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      r_cam_match[t] = r_lookup && cam_valid_i[t] && (cam_addr_i[t] == r_q.op.req.addr);
    end
  end

  // Apply this cycle's retirements to the fresh hit
  always_comb begin
    r_hit = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (r_cam_match[t] && (!retire_i[t] || handover_valid_i[t])) begin
        r_hit.valid = 1'b1;
        r_hit.trk   = r_hit.trk | (retire_i[t] ? handover_idx_i[t] : trk_idx_t'(t));
      end
    end
  end

  // Mark the ways held by other trackers in this set, a cycle early and so conservatively. An
  // operation without a tracker (scrub, purge, the sequencer's mark) sees every held way.
  assign e_tracked = (e_q.op.src inside {OpPort, OpWake, OpRepair}) && !e_q.mark;

  always_comb begin
    e_busy = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (way_valid_i[t] && (trk_set_i[t] == e_q.set) &&
          !(e_tracked && (trk_idx_t'(t) == e_q.op.trk))) begin
        e_busy[trk_way_i[t]] = 1'b1;
      end
    end
  end

  // Treat an uncorrectable way as invalid
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      e_entries[w] = sf_rd_ue_i[w] ? sf_entry_t'('0) : sf_rd_entries_i[w];
    end
  end

  // Find the ways whose line is on the locked page. E compares with the lock of the cycle
  // before, to keep the lock input off the victim choice, and D parks a request whose victim
  // became locked since.
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      e_locked_ways[w] = lock_valid_q && e_entries[w].valid &&
          (line_page({e_entries[w].tag, e_q.set}) == lock_page_q);
    end
  end

  // Choose a free way and a victim in E, so that C only compares tags and decides. A locked
  // way holds a valid line, so it is never free, and it is kept out of the victims as if busy.
  nhn_sf_victim u_way_pick (
      .entries_i   (e_entries),
      .tag_i       (line_tag(e_q.op.req.addr)),
      .busy_i      (e_busy | e_locked_ways),
      .start_way_i (start_way_q),
      .hit_o       (e_hit),
      .hit_way_o   (e_hit_way),
      .free_o      (e_free),
      .free_way_o  (e_free_way),
      .victim_o    (e_victim),
      .victim_way_o(e_victim_way)
  );

  // Look the line up in the table of poisoned lines in E, for C
  nhn_pipe_poison u_poison (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_addr_i (e_q.op.req.addr),
      .hit_o         (table_hit),
      .slot_o        (table_slot),
      .entry_o       (table_entry),
      .wr_en_i       (table_wr),
      .wr_new_i      (table_new),
      .wr_slot_i     (d_dec_q.table_slot),
      .wr_addr_i     (table_addr),
      .wr_entry_i    (table_wr_entry),
      .scan_set_i    (r_q.set),
      .scan_region_i (r_q.region),
      .scan_hit_o    (e_scan_hit),
      .scan_more_o   (e_scan_more),
      .scan_slot_o   (e_scan_slot),
      .scan_line_o   (e_scan_line),
      .clear_i       (d_purge),
      .clear_set_i   (d_q.set),
      .clear_region_i(d_q.region),
      .take_i        (table_take),
      .take_slot_i   (d_dec_q.table_slot),
      .region_lock_o (poison_lock_o)
  );

  // Hold back a table line that a tracker still works on, as a busy way is held back
  always_comb begin
    e_scan_held = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (cam_valid_i[t] && (cam_addr_i[t] == e_scan_line.addr)) begin
        e_scan_held = 1'b1;
      end
    end
  end

  // Select ways and decide in C
  nhn_pipe_select u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .c_i            (c_q),
      .entries_i      (c_entries_q),
      .ce_i           (c_ce_q),
      .ue_i           (c_ue_q),
      .busy_i         (c_busy_q),
      .free_i         (c_free_q),
      .free_way_i     (c_free_way_q),
      .victim_i       (c_victim_q),
      .victim_way_i   (c_victim_way_q),
      .table_hit_i    (table_hit),
      .table_slot_i   (table_slot),
      .table_entry_i  (table_entry),
      .scan_hit_i     (c_scan_hit_q),
      .scan_more_i    (c_scan_more_q),
      .scan_held_i    (c_scan_held_q),
      .scan_slot_i    (c_scan_slot_q),
      .scan_line_i    (c_scan_line_q),
      .region_mode_i  (region_mode_i),
      .region_locked_i(region_locked_i),
      .keyid_locked_i (keyid_locked_i),
      .port_fenced_i  (port_fenced_i),
      .dec_o          (c_dec),
      .report_o       (c_report),
      .ce_o           (c_ce),
      .ce_count_o     (c_ce_count)
  );

  // Carry the hit into D as a mask, and the decided way as a one-hot select, so
  // that D applies its own cycle's retirements with a few gates
  assign c_hit_next = follow_line(c_hit_q, retire_i, handover_valid_i, handover_idx_i);

  always_comb begin
    c_hit_mask = '0;
    if (c_hit_next.valid) begin
      c_hit_mask[c_hit_next.trk] = 1'b1;
    end
    c_wr_sel = '0;
    if (c_q.valid && c_dec.wr_valid) begin
      c_wr_sel[c_dec.wr_way] = 1'b1;
    end
  end

  // Decide in D with this cycle's retirements and reserve
  assign d_alloc_op = d_q.valid && (d_q.op.src inside {OpPort, OpWake});
  assign d_purge = d_q.valid && d_q.purge;

  always_comb begin
    d_moved_to = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (d_hit_mask_q[t] && handover_valid_i[t]) begin
        d_moved_to = d_moved_to | handover_idx_i[t];
      end
    end
  end

  // Compare the one moved hit with the operation's tracker, rather than every
  // hand-over, which keeps the fan-out of the tracker index low
  assign d_hit_leaves = (d_hit_mask_q & retire_i) != '0;
  assign d_hit_moves = (d_hit_mask_q & handover_valid_i) != '0;
  assign d_hit_comes = d_hit_moves && (d_moved_to == d_q.op.trk);
  assign d_hit.valid = d_hit_q.valid && !(d_hit_leaves && !d_hit_moves);
  assign d_hit.trk = d_hit_moves ? d_moved_to : d_hit_q.trk;
  assign d_active = !d_hit_q.valid || d_self_q || (d_hit_leaves && (!d_hit_moves || d_hit_comes));

  // Start the recovery on an uncorrectable way, unless it runs already
  assign d_uncorrectable = d_q.valid && d_report_q.valid && (d_report_q.cls == ErrSfUncorrectable);
  assign rcv_start_o = d_uncorrectable && !rcv_active_i;
  assign d_recovery = rcv_active_i || d_uncorrectable;

  // Hold a request that would become the active tracker on the locked page, or in recovery.
  // WriteBack and Evict are served in recovery without the filter.
  assign d_on_locked_page = page_lock_valid_i && (line_page(d_q.op.req.addr) == page_lock_page_i);
  assign d_exempt = d_q.op.req.op inside {ReqWriteBack, ReqEvict};
  assign d_page_wait = d_alloc_op && d_active && d_on_locked_page;
  assign d_suspend = d_alloc_op && d_active && !d_on_locked_page && d_recovery && !d_exempt;
  assign d_flush = d_alloc_op && d_active && !d_on_locked_page && d_recovery && d_exempt;
  assign d_decided = !(d_alloc_op && (d_on_locked_page || d_recovery));

  // End a purge that starts the recovery without touching the set
  assign d_purge_stop = d_purge && rcv_start_o;

  // Park a request whose victim line was locked after C chose it
  assign d_victim_locked = d_alloc_op && page_lock_valid_i && (line_page(
      d_dec_q.victim.addr
  ) == page_lock_page_i);
  assign d_park = d_dec_q.no_way || (d_dec_q.need_victim && (!d_rsv_avail_i || d_victim_locked));
  assign d_place = d_active && !d_park && d_decided && !d_purge_stop;
  assign d_take_victim = (d_alloc_op || d_purge) && d_place && d_dec_q.need_victim;
  assign d_apply = d_q.valid && d_place && d_dec_q.wr_valid;

  // Answer WriteBack with WriteGo and Evict with Comp in recovery, keeping the
  // error Comp of a port that may not send them
  always_comb begin
    if (d_dec_q.flow == FlowErrorComp) begin
      flush_flow = FlowErrorComp;
    end else if (d_q.op.req.op == ReqWriteBack) begin
      flush_flow = FlowFlushWriteBack;
    end else begin
      flush_flow = FlowEvict;
    end
  end

  always_comb begin
    alloc      = '0;
    alloc.trk  = d_q.op.trk;
    alloc.kind = AllocActive;
    if (!d_active) begin
      alloc.kind = AllocWait;
    end else if (d_on_locked_page) begin
      alloc.kind = AllocPageWait;
    end else if (d_recovery && !d_exempt) begin
      alloc.kind = AllocSuspend;
    end else if (!d_recovery && d_park) begin
      alloc.kind = AllocPark;
    end
    alloc.line_trk       = d_hit.trk;
    alloc.req            = d_q.op.req;
    alloc.flow           = d_dec_q.flow;
    alloc.snp_targets    = d_dec_q.snp_targets;
    alloc.snp_op         = d_dec_q.snp_op;
    alloc.fwd            = d_dec_q.fwd;
    alloc.owner          = d_dec_q.owner;
    alloc.mem_read       = d_dec_q.mem_read;
    alloc.grant_state    = d_dec_q.grant_state;
    alloc.poison         = d_dec_q.poison;
    alloc.err            = d_dec_q.err;
    alloc.set            = d_q.set;
    alloc.way            = d_dec_q.way;
    alloc.way_valid      = d_dec_q.way_valid && d_place;
    alloc.holders_before = d_dec_q.holders_before;
    alloc.unique_before  = d_dec_q.unique_before;
    alloc.owner_before   = d_dec_q.owner_before;
    alloc.victim         = d_dec_q.victim;
    alloc.victim.valid   = d_take_victim;
    alloc.victim.trk     = d_rsv_idx_i;
    if (d_flush) begin
      alloc.flow = flush_flow;
      alloc.snp_targets = '0;
      alloc.fwd = 1'b0;
      alloc.owner = '0;
      alloc.mem_read = 1'b0;
      alloc.grant_state = StateI;
      alloc.poison = 1'b0;
      alloc.err            = flush_flow == FlowErrorComp ||
          (d_dec_q.fenced && flush_flow == FlowFlushWriteBack);
      alloc.holders_before = '0;
      alloc.unique_before = 1'b0;
      alloc.owner_before = '0;
    end
  end

  assign alloc_valid_o  = d_alloc_op;

  // Count requests answered for a locked key ID or region, or an initializing region
  assign lock_refused_o = d_alloc_op && d_active && d_decided && d_dec_q.lock_refused;
  assign alloc_o        = alloc;
  assign d_take_rsv_o   = d_take_victim;

  // Write the whole set with the decided way and every corrected way. An uncorrectable way is
  // written back invalid, so that the entry is recorded once and not again by every later
  // operation on the set before the recovery clears the filter.
  assign sf_wr_en_o     = d_q.valid && (d_apply || d_ce_any_q || d_uncorrectable);
  assign sf_wr_set_o    = d_q.set;

  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      sf_wr_entries_o[w] = (d_wr_sel_q[w] && d_place) ? d_dec_q.wr_entry : d_entries_q[w];
    end
  end

  // Encode the new entry and every kept way from registers, and choose the check bits with the
  // same select as the data, so that the encoders stay off the path through d_place
  nhn_secded_enc #(
      .DataW(SfEntryW)
  ) u_new_enc (
      .data_i(d_dec_q.wr_entry),
      .code_o(new_code)
  );

  for (genvar w = 0; w < SfWays; w++) begin : g_kept_enc
    nhn_secded_enc #(
        .DataW(SfEntryW)
    ) u_enc (
        .data_i(d_entries_q[w]),
        .code_o(kept_code[w])
    );

    assign sf_wr_check_o[w] = code_check((d_wr_sel_q[w] && d_place) ? new_code : kept_code[w]);
  end

  // Write a table line decided in C, or enter a poisoned victim, which would
  // otherwise lose its mark with its way
  assign victim_mark = d_take_victim && !d_purge && d_dec_q.victim.poison;
  assign table_take = d_take_victim && d_purge && d_dec_q.table_victim;
  assign table_wr = (d_q.valid && d_place && d_dec_q.table_wr) || victim_mark;
  assign table_new = victim_mark || d_dec_q.table_new;
  assign table_addr = victim_mark ? d_dec_q.victim.addr : d_q.op.req.addr;

  always_comb begin
    table_wr_entry = d_dec_q.wr_entry;
    if (victim_mark) begin
      table_wr_entry        = '0;
      table_wr_entry.valid  = 1'b1;
      table_wr_entry.owner  = d_dec_q.victim.owner;
      table_wr_entry.poison = 1'b1;
    end
    // Enter a line of an initializing region without its mark, which the purge clears, so
    // that a victim whose back-invalidation timed out keeps only its silent cores
    if (region_init_i[line_region(table_addr)]) begin
      table_wr_entry.poison = 1'b0;
    end
  end

  assign repair_done_o = d_q.valid && (d_q.op.src == OpRepair) && !d_q.mark;
  assign repair_done_trk_o = d_q.op.trk;
  assign mark_done_o = d_q.valid && d_q.mark;

  // Finish a purge, asking for the set again while a region line may be left in it
  assign purge_done_o = d_purge;
  assign purge_more_o      = d_purge && (d_dec_q.purge_more || d_park ||
                                         (d_purge_stop && d_dec_q.need_victim));

  // Report the operation's own error and the set's error on separate ports
  always_comb begin
    err_valid_d = d_alloc_op && d_active && (d_decided || d_flush) && d_dec_q.report;
    err_d       = '0;
    err_d.cls   = d_dec_q.report_cls;
    err_d.addr  = d_q.op.req.addr;
    err_d.keyid = d_q.op.req.keyid;
    err_d.port  = d_q.op.req.port;
  end

  always_comb begin
    set_err_valid_d = d_q.valid && d_report_q.valid;
    set_err_d       = '0;
    set_err_d.cls   = d_report_q.cls;
    set_err_d.addr  = d_report_q.addr;
    set_err_d.keyid = d_q.op.req.keyid;
    set_err_d.port  = d_q.op.req.port;
  end

  // Count the corrected ways that the set report leaves out
  assign ce_extra_d = !d_q.valid ? '0 :
      d_ce_count_q - (SfWayW + 1)'(set_err_valid_d && (set_err_d.cls == ErrCorrectable));

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign set_err_valid_o = set_err_valid_q;
  assign set_err_o = set_err_q;
  assign ce_extra_o = ce_extra_q;
  assign idle_o = !(r_q.valid || e_q.valid || c_q.valid || d_q.valid);

  // Advance the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q             <= '0;
      e_q             <= '0;
      c_q             <= '0;
      d_q             <= '0;
      e_hit_q         <= '0;
      c_hit_q         <= '0;
      d_hit_q         <= '0;
      d_hit_mask_q    <= '0;
      d_self_q        <= 1'b0;
      d_wr_sel_q      <= '0;
      c_entries_q     <= '0;
      c_ce_q          <= '0;
      c_ue_q          <= '0;
      c_busy_q        <= '0;
      c_free_q        <= 1'b0;
      c_free_way_q    <= '0;
      c_victim_q      <= 1'b0;
      c_victim_way_q  <= '0;
      c_scan_hit_q    <= 1'b0;
      c_scan_more_q   <= 1'b0;
      c_scan_slot_q   <= '0;
      c_scan_line_q   <= '0;
      c_scan_held_q   <= 1'b0;
      d_entries_q     <= '0;
      d_dec_q         <= '0;
      d_report_q      <= '0;
      d_ce_any_q      <= 1'b0;
      d_ce_count_q    <= '0;
      ce_extra_q      <= '0;
      d_may_write_q   <= 1'b0;
      start_way_q     <= '0;
      err_valid_q     <= 1'b0;
      err_q           <= '0;
      set_err_valid_q <= 1'b0;
      set_err_q       <= '0;
      lock_valid_q    <= 1'b0;
      lock_page_q     <= '0;
    end else begin
      if (r_open) begin
        r_q <= pick;
      end

      e_q            <= r_pass;
      e_hit_q        <= r_hit;

      c_q            <= e_q;
      c_hit_q        <= follow_line(e_hit_q, retire_i, handover_valid_i, handover_idx_i);
      c_entries_q    <= e_entries;
      c_ce_q         <= e_q.valid ? sf_rd_ce_i : '0;
      c_ue_q         <= e_q.valid ? sf_rd_ue_i : '0;
      c_busy_q       <= e_busy;
      c_free_q       <= e_free;
      c_free_way_q   <= e_free_way;
      c_victim_q     <= e_victim;
      c_victim_way_q <= e_victim_way;
      c_scan_hit_q   <= e_q.valid && e_q.purge && e_scan_hit;
      c_scan_more_q  <= e_scan_more;
      c_scan_slot_q  <= e_scan_slot;
      c_scan_line_q  <= e_scan_line;
      c_scan_held_q  <= e_scan_held;

      d_q            <= c_q;
      d_hit_q        <= c_hit_next;
      d_hit_mask_q   <= c_hit_mask;
      d_self_q       <= c_hit_next.valid && (c_hit_next.trk == c_q.op.trk);
      d_wr_sel_q     <= c_wr_sel;
      d_entries_q    <= c_entries_q;
      d_dec_q        <= c_dec;
      d_report_q     <= c_report;
      d_ce_any_q     <= c_ce != '0;
      d_ce_count_q   <= c_q.valid ? c_ce_count : '0;
      d_may_write_q  <= c_q.valid && (c_dec.wr_valid || (c_ce_q | c_ue_q) != '0);

      // Rotate the search start after each way taken
      if (d_alloc_op && d_place && d_dec_q.takes_way) begin
        start_way_q <= start_way_q + 1'b1;
      end

      err_valid_q     <= err_valid_d;
      err_q           <= err_d;
      set_err_valid_q <= set_err_valid_d;
      set_err_q       <= set_err_d;
      ce_extra_q      <= ce_extra_d;

      lock_valid_q    <= page_lock_valid_i;
      lock_page_q     <= page_lock_page_i;
    end
  end

  // One operation per set in R to D
  for (genvar a = 0; a < NumHeldStages; a++) begin : g_interlock
    for (genvar b = a + 1; b < NumHeldStages; b++) begin : g_pair
      `NHN_ASSERT(set_interlock, held_valid[a] && held_valid[b] |-> held_set[a] != held_set[b],
                  clk_i, rst_ni)
    end
  end

  // Filter access
  `NHN_ASSERT(no_bank_conflict, sf_rd_en_o && sf_wr_en_o |-> set_bank(sf_rd_set_o) != set_bank(
                                sf_wr_set_o), clk_i, rst_ni)
  `NHN_ASSERT(idle_while_busy, sf_busy_i |-> !sf_rd_en_o && !sf_wr_en_o && !pick.valid, clk_i,
              rst_ni)
  `NHN_ASSERT(data_after_read, e_q.valid |-> $past(sf_rd_en_o) && $past(sf_rd_set_o) == e_q.set,
              clk_i, rst_ni)

  // Line CAM contract
  `NHN_ASSERT_ONEHOT0(one_cam_hit, r_cam_match, clk_i, rst_ni)
  `NHN_ASSERT(retire_only_active, (retire_i & ~cam_valid_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(handover_only_on_retire, (handover_valid_i & ~retire_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(carried_hit_active_e, e_q.valid && e_hit_q.valid |-> cam_valid_i[e_hit_q.trk], clk_i,
              rst_ni)
  `NHN_ASSERT(carried_hit_active_c, c_q.valid && c_hit_q.valid |-> cam_valid_i[c_hit_q.trk], clk_i,
              rst_ni)
  `NHN_ASSERT(
      write_select_matches,
      d_wr_sel_q == (d_q.valid && d_dec_q.wr_valid ? sf_way_mask_t'(1) << d_dec_q.wr_way : '0),
      clk_i, rst_ni)
  `NHN_ASSERT(hit_mask_matches,
              d_hit_mask_q == (d_hit_q.valid ? trk_mask_t'(1) << d_hit_q.trk : '0), clk_i, rst_ni)
`ifndef SYNTHESIS
  cam_hit_t d_hit_check;

  assign d_hit_check = follow_line(d_hit_q, retire_i, handover_valid_i, handover_idx_i);
`endif

  `NHN_ASSERT(
      hit_follows_line,
      d_q.valid |-> d_hit.valid == d_hit_check.valid && (!d_hit.valid || d_hit.trk == d_hit_check.trk),
      clk_i, rst_ni)
  `NHN_ASSERT(carried_hit_active_d, d_q.valid && d_hit_q.valid |-> cam_valid_i[d_hit_q.trk], clk_i,
              rst_ni)

  // Allocation
  `NHN_ASSERT(alloc_with_tracker,
              alloc_valid_o && d_q.op.src == OpPort |-> !cam_valid_i[alloc.trk], clk_i, rst_ni)
  `NHN_ASSERT(victim_with_reserve, d_take_rsv_o |-> d_rsv_avail_i && alloc.kind == AllocActive,
              clk_i, rst_ni)
  `NHN_ASSERT(victim_with_operation, alloc_o.victim.valid |-> alloc_valid_o || purge_done_o, clk_i,
              rst_ni)
  `NHN_ASSERT(purge_without_allocation, purge_done_o |-> !alloc_valid_o && !repair_done_o, clk_i,
              rst_ni)
`ifndef SYNTHESIS
  region_t d_victim_region;

  assign d_victim_region = line_region(alloc_o.victim.addr);
`endif

  `NHN_ASSERT(purge_victim_in_region, d_purge && d_take_rsv_o |-> d_victim_region == d_q.region,
              clk_i, rst_ni)
  `NHN_ASSERT(victim_tracker_idle, d_take_rsv_o |-> !cam_valid_i[d_rsv_idx_i], clk_i, rst_ni)
  `NHN_ASSERT(victim_way_valid,
              d_take_rsv_o && !d_dec_q.table_victim |-> d_entries_q[d_dec_q.way].valid, clk_i,
              rst_ni)
  `NHN_ASSERT(table_victim_on_purge, d_q.valid && d_dec_q.table_victim |-> d_purge, clk_i, rst_ni)
  `NHN_ASSERT(way_only_when_active, alloc_valid_o && alloc.way_valid |-> alloc.kind == AllocActive,
              clk_i, rst_ni)
  `NHN_ASSERT(wait_names_other,
              alloc_valid_o && alloc.kind == AllocWait |-> alloc.line_trk != alloc.trk, clk_i,
              rst_ni)

  // Page lock
`ifndef SYNTHESIS
  logic alloc_on_locked_page;
  logic victim_on_locked_page;

  assign alloc_on_locked_page = page_lock_valid_i && line_page(
      alloc_o.req.addr
  ) == page_lock_page_i;
  assign victim_on_locked_page = page_lock_valid_i && line_page(
      alloc_o.victim.addr
  ) == page_lock_page_i;
`endif

  `NHN_ASSERT(no_active_on_locked_page,
              alloc_valid_o && alloc_o.kind == AllocActive |-> !alloc_on_locked_page, clk_i, rst_ni)
  `NHN_ASSERT(no_victim_on_locked_page,
              alloc_o.victim.valid && !d_purge |-> !victim_on_locked_page, clk_i, rst_ni)
  `NHN_ASSERT(page_wait_when_locked,
              alloc_valid_o && alloc_o.kind == AllocPageWait |-> alloc_on_locked_page, clk_i,
              rst_ni)

  // Recovery
  `NHN_ASSERT(no_start_while_active, rcv_start_o |-> !rcv_active_i, clk_i, rst_ni)
  `NHN_ASSERT(start_on_uncorrectable,
              rcv_start_o |-> d_q.valid && d_report_q.valid && d_report_q.cls == ErrSfUncorrectable,
              clk_i, rst_ni)
  `NHN_ASSERT(suspend_in_recovery,
              alloc_valid_o && alloc_o.kind == AllocSuspend |-> rcv_active_i || rcv_start_o, clk_i,
              rst_ni)
  `NHN_ASSERT(
      flush_without_filter,
      d_flush |-> !d_apply && !table_wr && !d_take_rsv_o && !alloc_o.way_valid && alloc_o.snp_targets == '0,
      clk_i, rst_ni)
  `NHN_ASSERT(flush_write_only_corrections,
              d_flush && sf_wr_en_o |-> sf_wr_entries_o == d_entries_q, clk_i, rst_ni)
  `NHN_ASSERT(
      held_request_quiet,
      d_page_wait || d_suspend |-> !d_apply && !table_wr && !d_take_rsv_o && !lock_refused_o,
      clk_i, rst_ni)
  `NHN_ASSERT(purge_stop_quiet, d_purge_stop |-> !d_apply && !d_take_rsv_o, clk_i, rst_ni)
  `NHN_ASSERT(mark_not_repair, mark_done_o |-> !repair_done_o && !alloc_valid_o, clk_i, rst_ni)

  // Table of poisoned lines
  `NHN_ASSERT(one_table_write, victim_mark |-> !(d_place && d_dec_q.table_wr), clk_i, rst_ni)
  `NHN_ASSERT(table_or_filter, d_q.valid && d_dec_q.table_wr |-> !d_dec_q.wr_valid, clk_i, rst_ni)

  // Scrubber handshake, which a clear may withdraw
  `NHN_ASSERT(scrub_request_hold, scrub_req_i && !scrub_ack_o |=> scrub_req_i || sf_busy_i, clk_i,
              rst_ni)
  `NHN_ASSERT(scrub_set_hold, scrub_req_i && !scrub_ack_o |=> !scrub_req_i || $stable(scrub_set_i),
              clk_i, rst_ni)

  // Purge handshake, which a clear may withdraw
`ifndef SYNTHESIS
  logic                      purge_waits;
  logic [SfSetW+RegionW-1:0] purge_target;

  assign purge_waits  = purge_req_i && !purge_ack_o;
  assign purge_target = {purge_set_i, purge_region_i};
`endif

  `NHN_ASSERT(purge_request_hold, purge_waits |=> purge_req_i || sf_busy_i, clk_i, rst_ni)
  `NHN_ASSERT(purge_target_hold, purge_waits |=> !purge_req_i || $stable(purge_target), clk_i,
              rst_ni)

  // Outputs
  `NHN_ASSERT_KNOWN(control_known, {
                    port_req_ready_o, a_take_o, d_take_rsv_o, wake_ready_o, repair_ready_o,
                    repair_done_o, mark_ready_o, mark_done_o, rcv_start_o, alloc_valid_o,
                    sf_rd_en_o, sf_wr_en_o, scrub_ack_o, purge_ack_o, purge_done_o, purge_more_o,
                    alloc_o.victim.valid, err_valid_o, set_err_valid_o, idle_o}, clk_i, rst_ni)
  `NHN_ASSERT(alloc_known, alloc_valid_o || alloc_o.victim.valid |-> !$isunknown(alloc_o), clk_i,
              rst_ni)
  `NHN_ASSERT(write_known, sf_wr_en_o |-> !$isunknown({sf_wr_set_o, sf_wr_entries_o}), clk_i,
              rst_ni)
  `NHN_ASSERT(error_known, err_valid_o |-> !$isunknown(err_o), clk_i, rst_ni)
  `NHN_ASSERT(set_error_known, set_err_valid_o |-> !$isunknown(set_err_o), clk_i, rst_ni)
  `NHN_ASSERT(own_error_class,
              err_valid_o |-> err_o.cls != ErrCorrectable && err_o.cls != ErrSfUncorrectable,
              clk_i, rst_ni)

endmodule
