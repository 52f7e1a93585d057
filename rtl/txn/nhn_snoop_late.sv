// Snoop engine: abandoned snoops and late answers

`include "nhn_assert.svh"

module nhn_snoop_late
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Snoops started this cycle
    input  snp_start_t    [NumSnpStarts-1:0] start_i,
    // Tracker state
    input  trk_gen_t      [ NumTrackers-1:0] gen_i,
    input  line_addr_t    [ NumTrackers-1:0] addr_i,
    input  trk_mask_t                        tmo_i,
    input  trk_mask_t                        fire_i,
    input  core_mask_t    [ NumTrackers-1:0] cancel_i,
    output trk_gen_t      [ NumTrackers-1:0] next_gen_o,
    // Answers as they arrive
    input  port_mask_t                       arsp_in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  arsp_msg_t     [    NumPorts-1:0] arsp_in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  core_mask_t                       snp_take_i,
    input  snp_beat_tag_t [    NumCores-1:0] snp_take_tag_i,
    // Fenced cores
    input  core_mask_t                       fenced_i,
    output core_mask_t                       gone_o,
    output core_mask_t                       fence_req_o,
    // Poison marks for lines whose late answer carried dirty data
    output logic                             mark_valid_o,
    output line_addr_t                       mark_addr_o,
    input  logic                             mark_ready_i,
    input  logic                             mark_done_i,
    output trk_mask_t                        mark_hit_o,
    output logic                             mark_hold_o,
    // Memory read in the trackers' read register, and what its line still
    // owes: a poison mark, or the SnpResp of each core
    input  logic                             rd_valid_i,
    input  trk_idx_t                         rd_trk_i,
    input  line_addr_t                       rd_line_i,
    output trk_mask_t                        rd_hit_o,
    output logic                             rd_mark_o,
    output core_mask_t                       rd_cores_o,
    output logic                             idle_o
);

  // Answers of the last cycle. Every match below starts from these flops, so
  // the agent inputs drive nothing but this register.
  snp_rsp_tag_t  [   NumCores-1:0]               rsp_q;
  core_mask_t                                    beat_valid_q;
  snp_beat_tag_t [   NumCores-1:0]               beat_q;
  trk_mask_t                                     tmo_q;
  core_mask_t                                    rsp_dirty;

  // Matches by tracker and core, against the current and the kept generation
  core_mask_t    [NumTrackers-1:0]               rsp_cur;
  core_mask_t    [NumTrackers-1:0]               rsp_old;
  core_mask_t    [NumTrackers-1:0]               beat_cur;
  core_mask_t    [NumTrackers-1:0]               beat_old;
  core_mask_t    [NumTrackers-1:0]               rsp_owed;
  core_mask_t    [NumTrackers-1:0]               rsp_nodat;
  core_mask_t    [NumTrackers-1:0]               beat_last;
  core_mask_t    [NumTrackers-1:0]               rsp_kept;
  core_mask_t    [NumTrackers-1:0]               rsp_kept_nodat;
  core_mask_t    [NumTrackers-1:0]               beat_kept_last;

  // Starts by tracker
  trk_mask_t                                     started;
  core_mask_t    [NumTrackers-1:0]               start_rsp;
  core_mask_t    [NumTrackers-1:0]               start_dat;

  // Generations. The next one is always free of kept ones, and the candidate
  // after it is searched one step per cycle, so a start takes a register and
  // no compare.
  trk_gen_t      [NumTrackers-1:0]               next_gen_q;
  trk_gen_t      [NumTrackers-1:0]               cand_gen_q;
  trk_mask_t                                     cand_kept;

  // What each core still owes the current generation of each tracker: its
  // SnpResp, and its SnpData while the snoop can still bring data
  core_mask_t    [NumTrackers-1:0]               owe_rsp_q;
  core_mask_t    [NumTrackers-1:0]               owe_dat_q;
  core_mask_t    [NumTrackers-1:0]               owe_rsp_next;
  core_mask_t    [NumTrackers-1:0]               owe_dat_next;

  // Abandoned snoops, one per tracker and core, with their generation and line
  trk_gen_t      [NumTrackers-1:0][NumCores-1:0] kept_gen_q;
  line_addr_t    [NumTrackers-1:0][NumCores-1:0] kept_addr_q;
  core_mask_t    [NumTrackers-1:0]               kept_rsp_q;
  core_mask_t    [NumTrackers-1:0]               kept_dat_q;
  core_mask_t    [NumTrackers-1:0]               kept_mark_q;
  core_mask_t    [NumTrackers-1:0]               kept;
  core_mask_t    [NumTrackers-1:0]               kept_rsp_next;
  core_mask_t    [NumTrackers-1:0]               kept_dat_next;
  core_mask_t    [NumTrackers-1:0]               kept_mark_next;
  core_mask_t    [NumTrackers-1:0]               kept_left;
  core_mask_t    [NumTrackers-1:0]               kept_owes;
  core_mask_t    [NumTrackers-1:0]               keep_rsp;
  core_mask_t    [NumTrackers-1:0]               keep_dat;
  core_mask_t    [NumTrackers-1:0]               keep_new;

  // Fences requested here, then held as the recovery controller holds them
  core_mask_t                                    fence_req_q;
  core_mask_t                                    fence_q;
  core_mask_t                                    gone;
  core_mask_t                                    fence_now;
  core_mask_t    [NumTrackers-1:0]               fence_hit;

  // Lines to mark poisoned: the current line by tracker, or a kept line by
  // tracker and core. The mark on its way names its tracker and cores until
  // stage D has written it.
  core_mask_t    [NumTrackers-1:0]               dirty_cur;
  core_mask_t    [NumTrackers-1:0]               dirty_kept;
  core_mask_t    [NumTrackers-1:0]               mark_cur_q;
  core_mask_t    [NumTrackers-1:0]               mark_cur_next;
  core_mask_t    [NumTrackers-1:0]               mark_kept_first;
  line_addr_t    [NumTrackers-1:0]               mark_kept_addr;
  trk_mask_t                                     mark_req;
  trk_mask_t                                     mark_pick;
  logic                                          mark_any;
  logic                                          mark_load;
  logic                                          mark_valid_q;
  logic                                          mark_flight_q;
  logic                                          mark_tail_q;
  line_addr_t                                    mark_addr_q;
  line_addr_t                                    mark_pick_addr;
  core_mask_t                                    mark_pick_cores;
  trk_idx_t                                      mark_pick_idx;
  trk_idx_t                                      mark_trk_q;
  core_mask_t                                    mark_cores_q;

  // Lines that abandoned snoops still owe: a SnpResp, or the poison mark that
  // a late dirty SnpResp asked for
  core_mask_t    [NumTrackers-1:0]               kept_same;
  trk_mask_t                                     cur_same;
  logic                                          rd_mark;
  core_mask_t                                    rd_cores;
  logic                                          rd_hit_q;
  trk_idx_t                                      rd_trk_q;
  logic                                          rd_mark_q;
  core_mask_t                                    rd_cores_q;

  // A fence requested here holds from the cycle after the request, as the
  // recovery controller's register does
  assign gone        = fenced_i | fence_q;
  assign gone_o      = gone;
  assign fence_req_o = fence_req_q;

  // Register the answers of cores that are not fenced
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q        <= '0;
      beat_valid_q <= '0;
      beat_q       <= '0;
      tmo_q        <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        rsp_q[c].valid  <= arsp_in_valid_i[c] && (arsp_in_i[c].op == ArspSnpResp) && !gone[c];
        rsp_q[c].trk    <= arsp_in_i[c].trk;
        rsp_q[c].gen    <= arsp_in_i[c].gen;
        rsp_q[c].fwd    <= arsp_in_i[c].fwd;
        rsp_q[c].dirty  <= arsp_in_i[c].dirty;
        beat_valid_q[c] <= snp_take_i[c] && !gone[c];
        beat_q[c]       <= snp_take_tag_i[c];
      end
      tmo_q <= tmo_i;
    end
  end

  // Match each registered answer by tracker, once against the generation the
  // tracker runs now and once against the one it keeps for that core. A
  // tracker started last cycle no longer runs the answer's generation, and
  // its answer then meets the record that the start made.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      for (int c = 0; c < NumCores; c++) begin
        logic rsp_here;
        logic beat_here;
        rsp_here = rsp_q[c].valid && (rsp_q[c].trk == trk_idx_t'(t));
        beat_here = beat_valid_q[c] && (beat_q[c].trk == trk_idx_t'(t));
        rsp_cur[t][c] = rsp_here && (rsp_q[c].gen == gen_i[t]);
        rsp_old[t][c] = rsp_here && (rsp_q[c].gen == kept_gen_q[t][c]);
        beat_cur[t][c] = beat_here && (beat_q[c].gen == gen_i[t]);
        beat_old[t][c] = beat_here && (beat_q[c].gen == kept_gen_q[t][c]);

        rsp_owed[t][c] = rsp_cur[t][c] && owe_rsp_q[t][c];
        rsp_nodat[t][c] = rsp_owed[t][c] && !rsp_q[c].fwd;
        beat_last[t][c] = beat_cur[t][c] && beat_q[c].beat;
        rsp_kept[t][c] = rsp_old[t][c] && kept_rsp_q[t][c];
        rsp_kept_nodat[t][c] = rsp_kept[t][c] && !rsp_q[c].fwd;
        beat_kept_last[t][c] = beat_old[t][c] && kept_dat_q[t][c] && beat_q[c].beat;

        // A late SnpResp that says it sent dirty data means the core has
        // dropped a line that can be newer than memory
        dirty_cur[t][c] = rsp_owed[t][c] && tmo_q[t] && rsp_q[c].dirty;
        dirty_kept[t][c] = rsp_kept[t][c] && rsp_q[c].dirty;
      end
    end
  end

  // Clear what the answers settle. A fenced core owes nothing more.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      owe_rsp_next[t] = owe_rsp_q[t] & ~rsp_owed[t] & ~cancel_i[t] & ~gone;
      owe_dat_next[t] = owe_dat_q[t] & ~rsp_nodat[t] & ~beat_last[t] & ~cancel_i[t] & ~gone;
      kept_rsp_next[t] = kept_rsp_q[t] & ~rsp_kept[t] & ~gone;
      kept_dat_next[t] = kept_dat_q[t] & ~rsp_kept_nodat[t] & ~beat_kept_last[t] & ~gone;
      kept[t] = kept_rsp_q[t] | kept_dat_q[t] | kept_mark_q[t];
      kept_left[t] = kept_rsp_next[t] | kept_dat_next[t] | kept_mark_q[t] | dirty_kept[t];
    end
  end

  // Mark requests taken this cycle leave the records
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      logic take;
      take = mark_load && mark_pick[t];
      mark_cur_next[t] = (take && mark_cur_q[t] != '0) ? '0 : mark_cur_q[t] | dirty_cur[t];
      kept_mark_next[t] = (kept_mark_q[t] | dirty_kept[t]) &
          ~((take && mark_cur_q[t] == '0) ? mark_kept_first[t] : '0);
    end
  end

  // Fence a core whose snoop times out while it still owes the snoop kept for
  // the same tracker, or while that snoop's mark is on its way. The request
  // is registered, so the fence holds from the second cycle after the timeout.
  always_comb begin
    fence_now = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      kept_owes[t] = kept_left[t];
      if ((mark_valid_q || mark_flight_q) && mark_trk_q == trk_idx_t'(t)) begin
        kept_owes[t] = kept_owes[t] | mark_cores_q;
      end
      fence_hit[t] = fire_i[t] ? (owe_rsp_next[t] | owe_dat_next[t]) & kept_owes[t] : '0;
      fence_now = fence_now | fence_hit[t];
    end
    fence_now = fence_now & ~gone & ~fence_req_q;
  end

  // Decode the starts by tracker
  always_comb begin
    started   = '0;
    start_rsp = '0;
    start_dat = '0;
    for (int k = 0; k < NumSnpStarts; k++) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (start_i[k].valid && start_i[k].trk == trk_idx_t'(t)) begin
          started[t]   = 1'b1;
          start_rsp[t] = start_i[k].targets;
          start_dat[t] = start_i[k].data ? start_i[k].targets : '0;
        end
      end
    end
  end

  // Records made at a start: what the old generation is still owed, and a
  // mark asked for by its late dirty answer. A tracker never starts in its
  // timeout cycle, so the timeout is left off the record writes.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      keep_rsp[t] = owe_rsp_q[t] & ~rsp_owed[t] & ~gone;
      keep_dat[t] = owe_dat_q[t] & ~rsp_nodat[t] & ~beat_last[t] & ~gone;
      keep_new[t] = keep_rsp[t] | keep_dat[t] | mark_cur_next[t];
    end
  end

  // Step the candidate generation past every kept one
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      cand_kept[t] = 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        if (kept[t][c] && kept_gen_q[t][c] == cand_gen_q[t]) begin
          cand_kept[t] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_gen_q  <= '{default: trk_gen_t'(1)};
      cand_gen_q  <= '{default: trk_gen_t'(2)};
      owe_rsp_q   <= '0;
      owe_dat_q   <= '0;
      kept_gen_q  <= '0;
      kept_addr_q <= '0;
      kept_rsp_q  <= '0;
      kept_dat_q  <= '0;
      kept_mark_q <= '0;
      mark_cur_q  <= '0;
      fence_req_q <= '0;
      fence_q     <= '0;
    end else begin
      fence_req_q <= fence_now;
      fence_q     <= fence_q | fence_req_q;

      for (int t = 0; t < NumTrackers; t++) begin
        if (started[t]) begin
          next_gen_q[t] <= cand_gen_q[t];
          cand_gen_q[t] <= cand_gen_q[t] + trk_gen_t'(1);
          owe_rsp_q[t]  <= start_rsp[t];
          owe_dat_q[t]  <= start_dat[t];
          mark_cur_q[t] <= '0;
        end else begin
          if (cand_kept[t]) begin
            cand_gen_q[t] <= cand_gen_q[t] + trk_gen_t'(1);
          end
          owe_rsp_q[t]  <= owe_rsp_next[t];
          owe_dat_q[t]  <= owe_dat_next[t];
          mark_cur_q[t] <= mark_cur_next[t];
        end

        // What a core still owes the old generation becomes its kept snoop,
        // with the old line. A slot that keeps nothing after this cycle
        // follows its tracker's generation and line, so that a start finds
        // them in place and the start decode reaches only the flags.
        for (int c = 0; c < NumCores; c++) begin
          if (!kept_left[t][c]) begin
            kept_gen_q[t][c]  <= gen_i[t];
            kept_addr_q[t][c] <= addr_i[t];
          end
          if (started[t] && keep_new[t][c]) begin
            kept_rsp_q[t][c]  <= keep_rsp[t][c];
            kept_dat_q[t][c]  <= keep_dat[t][c];
            kept_mark_q[t][c] <= mark_cur_next[t][c];
          end else begin
            kept_rsp_q[t][c]  <= kept_rsp_next[t][c];
            kept_dat_q[t][c]  <= kept_dat_next[t][c];
            kept_mark_q[t][c] <= kept_mark_next[t][c];
          end
        end
      end
    end
  end

  assign next_gen_o = next_gen_q;

  // Request poison marks one at a time, a tracker's current line before its
  // kept lines. While a mark is on its way, every tracker on its line takes
  // poison, and trackers hold a memory read after a snoop without data, so
  // that none reads the old line in between.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      mark_req[t] = (mark_cur_q[t] | kept_mark_q[t]) != '0;
      mark_kept_first[t] = '0;
      mark_kept_addr[t] = '0;
      for (int c = NumCores - 1; c >= 0; c--) begin
        if (kept_mark_q[t][c]) begin
          mark_kept_first[t] = core_mask_t'(1) << c;
          mark_kept_addr[t]  = kept_addr_q[t][c];
        end
      end
    end
  end

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_mark_pick (
      .req_i   (mark_req),
      .onehot_o(mark_pick),
      .idx_o   (mark_pick_idx),
      .valid_o (mark_any)
  );

  always_comb begin
    mark_pick_addr  = '0;
    mark_pick_cores = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (mark_pick[t]) begin
        mark_pick_addr = mark_pick_addr | (mark_cur_q[t] != '0 ? addr_i[t] : mark_kept_addr[t]);
        mark_pick_cores = mark_pick_cores | (mark_cur_q[t] != '0 ? mark_cur_q[t] :
            mark_kept_first[t]);
      end
    end
  end

  assign mark_load = mark_any && !mark_valid_q && !mark_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q  <= 1'b0;
      mark_flight_q <= 1'b0;
      mark_tail_q   <= 1'b0;
      mark_addr_q   <= '0;
      mark_trk_q    <= '0;
      mark_cores_q  <= '0;
    end else begin
      mark_tail_q <= mark_flight_q && mark_done_i;
      if (mark_load) begin
        mark_valid_q <= 1'b1;
        mark_addr_q  <= mark_pick_addr;
        mark_trk_q   <= mark_pick_idx;
        mark_cores_q <= mark_pick_cores;
      end else if (mark_ready_i) begin
        mark_valid_q <= 1'b0;
      end
      if (mark_valid_q && mark_ready_i) begin
        mark_flight_q <= 1'b1;
      end else if (mark_done_i) begin
        mark_flight_q <= 1'b0;
      end
    end
  end

  // Hold memory reads on any registered dirty SnpResp, before it is matched,
  // to keep the match off the trackers' read issue. A current answer held so
  // costs one cycle.
  for (genvar c = 0; c < NumCores; c++) begin : g_rsp_dirty
    assign rsp_dirty[c] = rsp_q[c].valid && rsp_q[c].dirty;
  end

  assign mark_valid_o = mark_valid_q;
  assign mark_addr_o = mark_addr_q;
  assign mark_hold_o = (rsp_dirty != '0) || (mark_req != '0) || mark_valid_q || mark_flight_q ||
      mark_tail_q;
  assign idle_o = (rsp_dirty == '0) && (mark_req == '0) && !mark_valid_q && !mark_flight_q;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      mark_hit_o[t] = (mark_valid_q || mark_flight_q || mark_tail_q) && (addr_i[t] == mark_addr_q);
    end
  end

  // Compare the read waiting in the trackers' read register with the line of
  // every abandoned snoop. A core can take such a snoop after it has fetched
  // and changed the line again, and its own read is not ordered behind the
  // late SnpResp, so memory can be older than its last store. The trackers
  // poison the read while its line waits for a mark, or while the requester
  // owes the SnpResp and was listed as the line's Unique holder. The compare
  // runs from the read register to flops, beside the read's issue, and the
  // result is in place before the read's done event.
  always_comb begin
    rd_mark  = (mark_valid_q || mark_flight_q || mark_tail_q) && (mark_addr_q == rd_line_i);
    rd_cores = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      cur_same[t] = tmo_i[t] && (addr_i[t] == rd_line_i);
      if (cur_same[t]) begin
        rd_mark  = rd_mark || (mark_cur_q[t] != '0);
        rd_cores = rd_cores | owe_rsp_q[t];
      end
      for (int c = 0; c < NumCores; c++) begin
        kept_same[t][c] = kept_addr_q[t][c] == rd_line_i;
        if (kept_same[t][c]) begin
          rd_mark     = rd_mark || kept_mark_q[t][c];
          rd_cores[c] = rd_cores[c] || kept_rsp_q[t][c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_q   <= 1'b0;
      rd_trk_q   <= '0;
      rd_mark_q  <= 1'b0;
      rd_cores_q <= '0;
    end else begin
      rd_hit_q   <= rd_valid_i && (rd_mark || (rd_cores != '0));
      rd_trk_q   <= rd_trk_i;
      rd_mark_q  <= rd_mark;
      rd_cores_q <= rd_cores;
    end
  end

  assign rd_hit_o   = rd_hit_q ? trk_mask_t'(1) << rd_trk_q : '0;
  assign rd_mark_o  = rd_mark_q;
  assign rd_cores_o = rd_cores_q;

  // A kept generation is never the current or the next one of its tracker
  for (genvar t = 0; t < NumTrackers; t++) begin : g_kept_check
    for (genvar c = 0; c < NumCores; c++) begin : g_core
      `NHN_ASSERT(kept_not_current, kept[t][c] |-> kept_gen_q[t][c] != gen_i[t], clk_i, rst_ni)
      `NHN_ASSERT(kept_not_next, kept[t][c] |-> kept_gen_q[t][c] != next_gen_q[t], clk_i, rst_ni)
    end

    // A start finds the candidate after its generation settled and the slots
    // of its new kept snoops free
    `NHN_ASSERT(candidate_settled, started[t] |-> !cand_kept[t], clk_i, rst_ni)
    `NHN_ASSERT(start_not_at_timeout, started[t] |-> !fire_i[t], clk_i, rst_ni)
    `NHN_ASSERT(kept_slot_free, started[t] |-> (keep_new[t] & kept_left[t]) == '0, clk_i, rst_ni)
    for (genvar c = 0; c < NumCores; c++) begin : g_record
      `NHN_ASSERT(kept_record_old_line,
                  started[t] && keep_new[t][c] |=> kept_gen_q[t][c] == $past(
                      gen_i[t]
                  ) && kept_addr_q[t][c] == $past(
                      addr_i[t]
                  ),
                  clk_i, rst_ni)
    end
  end

  // An answer that matches a kept snoop never reaches the current transaction
`ifndef SYNTHESIS
  core_mask_t rsp_both;
  core_mask_t beat_both;

  always_comb begin
    rsp_both  = '0;
    beat_both = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      rsp_both  = rsp_both | (rsp_old[t] & kept[t] & rsp_cur[t]);
      beat_both = beat_both | (beat_old[t] & kept[t] & beat_cur[t]);
    end
  end

  `NHN_ASSERT(kept_response_apart, rsp_both == '0, clk_i, rst_ni)
  `NHN_ASSERT(kept_beat_apart, beat_both == '0, clk_i, rst_ni)

  // A tracker is started again only a cycle or more after its last start,
  // because its next generation is prepared one cycle ahead
  trk_mask_t started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      started_q <= started;
    end
  end

  `NHN_ASSERT(start_not_back_to_back, (started & started_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(starts_differ,
              start_i[0].valid && start_i[1].valid |-> start_i[0].trk != start_i[1].trk, clk_i,
              rst_ni)
`endif

  `NHN_ASSERT(fence_at_timeout, fence_req_o != '0 |-> $past(fire_i != '0), clk_i, rst_ni)
  `NHN_ASSERT(fence_once, (fence_req_o & gone) == '0, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mark_request, mark_valid_o, mark_ready_i, mark_addr_o, clk_i, rst_ni)
  `NHN_ASSERT(mark_done_in_flight, mark_done_i |-> mark_flight_q, clk_i, rst_ni)

endmodule
