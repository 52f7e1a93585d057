// Operations parked on MSHRs

`include "nhn_assert.svh"

module nhn_md_park
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Append to a line's list
    input  logic                 push_i,
    input  md_mshr_t             push_mshr_i,
    input  md_op_t               push_op_i,
    // Replay from the head of a list whose line is trusted or failed
    input  mshr_mask_t           replay_want_i,
    input  mshr_mask_t           replay_fail_i,
    input  mshr_mask_t           replay_blocked_i,
    output logic                 replay_valid_o,
    output md_op_t               replay_op_o,
    input  logic                 replay_ready_i,
    // Status
    output mshr_mask_t           empty_o,
    output logic       [ParkW:0] free_o
);

  logic       [NumParks-1:0] used_q;
  park_idx_t                 next_q    [  NumParks];
  md_op_t                    op_q      [  NumParks];
  mshr_mask_t                listed_q;
  park_idx_t                 head_q    [NumMdMshrs];
  park_idx_t                 tail_q    [NumMdMshrs];

  mshr_mask_t                want;
  mshr_mask_t                gnt;
  md_mshr_t                  sel;
  logic                      any;
  logic                      pop;
  park_idx_t                 pop_entry;
  park_idx_t                 slot;
  logic                      emptied;
  logic       [     ParkW:0] free_q;

  // Pick one list to replay among those whose set the pipeline lets in
  assign want = replay_want_i & listed_q & ~replay_blocked_i;

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want),
      .advance_i(pop),
      .gnt_o    (gnt),
      .gnt_idx_o(sel),
      .valid_o  (any)
  );

  // Take the head of the granted list by the one-hot grant
  always_comb begin
    pop_entry = '0;
    for (int m = 0; m < NumMdMshrs; m++) begin
      if (gnt[m]) pop_entry = pop_entry | head_q[m];
    end
  end

  assign pop = any && replay_ready_i;
  assign replay_valid_o = any;

  always_comb begin
    replay_op_o        = op_q[pop_entry];
    replay_op_o.replay = 1'b1;
    replay_op_o.fail   = (gnt & replay_fail_i) != '0;
  end

  // Lowest free entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumParks-1:0] slot_onehot;
  logic                slot_any;
  /* verilator lint_on UNUSEDSIGNAL */

  nhn_prio_enc #(
      .N(NumParks)
  ) u_slot (
      .req_i   (~used_q),
      .onehot_o(slot_onehot),
      .idx_o   (slot),
      .valid_o (slot_any)
  );

  // A list holds one entry when its head is its tail. Each list finds that
  // from its own flops, so that the grant only picks among the results.
  mshr_mask_t single;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) single[m] = head_q[m] == tail_q[m];
  end

  assign emptied = pop && gnt[push_mshr_i] && single[push_mshr_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      listed_q <= '0;
      for (int m = 0; m < NumMdMshrs; m++) begin
        head_q[m] <= '0;
        tail_q[m] <= '0;
      end
      for (int e = 0; e < NumParks; e++) begin
        next_q[e] <= '0;
      end
    end else begin
      // Unlink the replayed head
      if (pop) used_q[pop_entry] <= 1'b0;
      for (int m = 0; m < NumMdMshrs; m++) begin
        if (pop && gnt[m]) begin
          if (!single[m]) begin
            head_q[m] <= next_q[pop_entry];
          end else begin
            listed_q[m] <= 1'b0;
          end
        end
      end

      // Append at the tail
      if (push_i) begin
        used_q[slot] <= 1'b1;
        tail_q[push_mshr_i] <= slot;
        if (listed_q[push_mshr_i] && !emptied) begin
          next_q[tail_q[push_mshr_i]] <= slot;
        end else begin
          head_q[push_mshr_i]   <= slot;
          listed_q[push_mshr_i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      op_q[slot] <= push_op_i;
    end
  end

  assign empty_o = ~listed_q;

  // Count free entries on push and pop, so the issue checks start from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= (ParkW + 1)'(NumParks);
    end else if (push_i != pop) begin
      free_q <= push_i ? free_q - (ParkW + 1)'(1) : free_q + (ParkW + 1)'(1);
    end
  end

  assign free_o = free_q;

  function automatic logic [ParkW:0] count_free(logic [NumParks-1:0] used);
    logic [ParkW:0] count;
    count = '0;
    for (int e = 0; e < NumParks; e++) count += (ParkW + 1)'(!used[e]);
    return count;
  endfunction

  `NHN_ASSERT(push_has_room, push_i |-> !used_q[slot], clk_i, rst_ni)
  `NHN_ASSERT(free_count_exact, free_q == count_free(used_q), clk_i, rst_ni)
  `NHN_ASSERT(replay_when_listed, pop |-> listed_q[sel] && used_q[pop_entry], clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_list_replays, gnt, clk_i, rst_ni)
  `NHN_ASSERT(grant_names_list, any |-> gnt[sel] && pop_entry == head_q[sel], clk_i, rst_ni)

endmodule
