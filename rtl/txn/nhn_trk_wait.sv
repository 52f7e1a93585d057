// Line CAM, wait lists and wake-up

`include "nhn_assert.svh"

module nhn_trk_wait
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage D, of which the line and way fields are used here
    input  logic                         alloc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_alloc_t                   alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Flows that are done
    input  trk_mask_t                    fin_i,
    input  req_info_t  [NumTrackers-1:0] req_i,
    // Line CAM and busy ways
    output trk_mask_t                    cam_valid_o,
    output trk_mask_t                    way_valid_o,
    output sf_set_t    [NumTrackers-1:0] trk_set_o,
    output sf_way_t    [NumTrackers-1:0] trk_way_o,
    output trk_mask_t                    retire_o,
    output trk_mask_t                    handover_valid_o,
    output trk_idx_t   [NumTrackers-1:0] handover_idx_o,
    // Re-entry at stage A
    output logic                         wake_valid_o,
    output trk_idx_t                     wake_trk_o,
    output req_info_t                    wake_req_o,
    input  logic                         wake_ready_i,
    // Page lock and recovery
    input  logic                         page_lock_valid_i,
    input  logic                         rcv_active_i,
    // Trackers held here, those that leave the CAM but stay allocated, and
    // those that count against the drain
    output trk_mask_t                    held_o,
    output trk_mask_t                    yield_o,
    output trk_mask_t                    busy_o,
    output logic                         hold_pop_o
);

  // Cycles from the busy-way mask in stage E to the park decision in D
  localparam int unsigned ParkWindow = 2;

  typedef enum logic [2:0] {
    PhIdle     = 3'd0,
    PhWait     = 3'd1,
    PhPark     = 3'd2,
    PhWoken    = 3'd3,
    PhReenter  = 3'd4,
    PhPageWait = 3'd5,
    PhSuspend  = 3'd6
  } phase_e;

  phase_e    [             NumTrackers-1:0]                   phase_q;
  phase_e    [             NumTrackers-1:0]                   phase_d;
  trk_mask_t                                                  cam_q;
  trk_mask_t                                                  cam_d;
  trk_mask_t                                                  has_next_q;
  trk_mask_t                                                  has_next_d;
  trk_idx_t  [             NumTrackers-1:0]                   next_q;
  trk_idx_t  [             NumTrackers-1:0]                   next_d;
  trk_idx_t  [             NumTrackers-1:0]                   tail_q;
  trk_idx_t  [             NumTrackers-1:0]                   tail_d;
  sf_set_t   [             NumTrackers-1:0]                   set_q;
  sf_set_t   [             NumTrackers-1:0]                   set_d;
  sf_way_t   [             NumTrackers-1:0]                   way_q;
  sf_way_t   [             NumTrackers-1:0]                   way_d;
  trk_mask_t                                                  wvalid_q;
  trk_mask_t                                                  wvalid_d;

  // Retirements decided a cycle ahead, so that the pipeline reads them from flops
  trk_mask_t                                                  retire_q;
  trk_mask_t                                                  done_q;
  trk_mask_t                                                  yield_q;
  trk_mask_t                                                  leaving;
  trk_mask_t                                                  leave_d;
  trk_mask_t                                                  ho_q;
  trk_mask_t                                                  wvalid_out_q;

  // Hand-over, one per cycle
  trk_mask_t                                                  ho_want;
  trk_mask_t                                                  ho_gnt;
  // Grant vectors select the sources, so the indices stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  trk_idx_t                                                   ho_src;
  logic      [NumTrackers/TrkGroupSize-1:0]                   ho_group_gnt;
  logic      [NumTrackers/TrkGroupSize-1:0][TrkGroupSize-1:0] ho_inner_gnt;
  logic                                                       ho_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       ho_valid;
  trk_idx_t                                                   ho_dst;
  trk_idx_t                                                   ho_next_dst;
  trk_mask_t                                                  ho_dst_q;
  trk_idx_t                                                   ho_tail;
  sf_set_t                                                    ho_set;
  sf_way_t                                                    ho_way;
  logic                                                       ho_wvalid;
  trk_mask_t                                                  retire;
  logic                                                       any_retire;
  logic      [              ParkWindow-1:0]                   retire_recent_q;
  logic                                                       park_wakes;

  // Append behind the line's owner
  logic                                                       append;
  trk_idx_t                                                   owner;
  trk_idx_t                                                   owner_tail;
  trk_idx_t                                                   append_after;

  // Page wait and suspension, each woken in its own order
  logic                                                       hold_page;
  logic                                                       hold_suspend;
  trk_mask_t                                                  yield_new;
  logic                                                       page_pop;
  trk_idx_t                                                   page_pop_trk;
  trk_mask_t                                                  page_member;
  logic                                                       suspend_pop;
  trk_idx_t                                                   suspend_pop_trk;
  trk_mask_t                                                  suspend_member;
  trk_mask_t                                                  page_phase;
  trk_mask_t                                                  suspend_phase;

  // Wake-up
  trk_mask_t                                                  woken;
  trk_mask_t                                                  wake_offer;
  trk_idx_t                                                   wake_offer_idx;
  logic                                                       wake_any;
  logic      [NumTrackers/TrkGroupSize-1:0]                   wake_group_gnt;
  logic      [NumTrackers/TrkGroupSize-1:0][TrkGroupSize-1:0] wake_inner_gnt;
  logic                                                       wake_load;
  req_info_t                                                  wake_offer_req;
  logic                                                       wake_valid_q;
  trk_idx_t                                                   wake_trk_q;
  req_info_t                                                  wake_req_q;
  trk_mask_t                                                  wake_take;
  trk_mask_t                                                  hold_woken;
  trk_mask_t                                                  hold_offer;
  // The repeated pick serves its grant only
  /* verilator lint_off UNUSEDSIGNAL */
  trk_idx_t                                                   hold_offer_idx;
  logic                                                       hold_offer_any;
  logic      [NumTrackers/TrkGroupSize-1:0]                   hold_group_gnt;
  logic      [NumTrackers/TrkGroupSize-1:0][TrkGroupSize-1:0] hold_inner_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Retire what was decided last cycle
  assign retire     = retire_q;
  assign any_retire = retire != '0;
  assign ho_valid   = ho_q != '0;

  // Decide next cycle's retirements, one owner with waiters per cycle, from the
  // done flags of last cycle. A tracker stays done until it retires. A done tracker
  // without waiters leaves only if stage D appends none this cycle, and one that
  // gets its first waiter now hands its line over a cycle later.
  assign leaving    = done_q | yield_q;
  assign leave_d    = leaving & ~retire & ~has_next_d;
  assign ho_want    = leaving & ~retire & has_next_q;

  nhn_txn_arb #(
      .N        (NumTrackers),
      .GroupSize(TrkGroupSize)
  ) u_ho_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ho_want),
      .advance_i  (1'b1),
      .gnt_o      (ho_gnt),
      .gnt_idx_o  (ho_src),
      .valid_o    (ho_any),
      .group_gnt_o(ho_group_gnt),
      .inner_gnt_o(ho_inner_gnt)
  );

  // Stage D parks on a busy-way mask taken in stage E, so retirements since
  // then must wake the parked tracker too
  assign park_wakes = any_retire || (retire_recent_q != '0);

  // Decode the waiter of a hand-over when it is granted, so that the tracker
  // state takes it from a one-hot register
  always_comb begin
    ho_next_dst = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (ho_gnt[t]) begin
        ho_next_dst = ho_next_dst | next_q[t];
      end
    end
  end

  always_comb begin
    ho_dst    = '0;
    ho_tail   = '0;
    ho_set    = '0;
    ho_way    = '0;
    ho_wvalid = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (ho_q[t]) begin
        ho_dst    = ho_dst | next_q[t];
        ho_tail   = ho_tail | tail_q[t];
        ho_set    = ho_set | set_q[t];
        ho_way    = ho_way | way_q[t];
        ho_wvalid = ho_wvalid | wvalid_q[t];
      end
    end
  end

  // Hold for the page lock or the recovery sequence. A tracker that holds its
  // line's CAM entry (a woken head waiter) gives the line up like a retiring
  // tracker, but stays allocated.
  assign hold_page    = alloc_valid_i && (alloc_i.kind == AllocPageWait);
  assign hold_suspend = alloc_valid_i && (alloc_i.kind == AllocSuspend);
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      yield_new[t] = (hold_page || hold_suspend) && alloc_i.trk == trk_idx_t'(t) && cam_q[t];
    end
  end

  nhn_trk_hold u_page_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (hold_page),
      .push_trk_i (alloc_i.trk),
      .open_i     (!page_lock_valid_i),
      .cam_i      (cam_q),
      .wake_take_i(hold_offer),
      .wake_load_i(wake_load),
      .pop_o      (page_pop),
      .pop_trk_o  (page_pop_trk),
      .member_o   (page_member)
  );

  nhn_trk_hold u_suspend_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (hold_suspend),
      .push_trk_i (alloc_i.trk),
      .open_i     (!rcv_active_i),
      .cam_i      (cam_q),
      .wake_take_i(hold_offer),
      .wake_load_i(wake_load),
      .pop_o      (suspend_pop),
      .pop_trk_o  (suspend_pop_trk),
      .member_o   (suspend_member)
  );

  // Find the last tracker of the line after this cycle's hand-over
  assign append = alloc_valid_i && (alloc_i.kind == AllocWait);
  assign owner  = alloc_i.line_trk;

  always_comb begin
    owner_tail = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (owner == trk_idx_t'(t)) begin
        owner_tail = tail_q[t];
      end
    end
  end

  assign append_after = ho_dst_q[owner] ? ho_tail : owner_tail;

  // Next state of every tracker
  always_comb begin
    phase_d    = phase_q;
    cam_d      = cam_q;
    has_next_d = has_next_q;
    next_d     = next_q;
    tail_d     = tail_q;
    set_d      = set_q;
    way_d      = way_q;
    wvalid_d   = wvalid_q;

    for (int t = 0; t < NumTrackers; t++) begin
      // Leave the CAM
      if (retire[t]) begin
        cam_d[t]      = 1'b0;
        has_next_d[t] = 1'b0;
        wvalid_d[t]   = 1'b0;
      end

      // Take over the line
      if (ho_dst_q[t]) begin
        cam_d[t]    = 1'b1;
        tail_d[t]   = ho_tail;
        set_d[t]    = ho_set;
        way_d[t]    = ho_way;
        wvalid_d[t] = ho_wvalid;
        phase_d[t]  = PhWoken;
      end

      // Wake parked trackers on any retirement
      if (phase_q[t] == PhPark && any_retire) begin
        phase_d[t] = PhWoken;
      end
    end

    // Allocation from stage D. Every tracker looks at its own CAM bit, so
    // that the allocated index only decodes.
    for (int t = 0; t < NumTrackers; t++) begin
      if (alloc_valid_i && alloc_i.trk == trk_idx_t'(t)) begin
        case (alloc_i.kind)
          AllocWait: begin
            phase_d[t]    = PhWait;
            has_next_d[t] = 1'b0;
          end
          AllocPark: begin
            phase_d[t] = park_wakes ? PhWoken : PhPark;
            if (cam_q[t]) begin
              set_d[t]    = alloc_i.set;
              way_d[t]    = alloc_i.way;
              wvalid_d[t] = alloc_i.way_valid;
            end
          end
          AllocPageWait, AllocSuspend: begin
            phase_d[t] = hold_page ? PhPageWait : PhSuspend;
            if (!cam_q[t]) begin
              has_next_d[t] = 1'b0;
            end
          end
          default: begin
            phase_d[t] = PhIdle;
            if (!cam_q[t]) begin
              has_next_d[t] = 1'b0;
              tail_d[t]     = trk_idx_t'(t);
            end
            cam_d[t]    = 1'b1;
            set_d[t]    = alloc_i.set;
            way_d[t]    = alloc_i.way;
            wvalid_d[t] = alloc_i.way_valid;
          end
        endcase
      end
    end

    // Link the new waiter behind the last one
    if (append) begin
      next_d[append_after]     = alloc_i.trk;
      has_next_d[append_after] = 1'b1;
      tail_d[owner]            = alloc_i.trk;
    end

    // Victim hand-off, also from a purge without an allocation: active at once, without a way
    if (alloc_i.victim.valid) begin
      phase_d[alloc_i.victim.trk]    = PhIdle;
      cam_d[alloc_i.victim.trk]      = 1'b1;
      has_next_d[alloc_i.victim.trk] = 1'b0;
      tail_d[alloc_i.victim.trk]     = alloc_i.victim.trk;
      set_d[alloc_i.victim.trk]      = line_set(alloc_i.victim.addr);
      way_d[alloc_i.victim.trk]      = '0;
      wvalid_d[alloc_i.victim.trk]   = 1'b0;
    end

    // Wake held trackers in their order, and move a tracker that the wake
    // pick takes on. Both wait on stage A's wake handshake, so they come last
    // and only select. That is safe because no other event reaches a woken
    // tracker or one in a hold queue.
    for (int t = 0; t < NumTrackers; t++) begin
      if (hold_woken[t]) begin
        phase_d[t] = PhWoken;
      end
      if (wake_take[t]) begin
        phase_d[t] = PhReenter;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      hold_woken[t] = (page_pop && page_pop_trk == trk_idx_t'(t)) ||
          (suspend_pop && suspend_pop_trk == trk_idx_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= '{default: PhIdle};
      cam_q           <= '0;
      has_next_q      <= '0;
      next_q          <= '0;
      tail_q          <= '0;
      set_q           <= '0;
      way_q           <= '0;
      wvalid_q        <= '0;
      retire_recent_q <= '0;
      retire_q        <= '0;
      done_q          <= '0;
      yield_q         <= '0;
      ho_q            <= '0;
      ho_dst_q        <= '0;
      wvalid_out_q    <= '0;
    end else begin
      retire_q        <= leave_d | ho_gnt;
      done_q          <= fin_i & ~retire;
      yield_q         <= (yield_q & ~retire) | yield_new;
      ho_q            <= ho_gnt;
      ho_dst_q        <= ho_any ? trk_mask_t'(1) << ho_next_dst : '0;
      wvalid_out_q    <= cam_d & wvalid_d;
      retire_recent_q <= {retire_recent_q[ParkWindow-2:0], any_retire};
      phase_q         <= phase_d;
      cam_q           <= cam_d;
      has_next_q      <= has_next_d;
      next_q          <= next_d;
      tail_q          <= tail_d;
      set_q           <= set_d;
      way_q           <= way_d;
      wvalid_q        <= wvalid_d;
    end
  end

  // Send woken trackers back to stage A. The pick is built here, so that
  // stage A's wake handshake only loads registers and selects.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      woken[t] = phase_q[t] == PhWoken;
    end
  end

  nhn_txn_arb #(
      .N        (NumTrackers),
      .GroupSize(TrkGroupSize)
  ) u_wake_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (woken),
      .advance_i  (wake_load),
      .gnt_o      (wake_offer),
      .gnt_idx_o  (wake_offer_idx),
      .valid_o    (wake_any),
      .group_gnt_o(wake_group_gnt),
      .inner_gnt_o(wake_inner_gnt)
  );

  // Repeat the pick for the holds, so that their pop does not wait on the
  // grant that selects the request, which drives every request bit
  nhn_txn_arb #(
      .N        (NumTrackers),
      .GroupSize(TrkGroupSize)
  ) u_hold_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (woken),
      .advance_i  (wake_load),
      .gnt_o      (hold_offer),
      .gnt_idx_o  (hold_offer_idx),
      .valid_o    (hold_offer_any),
      .group_gnt_o(hold_group_gnt),
      .inner_gnt_o(hold_inner_gnt)
  );

  assign wake_load = wake_any && (!wake_valid_q || wake_ready_i);
  assign wake_take = wake_load ? wake_offer : '0;

  // Select the offered request within every group, then between the groups
  always_comb begin
    wake_offer_req = '0;
    for (int g = 0; g < NumTrackers / TrkGroupSize; g++) begin
      req_info_t group_req;
      group_req = '0;
      for (int i = 0; i < TrkGroupSize; i++) begin
        group_req = req_info_t'(group_req | (wake_inner_gnt[g][i] ? req_i[g*TrkGroupSize+i] : '0));
      end
      wake_offer_req = req_info_t'(wake_offer_req | (wake_group_gnt[g] ? group_req : '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= 1'b0;
      wake_trk_q   <= '0;
      wake_req_q   <= '0;
    end else if (wake_load) begin
      wake_valid_q <= 1'b1;
      wake_trk_q   <= wake_offer_idx;
      wake_req_q   <= wake_offer_req;
    end else if (wake_ready_i) begin
      wake_valid_q <= 1'b0;
    end
  end

  assign wake_valid_o = wake_valid_q;
  assign wake_trk_o   = wake_trk_q;
  assign wake_req_o   = wake_req_q;

  // Outputs. Held trackers that are not busy wait only for a retirement, the
  // page unlock or the end of recovery.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      held_o[t] = phase_q[t] != PhIdle;
      page_phase[t] = phase_q[t] == PhPageWait;
      suspend_phase[t] = phase_q[t] == PhSuspend;
      busy_o[t] = cam_q[t] || phase_q[t] == PhWait || phase_q[t] == PhWoken ||
          phase_q[t] == PhReenter;
    end
  end

  assign yield_o          = retire & yield_q;
  assign hold_pop_o       = page_pop || suspend_pop;

  assign cam_valid_o      = cam_q;
  assign way_valid_o      = wvalid_out_q;
  assign trk_set_o        = set_q;
  assign trk_way_o        = way_q;
  assign retire_o         = retire;
  assign handover_valid_o = ho_q;
  assign handover_idx_o   = next_q;

  // Checks of the lists and the CAM
`ifndef SYNTHESIS
  logic       list_ok;
  logic       cam_unique_ok;
  line_addr_t new_addr;
  logic       new_entry;

  always_comb begin
    list_ok = 1'b1;
    for (int w = 0; w < NumTrackers; w++) begin
      int preds;
      preds = 0;
      for (int t = 0; t < NumTrackers; t++) begin
        if (has_next_q[t] && next_q[t] == trk_idx_t'(w) && (cam_q[t] || phase_q[t] == PhWait)) begin
          preds++;
        end
      end
      if (phase_q[w] == PhWait && preds != 1) list_ok = 1'b0;
      if (phase_q[w] != PhWait && preds != 0) list_ok = 1'b0;
      if (has_next_q[w] && next_q[w] == trk_idx_t'(w)) list_ok = 1'b0;
      if (has_next_q[w] && !(cam_q[w] || phase_q[w] == PhWait)) list_ok = 1'b0;
    end
  end

  // A line enters the CAM only where no other active tracker holds it
  always_comb begin
    new_entry     = 1'b0;
    new_addr      = '0;
    cam_unique_ok = 1'b1;
    if (alloc_valid_i && alloc_i.kind == AllocActive && !cam_q[alloc_i.trk]) begin
      new_entry = 1'b1;
      new_addr  = alloc_i.req.addr;
      for (int t = 0; t < NumTrackers; t++) begin
        if (cam_q[t] && !retire[t] && req_i[t].addr == new_addr) cam_unique_ok = 1'b0;
      end
    end
    if (alloc_i.victim.valid) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (cam_q[t] && !retire[t] && req_i[t].addr == alloc_i.victim.addr) begin
          cam_unique_ok = 1'b0;
        end
      end
      if (new_entry && new_addr == alloc_i.victim.addr) cam_unique_ok = 1'b0;
    end
  end

  `NHN_ASSERT(wait_list_integrity, list_ok, clk_i, rst_ni)
  `NHN_ASSERT(one_active_per_line, cam_unique_ok, clk_i, rst_ni)
`endif

  `NHN_ASSERT(retire_only_active, (fin_i & ~cam_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(retire_only_done, (retire & ~fin_i & ~yield_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(yield_not_running, (yield_q & fin_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(yield_held, (yield_q & ~cam_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(hold_in_one_queue, (page_member & suspend_member) == '0, clk_i, rst_ni)
  `NHN_ASSERT(woken_in_no_queue, (woken & (page_member | suspend_member)) == '0, clk_i, rst_ni)
  `NHN_ASSERT(page_queue_matches_phase, page_member == page_phase, clk_i, rst_ni)
  `NHN_ASSERT(suspend_queue_matches_phase, suspend_member == suspend_phase, clk_i, rst_ni)
  `NHN_ASSERT(page_wake_unlocked, page_pop |-> !page_lock_valid_i, clk_i, rst_ni)
  `NHN_ASSERT(suspend_wake_after_recovery, suspend_pop |-> !rcv_active_i, clk_i, rst_ni)
  `NHN_ASSERT(done_stays_done, (done_q & ~fin_i) == '0, clk_i, rst_ni)
  `NHN_ASSERT(handover_with_waiter, (ho_q & ~has_next_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_handover, ho_q, clk_i, rst_ni)
  `NHN_ASSERT(
      append_behind_owner,
      append |-> (cam_q[owner] || (ho_valid && ho_dst == owner)) && !retire[owner] && owner != alloc_i.trk,
      clk_i, rst_ni)
  `NHN_ASSERT(wait_not_in_cam, append |-> !cam_q[alloc_i.trk], clk_i, rst_ni)
  `NHN_ASSERT(alloc_held_only_on_reentry,
              alloc_valid_i && held_o[alloc_i.trk] |-> phase_q[alloc_i.trk] == PhReenter, clk_i,
              rst_ni)
  `NHN_ASSERT(
      victim_free,
      alloc_i.victim.valid |-> !held_o[alloc_i.victim.trk] && !cam_q[alloc_i.victim.trk] && !(alloc_valid_i && alloc_i.victim.trk == alloc_i.trk),
      clk_i, rst_ni)
  `NHN_ASSERT(handover_to_waiter, ho_valid |-> phase_q[ho_dst] == PhWait, clk_i, rst_ni)
  `NHN_ASSERT(handover_mask_matches, ho_dst_q == (ho_valid ? trk_mask_t'(1) << ho_dst : '0), clk_i,
              rst_ni)
  `NHN_ASSERT(woken_only_here, (wake_offer & ~woken) == '0, clk_i, rst_ni)
  `NHN_ASSERT(hold_offer_matches, hold_offer == wake_offer, clk_i, rst_ni)
  `NHN_ASSERT(wake_taken_leaves, wake_load |=> phase_q[$past(wake_offer_idx)] == PhReenter, clk_i,
              rst_ni)
  `NHN_ASSERT(
      late_wake_alone,
      ((hold_woken | wake_take) & ho_dst_q) == '0 && (hold_woken & woken) == '0 && !(alloc_valid_i && (hold_woken[alloc_i.trk] || wake_take[alloc_i.trk])) && !(alloc_i.victim.valid && (hold_woken[alloc_i.victim.trk] || wake_take[alloc_i.victim.trk])),
      clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(wake_stable, wake_valid_o, wake_ready_i, {wake_trk_o, wake_req_o}, clk_i,
                        rst_ni)

endmodule
