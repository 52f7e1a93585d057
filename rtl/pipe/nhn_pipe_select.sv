// Request pipeline stage C

`include "nhn_assert.svh"

module nhn_pipe_select
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
(
    // Clock and reset of the checks
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Operation and its corrected set. The sequencer's mark flag is used in D.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_op_t                        c_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sf_set_entries_t                  entries_i,
    input  sf_way_mask_t                     ce_i,
    input  sf_way_mask_t                     ue_i,
    input  sf_way_mask_t                     busy_i,
    // A tracker of the line had a mark pending or done when R compared it
    input  logic                             marked_i,
    // Free and victim ways, chosen in E
    input  logic                             free_i,
    input  sf_way_t                          free_way_i,
    input  logic                             victim_i,
    input  sf_way_t                          victim_way_i,
    // Table of poisoned lines
    input  logic                             table_hit_i,
    input  poison_idx_t                      table_slot_i,
    input  sf_entry_t                        table_entry_i,
    // Line of the table that a purge can take, unless a tracker holds it
    input  logic                             scan_hit_i,
    input  logic                             scan_more_i,
    input  logic                             scan_held_i,
    input  poison_idx_t                      scan_slot_i,
    input  victim_info_t                     scan_line_i,
    // A tracker works on a line of the purged set and region
    input  logic                             purge_trk_i,
    // Region and key ID state
    input  region_mode_e    [NumRegions-1:0] region_mode_i,
    input  logic            [NumRegions-1:0] region_locked_i,
    input  logic            [ NumKeyIds-1:0] keyid_locked_i,
    // Cores fenced as the entry is read, and the cores a victim repair in C fences
    input  core_mask_t                       fenced_i,
    // Decision and the set's errors
    output decision_t                        dec_o,
    output set_report_t                      report_o,
    output sf_way_mask_t                     ce_o,
    output logic            [      SfWayW:0] ce_count_o
);

  sf_tag_t                      tag;
  logic                         lookup;
  sf_way_mask_t                 hit_ways;
  logic                         hit;
  sf_way_t                      hit_way;
  victim_info_t                 victim_info;
  sf_way_t                      out_way;
  logic                         purge_take;
  sf_way_t                      purge_way;
  logic                         purge_more;
  logic                         table_take;
  sf_set_entries_t              kept_entries;
  sf_entry_t                    kept_table;
  core_mask_t      [SfWays-1:0] way_lost;
  core_mask_t                   table_lost;
  core_mask_t                   line_lost;
  logic                         locked;
  logic                         mismatch;
  sf_way_t                      ce_way;
  // Only the index of the first corrected way is used
  /* verilator lint_off UNUSEDSIGNAL */
  sf_way_mask_t                 ce_first;
  logic                         ce_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         use_table;
  logic                         line_hit;
  sf_entry_t                    line_entry;
  logic                         marks;
  logic                         closed;
  logic                         take_table;
  decision_t                    dec;

  // Find the line's way
  assign tag = line_tag(c_i.op.req.addr);
  assign marks = (c_i.op.src == OpRepair) && (c_i.kind != RepairEntry);
  assign lookup = (c_i.op.src inside {OpPort, OpWake}) ||
      ((c_i.op.src == OpRepair) && c_i.op.repair.remove) || marks;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < SfWays; w++) begin
      hit_ways[w] = entries_i[w].valid && (entries_i[w].tag == tag);
      if (hit_ways[w]) begin
        hit_way = hit_way | sf_way_t'(w);
      end
    end
  end

  assign hit = hit_ways != '0;

  // Take over the table line of a line whose repair writes its tracker's way. A late dirty
  // answer can enter the line in the table while the tracker's decision has emptied the way.
  assign take_table = (c_i.op.src == OpRepair) && (c_i.kind == RepairEntry) &&
      !c_i.op.repair.remove && table_hit_i;

  // Take the fenced cores out of every way and the table line ahead of the way select, so that
  // the mask adds no level after the tag compare. A Unique entry that loses its holder may hold
  // dirty data there, so it is poisoned.
  function automatic sf_entry_t without_fenced(sf_entry_t entry, core_mask_t fenced);
    sf_entry_t kept;
    kept = entry;
    kept.presence = entry.presence & ~fenced;
    if (entry.is_unique && (entry.presence & fenced) != '0) begin
      kept.poison = 1'b1;
    end
    if (kept.presence == '0) begin
      kept.is_unique = 1'b0;
    end
    return kept;
  endfunction

  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      kept_entries[w] = without_fenced(entries_i[w], fenced_i);
      way_lost[w]     = entries_i[w].valid ? entries_i[w].presence & fenced_i : '0;
    end
  end

  assign kept_table = without_fenced(table_entry_i, fenced_i);
  assign table_lost = table_entry_i.presence & fenced_i;

  // Read a line of the table as its filter entry
  assign use_table  = lookup && !hit && table_hit_i;
  assign line_hit   = hit || use_table;
  assign line_entry = use_table ? kept_table : kept_entries[hit_way];
  assign line_lost  = !lookup ? '0 : use_table ? table_lost : hit ? way_lost[hit_way] : '0;

  nhn_pipe_purge u_purge (
      .entries_i(entries_i),
      .set_i    (c_i.set),
      .busy_i   (busy_i),
      .region_i (c_i.region),
      .take_o   (purge_take),
      .way_o    (purge_way),
      .more_o   (purge_more)
  );

  nhn_pipe_own u_own (
      .op_i            (c_i.op.req.op),
      .addr_i          (c_i.op.req.addr),
      .keyid_i         (c_i.op.req.keyid),
      .hit_i           (line_hit),
      .entry_owner_i   (line_entry.owner),
      .entry_presence_i(line_entry.presence),
      .region_mode_i   (region_mode_i),
      .region_locked_i (region_locked_i),
      .keyid_locked_i  (keyid_locked_i),
      .locked_o        (locked),
      .mismatch_o      (mismatch)
  );

  nhn_pipe_decide u_decide (
      .src_i        (c_i.op.src),
      .op_i         (c_i.op.req.op),
      .addr_i       (c_i.op.req.addr),
      .keyid_i      (c_i.op.req.keyid),
      .port_i       (c_i.op.req.port),
      .mask_i       (c_i.op.req.mask),
      .repair_i     (c_i.op.repair),
      .kind_i       (c_i.kind),
      .check_i      (c_i.check),
      .marked_i     (marked_i),
      .closed_i     (closed),
      .hit_i        (line_hit && lookup),
      .hit_way_i    (hit_way),
      .entry_i      (line_entry),
      .lost_i       (line_lost),
      .free_i       (free_i),
      .free_way_i   (free_way_i),
      .victim_i     (victim_i),
      .victim_way_i (victim_way_i),
      .victim_info_i(victim_info),
      .locked_i     (locked && lookup),
      .mismatch_i   (mismatch && lookup),
      .fenced_i     (fenced_i),
      .purge_i      (c_i.purge),
      .purge_take_i (purge_take),
      .purge_way_i  (purge_way),
      .purge_more_i (purge_more),
      .take_table_i (take_table),
      .table_i      (kept_table),
      .decision_o   (dec)
  );

  // Read the lock of the line's region, which the pipeline also gets for a region that is
  // initializing
  assign closed = region_locked_i[line_region(c_i.op.req.addr)];

  // Take a table line that lists cores once the purge finds no filter way to take
  assign table_take = c_i.purge && !purge_take && scan_hit_i && !scan_held_i;

  // Send a write of a table line, or of a marked line with no entry, to the table
  always_comb begin
    dec_o = dec;
    dec_o.table_slot = table_slot_i;
    dec_o.table_victim = 1'b0;
    dec_o.table_drop = take_table;
    dec_o.line_way_valid = lookup && hit;
    dec_o.line_way = hit_way;
    // Visit the set again after taking a victim, and while a tracker works on a line of the
    // region there, because such a victim can time out and enter its line in the table after
    // this visit
    if (c_i.purge) begin
      dec_o.purge_more = purge_more || purge_take || scan_hit_i || scan_more_i || purge_trk_i;
    end
    if (table_take) begin
      dec_o.need_victim  = 1'b1;
      dec_o.victim       = scan_line_i;
      dec_o.table_victim = 1'b1;
      dec_o.table_slot   = scan_slot_i;
    end
    if (use_table) begin
      dec_o.way_valid = 1'b0;
      dec_o.table_wr  = dec.wr_valid;
      dec_o.wr_valid  = 1'b0;
    end else if (marks && !hit) begin
      dec_o.table_wr  = dec.wr_valid;
      dec_o.table_new = dec.wr_valid;
      dec_o.wr_valid  = 1'b0;
    end
  end

  // Describe the victim or purged line with its address rebuilt from tag and set
  assign out_way = c_i.purge ? purge_way : victim_way_i;

  // A victim back-invalidates only the cores that are not fenced
  always_comb begin
    victim_info           = '0;
    victim_info.addr      = {entries_i[out_way].tag, c_i.set};
    victim_info.holders   = kept_entries[out_way].presence;
    victim_info.is_unique = kept_entries[out_way].is_unique;
    victim_info.owner     = kept_entries[out_way].owner;
    victim_info.poison    = kept_entries[out_way].poison;
  end

  // Report the first uncorrectable way, else the first corrected way
  assign ce_o = ce_i & ~ue_i;

  nhn_prio_enc #(
      .N(SfWays)
  ) u_ce_pick (
      .req_i   (ce_o),
      .onehot_o(ce_first),
      .idx_o   (ce_way),
      .valid_o (ce_any)
  );

  always_comb begin
    ce_count_o = '0;
    for (int w = 0; w < SfWays; w++) begin
      ce_count_o = ce_count_o + (SfWayW + 1)'(ce_o[w]);
    end
  end

  always_comb begin
    report_o = '0;
    if (ue_i != '0) begin
      report_o.valid = 1'b1;
      report_o.cls   = ErrSfUncorrectable;
      report_o.addr  = {sf_tag_t'('0), c_i.set};
    end else if (ce_o != '0) begin
      report_o.valid = 1'b1;
      report_o.cls   = ErrCorrectable;
      report_o.addr  = {entries_i[ce_way].tag, c_i.set};
    end
  end

  // One way per line, and never both a way and a table line
  `NHN_ASSERT_ONEHOT0(one_filter_hit, c_i.valid && lookup ? hit_ways : '0, clk_i, rst_ni)
  `NHN_ASSERT(way_or_table, c_i.valid && lookup && hit |-> !table_hit_i, clk_i, rst_ni)

  // A writer that finds its line poisoned is told, so that its tracker keeps the line marked
  `NHN_ASSERT(
      poisoned_writer_told,
      c_i.valid && (c_i.op.src inside {OpPort, OpWake}) && line_hit && line_entry.poison && (dec_o.flow == FlowWriteUnique || dec_o.flow == FlowWriteBack) |-> dec_o.poison,
      clk_i, rst_ni)

  // A line that a tracker marks counts as poisoned for a check
  `NHN_ASSERT(marked_check_unreported, c_i.valid && c_i.check && marked_i |-> !dec_o.report, clk_i,
              rst_ni)

endmodule
