// Tracker table: requests and flows

`include "nhn_assert.svh"

module nhn_trk_table
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
  import nhn_pipe_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Stage D
    input  logic                            alloc_valid_i,
    input  trk_alloc_t                      alloc_i,
    // Line state
    input  trk_mask_t                       retire_i,
    input  trk_mask_t                       way_valid_i,
    input  sf_way_t       [NumTrackers-1:0] trk_way_i,
    // Snoops and data
    input  snp_view_t     [NumTrackers-1:0] snp_i,
    input  dat_event_t    [NumTrackers-1:0] ev_i,
    input  trk_mask_t                       merge_busy_i,
    input  port_mask_t                      arsp_in_valid_i,
    input  arsp_msg_t     [   NumPorts-1:0] arsp_in_i,
    input  trk_mask_t     [   NumPorts-1:0] cd_issue_mask_i,
    input  port_mask_t                      cd_issue_beat_i,
    // Memory completions
    input  logic                            mrd_done_valid_i,
    input  mem_done_t                       mrd_done_i,
    input  logic                            mwr_done_valid_i,
    input  mem_done_t                       mwr_done_i,
    input  logic                            repair_done_i,
    input  trk_idx_t                        repair_done_trk_i,
    // Lines marked poisoned by a late dirty answer
    input  trk_mask_t                       mark_hit_i,
    input  logic                            mark_hold_i,
    // What the line of the read in the read register owes
    input  trk_mask_t                       rd_hit_i,
    input  logic                            rd_mark_i,
    input  core_mask_t                      rd_cores_i,
    // Requests to the output picks and what they took
    output trk_mask_t                       mrd_want_o,
    output trk_rd_req_t   [NumTrackers-1:0] mrd_data_o,
    input  trk_mask_t                       mrd_take_i,
    output trk_mask_t                       mwr_want_o,
    output mem_req_t      [NumTrackers-1:0] mwr_data_o,
    input  trk_mask_t                       mwr_take_i,
    output trk_mask_t                       err_want_o,
    output err_report_t   [NumTrackers-1:0] err_data_o,
    input  trk_mask_t                       err_take_i,
    output trk_mask_t                       rep_want_o,
    output repair_msg_t   [NumTrackers-1:0] rep_data_o,
    input  trk_mask_t                       rep_take_i,
    output trk_mask_t     [   NumPorts-1:0] hrsp_want_o,
    output hrsp_msg_t     [NumTrackers-1:0] hrsp_data_o,
    input  trk_mask_t                       hrsp_take_i,
    // Tracker state
    output req_info_t     [NumTrackers-1:0] req_o,
    output trk_dat_view_t [NumTrackers-1:0] view_o,
    output cd_view_t      [NumTrackers-1:0] cd_o,
    output trk_mask_t                       fin_o,
    output trk_mask_t                       run_o,
    output trk_mask_t                       marked_o,
    output dat_event_t    [NumTrackers-1:0] ev_q_o
);

  trk_state_t [NumTrackers-1:0] trk_q;
  trk_state_t [NumTrackers-1:0] trk_d;
  req_info_t  [NumTrackers-1:0] req_q;
  req_info_t  [NumTrackers-1:0] req_d;

  // Beats of last cycle, applied one cycle late to keep the agent inputs off
  // the tracker registers. The views add them in, so steering sees them at once.
  dat_event_t [NumTrackers-1:0] ev_q;
  beat_mask_t [NumTrackers-1:0] issued;
  beat_mask_t [NumTrackers-1:0] issued_q;
  trk_mask_t                    pending;
  beat_mask_t [NumTrackers-1:0] wd_in_now;
  beat_mask_t [NumTrackers-1:0] base_in_now;
  beat_mask_t [NumTrackers-1:0] beat_in_now;
  beat_mask_t [NumTrackers-1:0] cd_out_now;

  // Derived per tracker
  trk_mask_t                    is_read;
  trk_mask_t                    is_unique_wr;
  trk_mask_t                    is_writeback;
  trk_mask_t                    is_caching;
  trk_mask_t                    mwr_want;
  trk_mask_t                    comp_go;
  trk_mask_t                    fin;
  trk_mask_t                    written;
  err_kinds_t [NumTrackers-1:0] err_pick;

  // Lowest core that holds a victim line
  core_idx_t                    victim_holder;
  /* verilator lint_off UNUSEDSIGNAL */
  core_mask_t                   victim_holder_bit;
  logic                         victim_held;
  /* verilator lint_on UNUSEDSIGNAL */

  nhn_prio_enc #(
      .N(NumCores)
  ) u_victim_holder (
      .req_i   (alloc_i.victim.holders),
      .onehot_o(victim_holder_bit),
      .idx_o   (victim_holder),
      .valid_o (victim_held)
  );

  // Flow classes
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      is_read[t] = !trk_q[t].victim && (trk_q[t].flow == FlowRead || trk_q[t].flow == FlowReadOnce);
      is_unique_wr[t] = !trk_q[t].victim && trk_q[t].flow == FlowWriteUnique;
      is_writeback[t] = !trk_q[t].victim &&
          (trk_q[t].flow == FlowWriteBack || trk_q[t].flow == FlowFlushWriteBack);
      is_caching[t] = !trk_q[t].victim && trk_q[t].flow == FlowRead && trk_q[t].need_ack;
    end
  end

  // Conditions that start the memory write and the Comp. A WriteUnique writes only
  // after every snoop has answered or timed out without loss, because a timeout with
  // a silent core must drop its WriteData. A partial one also waits for its memory
  // read to complete, because the memory port hands over the beats of an error
  // response before it retries the read, and the retry must not meet the write.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin

      mwr_want[t] = trk_q[t].run && !trk_q[t].mwr_started && !merge_busy_i[t] && (
          (trk_q[t].victim && snp_i[t].data && snp_i[t].dat_dirty && trk_q[t].beat_in == 2'b11 && !trk_q[t].aborted) ||
          (is_read[t] && trk_q[t].copy && trk_q[t].beat_in == 2'b11) ||
          (is_unique_wr[t] && trk_q[t].wd_in == 2'b11 && (trk_q[t].full_mask || trk_q[t].base_in == 2'b11) &&
           !trk_q[t].mrd_todo && !trk_q[t].mrd_busy &&
           (snp_i[t].settled || snp_i[t].tmo) && !trk_q[t].aborted && !trk_q[t].mrd_err) ||
          (is_writeback[t] && trk_q[t].wd_in == 2'b11 && !trk_q[t].wd_bad && !trk_q[t].wd_drop));

      comp_go[t] = trk_q[t].run && trk_q[t].comp_todo && !trk_q[t].wgo_todo;
      if (trk_q[t].flow == FlowCleanUnique) begin
        comp_go[t] = comp_go[t] && (snp_i[t].done || snp_i[t].tmo);
      end else if (is_unique_wr[t]) begin
        comp_go[t] = comp_go[t] && (snp_i[t].done || snp_i[t].tmo) && !mwr_want[t] && !trk_q[t].mwr_todo &&
            !trk_q[t].mwr_busy && (trk_q[t].mwr_started || trk_q[t].aborted || trk_q[t].mrd_err);
      end
    end
  end

  // Next state of every tracker
  always_comb begin
    trk_d = trk_q;
    req_d = req_q;

    for (int t = 0; t < NumTrackers; t++) begin
      trk_state_t n;
      logic       ack;
      logic       owed;
      logic       owed_now;
      logic       keep_now;
      core_mask_t requester;
      core_mask_t self_unique;
      n = trk_q[t];
      // Requester listed as the line's Unique holder at the decision
      requester = core_bit(req_q[t].port);
      self_unique = (!trk_q[t].victim && is_core_port(req_q[t].port) && trk_q[t].unique_before &&
                     trk_q[t].holders_before == requester) ? requester : '0;
      keep_now = rd_hit_i[t] && ((rd_cores_i & self_unique) != '0);
      owed_now = keep_now || (rd_hit_i[t] && rd_mark_i);
      owed = trk_q[t].mrd_owed || owed_now || (is_read[t] && (trk_q[t].poison || mark_hit_i[t]));

      ack = 1'b0;
      for (int p = 0; p < NumCores; p++) begin
        if (arsp_in_valid_i[p] && arsp_in_i[p].op == ArspCompAck &&
            arsp_in_i[p].trk == trk_idx_t'(t) && req_q[t].port == port_idx_t'(p)) begin
          ack = 1'b1;
        end
      end

      if (trk_q[t].run) begin
        // Snoop data
        if (ev_q[t].snp_beat != '0 && is_read[t] && trk_q[t].fwd) begin
          n.cd_go = 1'b1;
          if (trk_q[t].cd_out == '0) begin
            n.cd_state = (trk_q[t].flow == FlowReadOnce) ? StateI :
                (trk_q[t].snp_op == SnpShared) ? StateS : (ev_q[t].snp_dirty ? StateM : StateE);
          end
          if (trk_q[t].flow == FlowRead && trk_q[t].snp_op == SnpShared && ev_q[t].snp_dirty) begin
            n.copy = 1'b1;
          end
        end
        if (is_unique_wr[t]) begin
          n.base_in = trk_q[t].base_in | ev_q[t].snp_slot | ev_q[t].mem_beat;
        end else begin
          n.beat_in = trk_q[t].beat_in | ev_q[t].snp_slot | ev_q[t].mem_beat;
        end
        n.cd_out = trk_q[t].cd_out | ev_q[t].snp_fwd | issued_q[t];

        // A late dirty answer on the line makes its memory data poisoned
        if (mark_hit_i[t]) begin
          n.poison = 1'b1;
        end

        // Write data
        n.wd_in = trk_q[t].wd_in | ev_q[t].wd_beat;
        if (ev_q[t].wd_beat != '0 && !ev_q[t].wd_valid) begin
          n.wd_bad = 1'b1;
          // Keep the mark of a poisoned line that a WriteBack without data
          // emptied. The Unique holder's WriteData comes without data only when
          // an abandoned snoop took the line, whose late data is dropped, so
          // that line is marked too.
          if (is_writeback[t] && !trk_q[t].wd_bad && (trk_q[t].poison ||
                                  (trk_q[t].flow == FlowWriteBack && !trk_q[t].wd_drop))) begin
            n.mark_todo = 1'b1;
          end
        end

        // Outcome of the snoop that could supply data
        if (trk_q[t].src_owner) begin
          if (snp_i[t].data) begin
            n.src_owner = 1'b0;
          end else if (snp_i[t].nodata && !mark_hold_i) begin
            n.src_owner = 1'b0;
            if (is_read[t] && trk_q[t].poison) begin
              n.cd_zero  = 1'b1;
              n.cd_state = StateI;
            end else if (is_read[t] || is_unique_wr[t]) begin
              n.mrd_todo = 1'b1;
              n.cd_state = (trk_q[t].flow == FlowReadOnce) ? StateI : trk_q[t].grant;
            end
          end else if (snp_i[t].tmo) begin
            n.src_owner = 1'b0;
          end
        end

        // Memory read. A read whose line waits for a late dirty answer's mark,
        // or whose requester owes an abandoned snoop of it, ends poisoned
        // without a record, because memory can hold data older than the
        // line's last store.
        if (mrd_take_i[t]) begin
          n.mrd_todo = 1'b0;
          n.mrd_busy = 1'b1;
        end
        if (owed_now) begin
          n.mrd_owed = 1'b1;
        end
        if (keep_now) begin
          n.mrd_keep = 1'b1;
        end
        if (mrd_done_valid_i && mrd_done_i.slot == trk_idx_t'(t)) begin
          n.mrd_busy = 1'b0;
          n.mrd_done = 1'b1;
          n.mrd_err  = mrd_done_i.err || owed;
          // Memory protection records its own failures
          if (mrd_done_i.err) begin
            n.err_todo[ErrKindMemRead] = !mrd_done_i.mp_fail;
          end
          if (mrd_done_i.err || owed) begin
            n.comp_err = 1'b1;
          end
          // A partial WriteUnique of such a holder has removed the entry that
          // kept its later reads poisoned, so it fails and marks the line
          if (is_unique_wr[t] && (trk_q[t].mrd_keep || keep_now)) begin
            n.mark_todo = 1'b1;
          end
        end

        // CompData from the slot or poisoned
        if (trk_q[t].cd_todo && !trk_q[t].cd_go && (trk_q[t].cd_zero || trk_q[t].mrd_done) && (snp_i[t].done || snp_i[t].tmo)) begin
          n.cd_go = 1'b1;
          if (trk_q[t].mrd_err) begin
            n.cd_zero  = 1'b1;
            n.cd_state = StateI;
          end
          // Stage D listed a caching requester that now gets poison, so take it out
          // of the entry again. A timeout's own repair has already done so. A
          // Unique holder poisoned for the abandoned snoop it owes stays listed,
          // so that its next read is poisoned too until its answer arrives.
          if (is_caching[t] && (trk_q[t].mrd_err || trk_q[t].cd_zero) && !snp_i[t].tmo &&
              !trk_q[t].mrd_keep) begin
            n.rep_todo   = 1'b1;
            n.rep_remove = 1'b1;
          end
        end
        if (trk_q[t].cd_out == 2'b11) begin
          n.cd_todo = 1'b0;
        end

        // Snoop timeout, which only records when every core has answered and no data is lost
        if (snp_i[t].tmo_fire) begin
          n.err_todo[ErrKindTimeout] = 1'b1;
        end
        if (snp_i[t].tmo_fire && snp_i[t].lost) begin
          // A victim or a line without a filter way is repaired in the table
          n.rep_todo   = 1'b1;
          n.rep_remove = 1'b0;
          n.rep_table  = trk_q[t].victim || !way_valid_i[t];
          n.comp_err   = 1'b1;
          n.aborted    = !(trk_q[t].victim && snp_i[t].data);
          if (trk_q[t].cd_todo && !(trk_q[t].fwd && snp_i[t].data)) begin
            n.cd_zero = 1'b1;
            n.cd_go   = 1'b1;
            if (trk_q[t].cd_out == '0) begin
              n.cd_state = StateI;
            end
          end
          if (trk_q[t].mrd_todo && !mrd_take_i[t]) begin
            n.mrd_todo = 1'b0;
          end
        end

        // Memory write
        if (mwr_want[t]) begin
          n.mwr_started = 1'b1;
          n.mwr_todo    = 1'b1;
        end
        if (mwr_take_i[t]) begin
          n.mwr_todo = 1'b0;
          n.mwr_busy = 1'b1;
        end
        if (mwr_done_valid_i && mwr_done_i.slot == trk_idx_t'(t)) begin
          n.mwr_busy = 1'b0;
          if (mwr_done_i.err) begin
            n.mwr_err                   = 1'b1;
            n.comp_err                  = 1'b1;
            n.err_todo[ErrKindMemWrite] = !mwr_done_i.mp_fail;
            n.mark_todo                 = 1'b1;
          end
        end

        // Responses, WriteGo first
        if (hrsp_take_i[t]) begin
          if (trk_q[t].wgo_todo) begin
            n.wgo_todo = 1'b0;
          end else begin
            n.comp_todo = 1'b0;
          end
        end

        if (ack) begin
          n.ack_rcvd = 1'b1;
        end

        // Error reports and the filter repair
        if (err_take_i[t]) begin
          n.err_todo = n.err_todo & ~err_pick[t];
        end
        if (rep_take_i[t]) begin
          if (trk_q[t].rep_todo) begin
            n.rep_todo = 1'b0;
          end else begin
            n.mark_todo = 1'b0;
          end
          n.rep_busy = 1'b1;
        end
        if (repair_done_i && repair_done_trk_i == trk_idx_t'(t)) begin
          n.rep_busy = 1'b0;
        end
      end

      // Mark the line from the first pending mark on
      n.marked = n.marked || n.mark_todo;

      // Release
      if (retire_i[t]) begin
        n = '0;
      end
      trk_d[t] = n;
    end

    // Allocation from stage D
    if (alloc_valid_i) begin
      req_d[alloc_i.trk] = alloc_i.req;
      if (alloc_i.kind == AllocActive) begin
        trk_d[alloc_i.trk] = start_flow(alloc_i);
      end else begin
        trk_d[alloc_i.trk] = '0;
      end
    end

    // Victim hand-off, also from a purge without an allocation
    if (alloc_i.victim.valid) begin
      trk_d[alloc_i.victim.trk] =
          start_victim(alloc_i.victim.holders, alloc_i.victim.is_unique, alloc_i.victim.owner);
      req_d[alloc_i.victim.trk] =
          victim_req(alloc_i.victim.addr, alloc_i.victim.owner, victim_holder);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q <= '0;
      req_q <= '0;
    end else begin
      trk_q <= trk_d;
      req_q <= req_d;
    end
  end

  // CompData beats taken from the slots this cycle
  always_comb begin
    issued = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cd_issue_mask_i[p][t]) begin
          issued[t][cd_issue_beat_i[p]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q     <= '0;
      issued_q <= '0;
    end else begin
      ev_q     <= ev_i;
      issued_q <= issued;
    end
  end

  // Beat state including last cycle's beats
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      beat_mask_t slot_beats;
      slot_beats = ev_q[t].snp_slot | ev_q[t].mem_beat;
      pending[t] = (ev_q[t].snp_beat | ev_q[t].snp_fwd | slot_beats | ev_q[t].wd_beat |
                    issued_q[t]) != '0;
      wd_in_now[t] = trk_q[t].wd_in | ev_q[t].wd_beat;
      base_in_now[t] = trk_q[t].base_in | (is_unique_wr[t] ? slot_beats : '0);
      beat_in_now[t] = trk_q[t].beat_in | (is_unique_wr[t] ? '0 : slot_beats);
      cd_out_now[t] = trk_q[t].cd_out | ev_q[t].snp_fwd | issued_q[t];
    end
  end

  // Done when nothing is owed or outstanding
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      fin[t] = trk_q[t].run && !pending[t] && !trk_q[t].src_owner && !trk_q[t].mrd_todo && !trk_q[t].mrd_busy && !trk_q[t].cd_todo &&
          !trk_q[t].wgo_todo && !trk_q[t].comp_todo && (!trk_q[t].wd_exp || trk_q[t].wd_in == 2'b11) && !mwr_want[t] &&
          !trk_q[t].mwr_todo && !trk_q[t].mwr_busy && (!trk_q[t].need_ack || trk_q[t].ack_rcvd) && (snp_i[t].done || snp_i[t].tmo) &&
          (trk_q[t].err_todo == '0) && !trk_q[t].rep_todo && !trk_q[t].mark_todo && !trk_q[t].rep_busy && !merge_busy_i[t];
    end
  end

  assign fin_o = fin;

  // A tracker's line counts as marked until release, or until its data write has completed
  // without error while no mark or repair of the tracker is pending or in flight. Memory then
  // holds the new data under a matching MAC, and the filter or the table holds any mark left.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      written[t]  = trk_q[t].mwr_started && !trk_q[t].mwr_todo && !trk_q[t].mwr_busy &&
          !trk_q[t].mwr_err && !trk_q[t].mark_todo && !trk_q[t].rep_todo && !trk_q[t].rep_busy;
      marked_o[t] = trk_q[t].marked && !written[t];
    end
  end

  // Requests to the output picks and views
  nhn_trk_issue u_issue (
      .trk_i         (trk_q),
      .req_i         (req_q),
      .is_read_i     (is_read),
      .is_unique_wr_i(is_unique_wr),
      .comp_go_i     (comp_go),
      .wd_in_i       (wd_in_now),
      .base_in_i     (base_in_now),
      .beat_in_i     (beat_in_now),
      .cd_out_i      (cd_out_now),
      .snp_i         (snp_i),
      .trk_way_i     (trk_way_i),
      .mrd_want_o    (mrd_want_o),
      .mrd_data_o    (mrd_data_o),
      .mwr_want_o    (mwr_want_o),
      .mwr_data_o    (mwr_data_o),
      .err_want_o    (err_want_o),
      .err_data_o    (err_data_o),
      .err_pick_o    (err_pick),
      .rep_want_o    (rep_want_o),
      .rep_data_o    (rep_data_o),
      .hrsp_want_o   (hrsp_want_o),
      .hrsp_data_o   (hrsp_data_o),
      .run_o         (run_o),
      .view_o        (view_o),
      .cd_o          (cd_o)
  );


  assign req_o  = req_q;
  assign ev_q_o = ev_q;

  // A tracker leaves only when its flow is done
  `NHN_ASSERT(retire_when_done, (retire_i & ~fin) == '0, clk_i, rst_ni)
  `NHN_ASSERT(alloc_idle_tracker, alloc_valid_i |-> !trk_q[alloc_i.trk].run, clk_i, rst_ni)
  `NHN_ASSERT(victim_idle_tracker, alloc_i.victim.valid |-> !trk_q[alloc_i.victim.trk].run, clk_i,
              rst_ni)
  `NHN_ASSERT(
      read_has_source,
      alloc_valid_i && alloc_i.kind == AllocActive && (alloc_i.flow == FlowRead || alloc_i.flow == FlowReadOnce) |-> alloc_i.fwd || alloc_i.mem_read || alloc_i.poison,
      clk_i, rst_ni)
  `NHN_ASSERT(mrd_done_for_read, mrd_done_valid_i |-> trk_q[mrd_done_i.slot].mrd_busy, clk_i,
              rst_ni)
  `NHN_ASSERT(mwr_done_for_write, mwr_done_valid_i |-> trk_q[mwr_done_i.slot].mwr_busy, clk_i,
              rst_ni)
  `NHN_ASSERT(repair_done_for_repair, repair_done_i |-> trk_q[repair_done_trk_i].rep_busy, clk_i,
              rst_ni)
  `NHN_ASSERT(write_done_not_refused, mwr_done_valid_i |-> !mwr_done_i.wfail, clk_i, rst_ni)
  `NHN_ASSERT(read_done_not_refused, mrd_done_valid_i |-> !mrd_done_i.wfail, clk_i, rst_ni)
  for (genvar t = 0; t < NumTrackers; t++) begin : g_check
    // The read's line compare is in place by its done event
    `NHN_ASSERT(read_done_after_compare,
                mrd_take_i[t] |=> !(mrd_done_valid_i && mrd_done_i.slot == trk_idx_t'(t)), clk_i,
                rst_ni)
    `NHN_ASSERT(repair_with_way,
                rep_want_o[t] && trk_q[t].rep_todo && !trk_q[t].rep_remove && !trk_q[t].rep_table |-> way_valid_i[t],
                clk_i, rst_ni)
    // A re-encryption's page drain can end in the cycle after a failed write's done event, so the
    // line must be marked by then
    `NHN_ASSERT(
        failed_write_marked_next,
        mwr_done_valid_i && mwr_done_i.err && mwr_done_i.slot == trk_idx_t'(t) |=> marked_o[t],
        clk_i, rst_ni)
    // A writer decided on a poisoned line marks it, because its decision can remove the filter's
    // mark
    `NHN_ASSERT(poisoned_writer_marked,
                alloc_valid_i && alloc_i.kind == AllocActive && alloc_i.trk == trk_idx_t'(t) && alloc_i.poison && (alloc_i.flow == FlowWriteUnique || alloc_i.flow == FlowWriteBack) |=> marked_o[t],
                clk_i, rst_ni)
    // A pending mark is covered, and the line stays marked until release or until a good write's
    // done event or a repair's end lets the mark go
    `NHN_ASSERT(mark_todo_marked, trk_q[t].mark_todo |-> marked_o[t], clk_i, rst_ni)
    `NHN_ASSERT(marked_running, trk_q[t].marked |-> trk_q[t].run, clk_i, rst_ni)
    `NHN_ASSERT(marked_until_written,
                marked_o[t] && !retire_i[t] && !(mwr_done_valid_i && !mwr_done_i.err && mwr_done_i.slot == trk_idx_t'(t)) && !(repair_done_i && repair_done_trk_i == trk_idx_t'(t)) |=> marked_o[t],
                clk_i, rst_ni)
    `NHN_ASSERT(
        removal_of_core,
        rep_want_o[t] && trk_q[t].rep_todo && trk_q[t].rep_remove |-> is_core_port(req_q[t].port),
        clk_i, rst_ni)
  end
  `NHN_ASSERT(no_slot_use_after_release,
              (retire_i & (mrd_want_o | mwr_want_o | merge_busy_i)) == '0, clk_i, rst_ni)

endmodule
