// Request pipeline stage D

`include "nhn_assert.svh"

module nhn_pipe_commit
  import nhn_pkg::*;
  import nhn_pipe_pkg::*;
  import nhn_mp_pkg::page_addr_t;
  import nhn_mp_pkg::line_page;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Operation in C and its decision
    input  stage_op_t                         c_i,
    input  cam_hit_t                          c_hit_i,
    input  sf_set_entries_t                   c_entries_i,
    input  sf_way_mask_t                      c_ce_i,
    input  sf_way_mask_t                      c_ue_i,
    input  decision_t                         c_dec_i,
    input  set_report_t                       c_report_i,
    input  sf_way_mask_t                      c_ce_corrected_i,
    input  logic            [       SfWayW:0] c_ce_count_i,
    // Operation in D, for the stall and the set interlock
    output stage_op_t                         d_o,
    output logic                              d_may_write_o,
    output sf_way_t                           start_way_o,
    // Line CAM and retirements from the trackers
    input  trk_mask_t                         cam_valid_i,
    input  trk_mask_t                         retire_i,
    input  trk_mask_t                         handover_valid_i,
    input  trk_idx_t        [NumTrackers-1:0] handover_idx_i,
    // Reserve tracker for a victim
    input  logic                              d_rsv_avail_i,
    input  trk_idx_t                          d_rsv_idx_i,
    output logic                              d_take_rsv_o,
    // Page locked for re-encryption
    input  logic                              page_lock_valid_i,
    input  page_addr_t                        page_lock_page_i,
    // Recovery sequence
    output logic                              rcv_start_o,
    input  logic                              rcv_active_i,
    // Regions being initialized
    input  logic            [ NumRegions-1:0] region_init_i,
    // Fenced cores, the cores that a victim repair in C fences, and fence requests
    input  core_mask_t                        fenced_i,
    input  core_mask_t                        c_init_fence_i,
    output core_mask_t                        fence_req_o,
    // Allocation to the trackers
    output logic                              alloc_valid_o,
    output trk_alloc_t                        alloc_o,
    output logic                              lock_refused_o,
    // Filter write
    output logic                              sf_wr_en_o,
    output sf_set_t                           sf_wr_set_o,
    output sf_set_entries_t                   sf_wr_entries_o,
    output sf_set_checks_t                    sf_wr_check_o,
    // Table of poisoned lines
    output logic                              table_wr_o,
    output logic                              table_new_o,
    output poison_idx_t                       table_slot_o,
    output line_addr_t                        table_addr_o,
    output sf_entry_t                         table_entry_o,
    output logic                              table_clear_o,
    output logic                              table_take_o,
    output logic                              table_drop_o,
    input  logic                              table_full_i,
    // Ends of maintenance operations
    output logic                              repair_done_o,
    output trk_idx_t                          repair_done_trk_o,
    output logic                              mark_done_o,
    output logic                              purge_done_o,
    output logic                              purge_more_o,
    // Error reports
    output logic                              err_valid_o,
    output err_report_t                       err_o,
    output logic                              set_err_valid_o,
    output err_report_t                       set_err_o,
    output logic            [       SfWayW:0] ce_extra_o
);

  // The repair kind is used up in C
  /* verilator lint_off UNUSEDSIGNAL */
  stage_op_t                    d_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cam_hit_t                     d_hit_q;
  trk_mask_t                    d_hit_mask_q;
  logic                         d_self_q;
  sf_way_mask_t                 d_wr_sel_q;
  sf_set_entries_t              d_entries_q;
  decision_t                    d_dec_q;
  core_mask_t                   d_req_core_q;
  core_mask_t                   d_init_fence_q;
  set_report_t                  d_report_q;
  logic                         d_ce_any_q;
  logic            [  SfWayW:0] d_ce_count_q;
  logic            [  SfWayW:0] ce_extra_q;
  logic                         d_may_write_q;
  sf_way_t                      start_way_q;
  logic                         err_valid_q;
  err_report_t                  err_q;
  logic                         set_err_valid_q;
  err_report_t                  set_err_q;

  core_mask_t                   c_req_core;
  logic                         d_req_fenced;
  // The written entry and the table fields are taken from the registered decision
  /* verilator lint_off UNUSEDSIGNAL */
  decision_t                    dec;
  /* verilator lint_on UNUSEDSIGNAL */
  sf_entry_t                    d_wr_entry;
  logic                         d_write;
  logic                         table_keep;
  logic                         table_overflow;
  core_mask_t                   overflow_fence;
  cam_hit_t                     c_hit_next;
  trk_mask_t                    c_hit_mask;
  sf_way_mask_t                 c_wr_sel;
  logic                         d_alloc_op;
  logic                         d_purge;
  logic                         d_hit_leaves;
  logic                         d_hit_moves;
  logic                         d_hit_comes;
  trk_idx_t                     d_moved_to;
  cam_hit_t                     d_hit;
  logic                         d_active;
  logic                         d_uncorrectable;
  logic                         d_recovery;
  logic                         d_on_locked_page;
  logic                         d_victim_locked;
  logic                         d_exempt;
  logic                         d_page_wait;
  logic                         d_suspend;
  logic                         d_flush;
  logic                         d_decided;
  logic                         d_purge_stop;
  logic                         d_place;
  logic                         d_park;
  logic                         d_take_victim;
  logic                         d_apply;
  flow_e                        flush_flow;
  trk_alloc_t                   alloc;
  sf_code_t                     new_code;
  sf_code_t        [SfWays-1:0] kept_code;
  logic                         victim_mark;
  logic                         table_wr;
  line_addr_t                   table_addr;
  sf_entry_t                    table_wr_entry;
  logic                         line_in_init;
  logic                         victim_in_init;
  logic                         d_check_err;
  logic                         err_valid_d;
  err_report_t                  err_d;
  logic                         set_err_valid_d;
  err_report_t                  set_err_d;
  logic            [  SfWayW:0] ce_extra_d;

  // Take the check bits of an entry's code, whose data bits are the entry itself
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sf_check_t code_check(sf_code_t code);
    return code[SfCodeW-1:SfEntryW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Carry the hit into D as a mask, and the decided way as a one-hot select, so
  // that D applies its own cycle's retirements with a few gates
  assign c_hit_next = follow_line(c_hit_i, retire_i, handover_valid_i, handover_idx_i);

  always_comb begin
    c_hit_mask = '0;
    if (c_hit_next.valid) begin
      c_hit_mask[c_hit_next.trk] = 1'b1;
    end
    c_wr_sel = '0;
    if (c_i.valid && c_dec_i.wr_valid) begin
      c_wr_sel[c_dec_i.wr_way] = 1'b1;
    end
  end

  // Decide in D with this cycle's retirements and reserve
  assign d_alloc_op = d_q.valid && (d_q.op.src inside {OpPort, OpWake});
  assign d_purge = d_q.valid && d_q.purge;

  // Carry the requesting core as a mask, so that D reads its fence with one AND
  always_comb begin
    c_req_core = '0;
    if (c_i.valid && (c_i.op.src inside {OpPort, OpWake}) && is_core_port(c_i.op.req.port)) begin
      c_req_core[c_i.op.req.port[CoreIdxW-1:0]] = 1'b1;
    end
  end

  assign d_req_fenced = (d_req_core_q & fenced_i) != '0;

  // Refuse a fenced requester here rather than in C, so that no request decided after its
  // fence takes effect escapes it. Its WriteBack gets WriteGo and the error flag, which tells
  // the tracker to drop the WriteData. A victim leaves out cores fenced since C.
  always_comb begin
    dec = d_dec_q;
    dec.victim.holders = d_dec_q.victim.holders & ~fenced_i;
    if (d_dec_q.victim.is_unique && (d_dec_q.victim.holders & fenced_i) != '0) begin
      dec.victim.poison = 1'b1;
    end
    if (d_req_fenced) begin
      dec.snp_targets  = '0;
      dec.fwd          = 1'b0;
      dec.mem_read     = 1'b0;
      dec.grant_state  = StateI;
      dec.poison       = 1'b0;
      dec.err          = 1'b0;
      dec.way          = d_dec_q.line_way;
      dec.way_valid    = d_dec_q.line_way_valid;
      dec.takes_way    = 1'b0;
      dec.no_way       = 1'b0;
      dec.need_victim  = 1'b0;
      dec.victim       = '0;
      dec.wr_valid     = 1'b0;
      dec.table_wr     = 1'b0;
      dec.table_new    = 1'b0;
      dec.report       = 1'b0;
      dec.report_cls   = ErrNone;
      dec.lock_refused = 1'b0;
      dec.fenced       = 1'b1;
      case (d_q.op.req.op)
        ReqCleanUnique, ReqWriteUnique: begin
          dec.flow = FlowErrorComp;
          dec.err  = 1'b1;
        end
        ReqWriteBack: begin
          dec.flow = FlowFlushWriteBack;
          dec.err  = 1'b1;
        end
        ReqEvict: dec.flow = FlowEvict;
        default: begin
          dec.flow   = FlowPoisonData;
          dec.poison = 1'b1;
        end
      endcase
    end
  end

  // Write the entry without cores fenced since C. A Unique holder among them may hold dirty
  // data, so the line is poisoned, and an entry left with nothing is removed.
  always_comb begin
    d_wr_entry          = d_dec_q.wr_entry;
    d_wr_entry.presence = d_dec_q.wr_entry.presence & ~fenced_i;
    if ((d_dec_q.wr_entry.presence & fenced_i) != '0) begin
      if (d_dec_q.wr_entry.is_unique) begin
        d_wr_entry.poison = 1'b1;
      end else if (d_wr_entry.presence == '0 && !d_dec_q.wr_entry.poison) begin
        d_wr_entry = '0;
      end
    end
  end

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
  assign d_park = dec.no_way || (dec.need_victim && (!d_rsv_avail_i || d_victim_locked));
  assign d_place = d_active && !d_park && d_decided && !d_purge_stop;
  assign d_write = d_place && !d_req_fenced;
  assign d_take_victim = (d_alloc_op || d_purge) && d_place && dec.need_victim;
  assign d_apply = d_q.valid && d_write && dec.wr_valid;

  // Answer WriteBack with WriteGo and Evict with Comp in recovery, keeping the
  // error Comp of a port that may not send them
  always_comb begin
    if (dec.flow == FlowErrorComp) begin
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
    alloc.flow           = dec.flow;
    alloc.snp_targets    = dec.snp_targets;
    alloc.snp_op         = dec.snp_op;
    alloc.fwd            = dec.fwd;
    alloc.owner          = dec.owner;
    alloc.mem_read       = dec.mem_read;
    alloc.grant_state    = dec.grant_state;
    alloc.poison         = dec.poison;
    alloc.err            = dec.err;
    alloc.set            = d_q.set;
    alloc.way            = dec.way;
    alloc.way_valid      = dec.way_valid && d_place;
    alloc.holders_before = dec.holders_before;
    alloc.unique_before  = dec.unique_before;
    alloc.owner_before   = dec.owner_before;
    alloc.victim         = dec.victim;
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
      alloc.err = flush_flow == FlowErrorComp || (d_req_fenced && flush_flow == FlowFlushWriteBack);
      alloc.holders_before = '0;
      alloc.unique_before = 1'b0;
      alloc.owner_before = '0;
    end
  end

  assign alloc_valid_o  = d_alloc_op;

  // Count requests answered for a locked key ID or region, or an initializing region
  assign lock_refused_o = d_alloc_op && d_active && d_decided && dec.lock_refused;
  assign alloc_o        = alloc;
  assign d_take_rsv_o   = d_take_victim;

  // Write the whole set with the decided way and every corrected way. An uncorrectable way is
  // written back invalid, so that the entry is recorded once and not again by every later
  // operation on the set before the recovery clears the filter.
  assign sf_wr_en_o     = d_q.valid && (d_apply || d_ce_any_q || d_uncorrectable);
  assign sf_wr_set_o    = d_q.set;

  always_comb begin
    for (int w = 0; w < SfWays; w++) begin
      sf_wr_entries_o[w] = (d_wr_sel_q[w] && d_write) ? d_wr_entry : d_entries_q[w];
    end
  end

  // Encode the new entry and every kept way from registers, and choose the check bits with the
  // same select as the data, so that the encoders stay off the path through d_place
  nhn_secded_enc #(
      .DataW(SfEntryW)
  ) u_new_enc (
      .data_i(d_wr_entry),
      .code_o(new_code)
  );

  for (genvar w = 0; w < SfWays; w++) begin : g_kept_enc
    nhn_secded_enc #(
        .DataW(SfEntryW)
    ) u_enc (
        .data_i(d_entries_q[w]),
        .code_o(kept_code[w])
    );

    assign sf_wr_check_o[w] = code_check((d_wr_sel_q[w] && d_write) ? new_code : kept_code[w]);
  end

  // Write a table line decided in C, or enter a poisoned victim, which would
  // otherwise lose its mark with its way
  assign victim_mark = d_take_victim && !d_purge && dec.victim.poison;
  assign table_wr = (d_q.valid && d_write && dec.table_wr) || victim_mark;
  assign table_addr = victim_mark ? d_dec_q.victim.addr : d_q.op.req.addr;

  always_comb begin
    table_wr_entry = d_wr_entry;
    if (victim_mark) begin
      table_wr_entry        = '0;
      table_wr_entry.valid  = 1'b1;
      table_wr_entry.owner  = d_dec_q.victim.owner;
      table_wr_entry.poison = 1'b1;
    end
    // Enter a line of an initializing region without its mark, which the purge clears, so
    // that a victim whose back-invalidation timed out keeps only its silent cores. Both
    // regions are looked up from registers, to keep the lookup off the path through d_place.
    if (victim_mark ? victim_in_init : line_in_init) begin
      table_wr_entry.poison = 1'b0;
    end
  end

  assign line_in_init = region_init_i[line_region(d_q.op.req.addr)];
  assign victim_in_init = region_init_i[line_region(d_dec_q.victim.addr)];

  assign repair_done_o = d_q.valid && (d_q.op.src == OpRepair) && !d_q.mark;
  assign repair_done_trk_o = d_q.op.trk;
  assign mark_done_o = d_q.valid && d_q.mark;

  // Finish a purge, asking for the set again while a region line may be left in it
  assign purge_done_o = d_purge;
  assign purge_more_o      = d_purge && (d_dec_q.purge_more || d_park ||
                                         (d_purge_stop && d_dec_q.need_victim));

  // Report a mismatch that C found for a check on a line without a mark
  assign d_check_err = d_q.valid && d_q.check && d_dec_q.report;

  // Report the operation's own error and the set's error on separate ports
  always_comb begin
    err_valid_d = (d_alloc_op && d_active && (d_decided || d_flush) && dec.report) || d_check_err;
    err_d       = '0;
    err_d.cls   = dec.report_cls;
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

  // Hand the table write to the table of poisoned lines
  assign table_wr_o = table_wr;
  assign table_new_o = victim_mark || d_dec_q.table_new;
  assign table_slot_o = d_dec_q.table_slot;
  assign table_addr_o = table_addr;
  assign table_entry_o = table_wr_entry;
  assign table_clear_o = d_purge;
  assign table_take_o = d_take_victim && d_purge && d_dec_q.table_victim;

  // Drop the table line that a repair moved into its way. A repair is always placed, so the
  // drop is taken from registers.
  assign table_drop_o = d_q.valid && d_dec_q.table_drop;

  // Fence the silent cores of a victim repair in an initializing region, found in C, and the
  // cores of a repaired line that finds the table full. A repair is always placed, so both are
  // taken from registers without the placement.
  assign table_keep = d_wr_entry.valid &&
      ((d_wr_entry.poison && !line_in_init) || (d_wr_entry.presence != '0));
  assign table_overflow = d_q.valid && (d_q.op.src == OpRepair) && !d_q.mark &&
      d_dec_q.table_wr && d_dec_q.table_new && table_keep && table_full_i;
  assign overflow_fence = table_overflow ? d_wr_entry.presence : '0;
  assign fence_req_o = (d_q.valid ? d_init_fence_q : '0) | overflow_fence;

  assign d_o = d_q;
  assign d_may_write_o = d_may_write_q;
  assign start_way_o = start_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q             <= '0;
      d_hit_q         <= '0;
      d_hit_mask_q    <= '0;
      d_self_q        <= 1'b0;
      d_wr_sel_q      <= '0;
      d_entries_q     <= '0;
      d_dec_q         <= '0;
      d_req_core_q    <= '0;
      d_init_fence_q  <= '0;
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
    end else begin
      d_q            <= c_i;
      d_hit_q        <= c_hit_next;
      d_hit_mask_q   <= c_hit_mask;
      d_self_q       <= c_hit_next.valid && (c_hit_next.trk == c_i.op.trk);
      d_wr_sel_q     <= c_wr_sel;
      d_entries_q    <= c_entries_i;
      d_dec_q        <= c_dec_i;
      d_req_core_q   <= c_req_core;
      d_init_fence_q <= c_i.valid ? c_init_fence_i : '0;
      d_report_q     <= c_report_i;
      d_ce_any_q     <= c_ce_corrected_i != '0;
      d_ce_count_q   <= c_i.valid ? c_ce_count_i : '0;
      d_may_write_q  <= c_i.valid && (c_dec_i.wr_valid || (c_ce_i | c_ue_i) != '0);

      // Rotate the search start after each way taken
      if (d_alloc_op && d_place && dec.takes_way) begin
        start_way_q <= start_way_q + 1'b1;
      end

      err_valid_q     <= err_valid_d;
      err_q           <= err_d;
      set_err_valid_q <= set_err_valid_d;
      set_err_q       <= set_err_d;
      ce_extra_q      <= ce_extra_d;
    end
  end

  // Carried hit and writes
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

  // A lost way is written back only as it was read, and only while a sequence runs, so the
  // recovery clear finds no other entry taken for one
  logic d_writes_lost;

  always_comb begin
    d_writes_lost = 1'b0;
    for (int w = 0; w < SfWays; w++) begin
      if (sf_wr_entries_o[w] == SfLostEntry) begin
        d_writes_lost = 1'b1;
      end
    end
  end

  `NHN_ASSERT(decided_entry_not_lost,
              sf_wr_en_o && d_write && d_wr_sel_q != '0 |-> d_wr_entry != SfLostEntry, clk_i,
              rst_ni)
  `NHN_ASSERT(lost_only_in_recovery, sf_wr_en_o && d_writes_lost |-> rcv_active_i || rcv_start_o,
              clk_i, rst_ni)
  `NHN_ASSERT(
      held_request_quiet,
      d_page_wait || d_suspend |-> !d_apply && !table_wr && !d_take_rsv_o && !lock_refused_o,
      clk_i, rst_ni)
  `NHN_ASSERT(purge_stop_quiet, d_purge_stop |-> !d_apply && !d_take_rsv_o, clk_i, rst_ni)
  `NHN_ASSERT(mark_not_repair, mark_done_o |-> !repair_done_o && !alloc_valid_o, clk_i, rst_ni)
  `NHN_ASSERT(
      check_writes_nothing,
      d_q.valid && d_q.check |-> d_q.mark && !d_apply && !table_wr && !d_take_rsv_o && fence_req_o == '0,
      clk_i, rst_ni)
  `NHN_ASSERT(check_reports_data_mac,
              d_q.valid && d_q.check && d_dec_q.report |-> d_dec_q.report_cls == ErrDataMac, clk_i,
              rst_ni)

  // Fences
  for (genvar w = 0; w < SfWays; w++) begin : g_fence_check
    `NHN_ASSERT(
        fenced_never_listed,
        sf_wr_en_o && d_wr_sel_q[w] && d_write |-> (sf_wr_entries_o[w].presence & fenced_i) == '0,
        clk_i, rst_ni)
  end
  `NHN_ASSERT(table_never_lists_fenced, table_wr_o |-> (table_entry_o.presence & fenced_i) == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(victim_skips_fenced,
              alloc_o.victim.valid |-> (alloc_o.victim.holders & fenced_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(
      fenced_request_no_data,
      alloc_valid_o && d_req_fenced |-> !alloc_o.mem_read && !alloc_o.fwd && alloc_o.snp_targets == '0 && !alloc_o.victim.valid && !d_apply && !table_wr_o && ((alloc_o.flow == FlowPoisonData && alloc_o.poison) || alloc_o.flow == FlowErrorComp || alloc_o.flow == FlowEvict || (alloc_o.flow == FlowFlushWriteBack && alloc_o.err)),
      clk_i, rst_ni)
  `NHN_ASSERT(repair_placed, d_q.valid && d_q.op.src == OpRepair |-> d_place, clk_i, rst_ni)
  `NHN_ASSERT(init_fence_on_repair,
              d_q.valid && d_init_fence_q != '0 |-> d_q.op.src == OpRepair && !d_q.mark, clk_i,
              rst_ni)
  `NHN_ASSERT(overflow_on_table_write, table_overflow |-> table_wr_o && table_new_o, clk_i, rst_ni)

  // Table of poisoned lines
  `NHN_ASSERT(one_table_write, victim_mark |-> !(d_place && d_dec_q.table_wr), clk_i, rst_ni)
  `NHN_ASSERT(table_or_filter, d_q.valid && d_dec_q.table_wr |-> !d_dec_q.wr_valid, clk_i, rst_ni)
  `NHN_ASSERT(drop_on_repair,
              table_drop_o |-> d_q.op.src == OpRepair && d_apply && !table_wr && !d_take_rsv_o,
              clk_i, rst_ni)

  // Outputs
  `NHN_ASSERT_KNOWN(control_known, {d_take_rsv_o, rcv_start_o, alloc_valid_o, sf_wr_en_o,
                                    repair_done_o, mark_done_o, purge_done_o, purge_more_o,
                                    table_wr_o, table_take_o, table_drop_o, err_valid_o,
                                    set_err_valid_o, fence_req_o}, clk_i, rst_ni)
  `NHN_ASSERT(own_error_class,
              err_valid_o |-> err_o.cls != ErrCorrectable && err_o.cls != ErrSfUncorrectable,
              clk_i, rst_ni)

endmodule
