// Tracker supply properties

`include "nhn_assert.svh"

module nhn_trk_supply_props
  import nhn_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input trk_mask_t              trk_release_i,
    input trk_mask_t              seq_release_i,
    input logic                   a_new_avail_o,
    input trk_idx_t               a_trk_idx_o,
    input logic                   a_take_i,
    input logic                   a_take_granted_i,
    input port_idx_t              a_take_port_i,
    input logic                   d_rsv_avail_o,
    input trk_idx_t               d_rsv_idx_o,
    input logic                   d_take_rsv_i,
    input port_mask_t             new_ok_o,
    input port_mask_t             grant_ok_o,
    input port_mask_t             retry_i,
    input port_mask_t             wb_wait_i,
    input port_mask_t             credit_grant_o,
    input logic                   seq_active_i,
    input logic                   seq_avail_o,
    input trk_idx_t               seq_idx_o,
    input logic                   seq_take_i,
    input logic                   flush_mode_i,
`ifdef FORMAL
    input logic                   watch_i,
    input port_idx_t              watch_port_i,
`endif
    input logic       [TrkIdxW:0] free_count_o
);

  // Retried requests an agent may hold
  localparam int unsigned MaxRetried = 16;
  localparam int unsigned WaitBound = (NumPorts - 1) * MaxRetried;
  localparam int unsigned GrantBound = NumPorts * MaxRetried;
  localparam int unsigned CountW = TrkIdxW + 1;
  localparam int unsigned PortCountW = $clog2(MaxRetried + 1);
  localparam int unsigned AheadW = $clog2(NumPorts * MaxRetried + 1);
  localparam int unsigned LimitW = CountW + 2;
  localparam int unsigned SeqCountW = $clog2(SequencerReserve + 1);

  typedef logic [PortCountW-1:0] port_count_t;
  typedef logic [AheadW-1:0] ahead_t;
  typedef logic [LimitW-1:0] limit_t;

  // Trackers handed out and not yet released
  trk_mask_t                   busy_q;
  trk_mask_t                   take_mask;
  logic        [   CountW-1:0] busy_count;

  // Trackers the sequencer holds, and those it gave back in the last cycle,
  // which the supply returns to the pool one cycle later
  trk_mask_t                   seq_busy_q;
  trk_mask_t                   seq_release_q;
  trk_mask_t                   seq_take_mask;
  logic        [SeqCountW-1:0] seq_held_q;
  logic        [SeqCountW-1:0] seq_release_count;
  limit_t                      seq_want;
  logic                        seq_room;

  // Retries not yet granted, and grants not yet used, per port
  port_count_t [ NumPorts-1:0] queued_q;
  port_count_t [ NumPorts-1:0] promised_q;
  port_count_t [ NumPorts-1:0] promised_now;
  port_mask_t                  granted_take;
  limit_t                      promised_total;
  limit_t                      port_limit;
  logic                        take_room;
  logic                        grant_room;
  logic                        grant_room_q;
  logic                        flush_mode_q;

  // One retry picked for the order check
  logic                        watch;
  port_idx_t                   watch_port;
  logic                        watching_q;
  port_idx_t                   watch_port_q;
  ahead_t                      ahead_q;
  ahead_t                      ahead_at_watch;
  ahead_t                      others_ahead_q;
  ahead_t                      others_ahead_at_watch;
  ahead_t                      others_q;
  logic                        grant_other;
  logic                        watch_granted;
  logic                        progress_q;
  ahead_t                      open_q;

  // Pick the retry to follow
`ifdef FORMAL
  assign watch      = watch_i;
  assign watch_port = watch_port_i;
`else
  logic [7:0] roll_q;
  always_ff @(posedge clk_i) begin
    roll_q <= 8'($urandom);
  end
  assign watch      = roll_q[7:5] == '0;
  assign watch_port = port_idx_t'(roll_q[4:0] % NumPorts);
`endif

  // Count busy trackers
  always_comb begin
    busy_count = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      busy_count = busy_count + CountW'(busy_q[t]);
    end
  end

  always_comb begin
    take_mask = '0;
    if (a_take_i) take_mask[a_trk_idx_o] = 1'b1;
    if (d_take_rsv_i) take_mask[d_rsv_idx_o] = 1'b1;
    if (seq_take_i) take_mask[seq_idx_o] = 1'b1;
    seq_take_mask = '0;
    if (seq_take_i) seq_take_mask[seq_idx_o] = 1'b1;
  end

  always_comb begin
    seq_release_count = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      seq_release_count = seq_release_count + SeqCountW'(seq_release_q[t]);
    end
  end

  // The sequencer's share comes after the reserve and before grants and ports
  assign seq_want = (seq_active_i && seq_held_q < SeqCountW'(SequencerReserve)) ?
      limit_t'(SequencerReserve) - limit_t'(seq_held_q) : '0;

  // Sum the outstanding grants, counting one shown this cycle
  always_comb begin
    promised_total = '0;
    for (int p = 0; p < NumPorts; p++) begin
      granted_take[p] = a_take_i && a_take_granted_i && (a_take_port_i == port_idx_t'(p));
      promised_now[p] = promised_q[p] + PortCountW'(credit_grant_o[p]);
      promised_total  = promised_total + limit_t'(promised_now[p]);
    end
  end

  assign port_limit = limit_t'(InternalReserve) + promised_total + seq_want;
  // Beyond the reserve and the promised trackers, or one reserve tracker
  // while it holds none, leaving one for a victim
  assign seq_room = seq_want != '0 &&
      ((limit_t'(free_count_o) > limit_t'(InternalReserve) + promised_total) ||
       (seq_held_q == '0 && limit_t'(free_count_o) > promised_total + 1'b1));
  // A waiting WriteBack or Evict takes a tracker in flush mode too, and a grant leaves it one
  assign take_room = (limit_t'(free_count_o) > port_limit) &&
      (!flush_mode_i || wb_wait_i[a_take_port_i]);
  assign grant_room = (limit_t'(free_count_o) > port_limit + limit_t'(wb_wait_i != '0)) &&
      !flush_mode_i;

  // Retries ahead of the picked one: earlier retries not yet granted, and
  // lower ports retried in the same cycle
  always_comb begin
    ahead_at_watch = '0;
    others_ahead_at_watch = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ahead_at_watch = ahead_at_watch + ahead_t'(queued_q[p]) - ahead_t'(credit_grant_o[p]);
      if (port_idx_t'(p) < watch_port) begin
        ahead_at_watch = ahead_at_watch + ahead_t'(retry_i[p]);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (port_idx_t'(p) != watch_port) begin
        others_ahead_at_watch = others_ahead_at_watch + ahead_t'(queued_q[p]) -
            ahead_t'(credit_grant_o[p]);
      end
      if (port_idx_t'(p) < watch_port) begin
        others_ahead_at_watch = others_ahead_at_watch + ahead_t'(retry_i[p]);
      end
    end
  end

  assign watch_granted = watching_q && (credit_grant_o != '0) && (ahead_q == '0);
  assign grant_other   = watching_q && (credit_grant_o != '0) && !credit_grant_o[watch_port_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      seq_busy_q     <= '0;
      seq_release_q  <= '0;
      seq_held_q     <= '0;
      queued_q       <= '0;
      promised_q     <= '0;
      grant_room_q   <= 1'b0;
      flush_mode_q   <= 1'b0;
      watching_q     <= 1'b0;
      watch_port_q   <= '0;
      ahead_q        <= '0;
      others_ahead_q <= '0;
      others_q       <= '0;
      progress_q     <= 1'b0;
      open_q         <= '0;
    end else begin
      busy_q <= (busy_q | take_mask) & ~trk_release_i & ~seq_release_q;
      seq_busy_q <= (seq_busy_q | seq_take_mask) & ~seq_release_i;
      seq_release_q <= seq_release_i;
      seq_held_q <= seq_held_q + SeqCountW'(seq_take_i) - seq_release_count;
      for (int p = 0; p < NumPorts; p++) begin
        queued_q[p]   <= queued_q[p] + PortCountW'(retry_i[p]) - PortCountW'(credit_grant_o[p]);
        promised_q[p] <= promised_now[p] - PortCountW'(granted_take[p]);
      end
      grant_room_q <= grant_room;
      flush_mode_q <= flush_mode_i;
      progress_q   <= watching_q && !watch_granted && grant_room;

      // Follow the picked retry until its grant
      if (!watching_q) begin
        if (watch && retry_i[watch_port] && watch_port < port_idx_t'(NumPorts)) begin
          watching_q     <= 1'b1;
          watch_port_q   <= watch_port;
          ahead_q        <= ahead_at_watch;
          others_ahead_q <= others_ahead_at_watch;
          others_q       <= '0;
          open_q         <= '0;
        end
      end else begin
        if (grant_room && !watch_granted) open_q <= open_q + 1'b1;
      end
      if (watching_q && credit_grant_o != '0) begin
        if (ahead_q == '0) begin
          watching_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
        if (grant_other) begin
          others_ahead_q <= others_ahead_q - 1'b1;
          others_q       <= others_q + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);

  // Environment: the pipeline, the ports and the trackers keep the contract
  env_release_busy :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (trk_release_i & ~busy_q) == '0);
  env_take_allowed :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !a_take_i || (a_take_granted_i ? grant_ok_o[a_take_port_i] : new_ok_o[a_take_port_i]));
  env_take_port :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !a_take_i || (a_take_port_i < port_idx_t'(NumPorts)));
  env_victim_allowed :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !d_take_rsv_i || d_rsv_avail_o);
  env_seq_allowed :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !seq_take_i || seq_avail_o);
  env_seq_release_own :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (seq_release_i & ~seq_busy_q) == '0);
  env_release_not_seq :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (trk_release_i & (seq_busy_q | seq_release_q)) == '0);
  // Implied by the sequencer releasing only its own trackers. Stated for the
  // induction, which cannot count the 64 bits of its mask.
  env_seq_release_count :
  assume property (@(posedge clk_i) disable iff (!rst_ni) seq_release_count <= seq_held_q);
  for (genvar p = 0; p < NumPorts; p++) begin : g_env
    env_retry_limit :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !retry_i[p] || (limit_t'(queued_q[p]) + limit_t'(promised_q[p]) < limit_t'(MaxRetried)));
    env_one_request :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !(retry_i[p] && a_take_i && a_take_port_i == port_idx_t'(p)));
  end

  // Takes stay within the free trackers
  takes_within_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      CountW'(a_take_i) + CountW'(d_take_rsv_i) + CountW'(seq_take_i) <= free_count_o);
  take_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_mask & busy_q) == '0);
  takes_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(a_take_i && d_take_rsv_i) || (a_trk_idx_o != d_rsv_idx_o));
  seq_takes_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_take_i || ((!a_take_i || seq_idx_o != a_trk_idx_o) &&
                      (!d_take_rsv_i || seq_idx_o != d_rsv_idx_o)));
  seq_within_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_held_q <= SeqCountW'(SequencerReserve));
  seq_share_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_take_i || seq_room);
  no_grant_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_mode_q || credit_grant_o == '0);
  free_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_count_o == CountW'(NumTrackers) - busy_count);

  // The reserve and the promised trackers never go to new requests
  reserve_kept_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(a_take_i && !a_take_granted_i) || take_room);
  reserve_kept_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_grant_o == '0 || grant_room_q);
  promised_kept_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !d_take_rsv_i || (limit_t'(free_count_o) > promised_total));

  // Grants answer retries and match the promised counts
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (credit_grant_o & (credit_grant_o - 1'b1)) == '0);
  for (genvar p = 0; p < NumPorts; p++) begin : g_grant
    grant_after_retry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !credit_grant_o[p] || (queued_q[p] != '0));
    grant_ok_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_ok_o[p] == (promised_now[p] != '0));
  end

  // Retry order, wait bound and progress
  grant_in_retry_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_granted || credit_grant_o[watch_port_q]);
  grant_other_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_other || (others_ahead_q != '0));
  others_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watching_q || (limit_t'(others_q) + limit_t'(others_ahead_q) <= limit_t'(WaitBound)));
  wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !grant_other || (others_q < ahead_t'(WaitBound)));
  grant_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !progress_q || credit_grant_o != '0);

  // Reach the interesting cases
  cover_late_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_granted && others_q >= ahead_t'(3));
  cover_reserve_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      a_take_i && !a_take_granted_i && free_count_o == CountW'(InternalReserve + 1));
`else
  // Environment checks: the testbench keeps the contract
  `NHN_ASSERT(env_release_busy, (trk_release_i & ~busy_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(env_take_allowed,
              a_take_i |-> (a_take_granted_i ? grant_ok_o[a_take_port_i] : new_ok_o[a_take_port_i]),
              clk_i, rst_ni)
  `NHN_ASSERT(env_take_port, a_take_i |-> a_take_port_i < port_idx_t'(NumPorts), clk_i, rst_ni)
  `NHN_ASSERT(env_victim_allowed, d_take_rsv_i |-> d_rsv_avail_o, clk_i, rst_ni)
  `NHN_ASSERT(env_seq_allowed, seq_take_i |-> seq_avail_o, clk_i, rst_ni)
  `NHN_ASSERT(env_seq_release_own, (seq_release_i & ~seq_busy_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(env_release_not_seq, (trk_release_i & (seq_busy_q | seq_release_q)) == '0, clk_i,
              rst_ni)
  for (genvar p = 0; p < NumPorts; p++) begin : g_env
    `NHN_ASSERT(
        env_retry_limit,
        retry_i[p] |-> limit_t'(queued_q[p]) + limit_t'(promised_q[p]) < limit_t'(MaxRetried),
        clk_i, rst_ni)
    `NHN_ASSERT(env_one_request, retry_i[p] |-> !(a_take_i && a_take_port_i == port_idx_t'(p)),
                clk_i, rst_ni)
  end

  // Takes stay within the free trackers
  `NHN_ASSERT(takes_within_free,
              CountW'(a_take_i) + CountW'(d_take_rsv_i) + CountW'(seq_take_i) <= free_count_o,
              clk_i, rst_ni)
  `NHN_ASSERT(take_is_free, (take_mask & busy_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(takes_distinct, a_take_i && d_take_rsv_i |-> a_trk_idx_o != d_rsv_idx_o, clk_i,
              rst_ni)
  `NHN_ASSERT(
      seq_takes_distinct,
      seq_take_i |-> (!a_take_i || seq_idx_o != a_trk_idx_o) && (!d_take_rsv_i || seq_idx_o != d_rsv_idx_o),
      clk_i, rst_ni)
  `NHN_ASSERT(seq_within_share, seq_held_q <= SeqCountW'(SequencerReserve), clk_i, rst_ni)
  `NHN_ASSERT(seq_share_kept, seq_take_i |-> seq_room, clk_i, rst_ni)
  `NHN_ASSERT(no_grant_in_flush, flush_mode_q |-> credit_grant_o == '0, clk_i, rst_ni)
  `NHN_ASSERT(free_count_exact, free_count_o == CountW'(NumTrackers) - busy_count, clk_i, rst_ni)

  // The reserve and the promised trackers never go to new requests
  `NHN_ASSERT(reserve_kept_new, a_take_i && !a_take_granted_i |-> take_room, clk_i, rst_ni)
  `NHN_ASSERT(reserve_kept_grant, credit_grant_o != '0 |-> $past(grant_room), clk_i, rst_ni)
  `NHN_ASSERT(promised_kept_victim, d_take_rsv_i |-> limit_t'(free_count_o) > promised_total,
              clk_i, rst_ni)

  // Grants answer retries and match the promised counts
  `NHN_ASSERT_ONEHOT0(grant_onehot, credit_grant_o, clk_i, rst_ni)
  for (genvar p = 0; p < NumPorts; p++) begin : g_grant
    `NHN_ASSERT(grant_after_retry, credit_grant_o[p] |-> queued_q[p] != '0, clk_i, rst_ni)
    `NHN_ASSERT(grant_ok_matches, grant_ok_o[p] == (promised_now[p] != '0), clk_i, rst_ni)
  end

  // Retry order, wait bound and progress
  `NHN_ASSERT(grant_in_retry_order, watch_granted |-> credit_grant_o[watch_port_q], clk_i, rst_ni)
  `NHN_ASSERT(grant_other_ahead, grant_other |-> others_ahead_q != '0, clk_i, rst_ni)
  `NHN_ASSERT(others_within_bound,
              watching_q |-> limit_t'(others_q) + limit_t'(others_ahead_q) <= limit_t'(WaitBound),
              clk_i, rst_ni)
  `NHN_ASSERT(wait_bounded, grant_other |-> others_q < ahead_t'(WaitBound), clk_i, rst_ni)
  `NHN_ASSERT(grant_progress, watching_q && !watch_granted && grant_room |=> credit_grant_o != '0,
              clk_i, rst_ni)
  `NHN_ASSERT(grant_within_bound, watch_granted |-> open_q <= ahead_t'(GrantBound), clk_i, rst_ni)
`endif

endmodule
