// Page re-encryption sequencer

`include "nhn_assert.svh"

module nhn_reenc_seq
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Serializer side
    input  logic                           start_i,
    input  logic                           leaf_valid_i,
    input  logic                           kid_valid_i,
    input  line_data_t                     line_i,
    input  major_t                         major_i,
    input  major_t                         major_next_i,
    input  logic                           go_i,
    input  page_addr_t                     go_page_i,
    input  logic        [LinesPerPage-1:0] go_skip_i,
    input  epoch_t                         go_epoch_i,
    input  port_idx_t                      go_port_i,
    output logic                           finish_o,
    input  logic                           end_i,
    // Tracker supply
    input  logic                           seq_avail_i,
    input  trk_idx_t                       seq_idx_i,
    output logic                           seq_take_o,
    output trk_mask_t                      seq_release_o,
    output logic                           seq_active_o,
    // Data path
    input  logic                           lock_page_busy_i,
    output logic                           reenc_req_valid_o,
    output reenc_req_t                     reenc_req_o,
    input  logic                           reenc_req_ready_i,
    input  logic                           reenc_done_valid_i,
    input  reenc_done_t                    reenc_done_i,
    // Poison marks and MAC mismatch checks through the pipeline
    output logic                           mark_valid_o,
    output line_mark_t                     mark_o,
    input  logic                           mark_ready_i,
    input  logic                           mark_done_i,
    // Event counter
    output logic                           reenc_event_o
);

  localparam int unsigned CountW = $clog2(NumTrackers + 1);

  // Hold only the trackers that take the page's lines through in three
  // rounds of line operations, which fit the re-encryption time. A tracker
  // held beyond that shortens no round and is missing for reads of other
  // pages. A full page of 63 lines takes 21.
  localparam int unsigned Rounds = 3;
  localparam int unsigned TrackerLimit = (LinesPerPage - 1 + Rounds - 1) / Rounds;
  localparam int unsigned RoundCountW = CountW + 2;

  typedef logic [LinesPerPage-1:0] line_mask_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [RoundCountW-1:0] round_count_t;

  typedef enum logic [1:0] {
    SeqIdle = 2'd0,
    SeqLoad = 2'd1,
    SeqRun  = 2'd2,
    SeqDone = 2'd3
  } seq_state_e;

  seq_state_e                    state_q;

  // Page contents, taken from the leaf and key ID line reads
  page_addr_t                    page_q;
  epoch_t                        epoch_q;
  port_idx_t                     port_q;
  minor_t     [LinesPerPage-1:0] minor_q;
  keyid_t     [LinesPerPage-1:0] keyid_q;
  line_mask_t                    nonzero;

  // Lines still to send, and the page drain
  line_mask_t                    pending_q;
  count_t                        pending_count_q;
  count_t                        total_q;
  count_t                        go_count;
  logic                          drained_q;

  // Trackers held, and those with a line operation in flight
  trk_mask_t                     own_q;
  trk_mask_t                     busy_q;
  count_t                        own_count_q;
  count_t                        busy_count_q;
  count_t                        idle_count;
  page_line_t                    slot_line_q     [NumTrackers];
  trk_mask_t                     idle_mask;

  // Next line and tracker
  logic                          line_any;
  line_mask_t                    line_onehot;
  page_line_t                    line_pick;
  logic                          trk_any;
  trk_mask_t                     trk_onehot;
  trk_idx_t                      trk_pick;
  logic                          out_valid_q;
  reenc_req_t                    out_q;
  logic                          send;
  logic                          below_rounds;
  logic                          want;
  logic                          want_q;
  logic                          take;
  logic                          done;
  logic                          release_done;
  trk_mask_t                     done_mask;

  // Checks for lines whose MAC did not match, and marks for lines that
  // failed twice on AXI
  line_mask_t                    check_pending_q;
  line_mask_t                    mark_pending_q;
  logic                          mark_valid_q;
  logic                          mark_check_q;
  page_line_t                    mark_idx_q;
  keyid_t                        mark_keyid_q;
  logic                          check_any;
  line_mask_t                    check_onehot;
  page_line_t                    check_pick;
  logic                          mark_any;
  line_mask_t                    mark_onehot;
  page_line_t                    mark_pick;
  logic                          out_check;
  page_line_t                    out_pick;
  count_t                        marks_out_q;
  logic                          mark_load;
  line_mask_t                    done_line;
  line_mask_t                    check_set;
  line_mask_t                    mark_set;
  logic                          mark_accept;
  logic                          finish;

  // A mismatch says why the line failed, so the fail flag itself is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          done_fail;
  /* verilator lint_on UNUSEDSIGNAL */
  assign done_fail = reenc_done_i.fail;

  // Find the written lines and count those to send
  always_comb begin
    for (int i = 0; i < LinesPerPage; i++) begin
      nonzero[i] = minor_q[i] != '0;
    end
  end

  always_comb begin
    go_count = '0;
    for (int i = 0; i < LinesPerPage; i++) begin
      go_count = go_count + count_t'(nonzero[i] && !go_skip_i[i]);
    end
  end

  // Pick the lowest pending line and the lowest idle tracker
  assign idle_mask = own_q & ~busy_q;

  nhn_prio_enc #(
      .N(LinesPerPage)
  ) u_line_pick (
      .req_i   (pending_q),
      .onehot_o(line_onehot),
      .idx_o   (line_pick),
      .valid_o (line_any)
  );

  nhn_prio_enc #(
      .N(NumTrackers)
  ) u_trk_pick (
      .req_i   (idle_mask),
      .onehot_o(trk_onehot),
      .idx_o   (trk_pick),
      .valid_o (trk_any)
  );

  assign send = state_q == SeqRun && drained_q && line_any && trk_any &&
      (!out_valid_q || reenc_req_ready_i);

  // Ask for a tracker only while the page is drained and more lines wait
  // than idle trackers are held. The supply keeps trackers back from the
  // ports while the sequencer asks, so it must not ask for any it cannot use.
  assign idle_count = own_count_q - busy_count_q;
  assign below_rounds = round_count_t'(own_count_q) * round_count_t'(Rounds) <
      round_count_t'(total_q);
  assign want = state_q == SeqRun && drained_q && below_rounds && pending_count_q > idle_count;
  assign take = seq_avail_i && want && want_q;
  assign seq_take_o = take;

  // Give a finished tracker back when the idle ones cover the lines left
  assign done = reenc_done_valid_i;
  assign done_mask = done ? trk_mask_t'(1) << reenc_done_i.slot : '0;
  assign release_done = done && idle_count >= pending_count_q;

  always_comb begin
    seq_release_o = '0;
    if (release_done) seq_release_o = done_mask;
    if (finish) seq_release_o = own_q;
  end

  // Sequence state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SeqIdle;
      pending_q       <= '0;
      pending_count_q <= '0;
      total_q         <= '0;
      drained_q       <= 1'b0;
      own_q           <= '0;
      busy_q          <= '0;
      own_count_q     <= '0;
      busy_count_q    <= '0;
      out_valid_q     <= 1'b0;
      check_pending_q <= '0;
      mark_pending_q  <= '0;
      mark_valid_q    <= 1'b0;
      mark_check_q    <= 1'b0;
      mark_idx_q      <= '0;
      mark_keyid_q    <= '0;
      marks_out_q     <= '0;
    end else begin
      case (state_q)
        SeqIdle: if (start_i) state_q <= SeqLoad;
        SeqLoad: if (go_i) state_q <= SeqRun;
        SeqRun:  if (finish) state_q <= SeqDone;
        default: if (end_i) state_q <= SeqIdle;
      endcase

      if (go_i) begin
        pending_q       <= nonzero & ~go_skip_i;
        pending_count_q <= go_count;
        total_q         <= go_count;
        drained_q       <= 1'b0;
      end else if (send) begin
        pending_q       <= pending_q & ~line_onehot;
        pending_count_q <= pending_count_q - count_t'(1);
      end
      if (state_q == SeqRun && !lock_page_busy_i) drained_q <= 1'b1;

      own_q <= (own_q | (take ? trk_mask_t'(1) << seq_idx_i : '0)) & ~seq_release_o;
      busy_q <= (busy_q | (send ? trk_onehot : '0)) & ~done_mask;
      own_count_q <= finish ? '0 : own_count_q + count_t'(take) - count_t'(release_done);
      busy_count_q <= busy_count_q + count_t'(send) - count_t'(done);

      if (send) begin
        out_valid_q <= 1'b1;
      end else if (reenc_req_ready_i) begin
        out_valid_q <= 1'b0;
      end

      check_pending_q <= (check_pending_q | check_set) &
          ~(mark_load && out_check ? check_onehot : '0);
      mark_pending_q <= (mark_pending_q | mark_set) & ~(mark_load && !out_check ? mark_onehot : '0);
      if (mark_load) begin
        mark_valid_q <= 1'b1;
        mark_check_q <= out_check;
        mark_idx_q   <= out_pick;
        mark_keyid_q <= out_check ? keyid_q[out_pick] : '0;
      end else if (mark_accept) begin
        mark_valid_q <= 1'b0;
      end
      marks_out_q <= marks_out_q + count_t'(mark_accept) - count_t'(mark_done_i);
    end
  end

  // Page contents and the next request
  always_ff @(posedge clk_i) begin
    if (leaf_valid_i) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        minor_q[i] <= leaf_minor(line_i, page_line_t'(i));
      end
    end
    if (kid_valid_i) begin
      for (int i = 0; i < LinesPerPage; i++) begin
        keyid_q[i] <= kid_keyid(line_i, page_line_t'(i));
      end
    end
    if (go_i) begin
      page_q  <= go_page_i;
      epoch_q <= go_epoch_i;
      port_q  <= go_port_i;
    end
    if (send) begin
      slot_line_q[trk_pick] <= line_pick;
      out_q <= '{
          slot: trk_pick,
          line: {page_q, line_pick},
          keyid: keyid_q[line_pick],
          port: port_q,
          old_ctr: data_ctr(epoch_q, major_i, minor_q[line_pick]),
          new_ctr: data_ctr(epoch_q, major_next_i, minor_t'(1))
      };
    end
  end

  assign reenc_req_valid_o = out_valid_q;
  assign reenc_req_o = out_q;

  // Send checks ahead of marks, one at a time and lowest line first. A line
  // whose write also failed gets its check first, so that the check does
  // not find the line's own new mark. Only a check carries a key ID and port.
  nhn_prio_enc #(
      .N(LinesPerPage)
  ) u_check_pick (
      .req_i   (check_pending_q),
      .onehot_o(check_onehot),
      .idx_o   (check_pick),
      .valid_o (check_any)
  );

  nhn_prio_enc #(
      .N(LinesPerPage)
  ) u_mark_pick (
      .req_i   (mark_pending_q),
      .onehot_o(mark_onehot),
      .idx_o   (mark_pick),
      .valid_o (mark_any)
  );

  assign done_line = done ? line_mask_t'(1) << slot_line_q[reenc_done_i.slot] : '0;
  assign check_set = reenc_done_i.mismatch ? done_line : '0;
  assign mark_set = reenc_done_i.err ? done_line : '0;
  assign out_check = check_any;
  assign out_pick = check_any ? check_pick : mark_pick;
  assign mark_accept = mark_valid_q && mark_ready_i;
  assign mark_load = (check_any || mark_any) && (!mark_valid_q || mark_ready_i);
  assign mark_valid_o = mark_valid_q;
  assign mark_o = '{
          addr: {page_q, mark_idx_q},
          check: mark_check_q,
          keyid: mark_keyid_q,
          port: mark_check_q ? port_q : '0
      };

  // End once every line is done and every check and mark has been written
  assign finish = state_q == SeqRun && drained_q && pending_q == '0 && busy_q == '0 &&
      !out_valid_q && check_pending_q == '0 && mark_pending_q == '0 && !mark_valid_q &&
      marks_out_q == '0;
  assign finish_o = finish;

  // Tell the supply a cycle later, to keep the count compare off its paths,
  // and take only while both cycles ask
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= 1'b0;
    end else begin
      want_q <= want;
    end
  end

  assign seq_active_o = want_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_event_o <= 1'b0;
    end else begin
      reenc_event_o <= start_i && state_q == SeqIdle;
    end
  end

  // Handshakes
  `NHN_ASSERT(major_raised, send |-> major_next_i == major_i + major_t'(1), clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(reenc_req_hold, reenc_req_valid_o, reenc_req_ready_i, reenc_req_o, clk_i,
                        rst_ni)
  `NHN_ASSERT_HANDSHAKE(mark_hold, mark_valid_o, mark_ready_i, mark_o, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(outputs_known, {seq_take_o, seq_release_o, seq_active_o, reenc_req_valid_o,
                                    mark_valid_o, finish_o, reenc_event_o}, clk_i, rst_ni)

  // Trackers
  `NHN_ASSERT_INIT(limit_within_share, TrackerLimit <= SequencerReserve)
  `NHN_ASSERT(held_at_most_limit, own_count_q <= count_t'(TrackerLimit), clk_i, rst_ni)
  `NHN_ASSERT(
      held_within_rounds,
      round_count_t'(own_count_q) * round_count_t'(Rounds) < round_count_t'(total_q) + round_count_t'(Rounds),
      clk_i, rst_ni)
  `NHN_ASSERT(busy_are_held, (busy_q & ~own_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(take_while_asking, take |-> seq_active_o, clk_i, rst_ni)
  `NHN_ASSERT(take_new_tracker, take |-> !own_q[seq_idx_i], clk_i, rst_ni)
  `NHN_ASSERT(done_for_busy_slot, done |-> busy_q[reenc_done_i.slot], clk_i, rst_ni)
  `NHN_ASSERT(counts_match, own_count_q == count_t'($countones(own_q)
              ) && busy_count_q == count_t'($countones(busy_q)), clk_i, rst_ni)
  `NHN_ASSERT(idle_without_trackers, state_q == SeqIdle |-> own_q == '0 && !out_valid_q, clk_i,
              rst_ni)

  // Sequence
  `NHN_ASSERT(start_when_idle, start_i |-> state_q == SeqIdle, clk_i, rst_ni)
  `NHN_ASSERT(load_in_order, (leaf_valid_i || kid_valid_i || go_i) |-> state_q == SeqLoad, clk_i,
              rst_ni)
  `NHN_ASSERT(mark_done_expected, mark_done_i |-> marks_out_q != '0, clk_i, rst_ni)
  `NHN_ASSERT(no_done_when_idle, done |-> state_q == SeqRun, clk_i, rst_ni)
  `NHN_ASSERT(mismatch_fails_line, done && reenc_done_i.mismatch |-> reenc_done_i.fail, clk_i,
              rst_ni)
  `NHN_ASSERT(check_ahead_of_mark, mark_valid_o && !mark_o.check |-> !check_pending_q[mark_idx_q],
              clk_i, rst_ni)

endmodule
