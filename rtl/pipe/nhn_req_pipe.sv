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
    // Poison marks and MAC mismatch checks of the re-encryption sequencer
    input  logic                              mark_valid_i,
    input  line_mark_t                        mark_i,
    output logic                              mark_ready_o,
    output logic                              mark_done_o,
    // Page locked for re-encryption
    input  logic                              page_lock_valid_i,
    input  page_addr_t                        page_lock_page_i,
    // Recovery sequence and fenced cores
    output logic                              rcv_start_o,
    input  logic                              rcv_active_i,
    input  core_mask_t                        fenced_i,
    output core_mask_t                        fence_req_o,
    // Line CAM, marked trackers and busy ways from the trackers
    input  trk_mask_t                         cam_valid_i,
    input  line_addr_t      [NumTrackers-1:0] cam_addr_i,
    input  trk_mask_t                         cam_mark_i,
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
    output logic                              idle_o,
    output logic                              empty_o
);

  // Stage R and the operations further on
  stage_op_t                           r_q;
  stage_op_t                           c_q;
  // Later stages are read here for their set, and E also for its line
  /* verilator lint_off UNUSEDSIGNAL */
  stage_op_t                           e_q;
  stage_op_t                           d_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage A
  logic            [NumHeldStages-1:0] held_valid;
  logic            [NumHeldStages-1:0] held_scrub;
  sf_set_t         [NumHeldStages-1:0] held_set;
  sf_bank_t                            r_bank;
  sf_bank_t                            d_bank;
  logic                                d_may_write;
  logic                                r_stall;
  logic                                r_advance;
  logic                                r_open;
  logic                                c_writes;
  stage_op_t                           pick;

  // Stage C inputs
  cam_hit_t                            c_hit_q;
  logic                                c_marked_q;
  sf_set_entries_t                     c_entries_q;
  sf_way_mask_t                        c_ce_q;
  sf_way_mask_t                        c_ue_q;
  sf_way_mask_t                        c_busy_q;
  logic                                c_free_q;
  sf_way_t                             c_free_way_q;
  logic                                c_victim_q;
  sf_way_t                             c_victim_way_q;
  logic                                c_scan_hit_q;
  logic                                c_scan_more_q;
  poison_idx_t                         c_scan_slot_q;
  victim_info_t                        c_scan_line_q;
  logic                                c_scan_held_q;
  logic                                c_purge_trk_q;
  sf_way_t                             start_way;

  // Stage C
  decision_t                           c_dec;
  sf_way_mask_t                        c_ce;
  logic            [         SfWayW:0] c_ce_count;
  set_report_t                         c_report;

  // Table of poisoned lines
  logic                                table_hit;
  poison_idx_t                         table_slot;
  sf_entry_t                           table_entry;
  logic                                table_wr;
  logic                                table_new;
  poison_idx_t                         table_wr_slot;
  line_addr_t                          table_addr;
  sf_entry_t                           table_wr_entry;
  logic                                table_clear;
  logic                                table_take;
  logic                                table_drop;
  logic                                e_scan_hit;
  logic                                e_scan_more;
  poison_idx_t                         e_scan_slot;
  victim_info_t                        e_scan_line;
  logic                                table_full;

  // Fences of silent cores of victims in initializing regions
  logic                                victim_take_q;
  trk_idx_t                            victim_idx_q;
  logic                                port_take_q;
  trk_idx_t                            port_idx_q;
  trk_mask_t                           victim_trk_q;
  core_mask_t                          e_init_fence;
  core_mask_t                          c_init_fence_q;

  // Operations that hold their set
  assign held_valid = {r_q.valid, e_q.valid, c_q.valid, d_q.valid};
  assign held_set = {r_q.set, e_q.set, c_q.set, d_q.set};

  // Stall R and A for a write in D to the bank that R reads, from registered state only
  assign r_bank = set_bank(r_q.set);
  assign d_bank = set_bank(d_q.set);
  assign r_stall = r_q.valid && d_q.valid && d_may_write && (r_bank == d_bank);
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
      .mark_i            (mark_i),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q <= '0;
    end else if (r_open) begin
      r_q <= pick;
    end
  end

  // Read the filter in R
  assign sf_rd_en_o  = r_advance;
  assign sf_rd_set_o = r_q.set;

  // Compare with the trackers in R and choose ways in E
  nhn_pipe_lookup u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .r_i              (r_q),
      .r_advance_i      (r_advance),
      .cam_valid_i      (cam_valid_i),
      .cam_addr_i       (cam_addr_i),
      .cam_mark_i       (cam_mark_i),
      .way_valid_i      (way_valid_i),
      .trk_set_i        (trk_set_i),
      .trk_way_i        (trk_way_i),
      .retire_i         (retire_i),
      .handover_valid_i (handover_valid_i),
      .handover_idx_i   (handover_idx_i),
      .sf_rd_entries_i  (sf_rd_entries_i),
      .sf_rd_ce_i       (sf_rd_ce_i),
      .sf_rd_ue_i       (sf_rd_ue_i),
      .page_lock_valid_i(page_lock_valid_i),
      .page_lock_page_i (page_lock_page_i),
      .start_way_i      (start_way),
      .scan_hit_i       (e_scan_hit),
      .scan_more_i      (e_scan_more),
      .scan_slot_i      (e_scan_slot),
      .scan_line_i      (e_scan_line),
      .e_o              (e_q),
      .c_o              (c_q),
      .c_hit_o          (c_hit_q),
      .c_marked_o       (c_marked_q),
      .c_entries_o      (c_entries_q),
      .c_ce_o           (c_ce_q),
      .c_ue_o           (c_ue_q),
      .c_busy_o         (c_busy_q),
      .c_free_o         (c_free_q),
      .c_free_way_o     (c_free_way_q),
      .c_victim_o       (c_victim_q),
      .c_victim_way_o   (c_victim_way_q),
      .c_scan_hit_o     (c_scan_hit_q),
      .c_scan_more_o    (c_scan_more_q),
      .c_scan_slot_o    (c_scan_slot_q),
      .c_scan_line_o    (c_scan_line_q),
      .c_scan_held_o    (c_scan_held_q),
      .c_purge_trk_o    (c_purge_trk_q)
  );

  // Remember which trackers work as victims, so that a repair can be told from a request's.
  // The takes are registered first to keep the decode off the paths through A and D, which is
  // safe because a victim's repair and a port tracker's retirement come many cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_take_q <= 1'b0;
      victim_idx_q  <= '0;
      port_take_q   <= 1'b0;
      port_idx_q    <= '0;
    end else begin
      victim_take_q <= d_take_rsv_o;
      victim_idx_q  <= d_rsv_idx_i;
      port_take_q   <= a_take_o;
      port_idx_q    <= a_trk_idx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_trk_q <= '0;
    end else begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (victim_take_q && (victim_idx_q == trk_idx_t'(t))) begin
          victim_trk_q[t] <= 1'b1;
        end else if (retire_i[t] || (port_take_q && (port_idx_q == trk_idx_t'(t)))) begin
          victim_trk_q[t] <= 1'b0;
        end
      end
    end
  end

  // Find in E the silent cores of a timed-out victim of an initializing region, which its
  // repair lists and which are fenced when the repair is written
  always_comb begin
    e_init_fence = '0;
    if (e_q.valid && (e_q.op.src == OpRepair) && !e_q.mark && (e_q.kind == RepairTable) &&
        victim_trk_q[e_q.op.trk] && region_init_i[line_region(
            e_q.op.req.addr
        )]) begin
      e_init_fence = e_q.op.repair.presence;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_init_fence_q <= '0;
    end else begin
      c_init_fence_q <= e_init_fence;
    end
  end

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
      .wr_slot_i     (table_wr_slot),
      .wr_addr_i     (table_addr),
      .wr_entry_i    (table_wr_entry),
      .scan_set_i    (r_q.set),
      .scan_region_i (r_q.region),
      .scan_hit_o    (e_scan_hit),
      .scan_more_o   (e_scan_more),
      .scan_slot_o   (e_scan_slot),
      .scan_line_o   (e_scan_line),
      .clear_i       (table_clear),
      .clear_set_i   (d_q.set),
      .clear_region_i(d_q.region),
      .take_i        (table_take),
      .take_slot_i   (table_wr_slot),
      .drop_i        (table_drop),
      .full_o        (table_full),
      .region_lock_o (poison_lock_o)
  );

  // Select ways and decide in C
  nhn_pipe_select u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .c_i            (c_q),
      .marked_i       (c_marked_q),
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
      .purge_trk_i    (c_purge_trk_q),
      .region_mode_i  (region_mode_i),
      .region_locked_i(region_locked_i),
      .keyid_locked_i (keyid_locked_i),
      .fenced_i       (fenced_i | c_init_fence_q),
      .dec_o          (c_dec),
      .report_o       (c_report),
      .ce_o           (c_ce),
      .ce_count_o     (c_ce_count)
  );

  // Decide in D with this cycle's retirements and reserve
  nhn_pipe_commit u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .c_i              (c_q),
      .c_hit_i          (c_hit_q),
      .c_entries_i      (c_entries_q),
      .c_ce_i           (c_ce_q),
      .c_ue_i           (c_ue_q),
      .c_dec_i          (c_dec),
      .c_report_i       (c_report),
      .c_ce_corrected_i (c_ce),
      .c_ce_count_i     (c_ce_count),
      .d_o              (d_q),
      .d_may_write_o    (d_may_write),
      .start_way_o      (start_way),
      .cam_valid_i      (cam_valid_i),
      .retire_i         (retire_i),
      .handover_valid_i (handover_valid_i),
      .handover_idx_i   (handover_idx_i),
      .d_rsv_avail_i    (d_rsv_avail_i),
      .d_rsv_idx_i      (d_rsv_idx_i),
      .d_take_rsv_o     (d_take_rsv_o),
      .page_lock_valid_i(page_lock_valid_i),
      .page_lock_page_i (page_lock_page_i),
      .rcv_start_o      (rcv_start_o),
      .rcv_active_i     (rcv_active_i),
      .region_init_i    (region_init_i),
      .fenced_i         (fenced_i),
      .c_init_fence_i   (c_init_fence_q),
      .fence_req_o      (fence_req_o),
      .alloc_valid_o    (alloc_valid_o),
      .alloc_o          (alloc_o),
      .lock_refused_o   (lock_refused_o),
      .sf_wr_en_o       (sf_wr_en_o),
      .sf_wr_set_o      (sf_wr_set_o),
      .sf_wr_entries_o  (sf_wr_entries_o),
      .sf_wr_check_o    (sf_wr_check_o),
      .table_wr_o       (table_wr),
      .table_new_o      (table_new),
      .table_slot_o     (table_wr_slot),
      .table_addr_o     (table_addr),
      .table_entry_o    (table_wr_entry),
      .table_clear_o    (table_clear),
      .table_take_o     (table_take),
      .table_drop_o     (table_drop),
      .table_full_i     (table_full),
      .repair_done_o    (repair_done_o),
      .repair_done_trk_o(repair_done_trk_o),
      .mark_done_o      (mark_done_o),
      .purge_done_o     (purge_done_o),
      .purge_more_o     (purge_more_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o),
      .set_err_valid_o  (set_err_valid_o),
      .set_err_o        (set_err_o),
      .ce_extra_o       (ce_extra_o)
  );

  // Report idle while only scrubs are in R to D and no port offers a request, unless a scrub
  // starts the recovery. A purge counts, as part of its region initialization, and so does a
  // request that waits in A behind a scrub of its set.
  assign held_scrub = {
    (r_q.op.src == OpScrub) && !r_q.purge,
    (e_q.op.src == OpScrub) && !e_q.purge,
    (c_q.op.src == OpScrub) && !c_q.purge,
    (d_q.op.src == OpScrub) && !d_q.purge
  };
  assign idle_o = ((held_valid & ~held_scrub) == '0) && !rcv_start_o && (port_req_valid_i == '0);
  assign empty_o = held_valid == '0;

  // One operation per set in R to D
  for (genvar a = 0; a < NumHeldStages; a++) begin : g_interlock
    for (genvar b = a + 1; b < NumHeldStages; b++) begin : g_pair
      `NHN_ASSERT(set_interlock, held_valid[a] && held_valid[b] |-> held_set[a] != held_set[b],
                  clk_i, rst_ni)
    end
  end

  `NHN_ASSERT(idle_when_empty, empty_o && port_req_valid_i == '0 |-> idle_o, clk_i, rst_ni)

  // Filter access
  `NHN_ASSERT(no_bank_conflict, sf_rd_en_o && sf_wr_en_o |-> set_bank(sf_rd_set_o) != set_bank(
                                sf_wr_set_o), clk_i, rst_ni)
  `NHN_ASSERT(idle_while_busy, sf_busy_i |-> !sf_rd_en_o && !sf_wr_en_o && !pick.valid, clk_i,
              rst_ni)

  // Line CAM contract
  `NHN_ASSERT(retire_only_active, (retire_i & ~cam_valid_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(handover_only_on_retire, (handover_valid_i & ~retire_i) == '0, clk_i, rst_ni)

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
  `NHN_ASSERT_KNOWN(control_known, {port_req_ready_o, a_take_o, d_take_rsv_o, wake_ready_o,
                                    repair_ready_o, repair_done_o, mark_ready_o, mark_done_o,
                                    rcv_start_o, alloc_valid_o, sf_rd_en_o, sf_wr_en_o, scrub_ack_o,
                                    purge_ack_o, purge_done_o, purge_more_o, alloc_o.victim.valid,
                                    err_valid_o, set_err_valid_o, idle_o, empty_o}, clk_i, rst_ni)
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
