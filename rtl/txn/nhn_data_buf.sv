// Data buffer, beat steering and forwarding bypass

`include "nhn_assert.svh"

module nhn_data_buf
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Tracker state
    input  trk_dat_view_t [ NumTrackers-1:0] view_i,
    input  snp_view_t     [ NumTrackers-1:0] snp_i,
    input  trk_gen_t      [ NumTrackers-1:0] gen_i,
    input  byte_mask_t    [ NumTrackers-1:0] mask_i,
    // Trackers that start or leave this cycle, and CompData beats taken from slots
    input  logic          [NumSnpStarts-1:0] start_valid_i,
    input  trk_idx_t      [NumSnpStarts-1:0] start_trk_i,
    input  trk_mask_t                        free_i,
    input  trk_mask_t     [    NumPorts-1:0] cd_issue_mask_i,
    input  port_mask_t                       cd_issue_beat_i,
    // Agent data
    input  port_mask_t                       adat_in_valid_i,
    input  adat_msg_t     [    NumPorts-1:0] adat_in_i,
    output port_mask_t                       adat_in_ready_o,
    // Memory port
    input  logic                             mrd_beat_valid_i,
    input  mem_rd_beat_t                     mrd_beat_i,
    output logic                             mrd_beat_ready_o,
    input  logic                             buf_rd_valid_i,
    input  buf_rd_req_t                      buf_rd_i,
    output logic                             buf_rd_ready_o,
    output beat_t                            buf_rd_data_o,
    // Port outputs
    input  port_mask_t                       byp_ok_i,
    input  port_mask_t                       lock_valid_i,
    input  trk_idx_t      [    NumPorts-1:0] lock_trk_i,
    output port_mask_t                       byp_valid_o,
    output hdat_msg_t     [    NumPorts-1:0] byp_msg_o,
    output trk_mask_t     [    NumPorts-1:0] byp_trk_mask_o,
    input  port_mask_t                       rd_req_i,
    input  buf_addr_t     [    NumPorts-1:0] rd_addr_i,
    output port_mask_t                       rd_gnt_o,
    output beat_t         [BeatsPerLine-1:0] rd_data_o,
    // Tracker events
    output dat_event_t    [ NumTrackers-1:0] ev_o,
    output trk_mask_t                        merge_busy_o,
    // Every SnpData beat taken, current or not
    output core_mask_t                       snp_take_o,
    output snp_beat_tag_t [    NumCores-1:0] snp_take_tag_o,
    output logic                             busy_o
);

  typedef struct packed {
    logic     valid;
    trk_idx_t slot;
    logic     base;
    beat_t    data;
  } merge_t;

  // What a held beat needs of its tracker, looked up when the beat enters the
  // held register (or again while it stays there) and kept in a register
  typedef struct packed {
    logic          snp_gen;
    beat_mask_t    snp_open;
    beat_mask_t    wd_want;
    beat_mask_t    wd_merge;
    beat_mask_t    base_merge;
    snp_dat_mode_e snp_mode;
    logic          fwd_copy;
    cache_state_e  fwd_clean;
    cache_state_e  fwd_dirty;
    logic          wd_unique;
    port_mask_t    to_port;
    txn_id_t       txn_id;
  } beat_class_t;

  // Per-tracker conditions as they will be in the next cycle, except for this
  // cycle's agent beats, which each lookup adds for its own tracker
  beat_mask_t  [ NumTrackers-1:0][             NumCores-1:0] snp_open;
  port_mask_t  [ NumTrackers-1:0]                            req_port;
  trk_mask_t                                                 run_next;
  beat_mask_t  [ NumTrackers-1:0]                            slot_now;
  beat_mask_t  [    NumPorts-1:0][             NumPorts-1:0] port_fit;

  // Lookups for the incoming beat and for the held one
  trk_mask_t   [    NumPorts-1:0]                            in_trk;
  beat_class_t [    NumPorts-1:0]                            in_class;
  beat_class_t [    NumPorts-1:0]                            stay_class;
  beat_class_t [    NumPorts-1:0]                            class_q;

  // Agent beats held for one cycle, with their tracker decoded
  port_mask_t                                                held_valid_q;
  adat_msg_t   [    NumPorts-1:0]                            held_q;
  trk_mask_t   [    NumPorts-1:0]                            held_trk_q;

  // Steering of each agent beat
  beat_class_t [    NumPorts-1:0]                            pv;
  port_mask_t                                                snp_ok;
  port_mask_t                                                wd_ok;
  port_mask_t                                                fwd;
  port_mask_t                                                fwd_fit;
  port_mask_t                                                byp_try;
  port_mask_t                                                byp_cand;
  port_mask_t  [    NumPorts-1:0]                            byp_col_win;
  port_mask_t  [    NumPorts-1:0]                            to_port;
  port_mask_t                                                byp_win;
  port_mask_t                                                copy;
  port_mask_t                                                capture;
  port_mask_t                                                base;
  port_mask_t                                                need_wr;
  port_mask_t                                                merge;
  port_mask_t                                                accept;

  // Memory beat
  logic                                                      mem_merge;
  logic        [BeatsPerLine-1:0]                            mem_hold;
  logic                                                      mem_accept;

  // Write ports
  merge_t      [BeatsPerLine-1:0]                            mr_q;
  merge_t      [BeatsPerLine-1:0]                            mr_d;
  trk_mask_t   [BeatsPerLine-1:0]                            mr_slots_q;
  trk_mask_t   [BeatsPerLine-1:0]                            mr_slots_d;
  trk_mask_t   [BeatsPerLine-1:0]                            mw_slots_q;
  merge_t      [BeatsPerLine-1:0]                            mw_q;
  beat_sel_t   [BeatsPerLine-1:0]                            mw_sel_q;
  port_mask_t  [BeatsPerLine-1:0]                            wr_req;
  port_mask_t  [BeatsPerLine-1:0]                            wr_gnt;
  port_mask_t  [BeatsPerLine-1:0]                            wr_copy;
  logic        [BeatsPerLine-1:0]                            wr_any;

  // The arbiters' grant vectors are used, not their indices
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [BeatsPerLine-1:0][     $clog2(NumPorts)-1:0] wr_idx;
  logic        [BeatsPerLine-1:0][$clog2(NumBufReaders)-1:0] rd_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  port_mask_t  [BeatsPerLine-1:0]                            wr_adat;
  logic        [BeatsPerLine-1:0]                            wr_mem_req;
  logic        [BeatsPerLine-1:0]                            wr_mem;
  logic        [BeatsPerLine-1:0]                            favor_adat_q;
  logic        [BeatsPerLine-1:0]                            ram_we;
  trk_idx_t    [BeatsPerLine-1:0]                            ram_waddr;
  beat_t       [BeatsPerLine-1:0]                            ram_wdata;
  logic        [BeatsPerLine-1:0]                            merge_rd;
  trk_idx_t    [BeatsPerLine-1:0]                            merge_slot;

  // Read ports
  logic        [BeatsPerLine-1:0][        NumBufReaders-1:0] rd_req;
  logic        [BeatsPerLine-1:0][        NumBufReaders-1:0] rd_gnt;
  logic        [BeatsPerLine-1:0]                            rd_any;
  logic        [BeatsPerLine-1:0]                            ram_re;
  trk_idx_t    [BeatsPerLine-1:0]                            ram_raddr;
  logic                                                      buf_beat_q;

  // Find, for every tracker, which SnpData beats it still takes from each core,
  // its requester port decoded, and what changes by the next cycle: a start, a
  // retirement, a timeout and memory beats. A beat that would be taken in the
  // timeout cycle is closed out and dropped as late, because the timeout counts
  // it only from the cycle after, and a forward would leave the requester a line
  // that the timeout's repair takes out of the entry.
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      run_next[t] = view_i[t].run && !free_i[t];
      for (int c = 0; c < NumCores; c++) begin
        snp_open[t][c] = (run_next[t] && snp_i[t].accept[c] && !snp_i[t].tmo_fire &&
                          !snp_i[t].tmo_next) ? ~snp_i[t].dat_rcvd : '0;
      end
      for (int q = 0; q < NumPorts; q++) begin
        req_port[t][q] = view_i[t].port == port_idx_t'(q);
      end
      slot_now[t] = '0;
      if (mem_accept && mrd_beat_i.slot == trk_idx_t'(t)) begin
        slot_now[t][mrd_beat_i.beat] = 1'b1;
      end
    end
  end

  // Look up one beat's tracker. The agent beats taken this cycle are added by
  // comparing tracker numbers early and taking the accept decisions last.
  function automatic beat_class_t lookup(trk_mask_t sel, trk_idx_t trk, trk_gen_t gen, int p,
                                         port_mask_t accept_now, port_mask_t base_now,
                                         port_mask_t wd_now);
    beat_class_t   k;
    trk_dat_view_t v;
    beat_mask_t    open;
    port_mask_t    port;
    trk_gen_t      g;
    beat_mask_t    slot;
    logic          fresh;
    k    = '0;
    v    = '0;
    open = '0;
    port = '0;
    g    = '0;
    slot = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (sel[t]) begin
        v    = trk_dat_view_t'(v | view_i[t]);
        open = open | snp_open[t][p%NumCores];
        port = port | req_port[t];
        g    = g | gen_i[t];
        slot = slot | slot_now[t];
      end
    end
    // A tracker that starts now takes no beat of its old flow. Stage D decides
    // the start late, so it is compared by number and applied last.
    fresh = 1'b0;
    for (int s = 0; s < NumSnpStarts; s++) begin
      fresh = fresh | (start_valid_i[s] && start_trk_i[s] == trk);
    end
    if (fresh) begin
      open = '0;
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (held_valid_q[o] && held_q[o].trk == trk) begin
        if (base_now[o] && accept_now[o]) slot[held_q[o].beat] = 1'b1;
        if (wd_now[o] && accept_now[o]) v.base_merge[held_q[o].beat] = 1'b1;
      end
    end
    k.snp_gen    = gen == g;
    k.snp_open   = is_core_port(port_idx_t'(p)) ? open : '0;
    k.wd_want    = v.wd_want;
    k.wd_merge   = v.wd_merge | (v.wd_partial ? slot : '0);
    k.base_merge = v.base_merge;
    k.snp_mode   = v.snp_mode;
    k.fwd_copy   = v.fwd_copy;
    k.fwd_clean  = v.fwd_clean;
    k.fwd_dirty  = v.fwd_dirty;
    k.wd_unique  = v.wd_unique;
    k.to_port    = port;
    k.txn_id     = v.txn_id;
    return k;
  endfunction

  // Find, for every held beat and requester port, whether the port can take it as
  // a forward now: a first beat on a free port, a second beat behind its first
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int q = 0; q < NumPorts; q++) begin
        port_fit[p][q][0] = byp_ok_i[q] && !lock_valid_i[q];
        port_fit[p][q][1] = byp_ok_i[q] && lock_valid_i[q] && (lock_trk_i[q] == held_q[p].trk);
      end
    end
  end

  // Take each agent beat into a register first, so that the link buffers stay off
  // the steering logic, and its tracker's lookup with it. A beat that stays is
  // looked up again, so that its lookup is never older than one cycle.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      in_trk[p] = adat_in_valid_i[p] ? trk_mask_t'(1) << adat_in_i[p].trk : '0;
      in_class[p] = lookup(in_trk[p], adat_in_i[p].trk, adat_in_i[p].gen, p, accept, base, wd_ok);
      stay_class[p] = lookup(held_trk_q[p], held_q[p].trk, held_q[p].gen, p, accept, base, wd_ok);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      held_q       <= '0;
      held_trk_q   <= '0;
      class_q      <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (adat_in_ready_o[p]) begin
          held_valid_q[p] <= adat_in_valid_i[p];
          class_q[p]      <= in_class[p];
          if (adat_in_valid_i[p]) begin
            held_q[p]     <= adat_in_i[p];
            held_trk_q[p] <= in_trk[p];
          end
        end else begin
          class_q[p] <= stay_class[p];
        end
      end
    end
  end

  assign pv = class_q;

  // Classify agent beats
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic b;
      b = held_q[p].beat;

      snp_ok[p] = held_valid_q[p] && (held_q[p].op == AdatSnpData) && pv[p].snp_open[b] &&
          pv[p].snp_gen;
      // A tracker that is not running, or starts now, wants no WriteData, so its
      // want mask alone decides (asserted below)
      wd_ok[p] = held_valid_q[p] && (held_q[p].op == AdatWriteData) && pv[p].to_port[p] &&
          pv[p].wd_want[b];

      fwd[p] = snp_ok[p] && (pv[p].snp_mode == SdForward);
      copy[p] = fwd[p] && pv[p].fwd_copy && held_q[p].dirty;
      capture[p] = snp_ok[p] && (pv[p].snp_mode == SdCapture) && held_q[p].dirty;
      base[p] = snp_ok[p] && (pv[p].snp_mode == SdBase);
      // A forward that also goes to the slot needs its bank's write port this
      // cycle. It goes ahead of a memory beat, so that the memory port's inputs
      // stay off the forward and the CompData output. A second beat needs only
      // the port's lock on its tracker, which the port takes as the first beat
      // leaves (asserted below).
      fwd_fit[p] = 1'b0;
      for (int q = 0; q < NumPorts; q++) begin
        to_port[p][q] = pv[p].to_port[q];
        if (to_port[p][q]) begin
          fwd_fit[p] = port_fit[p][q][b];
        end
      end
      fwd_fit[p] = fwd_fit[p] && !(copy[p] && mw_q[b].valid);

      merge[p] = (base[p] && pv[p].base_merge[b]) ||
          (wd_ok[p] && pv[p].wd_unique && pv[p].wd_merge[b]);
    end
  end

  // Let at most one forward that also writes the slot try each bank, lowest agent port
  // first, so that a forward never waits for the write arbiter
  always_comb begin
    byp_try = '0;
    for (int p = 0; p < NumPorts; p++) begin
      byp_try[p] = fwd[p] && fwd_fit[p];
    end
    byp_cand = byp_try;
    for (int p = 0; p < NumPorts; p++) begin
      for (int o = 0; o < p; o++) begin
        if (copy[p] && byp_try[o] && copy[o] && (held_q[o].beat == held_q[p].beat)) begin
          byp_cand[p] = 1'b0;
        end
      end
    end
  end

  // One forward per requester port and cycle, lowest agent port first
  for (genvar q = 0; q < NumPorts; q++) begin : g_byp_pick
    port_mask_t byp_col;
    /* verilator lint_off UNUSEDSIGNAL */
    port_idx_t  byp_col_idx;
    logic       byp_col_any;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        byp_col[p] = byp_cand[p] && to_port[p][q];
      end
    end

    nhn_prio_enc #(
        .N(NumPorts)
    ) u_pick (
        .req_i   (byp_col),
        .onehot_o(byp_col_win[q]),
        .idx_o   (byp_col_idx),
        .valid_o (byp_col_any)
    );
  end

  always_comb begin
    byp_win = '0;
    for (int q = 0; q < NumPorts; q++) begin
      byp_win = byp_win | byp_col_win[q];
    end
  end

  // Beats that need the slot. A forward that tries the bypass and loses its
  // requester port to a lower agent port waits a cycle instead, so that the write
  // arbiter does not wait for the bypass decision.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      need_wr[p] = copy[p] || capture[p] || base[p] || (fwd[p] && !byp_try[p]) ||
          (wd_ok[p] && (pv[p].wd_unique || held_q[p].valid));
    end
  end

  // Memory beats merge over write data already in a WriteUnique slot
  assign mem_merge = view_i[mrd_beat_i.slot].base_merge[mrd_beat_i.beat];

  // Arbitrate each bank's write port
  for (genvar b = 0; b < BeatsPerLine; b++) begin : g_wr
    logic contended;

    // A forward that also writes the slot takes the bank at once, the rest arbitrate
    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        wr_copy[b][p] = byp_win[p] && copy[p] && (held_q[p].beat == 1'(b));
        wr_req[b][p] = held_valid_q[p] && need_wr[p] && (held_q[p].beat == 1'(b)) &&
            (!mw_q[b].valid || merge[p]) && !byp_try[p];
      end
    end

    // Hold a memory merge while the bank reads a merge of the same slot, because
    // that read would miss the earlier merge's write. A retried read meets this when
    // its beat follows the write data's merge over the failed answer's beat. The
    // slot is compared as a number, because a per-tracker vector let synthesis
    // spread the late forward decision over every tracker's memory event.
    assign mem_hold[b] = mem_merge ? mr_q[b].valid && (mr_q[b].slot == mrd_beat_i.slot) :
        mw_q[b].valid;

    assign wr_mem_req[b] = mrd_beat_valid_i && (mrd_beat_i.beat == 1'(b)) && !mem_hold[b];

    nhn_rr_arb #(
        .N(NumPorts)
    ) u_wr_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (wr_req[b]),
        .advance_i(wr_adat[b] != '0),
        .gnt_o    (wr_gnt[b]),
        .gnt_idx_o(wr_idx[b]),
        .valid_o  (wr_any[b])
    );

    // Memory goes after a forward that writes the bank, and first among the rest
    // unless an agent beat lost to it last time. The forwards are decided from
    // registers, so that memory beats never wait for the agent inputs.
    assign wr_mem[b]  = wr_mem_req[b] && !favor_adat_q[b] && (wr_copy[b] == '0);
    assign contended  = wr_mem[b] && wr_any[b];
    assign wr_adat[b] = (wr_copy[b] != '0) ? wr_copy[b] : (wr_mem[b] ? '0 : wr_gnt[b]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        favor_adat_q[b] <= 1'b0;
      end else begin
        favor_adat_q[b] <= contended;
      end
    end

    // Write directly, or hold a merge, read its slot next cycle and write the
    // merged beat the cycle after. The merge read comes from a register, so the
    // agent inputs stay off the read port.
    assign merge_rd[b]   = mr_q[b].valid;
    assign merge_slot[b] = mr_q[b].slot;

    always_comb begin
      mr_d[b]       = '0;
      mr_slots_d[b] = '0;
      ram_we[b]     = mw_q[b].valid;
      ram_waddr[b]  = mw_q[b].slot;
      ram_wdata[b]  = merge_beat(mw_q[b].data, rd_data_o[b], mw_sel_q[b]);
      if (wr_mem[b]) begin
        if (mem_merge) begin
          mr_d[b] = '{valid: 1'b1, slot: mrd_beat_i.slot, base: 1'b1, data: mrd_beat_i.data};
          mr_slots_d[b] = trk_mask_t'(1) << mrd_beat_i.slot;
        end else begin
          ram_we[b]    = 1'b1;
          ram_waddr[b] = mrd_beat_i.slot;
          ram_wdata[b] = mrd_beat_i.data;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (wr_adat[b][p]) begin
          if (merge[p]) begin
            mr_d[b] = '{valid: 1'b1, slot: held_q[p].trk, base: base[p], data: held_q[p].data};
            mr_slots_d[b] = held_trk_q[p];
          end else begin
            ram_we[b]    = 1'b1;
            ram_waddr[b] = held_q[p].trk;
            ram_wdata[b] = held_q[p].data;
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mr_q[b]       <= '0;
        mr_slots_q[b] <= '0;
        mw_slots_q[b] <= '0;
        mw_q[b]       <= '0;
        mw_sel_q[b]   <= '0;
      end else begin
        mr_q[b]       <= mr_d[b];
        mw_q[b]       <= mr_q[b];
        mr_slots_q[b] <= mr_slots_d[b];
        mw_slots_q[b] <= mr_slots_q[b];
        // Bytes a merge takes from the held beat: the mask for write data, the rest
        // for base data
        mw_sel_q[b]   <= beat_slice(mask_i[mr_q[b].slot], 1'(b)) ^ {BeatBytes{mr_q[b].base}};
      end
    end

    // Arbitrate the read port, a merge first
    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        rd_req[b][p] = rd_req_i[p] && (rd_addr_i[p].beat == 1'(b));
      end
      rd_req[b][BufReaderMem] = buf_rd_valid_i && (buf_rd_i.beat == 1'(b));
    end

    logic [NumBufReaders-1:0] rd_arb_gnt;

    nhn_rr_arb #(
        .N(NumBufReaders)
    ) u_rd_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rd_req[b]),
        .advance_i(!merge_rd[b]),
        .gnt_o    (rd_arb_gnt),
        .gnt_idx_o(rd_idx[b]),
        .valid_o  (rd_any[b])
    );

    assign rd_gnt[b] = merge_rd[b] ? '0 : rd_arb_gnt;

    always_comb begin
      ram_re[b]    = merge_rd[b] || rd_any[b];
      ram_raddr[b] = merge_slot[b];
      if (!merge_rd[b]) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (rd_arb_gnt[p]) ram_raddr[b] = rd_addr_i[p].slot;
        end
        if (rd_arb_gnt[BufReaderMem]) ram_raddr[b] = buf_rd_i.slot;
      end
    end

    nhn_ram_1r1w #(
        .Depth(NumTrackers),
        .Width(BeatW)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_we[b]),
        .wr_addr_i(ram_waddr[b]),
        .wr_data_i(ram_wdata[b]),
        .rd_en_i  (ram_re[b]),
        .rd_addr_i(ram_raddr[b]),
        .rd_data_o(rd_data_o[b])
    );
  end

  // Accept what can be placed this cycle
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      accept[p] = held_valid_q[p] &&
          (byp_try[p] ? byp_win[p] : (!need_wr[p] || wr_adat[held_q[p].beat][p]));
      adat_in_ready_o[p] = !held_valid_q[p] || accept[p];
    end
  end

  assign mrd_beat_ready_o = wr_mem[mrd_beat_i.beat];
  assign mem_accept       = mrd_beat_valid_i && mrd_beat_ready_o;

  // Forward the winning beats to the requester's output, which every winner can take
  always_comb begin
    byp_valid_o    = '0;
    byp_msg_o      = '0;
    byp_trk_mask_o = '0;
    for (int q = 0; q < NumPorts; q++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (byp_win[p] && to_port[p][q]) begin
          byp_valid_o[q]      = 1'b1;
          byp_msg_o[q].txn_id = pv[p].txn_id;
          byp_msg_o[q].trk    = held_q[p].trk;
          byp_msg_o[q].state  = held_q[p].dirty ? pv[p].fwd_dirty : pv[p].fwd_clean;
          byp_msg_o[q].poison = 1'b0;
          byp_msg_o[q].beat   = held_q[p].beat;
          byp_msg_o[q].data   = held_q[p].data;
          byp_trk_mask_o[q]   = held_trk_q[p];
        end
      end
    end
  end

  // Memory port reads
  always_comb begin
    rd_gnt_o = '0;
    for (int p = 0; p < NumPorts; p++) begin
      rd_gnt_o[p] = rd_gnt[rd_addr_i[p].beat][p];
    end
  end

  assign buf_rd_ready_o = rd_gnt[buf_rd_i.beat][BufReaderMem];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_beat_q <= 1'b0;
    end else if (buf_rd_valid_i && buf_rd_ready_o) begin
      buf_beat_q <= buf_rd_i.beat;
    end
  end

  assign buf_rd_data_o = rd_data_o[buf_beat_q];

  // Events by tracker
  always_comb begin
    ev_o         = '0;
    merge_busy_o = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (accept[p] && held_trk_q[p][t]) begin
          if (snp_ok[p]) begin
            ev_o[t].snp_beat[held_q[p].beat] = 1'b1;
            ev_o[t].snp_fwd[held_q[p].beat]  = byp_win[p];
            ev_o[t].snp_slot[held_q[p].beat] = need_wr[p];
            ev_o[t].snp_dirty                = held_q[p].dirty;
            ev_o[t].snp_state                = held_q[p].state;
            ev_o[t].snp_src                  = core_idx_t'(p % NumCores);
          end
          if (wd_ok[p]) begin
            ev_o[t].wd_beat[held_q[p].beat] = 1'b1;
            ev_o[t].wd_valid                = held_q[p].valid;
          end
        end
      end
      if (mem_accept && mrd_beat_i.slot == trk_idx_t'(t)) begin
        ev_o[t].mem_beat[mrd_beat_i.beat] = 1'b1;
      end
      // Only the held merges count. A merge that starts this cycle brings a beat
      // the tracker has not yet counted, so its flow cannot be done, and leaving
      // it out keeps the agent inputs off the retirement path.
      for (int b = 0; b < BeatsPerLine; b++) begin
        merge_busy_o[t] = merge_busy_o[t] || mr_slots_q[b][t] || mw_slots_q[b][t];
      end
    end
  end

  // Report every SnpData beat as it leaves its register, so that the snoop engine
  // knows when nothing of a snoop is still on its way
  for (genvar c = 0; c < NumCores; c++) begin : g_snp_take
    assign snp_take_o[c]          = accept[c] && (held_q[c].op == AdatSnpData);
    assign snp_take_tag_o[c].trk  = held_q[c].trk;
    assign snp_take_tag_o[c].gen  = held_q[c].gen;
    assign snp_take_tag_o[c].beat = held_q[c].beat;
  end

  always_comb begin
    busy_o = held_valid_q != '0;
    for (int b = 0; b < BeatsPerLine; b++) begin
      busy_o = busy_o || mr_q[b].valid || mw_q[b].valid;
    end
  end

  // Slots are written only for running trackers, and read only by one reader per bank
  for (genvar b = 0; b < BeatsPerLine; b++) begin : g_check
    `NHN_ASSERT(write_own_slot, ram_we[b] && !mw_q[b].valid |-> view_i[ram_waddr[b]].run, clk_i,
                rst_ni)
    `NHN_ASSERT_ONEHOT0(one_write_source, {wr_mem[b], wr_adat[b]}, clk_i, rst_ni)
    `NHN_ASSERT_ONEHOT0(one_reader, {merge_rd[b], rd_gnt[b]}, clk_i, rst_ni)
    `NHN_ASSERT(merge_slots_match,
                mr_slots_q[b] == (mr_q[b].valid ? trk_mask_t'(1) << mr_q[b].slot :
                '0) && mw_slots_q[b] == (mw_q[b].valid ? trk_mask_t'(1) << mw_q[b].slot : '0),
                clk_i, rst_ni)
    `NHN_ASSERT(merge_reads_settled_slot,
                mr_q[b].valid && ram_we[b] |-> ram_waddr[b] != mr_q[b].slot, clk_i, rst_ni)
  end

  // SnpData of another generation is neither stored nor forwarded
  for (genvar p = 0; p < NumPorts; p++) begin : g_gen_check
    `NHN_ASSERT(stale_snp_data_dropped,
                held_valid_q[p] && held_q[p].op == AdatSnpData &&
                held_q[p].gen != gen_i[held_q[p].trk] |-> !need_wr[p] && !byp_win[p],
                clk_i, rst_ni)
  end

  `NHN_ASSERT(forward_accepted, (byp_win & ~accept) == '0, clk_i, rst_ni)

  // No SnpData beat is taken in its tracker's timeout cycle, which counts it as missing
  for (genvar t = 0; t < NumTrackers; t++) begin : g_tmo_check
    `NHN_ASSERT(no_snp_beat_at_timeout, ev_o[t].snp_beat != '0 |-> !snp_i[t].tmo_fire, clk_i,
                rst_ni)
  end
  for (genvar b = 0; b < BeatsPerLine; b++) begin : g_copy_check
    `NHN_ASSERT_ONEHOT0(one_copy_per_bank, wr_copy[b], clk_i, rst_ni)
    `NHN_ASSERT(copy_bank_free, wr_copy[b] != '0 |-> !mw_q[b].valid && !wr_mem[b], clk_i, rst_ni)
  end

  // WriteData is wanted only by a tracker that runs on into the next cycle and
  // does not start in this one
  for (genvar t = 0; t < NumTrackers; t++) begin : g_wd_want_check
    `NHN_ASSERT(wd_want_running, view_i[t].wd_want != '0 |-> view_i[t].run && !free_i[t], clk_i,
                rst_ni)
  end
  for (genvar s = 0; s < NumSnpStarts; s++) begin : g_start_check
    `NHN_ASSERT(start_wants_no_wd, start_valid_i[s] |-> view_i[start_trk_i[s]].wd_want == '0, clk_i,
                rst_ni)
  end

  // A port locks a tracker, and takes its second CompData beat from the slot,
  // only once that tracker's first beat has left
  for (genvar q = 0; q < NumPorts; q++) begin : g_lock_check
    `NHN_ASSERT(lock_after_first_beat, lock_valid_i[q] |-> view_i[lock_trk_i[q]].cd_first_out,
                clk_i, rst_ni)
    for (genvar t = 0; t < NumTrackers; t++) begin : g_issue
      `NHN_ASSERT(second_beat_after_first,
                  cd_issue_mask_i[q][t] && cd_issue_beat_i[q] |-> view_i[t].cd_first_out, clk_i,
                  rst_ni)
    end
  end

  `NHN_ASSERT(buf_read_busy_slot, buf_rd_valid_i |-> view_i[buf_rd_i.slot].run, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mrd_beat_hold, mrd_beat_valid_i, mrd_beat_ready_o, mrd_beat_i, clk_i,
                        rst_ni)
  `NHN_ASSERT_HANDSHAKE(buf_rd_hold, buf_rd_valid_i, buf_rd_ready_o, buf_rd_i, clk_i, rst_ni)

endmodule
