// Tracker supply and retry queue

`include "nhn_assert.svh"

module nhn_trk_supply
  import nhn_pkg::*;
#(
    // Retried requests an agent may hold. A proof takes a smaller queue.
    parameter int unsigned MaxRetried = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Freed trackers
    input  trk_mask_t              trk_release_i,
    input  trk_mask_t              seq_release_i,
    // Stage A takes a tracker for a port request
    output logic                   a_new_avail_o,
    output trk_idx_t               a_trk_idx_o,
    input  logic                   a_take_i,
    input  logic                   a_take_granted_i,
    input  port_idx_t              a_take_port_i,
    // Stage D takes a reserve tracker for a victim
    output logic                   d_rsv_avail_o,
    output trk_idx_t               d_rsv_idx_o,
    input  logic                   d_take_rsv_i,
    // Ports
    output port_mask_t             new_ok_o,
    output port_mask_t             grant_ok_o,
    input  port_mask_t             retry_i,
    input  port_mask_t             wb_wait_i,
    output port_mask_t             credit_grant_o,
    // Sequencer and recovery
    input  logic                   seq_active_i,
    output logic                   seq_avail_o,
    output trk_idx_t               seq_idx_o,
    input  logic                   seq_take_i,
    input  logic                   flush_mode_i,
    output logic       [TrkIdxW:0] free_count_o
);

  localparam int unsigned CountW = TrkIdxW + 1;
  localparam int unsigned MarginW = CountW + 1;
  localparam int unsigned RetryDepth = NumPorts * MaxRetried;
  localparam int unsigned RetryCountW = $clog2(RetryDepth + 1);
  localparam int unsigned GrantW = $clog2(MaxRetried + 1);
  localparam int unsigned SeqCountW = $clog2(SequencerReserve + 1);
  // Victim and sequencer takes: none, the sequencer's, the victim's, both
  localparam int unsigned NumTakes = 4;
  // Free trackers ranked from the top and from the bottom
  localparam int unsigned HighRanks = 3;
  localparam int unsigned LowRanks = 2;

  typedef logic [CountW-1:0] count_t;
  typedef logic [MarginW-1:0] margin_t;
  typedef logic [GrantW-1:0] grant_count_t;
  typedef logic [SeqCountW-1:0] seq_count_t;
  typedef trk_idx_t [HighRanks-1:0] rank_idx_t;

  // Pool
  trk_mask_t                                    free_q;
  trk_mask_t                                    a_pick;
  trk_mask_t                                    d_pick;
  trk_mask_t                                    seq_pick;
  logic                                         seq_any;
  trk_mask_t                                    freed;
  trk_mask_t                                    take_mask;
  count_t                                       free_base_q;
  count_t                                       free_count;
  count_t                                       release_count;

  // Ranks of the free trackers, and the released extremes
  rank_idx_t                                    high_idx;
  trk_idx_t     [   LowRanks-1:0]               low_idx;
  logic         [  HighRanks-1:0]               free_above;
  trk_mask_t                                    freed_reversed;
  trk_idx_t                                     freed_low_idx;
  trk_idx_t                                     freed_high_idx_reversed;
  trk_idx_t                                     freed_high_idx;
  logic                                         freed_any;
  // Only the indices of these picks are used
  /* verilator lint_off UNUSEDSIGNAL */
  trk_mask_t                                    freed_low_pick;
  trk_mask_t                                    freed_high_pick_reversed;
  logic                                         freed_high_any;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage A's take of the last cycle. It comes late from stage A, so the
  // offers and margins are kept for both outcomes and it selects a cycle on.
  logic                                         taken_q;
  logic                                         taken_new_q;

  // Offers for either outcome of stage A's take
  trk_idx_t     [            1:0]               low_q;
  trk_idx_t     [            1:0]               high_q;
  trk_idx_t     [            1:0][NumTakes-1:0] low_after;
  trk_idx_t     [            1:0][NumTakes-1:0] high_after;
  trk_idx_t     [            1:0]               low_next;
  trk_idx_t     [            1:0]               high_next;
  logic         [            1:0]               low_beyond_q;
  logic         [            1:0]               high_beyond_q;
  logic         [            1:0][NumTakes-1:0] low_beyond_after;
  logic         [            1:0][NumTakes-1:0] high_beyond_after;
  logic         [            1:0]               low_beyond_next;
  logic         [            1:0]               high_beyond_next;
  trk_idx_t                                     freed_low_q;
  trk_idx_t                                     freed_high_q;

  // Sequencer share
  trk_mask_t                                    seq_release_q;
  seq_count_t                                   seq_held_q;
  seq_count_t                                   seq_release_count;
  logic                                         seq_below_share;

  // Free trackers beyond the promised ones, alone and with the sequencer's
  // held ones, before stage A's last take without a grant
  margin_t                                      margin_q;
  margin_t                                      margin_seq_q;
  margin_t                                      margin;
  margin_t                                      margin_seq;
  logic                                         above_limit;
  logic                                         above;
  logic                                         above_seq;
  logic                                         room;
  logic                                         room_seq;
  logic                                         spare;

  // Grants
  grant_count_t [   NumPorts-1:0]               grants_q;
  grant_count_t [   NumPorts-1:0]               grants_early;
  logic                                         new_open;
  logic                                         grant_room;
  logic                                         granted_take;
  logic                                         grant_now;
  port_mask_t                                   grant_vec;
  port_mask_t                                   credit_grant_q;

  // Retry queue: a head register and a FIFO of same-cycle retry sets
  port_mask_t                                   head_q;
  port_mask_t                                   head_rest;
  logic                                         head_done;
  logic                                         head_direct;
  logic                                         fifo_push;
  logic                                         fifo_push_ready;
  logic                                         fifo_valid;
  port_mask_t                                   fifo_head;
  logic                                         fifo_pop;
  logic         [RetryCountW-1:0]               fifo_count;

  // Count the bits of a tracker mask with a balanced adder tree
  function automatic count_t count_ones(trk_mask_t mask);
    count_t [NumTrackers-1:0] level;
    for (int t = 0; t < NumTrackers; t++) begin
      level[t] = count_t'(mask[t]);
    end
    for (int width = NumTrackers / 2; width >= 1; width = width / 2) begin
      for (int t = 0; t < width; t++) begin
        level[t] = level[2*t] + level[2*t+1];
      end
    end
    return level[0];
  endfunction

  // Find the first three set bits from either end by merging halves in a
  // tree. A merge only selects by how many bits, up to three, the first half
  // holds, so no search ripples along the mask.
  function automatic rank_idx_t first_ranks(trk_mask_t mask, logic from_top);
    logic      [NumTrackers-1:0][HighRanks-1:0] holds;
    rank_idx_t [NumTrackers-1:0]                node;
    for (int t = 0; t < NumTrackers; t++) begin
      holds[t] = {{(HighRanks - 1) {1'b0}}, mask[t]};
      node[t]  = '0;
    end
    for (int level = 0; level < TrkIdxW; level++) begin
      for (int n = 0; n < (NumTrackers >> (level + 1)); n++) begin
        logic      [HighRanks-1:0] first_holds;
        logic      [HighRanks-1:0] lower_holds;
        logic      [HighRanks-1:0] upper_holds;
        rank_idx_t                 upper;
        rank_idx_t                 first;
        rank_idx_t                 second;
        upper = node[2*n+1];
        for (int r = 0; r < HighRanks; r++) begin
          upper[r][level] = 1'b1;
        end
        lower_holds = holds[2*n];
        upper_holds = holds[2*n+1];
        first = from_top ? upper : node[2*n];
        second = from_top ? node[2*n] : upper;
        first_holds = from_top ? upper_holds : lower_holds;
        node[n][0] = first_holds[0] ? first[0] : second[0];
        node[n][1] = first_holds[1] ? first[1] : first_holds[0] ? second[0] : second[1];
        node[n][2]  = first_holds[2] ? first[2] : first_holds[1] ? second[0] :
            first_holds[0] ? second[1] : second[2];
        holds[n][0] = upper_holds[0] || lower_holds[0];
        holds[n][1] = upper_holds[1] || lower_holds[1] || (upper_holds[0] && lower_holds[0]);
        holds[n][2] = upper_holds[2] || lower_holds[2] || (upper_holds[1] && lower_holds[0]) ||
            (upper_holds[0] && lower_holds[1]);
      end
    end
    return node[0];
  endfunction

  // Rank the free trackers, each rank known to exist from the free count
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      freed_reversed[t] = freed[NumTrackers-1-t];
    end
    high_idx = first_ranks(free_q, 1'b1);
    low_idx  = (LowRanks * TrkIdxW)'(first_ranks(free_q, 1'b0));
    for (int r = 0; r < HighRanks; r++) begin
      free_above[r] = free_base_q > count_t'(r) + count_t'(taken_q);
    end
  end

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_freed_low (
      .req_i   (freed),
      .onehot_o(freed_low_pick),
      .idx_o   (freed_low_idx),
      .valid_o (freed_any)
  );

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_freed_high (
      .req_i   (freed_reversed),
      .onehot_o(freed_high_pick_reversed),
      .idx_o   (freed_high_idx_reversed),
      .valid_o (freed_high_any)
  );

  assign freed_high_idx = trk_idx_t'(NumTrackers - 1) - freed_high_idx_reversed;

  // Offer the lowest free tracker to A, the highest to D and the next
  // highest to the sequencer. The offers to A and D come from flops, so that
  // the victim's tracker reaches the trackers early. The released extreme
  // stands in when it lies beyond the tracker left, or when none is left.
  assign a_trk_idx_o = low_beyond_q[taken_q] ? low_q[taken_q] : freed_low_q;
  assign d_rsv_idx_o = high_beyond_q[taken_q] ? high_q[taken_q] : freed_high_q;
  assign seq_idx_o = free_above[1] ? high_idx[1] : trk_idx_t'(NumTrackers - 1);
  assign a_pick = free_above[0] ? trk_mask_t'(1) << low_idx[0] : '0;
  assign d_pick = free_above[0] ? trk_mask_t'(1) << high_idx[0] : '0;
  assign seq_pick = free_above[1] ? trk_mask_t'(1) << high_idx[1] : '0;
  assign seq_any = free_above[1];

  // Find the tracker left at each end after every combination of takes. A
  // takes the lowest, D the highest and the sequencer the next highest, so
  // the highest left is one of the three highest, and the lowest left one of
  // the two lowest or, with exactly three free, the highest.
  always_comb begin
    rank_idx_t                 low_candidate;
    logic      [HighRanks-1:0] free_exactly;
    logic      [HighRanks-1:0] high_above_freed;
    logic      [HighRanks-1:0] low_below_freed;

    // Compare every candidate first, so that the takes only select
    for (int r = 0; r < HighRanks; r++) begin
      free_exactly[r] = free_base_q == count_t'(r + 1) + count_t'(taken_q);
    end
    low_candidate = {high_idx[0], low_idx[1], low_idx[0]};
    for (int r = 0; r < HighRanks; r++) begin
      high_above_freed[r] = !freed_any || high_idx[r] > freed_high_idx;
      low_below_freed[r]  = !freed_any || low_candidate[r] < freed_low_idx;
    end

    for (int version = 0; version < 2; version++) begin
      for (int takes = 0; takes < NumTakes; takes++) begin
        logic                     a_takes;
        logic                     d_takes;
        logic                     seq_takes;
        logic     [HighRanks-1:0] high_left;
        logic     [HighRanks-1:0] low_left;
        logic     [HighRanks-1:0] high_chosen;
        logic     [HighRanks-1:0] low_chosen;
        logic                     high_earlier;
        logic                     low_earlier;
        trk_idx_t                 high_pick;
        trk_idx_t                 low_pick;

        a_takes = version[0];
        d_takes = takes[1];
        seq_takes = takes[0];

        // Candidates that no take removes
        high_left[0] = free_above[0] && !d_takes && !(a_takes && free_exactly[0]);
        high_left[1] = free_above[1] && !seq_takes && !(a_takes && free_exactly[1]);
        high_left[2] = free_above[2] && !(a_takes && free_exactly[2]);
        low_left[0] = free_above[0] && !a_takes && !(d_takes && free_exactly[0]) &&
            !(seq_takes && free_exactly[1]);
        low_left[1] = free_above[1] && !(d_takes && free_exactly[1]) &&
            !(seq_takes && free_exactly[2]);
        low_left[2] = free_exactly[2] && !d_takes;

        // Take the first candidate left
        high_earlier = 1'b0;
        low_earlier = 1'b0;
        high_pick = '0;
        low_pick = '0;
        for (int r = 0; r < HighRanks; r++) begin
          high_chosen[r] = high_left[r] && !high_earlier;
          low_chosen[r]  = low_left[r] && !low_earlier;
          high_earlier   = high_earlier || high_left[r];
          low_earlier    = low_earlier || low_left[r];
          high_pick      = high_pick | (high_chosen[r] ? high_idx[r] : '0);
          low_pick       = low_pick | (low_chosen[r] ? low_candidate[r] : '0);
        end

        // Note whether it lies beyond the released ones
        high_after[version][takes] = high_pick;
        low_after[version][takes] = low_pick;
        high_beyond_after[version][takes] = (high_chosen & high_above_freed) != '0;
        low_beyond_after[version][takes] = (low_chosen & low_below_freed) != '0;
      end
    end
  end

  for (genvar version = 0; version < 2; version++) begin : g_next_pick
    assign low_next[version] = low_after[version][{d_take_rsv_i, seq_take_i}];
    assign high_next[version] = high_after[version][{d_take_rsv_i, seq_take_i}];
    assign low_beyond_next[version] = low_beyond_after[version][{d_take_rsv_i, seq_take_i}];
    assign high_beyond_next[version] = high_beyond_after[version][{d_take_rsv_i, seq_take_i}];
  end

  // Keep back the reserve, what the sequencer still lacks of its share and
  // the promised trackers, in that order. The bounds are compared from
  // flops, and the sequencer's state only selects, because stage A's take
  // depends on the result and comes back late in the same cycle.
  assign seq_below_share = seq_active_i && (seq_held_q < seq_count_t'(SequencerReserve));
  assign margin = margin_q - margin_t'(taken_new_q);
  assign margin_seq = margin_seq_q - margin_t'(taken_new_q);
  assign above = margin_q > margin_t'(InternalReserve) + margin_t'(taken_new_q);
  assign above_seq = margin_seq_q > margin_t'(InternalReserve + SequencerReserve) +
      margin_t'(taken_new_q);
  assign room = margin_q > margin_t'(InternalReserve + 1) + margin_t'(taken_new_q);
  assign room_seq = margin_seq_q > margin_t'(InternalReserve + SequencerReserve + 1) +
      margin_t'(taken_new_q);
  assign spare = margin_q > margin_t'(1) + margin_t'(taken_new_q);
  assign above_limit = seq_active_i ? above_seq : above;

  // WriteBack and Evict pass the retry queue and flush mode, so that a core can always give up lines
  assign new_open = (head_q == '0) && !flush_mode_i;
  assign a_new_avail_o = above_limit && (new_open || (wb_wait_i != '0));
  assign new_ok_o = above_limit ? ({NumPorts{new_open}} | wb_wait_i) : '0;
  assign d_rsv_avail_o = margin_q > margin_t'(taken_new_q);
  assign free_count_o = free_count;

  // The sequencer takes beyond the reserve, or one reserve tracker while it
  // holds none, so that a page whose requests hold every other tracker is
  // still re-encrypted. Two must be free then, so that a victim in the same
  // cycle finds its own.
  assign seq_avail_o = seq_below_share && (above || ((seq_held_q == '0) && spare));

  for (genvar p = 0; p < NumPorts; p++) begin : g_grant_ok
    assign grant_ok_o[p] = grants_q[p] != '0;
  end

  // Update the pool
  assign take_mask = (a_take_i ? a_pick : '0) | (d_take_rsv_i ? d_pick : '0) |
      (seq_take_i ? seq_pick : '0);
  // Return the sequencer's trackers a cycle after it gives them back. Its
  // releases follow the data path's done picks, too late to count in the
  // same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_release_q <= '0;
    end else begin
      seq_release_q <= seq_release_i;
    end
  end

  assign freed = trk_release_i | seq_release_q;

  assign release_count = count_ones(freed);
  assign seq_release_count = seq_count_t'(count_ones(seq_release_q));

  // Count the free trackers without stage A's take, which follows a cycle
  // later through its flop
  assign free_count = free_base_q - count_t'(taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      free_base_q   <= count_t'(NumTrackers);
      seq_held_q    <= '0;
      taken_q       <= 1'b0;
      taken_new_q   <= 1'b0;
      low_q         <= '{default: '0};
      high_q        <= '{default: trk_idx_t'(NumTrackers - 1)};
      low_beyond_q  <= '1;
      high_beyond_q <= '1;
      freed_low_q   <= '0;
      freed_high_q  <= trk_idx_t'(NumTrackers - 1);
    end else begin
      free_q        <= (free_q & ~take_mask) | freed;
      free_base_q   <= free_count + release_count - count_t'(d_take_rsv_i) - count_t'(seq_take_i);
      seq_held_q    <= seq_held_q + seq_count_t'(seq_take_i) - seq_release_count;
      taken_q       <= a_take_i;
      taken_new_q   <= a_take_i && !a_take_granted_i;
      low_q         <= low_next;
      high_q        <= high_next;
      low_beyond_q  <= low_beyond_next;
      high_beyond_q <= high_beyond_next;
      freed_low_q   <= freed_low_idx;
      freed_high_q  <= freed_high_idx;
    end
  end

  // Grant the head of the retry queue, lowest port first within one cycle. A grant leaves one
  // tracker for a waiting WriteBack or Evict, so that it goes first.
  assign grant_room = (wb_wait_i != '0) ? (seq_active_i ? room_seq : room) : above_limit;
  assign grant_now = grant_room && (head_q != '0) && !flush_mode_i;
  assign grant_vec = grant_now ? (head_q & (~head_q + 1'b1)) : '0;
  assign granted_take = a_take_i && a_take_granted_i;

  for (genvar p = 0; p < NumPorts; p++) begin : g_grants_early
    assign grants_early[p] = grants_q[p] + grant_count_t'(grant_vec[p]);
  end

  // Update the margins. Stage A's take follows a cycle later through its
  // flop, and the sequencer's own takes and releases leave the second one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_q       <= '0;
      margin_q       <= margin_t'(NumTrackers);
      margin_seq_q   <= margin_t'(NumTrackers);
      credit_grant_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        grants_q[p] <= granted_take && (a_take_port_i == port_idx_t'(p)) ?
            grants_early[p] - 1'b1 : grants_early[p];
      end
      margin_q <= margin + margin_t'(release_count) - margin_t'(d_take_rsv_i) -
          margin_t'(seq_take_i) - margin_t'(grant_now);
      margin_seq_q <= margin_seq + margin_t'(release_count) - margin_t'(seq_release_count) -
          margin_t'(d_take_rsv_i) - margin_t'(grant_now);
      credit_grant_q <= grant_vec;
    end
  end

  assign credit_grant_o = credit_grant_q;

  // Refill the head from the FIFO, or straight from the ports when it is empty
  assign head_rest   = head_q & ~grant_vec;
  assign head_done   = head_rest == '0;
  assign head_direct = head_done && !fifo_valid;
  assign fifo_pop    = head_done && fifo_valid;
  assign fifo_push   = (retry_i != '0) && !head_direct;

  nhn_fifo #(
      .Width(NumPorts),
      .Depth(RetryDepth)
  ) u_retry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push),
      .push_data_i (retry_i),
      .push_ready_o(fifo_push_ready),
      .pop_valid_o (fifo_valid),
      .pop_data_o  (fifo_head),
      .pop_ready_i (fifo_pop),
      .count_o     (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (!head_done) begin
      head_q <= head_rest;
    end else if (fifo_valid) begin
      head_q <= fifo_head;
    end else begin
      head_q <= retry_i;
    end
  end

  // Pool and grants
  `NHN_ASSERT(a_take_allowed,
              a_take_i |-> (a_take_granted_i ? grant_ok_o[a_take_port_i] : a_new_avail_o), clk_i,
              rst_ni)
  `NHN_ASSERT(a_take_past_queue_is_wb,
              a_take_i && !a_take_granted_i && !new_open |-> wb_wait_i[a_take_port_i], clk_i,
              rst_ni)
  `NHN_ASSERT(a_take_port_known, a_take_i |-> a_take_port_i < port_idx_t'(NumPorts), clk_i, rst_ni)
  `NHN_ASSERT(d_take_allowed, d_take_rsv_i |-> d_rsv_avail_o, clk_i, rst_ni)
  `NHN_ASSERT(takes_within_free,
              count_t'(a_take_i) + count_t'(d_take_rsv_i) + count_t'(seq_take_i) <= free_count,
              clk_i, rst_ni)
  `NHN_ASSERT(takes_distinct, a_take_i && d_take_rsv_i |-> a_trk_idx_o != d_rsv_idx_o, clk_i,
              rst_ni)
  `NHN_ASSERT(release_only_busy, (freed & free_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(releases_distinct, (trk_release_i & seq_release_q) == '0, clk_i, rst_ni)

  // Sequencer share
  `NHN_ASSERT(seq_take_allowed, seq_take_i |-> seq_avail_o, clk_i, rst_ni)
  `NHN_ASSERT(
      seq_takes_distinct,
      seq_take_i |-> (a_take_i ? seq_idx_o != a_trk_idx_o : 1'b1) && (d_take_rsv_i ? seq_idx_o != d_rsv_idx_o : 1'b1),
      clk_i, rst_ni)
  `NHN_ASSERT(seq_within_share, seq_held_q <= seq_count_t'(SequencerReserve), clk_i, rst_ni)
  `NHN_ASSERT(seq_release_held, seq_release_count <= seq_held_q, clk_i, rst_ni)
  `NHN_ASSERT(seq_reserve_kept_for_victim, seq_take_i && d_take_rsv_i |-> spare, clk_i, rst_ni)
  `NHN_ASSERT(free_count_matches, free_count == count_t'($countones(free_q)), clk_i, rst_ni)
  `NHN_ASSERT(free_base_holds_take, free_base_q >= count_t'(taken_q), clk_i, rst_ni)
  `NHN_ASSERT(taken_new_is_taken, taken_new_q |-> taken_q, clk_i, rst_ni)
  `NHN_ASSERT(margin_holds_take, margin_q >= margin_t'(taken_new_q), clk_i, rst_ni)
  `NHN_ASSERT(margin_seq_matches, margin_seq == margin + margin_t'(seq_held_q), clk_i, rst_ni)
  `NHN_ASSERT(
      picks_present,
      (a_pick != '0) == (free_q != '0) && (d_pick != '0) == (free_q != '0) && (!seq_any || d_pick != '0),
      clk_i, rst_ni)
  `NHN_ASSERT(offers_in_flops,
              (a_pick == '0 || a_pick[a_trk_idx_o]) && (d_pick == '0 || d_pick[d_rsv_idx_o]),
              clk_i, rst_ni)
  `NHN_ASSERT(offers_when_none,
              free_q == '0 |-> a_trk_idx_o == '0 && d_rsv_idx_o == trk_idx_t'(NumTrackers - 1),
              clk_i, rst_ni)
  `NHN_ASSERT(
      ranks_ordered,
      (a_pick & (a_pick - 1'b1)) == '0 && (free_q & (a_pick - 1'b1)) == '0 && (free_q & ~((d_pick << 1) - 1'b1)) == '0 && (seq_pick & ~free_q) == '0 && (free_q & ~d_pick & ~((seq_pick << 1) - 1'b1)) == '0,
      clk_i, rst_ni)
  `NHN_ASSERT(grant_only_above_reserve, grant_now |-> margin > margin_t'(InternalReserve), clk_i,
              rst_ni)
  `NHN_ASSERT_ONEHOT0(grant_onehot, grant_vec, clk_i, rst_ni)

  // Retry queue
  `NHN_ASSERT(retry_fifo_no_overflow, fifo_push |-> fifo_push_ready, clk_i, rst_ni)
  `NHN_ASSERT(retry_head_filled, fifo_count != '0 |-> head_q != '0, clk_i, rst_ni)
  `NHN_ASSERT(no_grant_in_flush, flush_mode_i |-> grant_vec == '0 && (new_ok_o & ~wb_wait_i) == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(no_credit_grant_after_flush, flush_mode_i |=> credit_grant_o == '0, clk_i, rst_ni)
  `NHN_ASSERT(
      grant_leaves_wb_tracker,
      grant_now && wb_wait_i != '0 |-> (seq_active_i ? margin_seq > margin_t'(InternalReserve + SequencerReserve + 1) : margin > margin_t'(InternalReserve + 1)),
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // Check the totals and the wait of every queued retry
  localparam int unsigned WaitBound = (NumPorts - 1) * MaxRetried;

  logic        [NumPorts-1:0][RetryCountW-1:0] queued_q;
  logic        [NumPorts-1:0][RetryCountW-1:0] waited_q;
  int unsigned                                 grant_sum;

  always_comb begin
    grant_sum = 0;
    for (int p = 0; p < NumPorts; p++) begin
      grant_sum += 32'(grants_q[p]);
    end
  end

  // Count grants to other ports while a port has retries queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      waited_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        queued_q[p] <= queued_q[p] + RetryCountW'(retry_i[p]) - RetryCountW'(grant_vec[p]);
        if (grant_vec[p] || queued_q[p] == '0) begin
          waited_q[p] <= '0;
        end else if (grant_vec != '0) begin
          waited_q[p] <= waited_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    `NHN_ASSERT(grant_count_bounded, grants_q[p] <= grant_count_t'(MaxRetried), clk_i, rst_ni)
    `NHN_ASSERT(queued_bounded, queued_q[p] <= RetryCountW'(MaxRetried), clk_i, rst_ni)
    `NHN_ASSERT(grant_only_queued, grant_vec[p] |-> queued_q[p] != '0, clk_i, rst_ni)
    `NHN_ASSERT(wait_bounded, waited_q[p] <= RetryCountW'(WaitBound), clk_i, rst_ni)
  end

  // The margins count the free trackers beyond the promised ones
  `NHN_ASSERT(grants_covered, grant_sum <= 32'(free_count), clk_i, rst_ni)
  `NHN_ASSERT(margin_matches, 32'(margin) == 32'(free_count) - grant_sum, clk_i, rst_ni)
`endif

endmodule
