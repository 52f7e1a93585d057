// Held tracker queue

`include "nhn_assert.svh"

module nhn_trk_hold
  import nhn_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    // Trackers held in arrival order
    input  logic      push_i,
    input  trk_idx_t  push_trk_i,
    // Wake while the hold is open. The wake pick takes the tracker it
    // offers when its register loads.
    input  logic      open_i,
    input  trk_mask_t cam_i,
    input  trk_mask_t wake_take_i,
    input  logic      wake_load_i,
    output logic      pop_o,
    output trk_idx_t  pop_trk_o,
    // Members, for checks
    output trk_mask_t member_o
);

  localparam int unsigned CountW = $clog2(NumTrackers + 1);

  // Queue positions with a wrap bit, so that full and empty need no count
  typedef logic [TrkIdxW:0] position_t;

  trk_idx_t               slot_q        [NumTrackers];
  position_t              tail_q;
  position_t              head_q;
  logic                   head_valid;
  trk_idx_t               head_trk;
  logic                   push_ready;
  logic                   push;
  logic      [CountW-1:0] count;

  // The head tracker in a flop, so that its CAM bit needs no select from
  // the slots
  trk_idx_t               head_trk_q;
  trk_idx_t               head_trk_next;
  position_t              head_after;

  // The tracker woken last, until the wake port takes it
  logic                   woken_q;
  trk_idx_t               woken_trk_q;
  logic                   woken_left;
  trk_mask_t              member_q;

  // Keep the trackers in arrival order. The positions advance by a select of
  // precomputed values, because the pop follows stage A's wake pick late in
  // the cycle.
  assign head_valid = head_q != tail_q;
  assign push_ready = (head_q ^ tail_q) != {1'b1, trk_idx_t'(0)};
  assign head_trk   = slot_q[head_q[TrkIdxW-1:0]];
  assign push       = push_i && push_ready;
  assign count      = CountW'(tail_q - head_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + position_t'(1);
      end
      if (pop_o) begin
        head_q <= head_q + position_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[tail_q[TrkIdxW-1:0]] <= push_trk_i;
    end
  end

  // Wake one tracker at a time, so that the wake port keeps the queue order. A
  // tracker that still holds its line's CAM entry waits until it hands it over.
  // The load comes from stage A's wake handshake late in the cycle, so it only
  // gates a pop decided from the offer.
  assign woken_left = !woken_q || wake_take_i[woken_trk_q];
  assign pop_o      = head_valid && open_i && woken_left && (!woken_q || wake_load_i) &&
      !cam_i[head_trk_q];
  assign pop_trk_o = head_trk_q;

  // Find the next head: the slot behind a popped one, or a tracker pushed
  // into an empty queue
  assign head_after = head_q + position_t'(1);

  always_comb begin
    head_trk_next = head_trk_q;
    if (pop_o) begin
      head_trk_next = (head_after != tail_q) ? slot_q[head_after[TrkIdxW-1:0]] : push_trk_i;
    end else if (!head_valid) begin
      head_trk_next = push_trk_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_trk_q <= '0;
    end else begin
      head_trk_q <= head_trk_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      woken_q     <= 1'b0;
      woken_trk_q <= '0;
    end else begin
      if (pop_o) begin
        woken_q     <= 1'b1;
        woken_trk_q <= head_trk;
      end else if (woken_left && wake_load_i) begin
        woken_q <= 1'b0;
      end
    end
  end

  // Track the members for the checks of the caller
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
    end else begin
      member_q <= (member_q & ~(pop_o ? trk_mask_t'(1) << head_trk : '0)) |
          (push_i ? trk_mask_t'(1) << push_trk_i : '0);
    end
  end

  assign member_o = member_q;

  `NHN_ASSERT_INIT(trackers_fill_positions, NumTrackers == (1 << TrkIdxW))
  `NHN_ASSERT(no_overflow, push_i |-> push_ready, clk_i, rst_ni)
  `NHN_ASSERT(push_new_member, push_i |-> !member_q[push_trk_i], clk_i, rst_ni)
  `NHN_ASSERT(count_matches_members, CountW'($countones(member_q)) == count, clk_i, rst_ni)
  `NHN_ASSERT(head_is_member, head_valid |-> member_q[head_trk], clk_i, rst_ni)
  `NHN_ASSERT(head_trk_matches, head_valid |-> head_trk_q == head_trk, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(open_known, open_i, clk_i, rst_ni)

endmodule
