// Line ownership properties of the transaction unit

`include "nhn_assert.svh"

module nhn_txn_props
  import nhn_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         alloc_valid_i,
    input trk_alloc_t                   alloc_i,
    input trk_mask_t                    cam_valid_o,
    input line_addr_t [NumTrackers-1:0] cam_addr_o,
    input trk_mask_t                    retire_o,
    input trk_mask_t                    handover_valid_o,
    input trk_idx_t   [NumTrackers-1:0] handover_idx_o,
    input logic                         wake_valid_o,
    input trk_idx_t                     wake_trk_o,
`ifdef FORMAL
    // A line and a tracker, each chosen once at the start, for the checks
    input line_addr_t                   pick_line_i,
    input trk_idx_t                     pick_trk_i,
`endif
    input logic                         wake_ready_i
);

  // Trackers given out and not yet retired, and woken trackers on their way
  // back to stage D
  trk_mask_t  busy_q;
  trk_mask_t  reenter_q;
  trk_mask_t  alloc_mask;
  trk_mask_t  victim_mask;
  trk_mask_t  wake_mask;

  // Line state after this cycle's retirements
  trk_mask_t  stays;
  trk_mask_t  takes_over;
  logic       alloc_line_held;
  logic       victim_line_held;
  logic       owner_holds_line;
  logic       unique_ok;
  logic       handover_ok;

  trk_idx_t   trk;
  line_addr_t addr;
  logic       alloc_active;
  logic       alloc_wait;
  logic       victim;
  trk_idx_t   victim_trk;
  line_addr_t victim_addr;

  assign trk          = alloc_i.trk;
  assign addr         = alloc_i.req.addr;
  assign alloc_active = alloc_valid_i && alloc_i.kind == AllocActive;
  assign alloc_wait   = alloc_valid_i && alloc_i.kind == AllocWait;
  // A victim hand-off comes with an active allocation, or alone from a
  // region purge
  assign victim       = alloc_i.victim.valid;
  assign victim_trk   = alloc_i.victim.trk;
  assign victim_addr  = alloc_i.victim.addr;

  always_comb begin
    alloc_mask  = '0;
    victim_mask = '0;
    wake_mask   = '0;
    if (alloc_valid_i) alloc_mask[trk] = 1'b1;
    if (victim) victim_mask[victim_trk] = 1'b1;
    if (wake_valid_o && wake_ready_i) wake_mask[wake_trk_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      reenter_q <= '0;
    end else begin
      busy_q    <= (busy_q & ~retire_o) | alloc_mask | victim_mask;
      reenter_q <= (reenter_q & ~alloc_mask) | wake_mask;
    end
  end

  // Find the active tracker of each line once this cycle's retirements and
  // hand-overs are done
  always_comb begin
    stays            = cam_valid_o & ~retire_o;
    takes_over       = '0;
    alloc_line_held  = 1'b0;
    victim_line_held = 1'b0;
    owner_holds_line = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (retire_o[t] && handover_valid_o[t]) begin
        takes_over[handover_idx_o[t]] = 1'b1;
        if (cam_addr_o[t] == addr) alloc_line_held = 1'b1;
        if (cam_addr_o[t] == victim_addr) victim_line_held = 1'b1;
        if (cam_addr_o[t] == addr && handover_idx_o[t] == alloc_i.line_trk) begin
          owner_holds_line = 1'b1;
        end
      end
      if (stays[t] && trk_idx_t'(t) != trk && cam_addr_o[t] == addr) alloc_line_held = 1'b1;
      if (stays[t] && cam_addr_o[t] == victim_addr) victim_line_held = 1'b1;
    end
    if (stays[alloc_i.line_trk] && cam_addr_o[alloc_i.line_trk] == addr) owner_holds_line = 1'b1;
  end

  // Check every line and every hand-over in simulation. The proof checks
  // one line and one tracker, both free, which covers all of them and keeps
  // the compare logic small.
  function automatic logic handover_fine(int unsigned t, logic same_line);
    trk_idx_t next;
    next = handover_idx_o[t];
    return !handover_valid_o[t] || (retire_o[t] && !cam_valid_o[next] && busy_q[next] && same_line);
  endfunction

`ifdef FORMAL
  trk_mask_t on_line;
  trk_mask_t holds_line;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      on_line[t]    = cam_addr_o[t] == pick_line_i;
      holds_line[t] = cam_valid_o[t] && on_line[t];
    end
  end

  assign unique_ok = (holds_line & (holds_line - 1'b1)) == '0;
  assign handover_ok = handover_fine(
      pick_trk_i, on_line[handover_idx_o[pick_trk_i]] == on_line[pick_trk_i]
  );
`else
  always_comb begin
    unique_ok = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      for (int u = t + 1; u < NumTrackers; u++) begin
        if (cam_valid_o[t] && cam_valid_o[u] && cam_addr_o[t] == cam_addr_o[u]) unique_ok = 1'b0;
      end
    end
  end

  always_comb begin
    handover_ok = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      if (!handover_fine(t, cam_addr_o[handover_idx_o[t]] == cam_addr_o[t])) handover_ok = 1'b0;
    end
  end
`endif

`ifdef FORMAL
  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);

  // Environment: stage D keeps the pipeline-to-tracker contract
  env_alloc_kind :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_valid_i || alloc_i.kind inside {AllocActive, AllocWait, AllocPark, AllocPageWait});
  env_alloc_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_valid_i || !busy_q[trk] || reenter_q[trk]);
  env_reentry_line :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(alloc_valid_i && reenter_q[trk]) || addr == cam_addr_o[trk]);
  env_owner_reentry :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_wait && cam_valid_o[trk]));
  env_active_line_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !alloc_active || !alloc_line_held);
  env_wait_behind_owner :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_wait || (alloc_i.line_trk != trk && owner_holds_line));
  env_victim :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !victim || ((!alloc_valid_i || (alloc_active && victim_trk != trk && victim_addr != addr)) &&
      !busy_q[victim_trk] && !victim_line_held));

  // Properties
  one_active_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unique_ok);
  handover_to_line_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover_ok);
  retire_only_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (retire_o & ~cam_valid_o) == '0);

  // Reach the interesting cases
  cover_handover_append :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_wait && (takes_over & (trk_mask_t'(1) << alloc_i.line_trk)) != '0);
  cover_victim_after_handover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) victim && takes_over != '0);
`else
  // Environment checks: the pipeline or testbench keeps the contract
  `NHN_ASSERT(
      env_alloc_kind,
      alloc_valid_i |-> alloc_i.kind inside {AllocActive, AllocWait, AllocPark, AllocPageWait},
      clk_i, rst_ni)
  `NHN_ASSERT(env_alloc_free, alloc_valid_i |-> !busy_q[trk] || reenter_q[trk], clk_i, rst_ni)
  `NHN_ASSERT(env_reentry_line, alloc_valid_i && reenter_q[trk] |-> addr == cam_addr_o[trk], clk_i,
              rst_ni)
  `NHN_ASSERT(env_owner_reentry, alloc_wait |-> !cam_valid_o[trk], clk_i, rst_ni)
  `NHN_ASSERT(env_active_line_free, alloc_active |-> !alloc_line_held, clk_i, rst_ni)
  `NHN_ASSERT(env_wait_behind_owner, alloc_wait |-> alloc_i.line_trk != trk && owner_holds_line,
              clk_i, rst_ni)
  `NHN_ASSERT(
      env_victim,
      victim |-> (!alloc_valid_i || (alloc_active && victim_trk != trk && victim_addr != addr)) && !busy_q[victim_trk] && !victim_line_held,
      clk_i, rst_ni)

  // Properties
  `NHN_ASSERT(one_active_per_line, unique_ok, clk_i, rst_ni)
  `NHN_ASSERT(handover_to_line_waiter, handover_ok, clk_i, rst_ni)
  `NHN_ASSERT(retire_only_active, (retire_o & ~cam_valid_o) == '0, clk_i, rst_ni)
`endif

endmodule
