// Request pipeline stages R and E

`include "nhn_assert.svh"

module nhn_pipe_lookup
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
  import nhn_mp_pkg::page_addr_t;
  import nhn_mp_pkg::line_page;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Operation in R, read from the filter when it advances
    input  stage_op_t                         r_i,
    input  logic                              r_advance_i,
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
    // Filter data in E
    input  sf_set_entries_t                   sf_rd_entries_i,
    input  sf_way_mask_t                      sf_rd_ce_i,
    input  sf_way_mask_t                      sf_rd_ue_i,
    // Page locked for re-encryption
    input  logic                              page_lock_valid_i,
    input  page_addr_t                        page_lock_page_i,
    // Start of the victim search
    input  sf_way_t                           start_way_i,
    // Table line that a purge can take, found in R
    input  logic                              scan_hit_i,
    input  logic                              scan_more_i,
    input  poison_idx_t                       scan_slot_i,
    input  victim_info_t                      scan_line_i,
    // Operation in E
    output stage_op_t                         e_o,
    // Operation in C and what E found for it
    output stage_op_t                         c_o,
    output cam_hit_t                          c_hit_o,
    output logic                              c_marked_o,
    output sf_set_entries_t                   c_entries_o,
    output sf_way_mask_t                      c_ce_o,
    output sf_way_mask_t                      c_ue_o,
    output sf_way_mask_t                      c_busy_o,
    output logic                              c_free_o,
    output sf_way_t                           c_free_way_o,
    output logic                              c_victim_o,
    output sf_way_t                           c_victim_way_o,
    output logic                              c_scan_hit_o,
    output logic                              c_scan_more_o,
    output poison_idx_t                       c_scan_slot_o,
    output victim_info_t                      c_scan_line_o,
    output logic                              c_scan_held_o,
    output logic                              c_purge_trk_o
);

  stage_op_t       e_q;
  cam_hit_t        e_hit_q;
  logic            e_marked_q;
  logic            lock_valid_q;
  page_addr_t      lock_page_q;
  stage_op_t       c_q;
  cam_hit_t        c_hit_q;
  logic            c_marked_q;
  sf_set_entries_t c_entries_q;
  sf_way_mask_t    c_ce_q;
  sf_way_mask_t    c_ue_q;
  sf_way_mask_t    c_busy_q;
  logic            c_free_q;
  sf_way_t         c_free_way_q;
  logic            c_victim_q;
  sf_way_t         c_victim_way_q;
  logic            c_scan_hit_q;
  logic            c_scan_more_q;
  poison_idx_t     c_scan_slot_q;
  victim_info_t    c_scan_line_q;
  logic            c_scan_held_q;
  logic            c_purge_trk_q;

  // Stage R
  stage_op_t       r_pass;
  logic            r_lookup;
  logic            r_check;
  trk_mask_t       r_line_match;
  trk_mask_t       r_cam_match;
  cam_hit_t        r_hit;
  logic            r_marked;

  // Stage E
  logic            e_tracked;
  sf_way_mask_t    e_busy;
  sf_way_mask_t    e_locked_ways;
  sf_set_entries_t e_entries;
  logic            e_free;
  sf_way_t         e_free_way;
  logic            e_victim;
  sf_way_t         e_victim_way;
  logic            e_scan_held;
  trk_mask_t       e_purge_match;
  logic            e_purge_trk;
  // The line's own way is found in C
  /* verilator lint_off UNUSEDSIGNAL */
  logic            e_hit;
  sf_way_t         e_hit_way;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    r_pass       = r_i;
    r_pass.valid = r_advance_i;
  end

  // Compare the line with every active tracker
  assign r_lookup = r_i.op.src inside {OpPort, OpWake};
  assign r_check  = (r_i.op.src == OpRepair) && r_i.mark && r_i.check;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      r_line_match[t] = cam_valid_i[t] && (cam_addr_i[t] == r_i.op.req.addr);
      r_cam_match[t]  = r_lookup && r_line_match[t];
    end
  end

  // Find a tracker that has marked the check's line or will mark it. The check takes no CAM
  // hit, and a retiring tracker still counts, because its mark is already written.
  assign r_marked = r_check && ((r_line_match & cam_mark_i) != '0);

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

  // Treat an uncorrectable way as invalid, and mark it lost for the recovery clear
  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      e_entries[w] = sf_rd_ue_i[w] ? SfLostEntry : sf_rd_entries_i[w];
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
      .start_way_i (start_way_i),
      .hit_o       (e_hit),
      .hit_way_o   (e_hit_way),
      .free_o      (e_free),
      .free_way_o  (e_free_way),
      .victim_o    (e_victim),
      .victim_way_o(e_victim_way)
  );

  // Hold back a table line that a tracker still works on, as a busy way is held back
  always_comb begin
    e_scan_held = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (cam_valid_i[t] && (cam_addr_i[t] == scan_line_i.addr)) begin
        e_scan_held = 1'b1;
      end
    end
  end

  // Find a tracker on a line of the purged set and region. A victim of the region can still
  // time out after this visit and put its line in the table, so the purge must come back.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      e_purge_match[t] = cam_valid_i[t] && (line_set(cam_addr_i[t]) == e_q.set) &&
          (line_region(cam_addr_i[t]) == e_q.region);
    end
  end

  assign e_purge_trk = e_purge_match != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_q            <= '0;
      e_hit_q        <= '0;
      e_marked_q     <= 1'b0;
      lock_valid_q   <= 1'b0;
      lock_page_q    <= '0;
      c_q            <= '0;
      c_hit_q        <= '0;
      c_marked_q     <= 1'b0;
      c_entries_q    <= '0;
      c_ce_q         <= '0;
      c_ue_q         <= '0;
      c_busy_q       <= '0;
      c_free_q       <= 1'b0;
      c_free_way_q   <= '0;
      c_victim_q     <= 1'b0;
      c_victim_way_q <= '0;
      c_scan_hit_q   <= 1'b0;
      c_scan_more_q  <= 1'b0;
      c_scan_slot_q  <= '0;
      c_scan_line_q  <= '0;
      c_scan_held_q  <= 1'b0;
      c_purge_trk_q  <= 1'b0;
    end else begin
      e_q            <= r_pass;
      e_hit_q        <= r_hit;
      e_marked_q     <= r_marked;
      lock_valid_q   <= page_lock_valid_i;
      lock_page_q    <= page_lock_page_i;

      c_q            <= e_q;
      c_hit_q        <= follow_line(e_hit_q, retire_i, handover_valid_i, handover_idx_i);
      c_marked_q     <= e_marked_q;
      c_entries_q    <= e_entries;
      c_ce_q         <= e_q.valid ? sf_rd_ce_i : '0;
      c_ue_q         <= e_q.valid ? sf_rd_ue_i : '0;
      c_busy_q       <= e_busy;
      c_free_q       <= e_free;
      c_free_way_q   <= e_free_way;
      c_victim_q     <= e_victim;
      c_victim_way_q <= e_victim_way;
      c_scan_hit_q   <= e_q.valid && e_q.purge && scan_hit_i;
      c_scan_more_q  <= scan_more_i;
      c_scan_slot_q  <= scan_slot_i;
      c_scan_line_q  <= scan_line_i;
      c_scan_held_q  <= e_scan_held;
      c_purge_trk_q  <= e_q.valid && e_q.purge && e_purge_trk;
    end
  end

  assign e_o            = e_q;
  assign c_o            = c_q;
  assign c_hit_o        = c_hit_q;
  assign c_marked_o     = c_marked_q;
  assign c_entries_o    = c_entries_q;
  assign c_ce_o         = c_ce_q;
  assign c_ue_o         = c_ue_q;
  assign c_busy_o       = c_busy_q;
  assign c_free_o       = c_free_q;
  assign c_free_way_o   = c_free_way_q;
  assign c_victim_o     = c_victim_q;
  assign c_victim_way_o = c_victim_way_q;
  assign c_scan_hit_o   = c_scan_hit_q;
  assign c_scan_more_o  = c_scan_more_q;
  assign c_scan_slot_o  = c_scan_slot_q;
  assign c_scan_line_o  = c_scan_line_q;
  assign c_scan_held_o  = c_scan_held_q;
  assign c_purge_trk_o  = c_purge_trk_q;

  // Line CAM contract
  `NHN_ASSERT_ONEHOT0(one_cam_hit, r_cam_match, clk_i, rst_ni)
  `NHN_ASSERT(data_after_read, e_q.valid |-> $past(r_advance_i) && $past(r_i.set) == e_q.set,
              clk_i, rst_ni)
  `NHN_ASSERT(carried_hit_active_e, e_q.valid && e_hit_q.valid |-> cam_valid_i[e_hit_q.trk], clk_i,
              rst_ni)
  `NHN_ASSERT(carried_hit_active_c, c_q.valid && c_hit_q.valid |-> cam_valid_i[c_hit_q.trk], clk_i,
              rst_ni)

  // A check only learns whether its line is marked, and never takes a CAM hit
  `NHN_ASSERT(marked_on_match, r_marked |-> r_line_match != '0, clk_i, rst_ni)
  `NHN_ASSERT(marked_only_checks, e_q.valid && e_marked_q |-> e_q.mark && e_q.check, clk_i, rst_ni)
  `NHN_ASSERT(check_without_hit, e_q.valid && e_q.check |-> !e_hit_q.valid, clk_i, rst_ni)

endmodule
