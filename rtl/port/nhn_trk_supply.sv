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
  localparam int unsigned LimitW = CountW + 1;
  localparam int unsigned RetryDepth = NumPorts * MaxRetried;
  localparam int unsigned RetryCountW = $clog2(RetryDepth + 1);
  localparam int unsigned GrantW = $clog2(MaxRetried + 1);
  localparam int unsigned SeqCountW = $clog2(SequencerReserve + 1);

  typedef logic [CountW-1:0] count_t;
  typedef logic [GrantW-1:0] grant_count_t;
  typedef logic [SeqCountW-1:0] seq_count_t;

  // Pool
  trk_mask_t                      free_q;
  trk_mask_t                      free_reversed;
  trk_mask_t                      a_pick;
  trk_mask_t                      d_pick;
  trk_mask_t                      d_pick_reversed;
  trk_mask_t                      seq_pick;
  trk_mask_t                      seq_pick_reversed;
  trk_idx_t                       d_idx_reversed;
  trk_idx_t                       seq_idx_reversed;
  logic                           a_any;
  logic                           d_any;
  logic                           seq_any;
  trk_mask_t                      freed;
  trk_mask_t                      take_mask;
  count_t                         free_count_q;
  count_t                         free_early;
  count_t                         release_count;

  // Sequencer share
  trk_mask_t                      seq_release_q;
  seq_count_t                     seq_held_q;
  seq_count_t                     seq_release_count;
  logic                           seq_below_share;

  // Grants, and the limits above which a port may take a tracker: the
  // reserve and the grants, and those with what the sequencer still lacks
  grant_count_t [   NumPorts-1:0] grants_q;
  count_t                         grant_total_q;
  logic         [     LimitW-1:0] limit_q;
  logic         [     LimitW-1:0] limit_seq_q;
  logic         [     LimitW-1:0] limit_early;
  logic         [     LimitW-1:0] limit_seq_early;
  grant_count_t [   NumPorts-1:0] grants_early;
  count_t                         grant_total_early;
  logic                           above_limit;
  logic                           above;
  logic                           above_seq;
  logic                           room;
  logic                           room_seq;
  logic                           new_open;
  logic                           grant_room;
  logic                           granted_take;
  logic                           grant_now;
  port_mask_t                     grant_vec;
  port_mask_t                     credit_grant_q;

  // Retry queue: a head register and a FIFO of same-cycle retry sets
  port_mask_t                     head_q;
  port_mask_t                     head_rest;
  logic                           head_done;
  logic                           head_direct;
  logic                           fifo_push;
  logic                           fifo_push_ready;
  logic                           fifo_valid;
  port_mask_t                     fifo_head;
  logic                           fifo_pop;
  logic         [RetryCountW-1:0] fifo_count;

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

  // Offer the lowest free tracker to A, the highest to D and the next
  // highest to the sequencer. The high picks take the lowest bit of the
  // reversed mask.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      free_reversed[t] = free_q[NumTrackers-1-t];
      d_pick[t]        = d_pick_reversed[NumTrackers-1-t];
      seq_pick[t]      = seq_pick_reversed[NumTrackers-1-t];
    end
  end

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_a_pick (
      .req_i   (free_q),
      .onehot_o(a_pick),
      .idx_o   (a_trk_idx_o),
      .valid_o (a_any)
  );

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_d_pick (
      .req_i   (free_reversed),
      .onehot_o(d_pick_reversed),
      .idx_o   (d_idx_reversed),
      .valid_o (d_any)
  );

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_seq_pick (
      .req_i   (free_reversed & ~d_pick_reversed),
      .onehot_o(seq_pick_reversed),
      .idx_o   (seq_idx_reversed),
      .valid_o (seq_any)
  );

  assign d_rsv_idx_o = trk_idx_t'(NumTrackers - 1) - d_idx_reversed;
  assign seq_idx_o = trk_idx_t'(NumTrackers - 1) - seq_idx_reversed;

  // Keep back the reserve, what the sequencer still lacks of its share and
  // the promised trackers, in that order. Both limits are compared from
  // flops and the sequencer's state only selects, because stage A's take
  // depends on the result and comes back late in the same cycle.
  assign seq_below_share = seq_active_i && (seq_held_q < seq_count_t'(SequencerReserve));
  assign above = LimitW'(free_count_q) > limit_q;
  assign above_seq = LimitW'(free_count_q) > limit_seq_q;
  assign room = LimitW'(free_count_q) > limit_q + 1'b1;
  assign room_seq = LimitW'(free_count_q) > limit_seq_q + 1'b1;
  assign above_limit = seq_active_i ? above_seq : above;

  // WriteBack and Evict pass the retry queue and flush mode, so that a core can always give up lines
  assign new_open = (head_q == '0) && !flush_mode_i;
  assign a_new_avail_o = above_limit && (new_open || (wb_wait_i != '0));
  assign new_ok_o = above_limit ? ({NumPorts{new_open}} | wb_wait_i) : '0;
  assign d_rsv_avail_o = free_count_q > grant_total_q;
  assign free_count_o = free_count_q;

  // The sequencer takes beyond the reserve, or one reserve tracker while it
  // holds none, so that a page whose requests hold every other tracker is
  // still re-encrypted. Two must be free then, so that a victim in the same
  // cycle finds its own.
  assign seq_avail_o = seq_below_share &&
      (above ||
       ((seq_held_q == '0) && (LimitW'(free_count_q) > LimitW'(grant_total_q) + 1'b1)));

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

  // Count everything but stage A's take first, which then only selects
  assign free_early = free_count_q + release_count - count_t'(d_take_rsv_i) - count_t'(seq_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      free_count_q <= count_t'(NumTrackers);
      seq_held_q   <= '0;
    end else begin
      free_q       <= (free_q & ~take_mask) | freed;
      free_count_q <= a_take_i ? free_early - 1'b1 : free_early;
      seq_held_q   <= seq_held_q + seq_count_t'(seq_take_i) - seq_release_count;
    end
  end

  // Grant the head of the retry queue, lowest port first within one cycle. A grant leaves one
  // tracker for a waiting WriteBack or Evict, so that it goes first.
  assign grant_room = (wb_wait_i != '0) ? (seq_active_i ? room_seq : room) : above_limit;
  assign grant_now = grant_room && (head_q != '0) && !flush_mode_i;
  assign grant_vec = grant_now ? (head_q & (~head_q + 1'b1)) : '0;
  assign granted_take = a_take_i && a_take_granted_i;

  // Apply the grant and the sequencer first, so that stage A's granted take
  // only selects
  assign limit_early = limit_q + LimitW'(grant_now);
  assign limit_seq_early = limit_seq_q + LimitW'(grant_now) + LimitW'(seq_release_count) -
      LimitW'(seq_take_i);
  assign grant_total_early = grant_total_q + count_t'(grant_now);

  for (genvar p = 0; p < NumPorts; p++) begin : g_grants_early
    assign grants_early[p] = grants_q[p] + grant_count_t'(grant_vec[p]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_q       <= '0;
      grant_total_q  <= '0;
      limit_q        <= LimitW'(InternalReserve);
      limit_seq_q    <= LimitW'(InternalReserve + SequencerReserve);
      credit_grant_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        grants_q[p] <= granted_take && (a_take_port_i == port_idx_t'(p)) ?
            grants_early[p] - 1'b1 : grants_early[p];
      end
      grant_total_q  <= granted_take ? grant_total_early - 1'b1 : grant_total_early;
      limit_q        <= granted_take ? limit_early - 1'b1 : limit_early;
      limit_seq_q    <= granted_take ? limit_seq_early - 1'b1 : limit_seq_early;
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
              count_t'(a_take_i) + count_t'(d_take_rsv_i) + count_t'(seq_take_i) <= free_count_q,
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
  `NHN_ASSERT(seq_reserve_kept_for_victim,
              seq_take_i && d_take_rsv_i |-> free_count_q > grant_total_q + 1'b1, clk_i, rst_ni)
  `NHN_ASSERT(free_count_matches, free_count_q == count_t'($countones(free_q)), clk_i, rst_ni)
  `NHN_ASSERT(grants_covered, grant_total_q <= free_count_q, clk_i, rst_ni)
  `NHN_ASSERT(limit_matches, limit_q == LimitW'(InternalReserve) + LimitW'(grant_total_q), clk_i,
              rst_ni)
  `NHN_ASSERT(limit_seq_matches,
              limit_seq_q == limit_q + LimitW'(SequencerReserve) - LimitW'(seq_held_q), clk_i,
              rst_ni)
  `NHN_ASSERT(picks_present, a_any == d_any && d_any == (free_q != '0) && (!seq_any || d_any),
              clk_i, rst_ni)
  `NHN_ASSERT(grant_only_above_reserve,
              grant_now |-> free_count_q > count_t'(InternalReserve) + grant_total_q, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(grant_onehot, grant_vec, clk_i, rst_ni)

  // Retry queue
  `NHN_ASSERT(retry_fifo_no_overflow, fifo_push |-> fifo_push_ready, clk_i, rst_ni)
  `NHN_ASSERT(retry_head_filled, fifo_count != '0 |-> head_q != '0, clk_i, rst_ni)
  `NHN_ASSERT(no_grant_in_flush, flush_mode_i |-> grant_vec == '0 && (new_ok_o & ~wb_wait_i) == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(no_credit_grant_after_flush, flush_mode_i |=> credit_grant_o == '0, clk_i, rst_ni)
  `NHN_ASSERT(
      grant_leaves_wb_tracker,
      grant_now && wb_wait_i != '0 |-> LimitW'(free_count_q) > (seq_active_i ? limit_seq_q : limit_q) + 1'b1,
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

  `NHN_ASSERT(grant_total_matches, grant_sum == 32'(grant_total_q), clk_i, rst_ni)
`endif

endmodule
