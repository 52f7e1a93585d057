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
    input  logic                         byp_cand_i,
    input  logic                         byp_valid_i,
    input  hdat_msg_t                    byp_msg_i,
    output logic                         byp_ok_o,
    output logic                         lock_valid_o,
    output trk_idx_t                     lock_trk_o,
    // Buffer reads
    output logic                         rd_req_o,
    output buf_addr_t                    rd_addr_o,
    input  logic                         rd_gnt_i,
    input  beat_t     [BeatsPerLine-1:0] rd_data_i,
    // Beats taken from the slots
    output logic                         issue_o,
    output trk_idx_t                     issue_trk_o,
    output logic                         issue_beat_o,
    // Port
    output logic                         hdat_out_valid_o,
    output hdat_msg_t                    hdat_out_o,
    input  logic                         hdat_out_ready_i,
    output logic                         idle_o
);

  // Beat waiting for the port, and beat being read
  logic      stage_valid_q;
  hdat_msg_t stage_q;
  logic      read_valid_q;
  hdat_msg_t read_q;
  logic      read_zero_q;
  hdat_msg_t read_msg;

  // Line being sent
  logic      lock_valid_q;
  trk_idx_t  lock_trk_q;

  // Pick of the next beat
  trk_mask_t eligible;
  trk_mask_t gnt;
  trk_idx_t  gnt_idx;
  logic      any;
  cd_view_t  pick;
  logic      accepted;
  logic      can_issue;

  // Present the staged beat, the beat read last cycle, or a forwarded beat
  always_comb begin
    read_msg      = read_q;
    read_msg.data = read_zero_q ? '0 : rd_data_i[read_q.beat];
  end

  assign hdat_out_valid_o = stage_valid_q || read_valid_q || byp_valid_i;
  assign hdat_out_o       = stage_valid_q ? stage_q : (read_valid_q ? read_msg : byp_msg_i);
  assign accepted         = hdat_out_valid_o && hdat_out_ready_i;
  assign byp_ok_o         = !stage_valid_q && !read_valid_q && hdat_out_ready_i;

  // Read the next beat when the output is free next cycle
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      eligible[t] = cd_i[t].req && (cd_i[t].port == PortIdx) &&
          (lock_valid_q ? (lock_trk_q == trk_idx_t'(t)) : !cd_i[t].beat);
    end
  end

  assign can_issue = (stage_valid_q || read_valid_q ? accepted : 1'b1) && !byp_cand_i;

  nhn_rr_arb #(
      .N(NumTrackers)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(issue_o),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (any)
  );

  always_comb begin
    pick = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      pick = pick | (gnt[t] ? cd_i[t] : '0);
    end
  end

  assign rd_req_o     = can_issue && any && !pick.zero;
  assign rd_addr_o    = '{slot: gnt_idx, beat: pick.beat};
  assign issue_o      = can_issue && any && (pick.zero || rd_gnt_i);
  assign issue_trk_o  = gnt_idx;
  assign issue_beat_o = pick.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
      read_valid_q  <= 1'b0;
      read_q        <= '0;
      read_zero_q   <= 1'b0;
      lock_valid_q  <= 1'b0;
      lock_trk_q    <= '0;
    end else begin
      // Keep a read beat the port did not take
      if (read_valid_q && !accepted) begin
        stage_valid_q <= 1'b1;
        stage_q       <= read_msg;
      end else if (stage_valid_q && accepted) begin
        stage_valid_q <= 1'b0;
      end

      read_valid_q <= issue_o;
      if (issue_o) begin
        read_q.txn_id <= pick.txn_id;
        read_q.trk    <= gnt_idx;
        read_q.state  <= pick.state;
        read_q.poison <= pick.zero;
        read_q.beat   <= pick.beat;
        read_q.data   <= '0;
        read_zero_q   <= pick.zero;
      end

      // Hold the port for the second beat of a line
      if (issue_o) begin
        lock_valid_q <= !pick.beat;
        lock_trk_q   <= gnt_idx;
      end else if (byp_valid_i) begin
        lock_valid_q <= !byp_msg_i.beat;
        lock_trk_q   <= byp_msg_i.trk;
      end
    end
  end

  assign lock_valid_o = lock_valid_q;
  assign lock_trk_o   = lock_trk_q;
  assign idle_o       = !stage_valid_q && !read_valid_q && !lock_valid_q;

  `NHN_ASSERT(forward_into_free_output, byp_valid_i |-> byp_ok_o, clk_i, rst_ni)
  `NHN_ASSERT(forward_blocks_reads, byp_valid_i |-> !issue_o, clk_i, rst_ni)
  `NHN_ASSERT(stage_or_read, !(stage_valid_q && read_valid_q), clk_i, rst_ni)
  `NHN_ASSERT(
      second_beat_of_locked_line,
      hdat_out_valid_o && lock_valid_q && !read_valid_q && !stage_valid_q |-> hdat_out_o.trk == lock_trk_q && hdat_out_o.beat,
      clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(hdat_out_stable, hdat_out_valid_o, hdat_out_ready_i, hdat_out_o, clk_i,
                        rst_ni)

endmodule
