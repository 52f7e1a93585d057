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

  // Per-tracker snoop state. The next generation is always free of kept ones,
  // and the candidate after it is searched one step per cycle, so a start
  // takes a register and no compare.
  trk_gen_t     [NumTrackers-1:0]               gen_q;
  trk_gen_t     [NumTrackers-1:0]               next_gen_q;
  trk_gen_t     [NumTrackers-1:0]               cand_gen_q;
  trk_mask_t                                    cand_kept;
  snp_op_e      [NumTrackers-1:0]               op_q;
  core_mask_t   [NumTrackers-1:0]               targets_q;
  core_mask_t   [NumTrackers-1:0]               pend_q;
  core_mask_t   [NumTrackers-1:0]               todo_q;
  trk_mask_t                                    fwd_seen_q;
  beat_mask_t   [NumTrackers-1:0]               rcvd_q;
  core_idx_t    [NumTrackers-1:0]               src_q;
  cache_state_e [NumTrackers-1:0]               state_q;
  trk_mask_t                                    dirty_q;

  // Data state including last cycle's beats, which are applied from a register to
  // keep the agent inputs off these flops
  beat_mask_t   [NumTrackers-1:0]               rcvd_now;
  core_idx_t    [NumTrackers-1:0]               src_now;
  cache_state_e [NumTrackers-1:0]               state_now;
  trk_mask_t                                    dirty_now;
  tick_t        [NumTrackers-1:0]               deadline_q;
  trk_mask_t                                    armed_q;

  // Snoops not yet handed to their port. The port sends each snoop in the
  // cycle after it takes it, so a snoop that is still here at the timeout has
  // never reached its core and is dropped.
  core_mask_t   [NumTrackers-1:0]               unsent_q;
  core_mask_t   [NumTrackers-1:0]               issued;
  core_mask_t   [NumTrackers-1:0]               cancel;
  trk_mask_t                                    tmo_q;
  trk_mask_t                                    lost_q;
  tick_t                                        now_q;

  // Cores that have neither responded nor sent data, and whether anything is lost
  core_mask_t   [NumTrackers-1:0]               silent;
  trk_mask_t                                    lost;

  // What each core still owes the current generation of each tracker: its
  // SnpResp, and its SnpData while the snoop can still bring data
  core_mask_t   [NumTrackers-1:0]               owe_rsp_q;
  core_mask_t   [NumTrackers-1:0]               owe_dat_q;
  core_mask_t   [NumTrackers-1:0]               owe_rsp_next;
  core_mask_t   [NumTrackers-1:0]               owe_dat_next;
  core_mask_t   [NumTrackers-1:0]               owe_now;

  // Abandoned snoops, one per tracker and core, with their generation and line.
  // Answers that match are dropped, and the tracker skips every kept generation.
  trk_gen_t     [NumTrackers-1:0][NumCores-1:0] kept_gen_q;
  line_addr_t   [NumTrackers-1:0][NumCores-1:0] kept_addr_q;
  core_mask_t   [NumTrackers-1:0]               kept_rsp_q;
  core_mask_t   [NumTrackers-1:0]               kept_dat_q;
  core_mask_t   [NumTrackers-1:0]               kept_mark_q;
  core_mask_t   [NumTrackers-1:0]               kept;
  core_mask_t   [NumTrackers-1:0]               kept_owes;
  core_mask_t   [NumTrackers-1:0]               keep_new;
  core_mask_t   [NumTrackers-1:0]               keep_mark;

  // Cores fenced here or by the recovery controller
  core_mask_t                                   fence_q;
  core_mask_t                                   gone;
  core_mask_t                                   fence_now;
  core_mask_t   [NumTrackers-1:0]               fence_hit;

  // Responses decoded per core and tracker
  trk_mask_t    [   NumCores-1:0]               rsp_trk;
  trk_mask_t    [   NumCores-1:0]               beat_trk;
  core_mask_t                                   rsp_valid;
  core_mask_t                                   beat_valid;
  core_mask_t                                   rsp_cur_gen;
  core_mask_t                                   rsp_kept_gen;
  core_mask_t                                   beat_cur_gen;
  core_mask_t                                   beat_kept_gen;
  core_mask_t   [NumTrackers-1:0]               rsp_hit;
  core_mask_t   [NumTrackers-1:0]               rsp_fwd;
  core_mask_t   [NumTrackers-1:0]               rsp_owed;
  core_mask_t   [NumTrackers-1:0]               rsp_nodat;
  core_mask_t   [NumTrackers-1:0]               beat_last;
  core_mask_t   [NumTrackers-1:0]               rsp_kept;
  core_mask_t   [NumTrackers-1:0]               rsp_kept_nodat;
  core_mask_t   [NumTrackers-1:0]               beat_kept_last;
  trk_mask_t                                    fire;
  trk_mask_t                                    outstanding;

  // Lines to mark poisoned: the current line by tracker, or a kept line by
  // tracker and core. The mark on its way names its tracker and cores until
  // stage D has written it.
  core_mask_t   [NumTrackers-1:0]               dirty_cur;
  core_mask_t   [NumTrackers-1:0]               dirty_kept;
  core_mask_t   [NumTrackers-1:0]               mark_cur_q;
  core_mask_t   [NumTrackers-1:0]               mark_cur_next;
  core_mask_t   [NumTrackers-1:0]               mark_kept_first;
  line_addr_t   [NumTrackers-1:0]               mark_kept_addr;
  trk_mask_t                                    mark_req;
  trk_mask_t                                    mark_pick;
  logic                                         mark_any;
  logic                                         mark_load;
  logic                                         mark_valid_q;
  logic                                         mark_flight_q;
  logic                                         mark_tail_q;
  logic                                         dirty_seen_q;
  line_addr_t                                   mark_addr_q;
  line_addr_t                                   mark_pick_addr;
  core_mask_t                                   mark_pick_cores;
  trk_idx_t                                     mark_pick_idx;
  trk_idx_t                                     mark_trk_q;
  core_mask_t                                   mark_cores_q;

  // Snoops of this cycle's allocation
  logic                                         alloc_active;
  logic                                         alloc_victim;
  core_mask_t                                   alloc_targets;
  core_mask_t                                   victim_targets;
  snp_msg_t                                     req_snp;
  snp_msg_t                                     vic_snp;
  core_mask_t                                   req_byp;
  core_mask_t                                   vic_byp;
  core_mask_t                                   byp_take;
  core_mask_t                                   req_byp_taken;
  core_mask_t                                   vic_byp_taken;
  snp_msg_t     [   NumCores-1:0]               byp_snp;

  // Snoop credits mirrored per core. A snoop is handed to the port only with a
  // credit for it, so it never waits in the port.
  credit_t      [   NumCores-1:0]               credit_q;
  core_mask_t                                   load;
  core_mask_t                                   head_live;
  core_mask_t                                   head_drop;
  core_mask_t                                   pick_ready;

  // SnpFlushAll per core: requested, then in the port's snoop register, then
  // sent and waiting for FlushDone. Trackers whose snoop to the core was
  // queued at the request still go first.
  core_mask_t                                   flush_req_q;
  core_mask_t                                   flush_pend_q;
  trk_mask_t    [   NumCores-1:0]               flush_ahead_q;
  core_mask_t                                   flush_hold;
  core_mask_t                                   flush_go;
  core_mask_t                                   flush_port_q;
  core_mask_t                                   flush_out_q;
  core_mask_t                                   flush_start;
  core_mask_t                                   flush_link;
  core_mask_t                                   flush_done;
  core_mask_t                                   flush_sent_q;
  core_mask_t                                   flush_done_q;
  trk_mask_t    [   NumCores-1:0]               todo_pick;

  // Snoops not sent straight from stage D wait in their tracker and are picked
  // into one register per core
  snp_msg_t     [NumTrackers-1:0]               todo_msg;
  core_mask_t                                   q_valid;
  snp_msg_t     [   NumCores-1:0]               q_head;
  trk_idx_t     [   NumCores-1:0]               q_idx;
  trk_mask_t    [   NumCores-1:0]               todo_req;
  trk_mask_t    [   NumCores-1:0]               todo_clear;
  core_mask_t                                   todo_left;

  assign alloc_active   = alloc_valid_i && (alloc_i.kind == AllocActive);
  assign alloc_victim   = alloc_i.victim.valid;

  // A fence requested here holds from the next cycle, as the recovery
  // controller's register does
  assign gone           = fenced_i | fence_q;

  // Fenced cores get no snoop and count as answered
  assign alloc_targets  = alloc_active ? alloc_i.snp_targets & ~gone : '0;
  assign victim_targets = alloc_victim ? alloc_i.victim.holders & ~gone : '0;

  // Snoop messages straight from stage D, with the generation it starts
  always_comb begin
    req_snp      = '0;
    req_snp.op   = alloc_i.snp_op;
    req_snp.addr = alloc_i.req.addr;
    req_snp.trk  = alloc_i.trk;
    req_snp.gen  = next_gen_q[alloc_i.trk];
    vic_snp      = '0;
    vic_snp.op   = SnpCleanInvalid;
    vic_snp.addr = alloc_i.victim.addr;
    vic_snp.trk  = alloc_i.victim.trk;
    vic_snp.gen  = next_gen_q[alloc_i.victim.trk];
  end

  assign req_byp = alloc_targets;
  assign vic_byp = victim_targets;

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

    assign ok = snp_out_ready_i[c] && (credit_q[c] != '0);

    // Drop a picked snoop whose tracker timed out or moved on while it waited,
    // or whose core was fenced
    assign head_live[c] = q_valid[c] && unsent_q[q_idx[c]][c] &&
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
        todo_req[c][t] = todo_q[t][c];
      end
    end
    assign todo_pick[c] = flush_hold[c] ? '0 : todo_req[c];

    nhn_txn_pick #(
        .N    (NumTrackers),
        .Width(SnpW)
    ) u_todo_pick (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (todo_pick[c]),
        .data_i (todo_msg),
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

  // Snoops given to the ports this cycle
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      for (int c = 0; c < NumCores; c++) begin
        issued[t][c] = (head_live[c] && load[c] && (q_idx[c] == trk_idx_t'(t))) ||
            (req_byp_taken[c] && (alloc_i.trk == trk_idx_t'(t))) ||
            (vic_byp_taken[c] && (alloc_i.victim.trk == trk_idx_t'(t)));
      end
    end
  end

  // Decode every response and SnpData beat once per core, against the
  // tracker's current generation and the one kept for that core. Answers of a
  // fenced core are dropped.
  for (genvar c = 0; c < NumCores; c++) begin : g_decode
    trk_idx_t rsp_idx;
    trk_idx_t beat_idx;

    assign rsp_idx = arsp_in_i[c].trk;
    assign beat_idx = snp_take_tag_i[c].trk;
    assign rsp_valid[c] = arsp_in_valid_i[c] && (arsp_in_i[c].op == ArspSnpResp) && !gone[c];
    assign beat_valid[c] = snp_take_i[c] && !gone[c];
    assign rsp_trk[c] = rsp_valid[c] ? trk_mask_t'(1) << rsp_idx : '0;
    assign beat_trk[c] = beat_valid[c] ? trk_mask_t'(1) << beat_idx : '0;
    assign rsp_cur_gen[c] = arsp_in_i[c].gen == gen_q[rsp_idx];
    assign rsp_kept_gen[c] = arsp_in_i[c].gen == kept_gen_q[rsp_idx][c];
    assign beat_cur_gen[c] = snp_take_tag_i[c].gen == gen_q[beat_idx];
    assign beat_kept_gen[c] = snp_take_tag_i[c].gen == kept_gen_q[beat_idx][c];
  end

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      kept[t]      = kept_rsp_q[t] | kept_dat_q[t] | kept_mark_q[t];
      kept_owes[t] = kept[t];
      if ((mark_valid_q || mark_flight_q) && mark_trk_q == trk_idx_t'(t)) begin
        kept_owes[t] = kept_owes[t] | mark_cores_q;
      end
      for (int c = 0; c < NumCores; c++) begin
        rsp_hit[t][c] = rsp_trk[c][t] && rsp_cur_gen[c] && pend_q[t][c] && !tmo_q[t];
        rsp_fwd[t][c] = rsp_hit[t][c] && arsp_in_i[c].fwd;
        rsp_owed[t][c] = rsp_trk[c][t] && rsp_cur_gen[c] && owe_rsp_q[t][c];
        rsp_nodat[t][c] = rsp_owed[t][c] && !arsp_in_i[c].fwd;
        beat_last[t][c] = beat_trk[c][t] && beat_cur_gen[c] && snp_take_tag_i[c].beat;
        rsp_kept[t][c] = rsp_trk[c][t] && rsp_kept_gen[c] && kept_rsp_q[t][c];
        rsp_kept_nodat[t][c] = rsp_kept[t][c] && !arsp_in_i[c].fwd;
        beat_kept_last[t][c] = beat_trk[c][t] && beat_kept_gen[c] && kept_dat_q[t][c] &&
            snp_take_tag_i[c].beat;
      end
    end
  end

  // Clear what this cycle's answers settle. A fenced core owes nothing more.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      owe_rsp_next[t] = owe_rsp_q[t] & ~rsp_owed[t] & ~cancel[t] & ~gone;
      owe_dat_next[t] = owe_dat_q[t] & ~rsp_nodat[t] & ~beat_last[t] & ~cancel[t] & ~gone;
      owe_now[t]      = (owe_rsp_q[t] | owe_dat_q[t]) & ~cancel[t];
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
      outstanding[t] = (pend_q[t] != '0) || (fwd_seen_q[t] && rcvd_now[t] != 2'b11) ||
          (rcvd_now[t] == 2'b01) || (rcvd_now[t] == 2'b10);
      fire[t] = armed_q[t] && !tmo_q[t] && (now_q == deadline_q[t]) && outstanding[t];
      cancel[t] = fire[t] ? unsent_q[t] & ~issued[t] : '0;
    end
  end

  // A late SnpResp that says it sent dirty data means the core has dropped a
  // line that can be newer than memory, so the line is marked poisoned again
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      for (int c = 0; c < NumCores; c++) begin
        dirty_cur[t][c]  = rsp_owed[t][c] && tmo_q[t] && arsp_in_i[c].dirty;
        dirty_kept[t][c] = rsp_kept[t][c] && arsp_in_i[c].dirty;
      end
      mark_cur_next[t] = (mark_load && mark_pick[t] && mark_cur_q[t] != '0) ? '0 :
          mark_cur_q[t] | dirty_cur[t];
    end
  end

  // Fence a core whose snoop times out while it still owes the snoop kept for
  // the same tracker. A core whose snoop is dropped at the timeout owes nothing.
  always_comb begin
    fence_now = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      fence_hit[t] = fire[t] ? owe_now[t] & kept_owes[t] : '0;
      fence_now    = fence_now | fence_hit[t];
    end
    fence_now = fence_now & ~gone;
  end

  assign fence_req_o = fence_now;

  // Records made at a start: what the old generation is still owed, and a
  // mark asked for by its late dirty answer
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      keep_mark[t] = mark_cur_next[t];
      keep_new[t]  = owe_rsp_next[t] | owe_dat_next[t] | keep_mark[t];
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
      gen_q       <= '0;
      next_gen_q  <= '{default: trk_gen_t'(1)};
      cand_gen_q  <= '{default: trk_gen_t'(2)};
      op_q        <= '{default: SnpInvalidate};
      targets_q   <= '0;
      pend_q      <= '0;
      todo_q      <= '0;
      fwd_seen_q  <= '0;
      rcvd_q      <= '0;
      src_q       <= '0;
      state_q     <= '{default: StateI};
      dirty_q     <= '0;
      deadline_q  <= '0;
      armed_q     <= '0;
      unsent_q    <= '0;
      tmo_q       <= '0;
      lost_q      <= '0;
      now_q       <= '0;
      owe_rsp_q   <= '0;
      owe_dat_q   <= '0;
      kept_gen_q  <= '0;
      kept_addr_q <= '0;
      kept_rsp_q  <= '0;
      kept_dat_q  <= '0;
      kept_mark_q <= '0;
      mark_cur_q  <= '0;
      fence_q     <= '0;
    end else begin
      now_q   <= now_q + tick_t'(1);
      fence_q <= fence_q | fence_now;

      for (int t = 0; t < NumTrackers; t++) begin
        if (cand_kept[t]) begin
          cand_gen_q[t] <= cand_gen_q[t] + trk_gen_t'(1);
        end
        owe_rsp_q[t] <= owe_rsp_next[t];
        owe_dat_q[t] <= owe_dat_next[t];
        kept_rsp_q[t] <= kept_rsp_q[t] & ~rsp_kept[t] & ~gone;
        kept_dat_q[t] <= kept_dat_q[t] & ~rsp_kept_nodat[t] & ~beat_kept_last[t] & ~gone;
        kept_mark_q[t] <= (kept_mark_q[t] | dirty_kept[t]) &
            ~((mark_load && mark_pick[t] && mark_cur_q[t] == '0) ? mark_kept_first[t] : '0);
        mark_cur_q[t] <= mark_cur_next[t];
        pend_q[t] <= pend_q[t] & ~rsp_hit[t];
        fwd_seen_q[t] <= fwd_seen_q[t] || (rsp_fwd[t] != '0);
        rcvd_q[t] <= rcvd_now[t];
        src_q[t] <= src_now[t];
        state_q[t] <= state_now[t];
        dirty_q[t] <= dirty_now[t];
        unsent_q[t] <= unsent_q[t] & ~issued[t] & ~cancel[t];
        if (fire[t]) begin
          tmo_q[t]  <= 1'b1;
          lost_q[t] <= lost[t];
          todo_q[t] <= '0;
        end else begin
          for (int c = 0; c < NumCores; c++) begin
            if (todo_clear[c][t]) begin
              todo_q[t][c] <= 1'b0;
            end
          end
        end
      end

      // Start the snoops of a new allocation. What a core still owes the old
      // generation becomes that core's kept snoop, with the old line.
      for (int k = 0; k < 2; k++) begin
        logic       start;
        trk_idx_t   t;
        snp_op_e    op;
        core_mask_t targets;
        core_mask_t taken;
        start   = (k == 0) ? alloc_valid_i : alloc_victim;
        t       = (k == 0) ? alloc_i.trk : alloc_i.victim.trk;
        op      = (k == 0) ? alloc_i.snp_op : SnpCleanInvalid;
        targets = (k == 0) ? alloc_targets : victim_targets;
        taken   = (k == 0) ? req_byp_taken : vic_byp_taken;
        if (start) begin
          gen_q[t]      <= next_gen_q[t];
          next_gen_q[t] <= cand_gen_q[t];
          cand_gen_q[t] <= cand_gen_q[t] + trk_gen_t'(1);
          op_q[t]       <= op;
          targets_q[t]  <= targets;
          pend_q[t]     <= targets;
          owe_rsp_q[t]  <= targets;
          owe_dat_q[t]  <= (op == SnpInvalidate) ? '0 : targets;
          todo_q[t]     <= targets & ~taken;
          fwd_seen_q[t] <= 1'b0;
          rcvd_q[t]     <= '0;
          dirty_q[t]    <= 1'b0;
          tmo_q[t]      <= 1'b0;
          lost_q[t]     <= 1'b0;
          unsent_q[t]   <= targets & ~taken;
          deadline_q[t] <= now_q + snp_timeout_i;
          armed_q[t]    <= snp_timeout_i != '0;
          mark_cur_q[t] <= '0;
          for (int c = 0; c < NumCores; c++) begin
            if (keep_new[t][c]) begin
              kept_gen_q[t][c]  <= gen_q[t];
              kept_addr_q[t][c] <= addr_i[t];
              kept_rsp_q[t][c]  <= owe_rsp_next[t][c];
              kept_dat_q[t][c]  <= owe_dat_next[t][c];
              kept_mark_q[t][c] <= keep_mark[t][c];
            end
          end
        end
      end
    end
  end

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
      dirty_seen_q  <= 1'b0;
    end else begin
      dirty_seen_q <= (dirty_cur | dirty_kept) != '0;
      mark_tail_q  <= mark_flight_q && mark_done_i;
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

  assign mark_valid_o = mark_valid_q;
  assign mark_addr_o = mark_addr_q;
  assign mark_hold_o  = dirty_seen_q || (mark_req != '0) || mark_valid_q || mark_flight_q ||
      mark_tail_q;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      mark_hit_o[t] = (mark_valid_q || mark_flight_q || mark_tail_q) && (addr_i[t] == mark_addr_q);
    end
  end

  // Tracker view
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      view_o[t].done      = pend_q[t] == '0;
      view_o[t].data      = rcvd_now[t] == 2'b11;
      view_o[t].nodata    = (pend_q[t] == '0) && !fwd_seen_q[t] && (rcvd_now[t] == '0);
      view_o[t].tmo       = tmo_q[t];
      view_o[t].tmo_fire  = fire[t];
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
      (flush_port_q == '0) && !mark_valid_q && !mark_flight_q && (mark_req == '0);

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

  // A kept generation is never the current or the next one of its tracker
  for (genvar t = 0; t < NumTrackers; t++) begin : g_kept_check
    for (genvar c = 0; c < NumCores; c++) begin : g_core
      `NHN_ASSERT(kept_not_current, kept[t][c] |-> kept_gen_q[t][c] != gen_q[t], clk_i, rst_ni)
      `NHN_ASSERT(kept_not_next, kept[t][c] |-> kept_gen_q[t][c] != next_gen_q[t], clk_i, rst_ni)
    end
  end

  // An answer that matches a kept snoop never reaches the current transaction
  for (genvar c = 0; c < NumCores; c++) begin : g_kept_answer_check
    `NHN_ASSERT(kept_response_apart,
                rsp_valid[c] && kept[g_decode[c].rsp_idx][c] && rsp_kept_gen[c] |-> !rsp_cur_gen[c],
                clk_i, rst_ni)
    `NHN_ASSERT(
        kept_beat_apart,
        beat_valid[c] && kept[g_decode[c].beat_idx][c] && beat_kept_gen[c] |-> !beat_cur_gen[c],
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

  // A tracker is started again only a cycle or more after its last start,
  // because its next generation is prepared one cycle ahead
`ifndef SYNTHESIS
  trk_mask_t started;
  trk_mask_t started_q;

  assign started = (alloc_valid_i ? trk_mask_t'(1) << alloc_i.trk : '0) |
      (alloc_victim ? trk_mask_t'(1) << alloc_i.victim.trk : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      started_q <= started;
    end
  end

  `NHN_ASSERT(start_not_back_to_back, (started & started_q) == '0, clk_i, rst_ni)

  // A start finds the candidate after its generation settled and the slots of
  // its new kept snoops free
  for (genvar t = 0; t < NumTrackers; t++) begin : g_start_check
    `NHN_ASSERT(candidate_settled, started[t] |-> !cand_kept[t], clk_i, rst_ni)
    `NHN_ASSERT(kept_slot_free, started[t] |-> (keep_new[t] & kept[t]) == '0, clk_i, rst_ni)
  end
`endif
  `NHN_ASSERT(fence_at_timeout, fence_req_o != '0 |-> fire != '0, clk_i, rst_ni)
  `NHN_ASSERT(fence_once, (fence_req_o & gone) == '0, clk_i, rst_ni)
  `NHN_ASSERT(victim_and_request_differ,
              alloc_victim && alloc_active |-> alloc_i.victim.trk != alloc_i.trk, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mark_request, mark_valid_o, mark_ready_i, mark_addr_o, clk_i, rst_ni)
  `NHN_ASSERT(mark_done_in_flight, mark_done_i |-> mark_flight_q, clk_i, rst_ni)

endmodule
