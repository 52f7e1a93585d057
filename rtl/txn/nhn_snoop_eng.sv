// Snoop engine: snoop queues, response collection, timeouts

`include "nhn_assert.svh"

module nhn_snoop_eng
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Stage D, of which the snoop fields are used here
    input  logic                            alloc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_alloc_t                      alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tracker lines
    input  line_addr_t    [NumTrackers-1:0] addr_i,
    input  logic          [SnpTimeoutW-1:0] snp_timeout_i,
    // Responses and data beats
    input  port_mask_t                      arsp_in_valid_i,
    input  arsp_msg_t     [   NumPorts-1:0] arsp_in_i,
    // Data beats of last cycle, as the trackers hold them
    input  dat_event_t    [NumTrackers-1:0] ev_q_i,
    // Every SnpData beat taken from a core
    input  core_mask_t                      snp_take_i,
    input  snp_beat_tag_t [   NumCores-1:0] snp_take_tag_i,
    // Snoop outputs
    output core_mask_t                      snp_out_valid_o,
    output snp_msg_t      [   NumCores-1:0] snp_out_o,
    input  core_mask_t                      snp_out_ready_i,
    // Snoop credits returned by the cores, and snoops sent on the links
    input  core_mask_t                      snp_credit_i,
    input  core_mask_t                      snp_link_valid_i,
    input  trk_idx_t      [   NumCores-1:0] snp_link_trk_i,
    // Cache flush of the recovery sequence and fenced cores
    input  core_mask_t                      flush_snp_req_i,
    output core_mask_t                      flush_snp_sent_o,
    output core_mask_t                      flush_done_o,
    input  core_mask_t                      fenced_i,
    // Poison marks for lines whose late answer carried dirty data
    output logic                            mark_valid_o,
    output line_addr_t                      mark_addr_o,
    input  logic                            mark_ready_i,
    input  logic                            mark_done_i,
    output trk_mask_t                       mark_hit_o,
    output logic                            mark_hold_o,
    // Memory read in the trackers' read register, and what its line owes
    input  logic                            rd_valid_i,
    input  trk_idx_t                        rd_trk_i,
    input  line_addr_t                      rd_line_i,
    output trk_mask_t                       rd_hit_o,
    output logic                            rd_mark_o,
    output core_mask_t                      rd_cores_o,
    // Cores to fence for a second abandoned snoop of one tracker
    output core_mask_t                      fence_req_o,
    // Tracker state
    output trk_gen_t      [NumTrackers-1:0] gen_o,
    output snp_view_t     [NumTrackers-1:0] view_o,
    output logic                            idle_o
);

  localparam int unsigned SnpW = $bits(snp_msg_t);

  typedef logic [SnpTimeoutW-1:0] tick_t;
  typedef logic [LinkCreditW-1:0] credit_t;

  // Per-tracker snoop state
  trk_gen_t     [ NumTrackers-1:0] gen_q;
  trk_gen_t     [ NumTrackers-1:0] next_gen;
  snp_op_e      [ NumTrackers-1:0] op_q;
  core_mask_t   [ NumTrackers-1:0] targets_q;
  core_mask_t   [ NumTrackers-1:0] pend_q;
  core_mask_t   [ NumTrackers-1:0] todo_q;
  trk_mask_t                       fwd_seen_q;
  beat_mask_t   [ NumTrackers-1:0] rcvd_q;
  core_idx_t    [ NumTrackers-1:0] src_q;
  cache_state_e [ NumTrackers-1:0] state_q;
  trk_mask_t                       dirty_q;

  // Data state including last cycle's beats, which are applied from a register to
  // keep the agent inputs off these flops
  beat_mask_t   [ NumTrackers-1:0] rcvd_now;
  core_idx_t    [ NumTrackers-1:0] src_now;
  cache_state_e [ NumTrackers-1:0] state_now;
  trk_mask_t                       dirty_now;
  tick_t        [ NumTrackers-1:0] deadline_q;
  trk_mask_t                       armed_q;

  // Snoops not yet handed to their port. The port sends each snoop in the
  // cycle after it takes it, so a snoop that is still here at the timeout has
  // never reached its core and is dropped.
  core_mask_t   [ NumTrackers-1:0] unsent_q;
  core_mask_t   [ NumTrackers-1:0] picked;
  core_mask_t   [ NumTrackers-1:0] issued;

  // Queued snoops of this cycle's starts, added to their tracker a cycle
  // later, and every reader sees them added to the current values. A start
  // clears its tracker's flags, and a fill without a start is empty. The fill
  // is kept once by start for the head check and once by tracker for the
  // flags, so that no fill flop drives every tracker.
  trk_idx_t     [NumSnpStarts-1:0] fill_idx_q;
  core_mask_t   [NumSnpStarts-1:0] fill_q;
  core_mask_t   [ NumTrackers-1:0] fill_trk_q;
  core_mask_t   [ NumTrackers-1:0] fill_trk_d;
  core_mask_t   [ NumTrackers-1:0] todo_now;
  core_mask_t   [ NumTrackers-1:0] unsent_now;
  core_mask_t   [ NumTrackers-1:0] cancel;
  trk_mask_t                       tmo_q;
  trk_mask_t                       lost_q;
  tick_t                           now_q;

  // Timeouts due in the next cycle. The deadline holds the cycle before the
  // timeout, and the compare is registered as the timeout cycle, so that the data
  // buffer's lookup and the timeout both start from registers.
  trk_mask_t                       due_next;
  trk_mask_t                       tmo_due_q;

  // Cores that have neither responded nor sent data, and whether anything is lost
  core_mask_t   [ NumTrackers-1:0] silent;
  trk_mask_t                       lost;

  // Cores fenced here or by the recovery controller
  core_mask_t                      gone;

  // Snoops started this cycle, and the abandoned ones' state
  snp_start_t   [NumSnpStarts-1:0] starts;
  logic                            late_idle;

  // Responses decoded per core and tracker
  trk_mask_t    [    NumCores-1:0] rsp_trk;
  core_mask_t                      rsp_valid;
  core_mask_t                      rsp_cur_gen;
  core_mask_t   [ NumTrackers-1:0] rsp_hit;
  core_mask_t   [ NumTrackers-1:0] rsp_fwd;
  trk_mask_t                       fire;
  trk_mask_t                       outstanding;

  // Snoops of this cycle's allocation: every target, and those to send
  logic                            alloc_active;
  logic                            alloc_victim;
  core_mask_t                      alloc_targets;
  core_mask_t                      victim_targets;
  snp_msg_t                        req_snp;
  snp_msg_t                        vic_snp;
  core_mask_t                      req_byp;
  core_mask_t                      vic_byp;
  core_mask_t                      byp_take;
  core_mask_t                      req_byp_taken;
  core_mask_t                      vic_byp_taken;
  snp_msg_t     [    NumCores-1:0] byp_snp;

  // Snoop credits mirrored per core. A snoop is handed to the port only with a
  // credit for it, so it never waits in the port.
  credit_t      [    NumCores-1:0] credit_q;
  core_mask_t                      load;
  core_mask_t                      head_live;
  core_mask_t                      head_drop;
  core_mask_t                      pick_ready;

  // SnpFlushAll per core: requested, then in the port's snoop register, then
  // sent and waiting for FlushDone. Trackers whose snoop to the core was
  // queued at the request still go first.
  core_mask_t                      flush_req_q;
  core_mask_t                      flush_pend_q;
  trk_mask_t    [    NumCores-1:0] flush_ahead_q;
  core_mask_t                      flush_hold;
  core_mask_t                      flush_go;
  core_mask_t                      flush_port_q;
  core_mask_t                      flush_out_q;
  core_mask_t                      flush_start;
  core_mask_t                      flush_link;
  core_mask_t                      flush_done;
  core_mask_t                      flush_sent_q;
  core_mask_t                      flush_done_q;

  // Snoops not sent straight from stage D wait in their tracker and are picked
  // into one register per core
  snp_msg_t     [ NumTrackers-1:0] todo_msg;
  core_mask_t                      q_valid;
  snp_msg_t     [    NumCores-1:0] q_head;
  trk_idx_t     [    NumCores-1:0] q_idx;
  trk_mask_t    [    NumCores-1:0] todo_req;
  trk_mask_t    [    NumCores-1:0] todo_clear;
  core_mask_t                      todo_left;

  assign alloc_active   = alloc_valid_i && (alloc_i.kind == AllocActive);
  assign alloc_victim   = alloc_i.victim.valid;

  assign alloc_targets  = alloc_active ? alloc_i.snp_targets : '0;
  assign victim_targets = alloc_victim ? alloc_i.victim.holders : '0;

  // Snoop messages straight from stage D, with the generation it starts
  always_comb begin
    req_snp      = '0;
    req_snp.op   = alloc_i.snp_op;
    req_snp.addr = alloc_i.req.addr;
    req_snp.trk  = alloc_i.trk;
    req_snp.gen  = next_gen[alloc_i.trk];
    vic_snp      = '0;
    vic_snp.op   = SnpCleanInvalid;
    vic_snp.addr = alloc_i.victim.addr;
    vic_snp.trk  = alloc_i.victim.trk;
    vic_snp.gen  = next_gen[alloc_i.victim.trk];
  end

  // A target fenced by the decision's cycle gets no snoop. It stays pending
  // with no answer to come, so it counts as silent at the timeout.
  assign req_byp = alloc_targets & ~gone;
  assign vic_byp = victim_targets & ~gone;

  // Count the credits that the port holds for snoops not yet given to it
  for (genvar c = 0; c < NumCores; c++) begin : g_credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[c] <= '0;
      end else begin
        credit_q[c] <= credit_q[c] + credit_t'(snp_credit_i[c]) - credit_t'(load[c]);
      end
    end
  end

  // Write the first snoop into an idle output register, requester first. A
  // SnpFlushAll whose earlier snoops have left holds back every later one.
  for (genvar c = 0; c < NumCores; c++) begin : g_core
    logic ok;
    logic fill_head;

    assign ok = snp_out_ready_i[c] && (credit_q[c] != '0);

    // Drop a picked snoop whose tracker timed out or moved on while it waited,
    // or whose core was fenced
    always_comb begin
      fill_head = 1'b0;
      for (int k = 0; k < NumSnpStarts; k++) begin
        fill_head = fill_head || (fill_q[k][c] && fill_idx_q[k] == q_idx[c]);
      end
    end

    // The head's fill is found by index beside the tracker select
    assign head_live[c] = q_valid[c] && (unsent_q[q_idx[c]][c] || fill_head) &&
        (gen_q[q_idx[c]] == q_head[c].gen) && !gone[c];
    assign head_drop[c] = q_valid[c] && !head_live[c];
    assign pick_ready[c] = (head_live[c] && ok) || head_drop[c];

    assign flush_hold[c] = flush_pend_q[c] && ((flush_ahead_q[c] & todo_req[c]) == '0);
    assign flush_go[c] = flush_hold[c] && !q_valid[c] && ok;

    assign byp_take[c] = !q_valid[c] && !flush_hold[c] && ok && (req_byp[c] || vic_byp[c]);
    assign req_byp_taken[c] = byp_take[c] && req_byp[c];
    assign vic_byp_taken[c] = byp_take[c] && !req_byp[c];
    assign byp_snp[c] = req_byp[c] ? req_snp : vic_snp;

    assign load[c] = (head_live[c] && ok) || byp_take[c] || flush_go[c];
    assign snp_out_valid_o[c] = load[c];
    always_comb begin
      if (q_valid[c]) begin
        snp_out_o[c] = q_head[c];
      end else if (flush_hold[c]) begin
        snp_out_o[c]    = '0;
        snp_out_o[c].op = SnpFlushAll;
      end else begin
        snp_out_o[c] = byp_snp[c];
      end
    end

    // Pick the rest by tracker
    always_comb begin
      for (int t = 0; t < NumTrackers; t++) begin
        todo_req[c][t] = todo_now[t][c];
      end
    end

    // Hold the pick at its load while the flush waits, so that the flush order
    // check runs beside the arbiter instead of in front of it
    nhn_txn_pick #(
        .N    (NumTrackers),
        .Width(SnpW)
    ) u_todo_pick (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (todo_req[c]),
        .data_i (todo_msg),
        .hold_i (flush_hold[c]),
        .take_o (todo_clear[c]),
        .valid_o(q_valid[c]),
        .data_o (q_head[c]),
        .idx_o  (q_idx[c]),
        .ready_i(pick_ready[c])
    );

    assign todo_left[c] = todo_req[c] != '0;
  end

  // Snoop of every tracker as it would be queued
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      todo_msg[t]      = '0;
      todo_msg[t].op   = op_q[t];
      todo_msg[t].addr = addr_i[t];
      todo_msg[t].trk  = trk_idx_t'(t);
      todo_msg[t].gen  = gen_q[t];
    end
  end

  // Start a flush on a rising request of a core that has none in progress
  assign flush_start = flush_snp_req_i & ~flush_req_q & ~flush_pend_q & ~flush_port_q &
      ~flush_out_q & ~fenced_i;

  // The port's snoop register holds one message, so the first snoop sent on the
  // link after the SnpFlushAll went into it is the SnpFlushAll
  assign flush_link = snp_link_valid_i & flush_port_q;

  // Take a FlushDone only with a SnpFlushAll outstanding. The trackers have no
  // error report for an agent response, so a FlushDone without one is dropped
  // like any stale response.
  for (genvar c = 0; c < NumCores; c++) begin : g_flush_done
    assign flush_done[c] = arsp_in_valid_i[c] && (arsp_in_i[c].op == ArspFlushDone) &&
        flush_out_q[c] && !fenced_i[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_req_q   <= '0;
      flush_pend_q  <= '0;
      flush_ahead_q <= '0;
      flush_port_q  <= '0;
      flush_out_q   <= '0;
      flush_sent_q  <= '0;
      flush_done_q  <= '0;
    end else begin
      flush_req_q  <= flush_snp_req_i;
      flush_pend_q <= (flush_pend_q | flush_start) & ~flush_go;
      flush_port_q <= (flush_port_q | flush_go) & ~flush_link;
      flush_out_q  <= (flush_out_q | flush_link) & ~flush_done & ~fenced_i;
      flush_sent_q <= flush_link;
      flush_done_q <= flush_done;
      for (int c = 0; c < NumCores; c++) begin
        if (flush_start[c]) begin
          flush_ahead_q[c] <= todo_req[c] & ~todo_clear[c];
        end else begin
          flush_ahead_q[c] <= flush_ahead_q[c] & ~todo_clear[c];
        end
      end
    end
  end

  assign flush_snp_sent_o = flush_sent_q;
  assign flush_done_o     = flush_done_q;

  // Spread this cycle's fills over their trackers
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      fill_trk_d[t] = ((alloc_i.trk == trk_idx_t'(t)) ? req_byp & ~req_byp_taken : '0) |
          ((alloc_i.victim.trk == trk_idx_t'(t)) ? vic_byp & ~vic_byp_taken : '0);
    end
  end

  // Add last cycle's starts to the queued snoops
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      todo_now[t]   = todo_q[t] | fill_trk_q[t];
      unsent_now[t] = unsent_q[t] | fill_trk_q[t];
    end
  end

  // Snoops given to the ports this cycle. Those sent straight from stage D
  // belong to a tracker that starts now, whose queued snoops are replaced by
  // the fill, so only the picked ones clear the unsent flags.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      for (int c = 0; c < NumCores; c++) begin
        picked[t][c] = head_live[c] && load[c] && (q_idx[c] == trk_idx_t'(t));
        issued[t][c] = picked[t][c] || (req_byp_taken[c] && (alloc_i.trk == trk_idx_t'(t))) ||
            (vic_byp_taken[c] && (alloc_i.victim.trk == trk_idx_t'(t)));
      end
    end
  end

  // Decode every SnpResp once per core against its tracker's current
  // generation. Answers of a fenced core are dropped.
  for (genvar c = 0; c < NumCores; c++) begin : g_decode
    trk_idx_t rsp_idx;

    assign rsp_idx = arsp_in_i[c].trk;
    assign rsp_valid[c] = arsp_in_valid_i[c] && (arsp_in_i[c].op == ArspSnpResp) && !gone[c];
    assign rsp_trk[c] = rsp_valid[c] ? trk_mask_t'(1) << rsp_idx : '0;
    assign rsp_cur_gen[c] = arsp_in_i[c].gen == gen_q[rsp_idx];
  end

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      for (int c = 0; c < NumCores; c++) begin
        rsp_hit[t][c] = rsp_trk[c][t] && rsp_cur_gen[c] && pend_q[t][c] && !tmo_q[t];
        rsp_fwd[t][c] = rsp_hit[t][c] && arsp_in_i[c].fwd;
      end
    end
  end

  // Add last cycle's data beats
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      rcvd_now[t]  = rcvd_q[t] | ev_q_i[t].snp_beat;
      src_now[t]   = src_q[t];
      state_now[t] = state_q[t];
      dirty_now[t] = dirty_q[t];
      if (ev_q_i[t].snp_beat != '0) begin
        src_now[t]   = ev_q_i[t].snp_src;
        state_now[t] = ev_q_i[t].snp_state;
        dirty_now[t] = ev_q_i[t].snp_dirty;
      end
    end
  end

  // Count a core as answered once its SnpResp or its SnpData has arrived
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      silent[t] = pend_q[t];
      if (rcvd_now[t] != '0) begin
        silent[t][src_now[t]] = 1'b0;
      end
      lost[t] = (silent[t] != '0) || (fwd_seen_q[t] && rcvd_now[t] != 2'b11) ||
          (rcvd_now[t] == 2'b01) || (rcvd_now[t] == 2'b10);
    end
  end

  // Time out outstanding snoops. A snoop still waiting for its credit then is
  // never sent, and its core owes nothing.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      due_next[t] = armed_q[t] && !tmo_q[t] && (now_q == deadline_q[t]);
      outstanding[t] = (pend_q[t] != '0) || (fwd_seen_q[t] && rcvd_now[t] != 2'b11) ||
          (rcvd_now[t] == 2'b01) || (rcvd_now[t] == 2'b10);
      fire[t] = armed_q[t] && !tmo_q[t] && tmo_due_q[t] && outstanding[t];
      cancel[t] = fire[t] ? unsent_now[t] & ~issued[t] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q      <= '0;
      op_q       <= '{default: SnpInvalidate};
      targets_q  <= '0;
      pend_q     <= '0;
      todo_q     <= '0;
      fwd_seen_q <= '0;
      rcvd_q     <= '0;
      src_q      <= '0;
      state_q    <= '{default: StateI};
      dirty_q    <= '0;
      deadline_q <= '0;
      armed_q    <= '0;
      unsent_q   <= '0;
      fill_idx_q <= '0;
      fill_trk_q <= '0;
      fill_q     <= '0;
      tmo_q      <= '0;
      lost_q     <= '0;
      now_q      <= '0;
      tmo_due_q  <= '0;
    end else begin
      now_q <= now_q + tick_t'(1);

      for (int t = 0; t < NumTrackers; t++) begin
        tmo_due_q[t] <= now_q == deadline_q[t];
        pend_q[t] <= pend_q[t] & ~rsp_hit[t];
        fwd_seen_q[t] <= fwd_seen_q[t] || (rsp_fwd[t] != '0);
        rcvd_q[t] <= rcvd_now[t];
        src_q[t] <= src_now[t];
        state_q[t] <= state_now[t];
        dirty_q[t] <= dirty_now[t];
        unsent_q[t] <= unsent_now[t] & ~picked[t] & ~cancel[t];
        if (fire[t]) begin
          tmo_q[t]  <= 1'b1;
          lost_q[t] <= lost[t];
          todo_q[t] <= '0;
        end else begin
          todo_q[t] <= todo_now[t];
          for (int c = 0; c < NumCores; c++) begin
            if (todo_clear[c][t]) begin
              todo_q[t][c] <= 1'b0;
            end
          end
        end
      end

      // Start the snoops of a new allocation. The queued ones go to the fill.
      fill_trk_q <= fill_trk_d;
      for (int k = 0; k < NumSnpStarts; k++) begin
        logic       start;
        trk_idx_t   t;
        snp_op_e    op;
        core_mask_t targets;
        core_mask_t sent;
        core_mask_t taken;
        start   = (k == 0) ? alloc_valid_i : alloc_victim;
        t       = (k == 0) ? alloc_i.trk : alloc_i.victim.trk;
        op      = (k == 0) ? alloc_i.snp_op : SnpCleanInvalid;
        targets = (k == 0) ? alloc_targets : victim_targets;
        sent    = (k == 0) ? req_byp : vic_byp;
        taken   = (k == 0) ? req_byp_taken : vic_byp_taken;
        fill_idx_q[k] <= t;
        fill_q[k]     <= sent & ~taken;
        if (start) begin
          todo_q[t]     <= '0;
          unsent_q[t]   <= '0;
          gen_q[t]      <= next_gen[t];
          op_q[t]       <= op;
          targets_q[t]  <= targets;
          pend_q[t]     <= targets;
          fwd_seen_q[t] <= 1'b0;
          rcvd_q[t]     <= '0;
          dirty_q[t]    <= 1'b0;
          tmo_q[t]      <= 1'b0;
          lost_q[t]     <= 1'b0;
          deadline_q[t] <= now_q + snp_timeout_i - tick_t'(1);
          tmo_due_q[t]  <= snp_timeout_i == tick_t'(1);
          armed_q[t]    <= snp_timeout_i != '0;
        end
      end
    end
  end

  // Abandoned snoops, late answers, poison marks and fences. A fenced target
  // owes nothing, because its snoop is never sent.
  assign starts[0] = '{
          valid: alloc_valid_i,
          trk: alloc_i.trk,
          targets: req_byp,
          data: alloc_i.snp_op != SnpInvalidate
      };
  assign starts[1] = '{
          valid: alloc_victim,
          trk: alloc_i.victim.trk,
          targets: vic_byp,
          data: 1'b1
      };

  nhn_snoop_late u_late (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (starts),
      .gen_i          (gen_q),
      .addr_i         (addr_i),
      .tmo_i          (tmo_q),
      .fire_i         (fire),
      .cancel_i       (cancel),
      .next_gen_o     (next_gen),
      .arsp_in_valid_i(arsp_in_valid_i),
      .arsp_in_i      (arsp_in_i),
      .snp_take_i     (snp_take_i),
      .snp_take_tag_i (snp_take_tag_i),
      .fenced_i       (fenced_i),
      .gone_o         (gone),
      .fence_req_o    (fence_req_o),
      .mark_valid_o   (mark_valid_o),
      .mark_addr_o    (mark_addr_o),
      .mark_ready_i   (mark_ready_i),
      .mark_done_i    (mark_done_i),
      .mark_hit_o     (mark_hit_o),
      .mark_hold_o    (mark_hold_o),
      .rd_valid_i     (rd_valid_i),
      .rd_trk_i       (rd_trk_i),
      .rd_line_i      (rd_line_i),
      .rd_hit_o       (rd_hit_o),
      .rd_mark_o      (rd_mark_o),
      .rd_cores_o     (rd_cores_o),
      .idle_o         (late_idle)
  );

  // Tracker view
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      view_o[t].done      = pend_q[t] == '0;
      view_o[t].data      = rcvd_now[t] == 2'b11;
      view_o[t].nodata    = (pend_q[t] == '0) && !fwd_seen_q[t] && (rcvd_now[t] == '0);
      view_o[t].tmo       = tmo_q[t];
      view_o[t].tmo_fire  = fire[t];
      view_o[t].tmo_next  = due_next[t];
      view_o[t].lost      = fire[t] ? lost[t] : lost_q[t];
      view_o[t].settled   = !tmo_q[t] && !outstanding[t];
      view_o[t].targets   = targets_q[t];
      view_o[t].silent    = silent[t];
      view_o[t].accept    = tmo_q[t] ? '0 : targets_q[t] & ~gone;
      view_o[t].dat_rcvd  = rcvd_now[t];
      view_o[t].dat_src   = src_now[t];
      view_o[t].dat_state = state_now[t];
      view_o[t].dat_dirty = dirty_now[t];
    end
  end

  assign gen_o = gen_q;
  assign idle_o = (q_valid == '0) && (todo_left == '0) && (flush_pend_q == '0) &&
      (flush_port_q == '0) && late_idle;

  // Every snoop handed to a port has its credit and leaves in the next cycle
  for (genvar c = 0; c < NumCores; c++) begin : g_check
    `NHN_ASSERT(load_when_ready, snp_out_valid_o[c] |-> snp_out_ready_i[c], clk_i, rst_ni)
    `NHN_ASSERT(load_with_credit, snp_out_valid_o[c] |-> credit_q[c] != '0, clk_i, rst_ni)
    `NHN_ASSERT(load_then_send, snp_out_valid_o[c] |=> snp_link_valid_i[c], clk_i, rst_ni)
    `NHN_ASSERT(send_only_loaded, snp_link_valid_i[c] |-> $past(snp_out_valid_o[c]), clk_i, rst_ni)
    `NHN_ASSERT(no_snoop_to_fenced,
                snp_out_valid_o[c] && snp_out_o[c].op != SnpFlushAll |-> !gone[c], clk_i, rst_ni)
    `NHN_ASSERT(
        sent_snoop_named,
        snp_link_valid_i[c] && !flush_port_q[c] |-> snp_link_trk_i[c] == $past(snp_out_o[c].trk),
        clk_i, rst_ni)
  end

  // A response with another generation leaves the tracker untouched
`ifndef SYNTHESIS
  core_mask_t                stale_q;
  trk_idx_t   [NumCores-1:0] stale_trk_q;
  core_mask_t                stale_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q      <= '0;
      stale_trk_q  <= '0;
      stale_pend_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        stale_q[c] <= arsp_in_valid_i[c] && (arsp_in_i[c].op == ArspSnpResp) &&
            (arsp_in_i[c].gen != gen_q[arsp_in_i[c].trk]) &&
            !(alloc_valid_i && alloc_i.trk == arsp_in_i[c].trk) &&
            !(alloc_victim && alloc_i.victim.trk == arsp_in_i[c].trk);
        stale_trk_q[c] <= arsp_in_i[c].trk;
        stale_pend_q[c] <= pend_q[arsp_in_i[c].trk][c];
      end
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_gen_check
    `NHN_ASSERT(stale_response_dropped, stale_q[c] |-> pend_q[stale_trk_q[c]][c] == stale_pend_q[c],
                clk_i, rst_ni)
  end
`endif

  // Every snoop on a link is one the engine has given to the port
  for (genvar c = 0; c < NumCores; c++) begin : g_link_check
    `NHN_ASSERT(
        flush_alone_in_port,
        flush_port_q[c] && !snp_link_valid_i[c] |-> !(snp_out_valid_o[c] && snp_out_ready_i[c]),
        clk_i, rst_ni)
    `NHN_ASSERT(flush_holds_later_snoops, flush_hold[c] |-> todo_clear[c] == '0 && !byp_take[c],
                clk_i, rst_ni)
    `NHN_ASSERT_ONEHOT0(flush_one_stage, {flush_pend_q[c], flush_port_q[c], flush_out_q[c]}, clk_i,
                        rst_ni)
  end

  // The timeout fires exactly SNP_TIMEOUT cycles after its start
`ifndef SYNTHESIS
  tick_t [NumTrackers-1:0] timeout_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_at_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        timeout_at_q[alloc_i.trk] <= now_q + snp_timeout_i;
      end
      if (alloc_victim) begin
        timeout_at_q[alloc_i.victim.trk] <= now_q + snp_timeout_i;
      end
    end
  end

  for (genvar t = 0; t < NumTrackers; t++) begin : g_deadline_check
    `NHN_ASSERT(timeout_on_time,
                armed_q[t] && !tmo_q[t] |-> tmo_due_q[t] == (now_q == timeout_at_q[t]), clk_i,
                rst_ni)
  end
`endif

  `NHN_ASSERT(fills_differ, fill_q[0] != '0 && fill_q[1] != '0 |-> fill_idx_q[0] != fill_idx_q[1],
              clk_i, rst_ni)
  `NHN_ASSERT(victim_and_request_differ,
              alloc_victim && alloc_active |-> alloc_i.victim.trk != alloc_i.trk, clk_i, rst_ni)

endmodule
