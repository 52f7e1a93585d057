// Tracker supply proof harness

module nhn_trk_supply_formal
  import nhn_pkg::*;
#(
    // The sequencer takes and gives back trackers, unless a proof leaves it out
    parameter bit SequencerTakes = 1'b1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input trk_mask_t  trk_release_i,
    input trk_mask_t  seq_release_env_i,
    input logic       seq_take_env_i,
    input logic       a_take_i,
    input logic       a_take_granted_i,
    input port_idx_t  a_take_port_i,
    input logic       d_take_rsv_i,
    input port_mask_t retry_i,
    input port_mask_t wb_wait_i,
    input logic       seq_active_i,
    input logic       flush_mode_i,
    input logic       watch_i,
    input port_idx_t  watch_port_i
);

  localparam int unsigned FifoDepth = NumPorts * 16;
  localparam int unsigned MaxRetried = 16;
  localparam int unsigned ModelDepth = NumPorts * MaxRetried + 1;
  localparam int unsigned ModelW = $clog2(FifoDepth + 2);
  localparam int unsigned CountW = TrkIdxW + 1;
  localparam int unsigned Leaves = NumTrackers;

  typedef logic [ModelW-1:0] model_idx_t;
  typedef logic [CountW-1:0] count_t;

  logic                   a_new_avail_o;
  trk_idx_t               a_trk_idx_o;
  logic                   d_rsv_avail_o;
  trk_idx_t               d_rsv_idx_o;
  port_mask_t             new_ok_o;
  port_mask_t             grant_ok_o;
  port_mask_t             credit_grant_o;
  logic       [TrkIdxW:0] free_count_o;
  logic                   seq_avail_o;
  trk_idx_t               seq_idx_o;

  trk_mask_t              seq_release_i;
  logic                   seq_take_i;

  assign seq_release_i = SequencerTakes ? seq_release_env_i : '0;
  assign seq_take_i    = SequencerTakes && seq_take_env_i;

  nhn_trk_supply u_dut (.*);

  nhn_trk_supply_props u_props (.*);

  // The lemmas below restate facts about the supply's internal state in a
  // form that k-induction can carry from one cycle to the next. The free
  // count is a tree of small counters, because a flat sum over 64 trackers
  // is beyond the solvers.

  // Free count as a tree of counters over the free mask, node n covering
  // leaves 2n and 2n + 1, leaf Leaves + t standing for tracker t
  count_t [2*Leaves-1:1] node_val;
  count_t [2*Leaves-1:1] node_add;
  count_t [2*Leaves-1:1] node_sub;
  count_t [  Leaves-1:1] node_q;

  always_comb begin
    for (int t = 0; t < Leaves; t++) begin
      node_val[Leaves+t] = count_t'(u_dut.free_q[t]);
      node_add[Leaves+t] = count_t'(trk_release_i[t] | u_dut.seq_release_q[t]);
      node_sub[Leaves+t] = count_t'(u_dut.take_mask[t]);
    end
    for (int n = Leaves - 1; n >= 1; n--) begin
      node_val[n] = node_q[n];
      node_add[n] = node_add[2*n] + node_add[2*n+1];
      node_sub[n] = node_sub[2*n] + node_sub[2*n+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 1; n < Leaves; n++) node_q[n] <= count_t'(Leaves >> $clog2(n + 1) - 1);
    end else begin
      for (int n = 1; n < Leaves; n++) node_q[n] <= node_q[n] + node_add[n] - node_sub[n];
    end
  end

  lemma_free_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.free_q == ~u_props.busy_q);
  lemma_seq_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.seq_held_q == u_props.seq_held_q && (u_props.seq_busy_q & ~u_props.busy_q) == '0 &&
      u_dut.seq_release_q == u_props.seq_release_q &&
      (u_props.seq_release_q & ~u_props.busy_q) == '0 &&
      (u_props.seq_release_q & u_props.seq_busy_q) == '0);
  lemma_free_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.free_count == node_q[1]);
  for (genvar n = 1; n < Leaves; n++) begin : g_node
    lemma_free_node :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        node_q[n] == node_val[2*n] + node_val[2*n+1]);
  end

  // Offers kept in flops: the lowest and the highest free tracker, or the
  // lowest and highest index when none is free
  function automatic trk_idx_t lowest_free(trk_mask_t free);
    trk_idx_t idx;
    idx = '0;
    for (int t = NumTrackers - 1; t >= 0; t--) if (free[t]) idx = trk_idx_t'(t);
    return idx;
  endfunction

  function automatic trk_idx_t highest_free(trk_mask_t free);
    trk_idx_t idx;
    idx = trk_idx_t'(NumTrackers - 1);
    for (int t = 0; t < NumTrackers; t++) if (free[t]) idx = trk_idx_t'(t);
    return idx;
  endfunction

  trk_idx_t lowest_offer;
  trk_idx_t highest_offer;

  assign lowest_offer  = lowest_free(u_dut.free_q);
  assign highest_offer = highest_free(u_dut.free_q);

  lemma_offers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_trk_idx_o == lowest_offer && d_rsv_idx_o == highest_offer);

  // Margins kept in flops, before the last cycle's take without a grant
  lemma_margins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_dut.taken_new_q || u_dut.taken_q) && u_dut.margin_q >= 8'(u_dut.taken_new_q) &&
      9'(u_dut.margin) == 9'(u_dut.free_count) - u_props.promised_total &&
      u_dut.margin_seq == u_dut.margin + 8'(u_dut.seq_held_q));

  // Grant counters
  lemma_grant_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_props.promised_total <= 9'(u_dut.free_count));
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    lemma_grants :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.grants_q[p] == u_props.promised_now[p]);
    lemma_unsent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        6'(u_props.queued_q[p]) + 6'(u_props.promised_q[p]) <= 6'(MaxRetried));
  end

  // Reference queue: one entry per cycle with retries, oldest first. A grant
  // takes the lowest port of the oldest entry, and an emptied entry leaves.
  function automatic port_mask_t lowest(port_mask_t bits);
    return bits & (~bits + 1'b1);
  endfunction

  port_mask_t [ModelDepth-1:0] model_q;
  model_idx_t                  model_count_q;
  logic                        room;
  port_mask_t                  model_grant;
  port_mask_t                  model_grant_q;
  port_mask_t                  model_rest;
  logic                        model_shift;
  model_idx_t                  model_tail;
  logic                        model_accept;

  assign room = u_dut.above_limit && !flush_mode_i;
  assign model_grant = (model_count_q != '0 && room) ? lowest(model_q[0]) : '0;
  assign model_rest = model_q[0] & ~model_grant;
  assign model_shift = model_count_q != '0 && model_rest == '0;
  assign model_tail = model_count_q - model_idx_t'(model_shift);

  // Entries behind the oldest one fill a queue of 96, which takes no entry
  // while full, even in a cycle that empties the oldest
  assign model_accept = retry_i != '0 &&
      (model_count_q - model_idx_t'(model_count_q != '0)) < model_idx_t'(FifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q       <= '0;
      model_count_q <= '0;
      model_grant_q <= '0;
    end else begin
      port_mask_t [ModelDepth-1:0] next;
      next    = model_q;
      next[0] = model_rest;
      if (model_shift) begin
        for (int i = 0; i < ModelDepth - 1; i++) next[i] = next[i+1];
        next[ModelDepth-1] = '0;
      end
      if (model_accept) next[model_tail] = retry_i;
      model_q       <= next;
      model_count_q <= model_tail + model_idx_t'(model_accept);
      model_grant_q <= model_grant;
    end
  end

  // Grants follow the reference queue, and no retry is dropped
  grant_matches_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_grant_o == model_grant_q);
  retry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_i == '0 || model_accept);

endmodule
