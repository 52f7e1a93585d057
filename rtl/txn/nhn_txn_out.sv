// CompData output of one port

`include "nhn_assert.svh"

module nhn_txn_out
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
#(
    parameter port_idx_t PortIdx = '0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // CompData owed by the trackers
    input  cd_view_t  [ NumTrackers-1:0] cd_i,
    // Forwarded beats from the data buffer
    input  logic                         byp_valid_i,
    input  hdat_msg_t                    byp_msg_i,
    input  trk_mask_t                    byp_trk_mask_i,
    output logic                         byp_ok_o,
    output logic                         lock_valid_o,
    output trk_idx_t                     lock_trk_o,
    // Buffer reads
    output logic                         rd_req_o,
    output buf_addr_t                    rd_addr_o,
    input  logic                         rd_gnt_i,
    input  beat_t     [BeatsPerLine-1:0] rd_data_i,
    // Beats taken from the slots
    output trk_mask_t                    issue_mask_o,
    output logic                         issue_beat_o,
    // Port
    output logic                         hdat_out_valid_o,
    output hdat_msg_t                    hdat_out_o,
    input  logic                         hdat_out_ready_i,
    output logic                         idle_o
);

  // Beat at the port, beat waiting for the output register, and beat being read
  logic                                                          out_valid_q;
  hdat_msg_t                                                     out_q;
  logic                                                          out_free;
  logic                                                          beat_valid;
  hdat_msg_t                                                     beat_msg;
  logic                                                          stage_valid_q;
  hdat_msg_t                                                     stage_q;
  logic                                                          read_valid_q;
  hdat_msg_t                                                     read_q;
  logic                                                          read_zero_q;
  hdat_msg_t                                                     read_msg;

  // Line being sent, and the next line picked a cycle ahead
  logic                                                          lock_valid_q;
  trk_idx_t                                                      lock_trk_q;
  trk_mask_t                                                     lock_mask_q;
  logic                                                          next_valid_q;
  trk_idx_t                                                      next_trk_q;
  trk_mask_t                                                     next_mask_q;

  // Beat to send from the slot: the second beat of the line being sent, else the
  // first beat of the next line
  trk_mask_t                                                     due_first;
  trk_mask_t                                                     due_second;
  trk_idx_t                                                      sel_trk;
  trk_mask_t                                                     sel_mask;
  trk_mask_t                                                     zero;
  txn_id_t                                                       sel_txn_id;
  cache_state_e                                                  sel_state;
  logic                                                          sel_zero;
  logic                                                          want;
  logic                                                          slot_first;
  logic                                                          accepted;
  logic                                                          forward_held;
  logic                                                          can_issue;
  logic                                                          issue;
  logic                                                          try_issue;

  // Pick of the next line
  trk_mask_t                                                     eligible;
  trk_mask_t                                                     due_first_q;
  logic                                                          taken_valid_q;
  trk_mask_t                                                     taken_q;
  trk_mask_t                                                     gnt;
  // The arbiter's grant and index name the pick, so its split grants stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [NumTrackers/TrkGroupSize-1:0]                   group_gnt;
  logic         [NumTrackers/TrkGroupSize-1:0][TrkGroupSize-1:0] inner_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_idx_t                                                      gnt_idx;
  logic                                                          any;
  logic                                                          next_taken;
  logic                                                          next_load;

  // Load the staged beat, the beat read last cycle, or a forwarded beat into the
  // output register, which the port sees alone. The register takes a beat when
  // it is empty or its own beat leaves.
  always_comb begin
    read_msg      = read_q;
    read_msg.data = read_zero_q ? '0 : rd_data_i[read_q.beat];
  end

  assign beat_valid = stage_valid_q || read_valid_q || byp_valid_i;
  assign beat_msg = stage_valid_q ? stage_q : (read_valid_q ? read_msg : byp_msg_i);
  assign out_free = !out_valid_q || hdat_out_ready_i;
  assign hdat_out_valid_o = out_valid_q;
  assign hdat_out_o = out_q;

  // A staged or read beat goes ahead of any forward, so whether it moves on
  // needs only the output register, not the forwarding logic
  assign accepted = (stage_valid_q || read_valid_q) && out_free;
  assign forward_held = byp_valid_i && !out_free;

  // Look up the beat due by registered one-hot picks, one bit per tracker
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      due_first[t]  = cd_i[t].req && (cd_i[t].port == PortIdx) && !cd_i[t].beat;
      due_second[t] = cd_i[t].req && (cd_i[t].port == PortIdx) && cd_i[t].beat;
      zero[t]       = cd_i[t].zero;
    end
  end

  assign want = lock_valid_q ? ((due_second & lock_mask_q) != '0) :
      (next_valid_q && ((due_first & next_mask_q) != '0));
  assign sel_zero = ((lock_valid_q ? lock_mask_q : next_mask_q) & zero) != '0;
  assign sel_trk = lock_valid_q ? lock_trk_q : next_trk_q;
  assign sel_mask = lock_valid_q ? lock_mask_q : next_mask_q;
  assign sel_txn_id = cd_i[sel_trk].txn_id;
  assign sel_state = cd_i[sel_trk].state;

  // A first beat from the slot goes ahead of forwards, so that the output decides
  // without the agent inputs. A picked line stays due until its first beat
  // leaves, so the registered pick says it. The second beat of a line is either
  // in the slot or forwarded, never both.
  assign slot_first = !lock_valid_q && next_valid_q;
  // Offer the output to a forward whether or not the output register is free,
  // and stage a forward that it cannot take, so that the forwarding logic does
  // not wait for the port's ready
  assign byp_ok_o = !stage_valid_q && !read_valid_q && !slot_first;

  // Read the beat when the output is free next cycle
  assign can_issue = !(stage_valid_q || read_valid_q) || accepted;
  assign try_issue = can_issue && want;
  assign rd_req_o = try_issue && !sel_zero;
  assign rd_addr_o = '{slot: sel_trk, beat: lock_valid_q};
  assign issue = try_issue && (sel_zero || rd_gnt_i);
  assign issue_mask_o = issue ? sel_mask : '0;
  assign issue_beat_o = lock_valid_q;

  // Pick the next line among trackers whose first beat was ready last cycle, while
  // no line is picked. A line takes two cycles, so a pick made in the cycle after
  // the first beat of the last one leaves still follows its second beat without a
  // gap. A first beat stays ready until it leaves, and the line whose first beat
  // left last cycle is the only stale one, so it is masked.
  assign eligible = due_first_q & ~(taken_valid_q ? taken_q : '0);
  assign next_taken = issue && !lock_valid_q;
  assign next_load = any && !next_valid_q;

  nhn_txn_arb #(
      .N        (NumTrackers),
      .GroupSize(TrkGroupSize)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (next_load),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .valid_o    (any),
      .group_gnt_o(group_gnt),
      .inner_gnt_o(inner_gnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_q         <= '0;
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
      read_valid_q  <= 1'b0;
      read_q        <= '0;
      read_zero_q   <= 1'b0;
      lock_valid_q  <= 1'b0;
      lock_trk_q    <= '0;
      lock_mask_q   <= '0;
      next_valid_q  <= 1'b0;
      next_trk_q    <= '0;
      next_mask_q   <= '0;
      due_first_q   <= '0;
      taken_valid_q <= 1'b0;
      taken_q       <= '0;
    end else begin
      // The read grant comes late, behind the buffer's arbitration with the memory
      // port, so it drives only the valid bits of the registers below. Their wide
      // fields load without it.
      due_first_q   <= due_first;
      taken_valid_q <= next_taken;
      taken_q       <= next_mask_q;

      // Move the next beat to the port
      if (out_free) begin
        out_valid_q <= beat_valid;
        if (beat_valid) begin
          out_q <= beat_msg;
        end
      end

      // Keep a read or forwarded beat the output register did not take
      if (read_valid_q && !accepted) begin
        stage_valid_q <= 1'b1;
        stage_q       <= read_msg;
      end else if (forward_held) begin
        stage_valid_q <= 1'b1;
        stage_q       <= byp_msg_i;
      end else if (stage_valid_q && accepted) begin
        stage_valid_q <= 1'b0;
      end

      read_valid_q <= issue;
      if (try_issue) begin
        read_q.txn_id <= sel_txn_id;
        read_q.trk    <= sel_trk;
        read_q.state  <= sel_state;
        read_q.poison <= sel_zero;
        read_q.beat   <= lock_valid_q;
        read_q.data   <= '0;
        read_zero_q   <= sel_zero;
      end

      // Hold the port for the second beat of a line. While no line is held, the
      // lock follows the forward or the next line, whichever can take it.
      if (issue) begin
        lock_valid_q <= !lock_valid_q;
      end else if (byp_valid_i) begin
        lock_valid_q <= !byp_msg_i.beat;
      end
      if (!lock_valid_q) begin
        lock_trk_q  <= byp_valid_i ? byp_msg_i.trk : next_trk_q;
        lock_mask_q <= byp_valid_i ? byp_trk_mask_i : next_mask_q;
      end

      // Hold the next line until its first beat leaves
      if (next_load) begin
        next_valid_q <= 1'b1;
        next_trk_q   <= gnt_idx;
        next_mask_q  <= gnt;
      end else if (next_taken) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  assign lock_valid_o = lock_valid_q;
  assign lock_trk_o = lock_trk_q;
  assign idle_o = !out_valid_q && !stage_valid_q && !read_valid_q && !lock_valid_q && !next_valid_q;

  `NHN_ASSERT(forward_into_free_output, byp_valid_i |-> byp_ok_o, clk_i, rst_ni)
  `NHN_ASSERT(forward_mask_matches,
              byp_valid_i |-> byp_trk_mask_i == trk_mask_t'(1) << byp_msg_i.trk, clk_i, rst_ni)
  `NHN_ASSERT(forward_blocks_reads, byp_valid_i |-> !issue, clk_i, rst_ni)
  `NHN_ASSERT(forward_to_locked_line,
              byp_valid_i && lock_valid_q |-> byp_msg_i.beat && byp_msg_i.trk == lock_trk_q, clk_i,
              rst_ni)
  `NHN_ASSERT(
      masks_match_indices,
      (!lock_valid_q || lock_mask_q == trk_mask_t'(1) << lock_trk_q) && (!next_valid_q || next_mask_q == trk_mask_t'(1) << next_trk_q),
      clk_i, rst_ni)
  `NHN_ASSERT(next_stays_due, next_valid_q && !lock_valid_q |-> want, clk_i, rst_ni)
  `NHN_ASSERT(stage_or_read, !(stage_valid_q && read_valid_q), clk_i, rst_ni)
  `NHN_ASSERT(
      second_beat_of_locked_line,
      beat_valid && lock_valid_q && !read_valid_q && !stage_valid_q |-> beat_msg.trk == lock_trk_q && beat_msg.beat,
      clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(hdat_out_stable, hdat_out_valid_o, hdat_out_ready_i, hdat_out_o, clk_i,
                        rst_ni)

endmodule
