// Grant bound proof harness

module nhn_trk_grant_formal
  import nhn_pkg::*;
#(
    parameter int unsigned MaxRetried = 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input trk_mask_t  trk_release_i,
    input trk_mask_t  seq_release_i,
    input logic       a_take_i,
    input logic       a_take_granted_i,
    input port_idx_t  a_take_port_i,
    input logic       d_take_rsv_i,
    input port_mask_t retry_i,
    input port_mask_t wb_wait_i,
    input logic       seq_active_i,
    input logic       seq_take_i,
    input logic       flush_mode_i,
    input logic       watch_i,
    input port_idx_t  watch_port_i
);

  localparam int unsigned Depth = NumPorts * MaxRetried;
  localparam int unsigned Bound = NumPorts * MaxRetried;
  localparam int unsigned SlotW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Bound + 2);
  localparam int unsigned QueuedW = $clog2(MaxRetried + 1);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [QueuedW-1:0] queued_t;

  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

  nhn_trk_supply #(
      .MaxRetried(MaxRetried)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trk_release_i   (trk_release_i),
      .seq_release_i   (seq_release_i),
      .a_new_avail_o   (a_new_avail_o),
      .a_trk_idx_o     (a_trk_idx_o),
      .a_take_i        (a_take_i),
      .a_take_granted_i(a_take_granted_i),
      .a_take_port_i   (a_take_port_i),
      .d_rsv_avail_o   (d_rsv_avail_o),
      .d_rsv_idx_o     (d_rsv_idx_o),
      .d_take_rsv_i    (d_take_rsv_i),
      .new_ok_o        (new_ok_o),
      .grant_ok_o      (grant_ok_o),
      .retry_i         (retry_i),
      .wb_wait_i       (wb_wait_i),
      .credit_grant_o  (credit_grant_o),
      .seq_active_i    (seq_active_i),
      .seq_avail_o     (seq_avail_o),
      .seq_idx_o       (seq_idx_o),
      .seq_take_i      (seq_take_i),
      .flush_mode_i    (flush_mode_i),
      .free_count_o    (free_count_o)
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);

  // Retries not yet shown as a grant, per port. A port holds at most
  // MaxRetried of them.
  queued_t [NumPorts-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        queued_q[p] <= queued_q[p] + queued_t'(retry_i[p]) - queued_t'(credit_grant_o[p]);
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_env
    env_retry_limit :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !retry_i[p] || (queued_q[p] < queued_t'(MaxRetried)));
  end

  // A cycle with room for a grant
  logic open;
  assign open = u_dut.grant_room && !flush_mode_i;

  // Follow one retry from its cycle to its grant, counting the cycles with
  // room after it. It enters the head register when the queue is empty, and
  // otherwise the queue's tail slot, and moves to the head when that slot pops.
  logic      watching_q;
  port_idx_t watch_port_q;
  logic      in_head_q;
  slot_t     watch_slot_q;
  count_t    open_q;
  logic      watch_start;
  logic      watch_grant;
  logic      watch_granted_q;

  assign watch_start = !watching_q && watch_i && watch_port_i < port_idx_t'(NumPorts) &&
      retry_i[watch_port_i];
  assign watch_grant = watching_q && in_head_q && u_dut.grant_vec[watch_port_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q      <= 1'b0;
      watch_port_q    <= '0;
      in_head_q       <= 1'b0;
      watch_slot_q    <= '0;
      open_q          <= '0;
      watch_granted_q <= 1'b0;
    end else begin
      watch_granted_q <= watch_grant;
      if (watch_start) begin
        watching_q   <= 1'b1;
        watch_port_q <= watch_port_i;
        in_head_q    <= u_dut.head_direct;
        watch_slot_q <= slot_t'(u_dut.u_retry_fifo.wr_ptr_q);
        open_q       <= '0;
      end else if (watching_q) begin
        if (watch_grant) watching_q <= 1'b0;
        if (!in_head_q && u_dut.fifo_pop && slot_t'(u_dut.u_retry_fifo.rd_ptr_q) == watch_slot_q) begin
          in_head_q <= 1'b1;
        end
        if (open) open_q <= open_q + count_t'(1);
      end
    end
  end

  // Lemmas for the induction: the queue's slots and pointers, the retries
  // each port has in the head, the queue and the grant register, and the
  // place of the followed retry with the retries ahead of it
  localparam slot_t LastSlot = slot_t'(Depth - 1);

  typedef logic [$clog2(Depth+1)-1:0] fifo_count_t;
  typedef logic [$clog2(Bound+1)-1:0] ahead_t;

  slot_t                      rd_ptr;
  slot_t                      wr_ptr;
  fifo_count_t                fifo_count;
  port_mask_t  [   Depth-1:0] slot_data;
  logic        [   Depth-1:0] slot_valid;
  logic        [   Depth-1:0] slot_ahead;
  slot_t       [   Depth-1:0] slot_offset;
  ahead_t      [NumPorts-1:0] held;
  port_mask_t                 below_watch;
  ahead_t                     ahead;

  function automatic ahead_t ones(port_mask_t bits);
    ahead_t total;
    total = '0;
    for (int p = 0; p < NumPorts; p++) total = total + ahead_t'(bits[p]);
    return total;
  endfunction

  assign rd_ptr     = slot_t'(u_dut.u_retry_fifo.rd_ptr_q);
  assign wr_ptr     = slot_t'(u_dut.u_retry_fifo.wr_ptr_q);
  assign fifo_count = fifo_count_t'(u_dut.u_retry_fifo.count_q);

  always_comb begin
    for (int s = 0; s < Depth; s++) begin
      slot_data[s]   = u_dut.u_retry_fifo.storage_q[s];
      slot_offset[s] = (slot_t'(s) >= rd_ptr) ? slot_t'(s) - rd_ptr : slot_t'(s + Depth) - rd_ptr;
      slot_valid[s]  = fifo_count_t'(slot_offset[s]) < fifo_count;
      slot_ahead[s]  = slot_valid[s] && slot_offset[s] < slot_offset[watch_slot_q];
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      held[p] = ahead_t'(u_dut.head_q[p]) + ahead_t'(u_dut.credit_grant_q[p]);
      for (int s = 0; s < Depth; s++)
      held[p] = held[p] + ahead_t'(slot_valid[s] && slot_data[s][p]);
    end
  end

  assign below_watch = (port_mask_t'(1) << watch_port_q) - port_mask_t'(1);

  always_comb begin
    if (in_head_q) begin
      ahead = ones(u_dut.head_q & below_watch);
    end else begin
      ahead = ones(u_dut.head_q) + ones(slot_data[watch_slot_q] & below_watch);
      for (int s = 0; s < Depth; s++) begin
        if (slot_ahead[s]) ahead = ahead + ones(slot_data[s]);
      end
    end
  end

  lemma_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_ptr <= LastSlot && wr_ptr <= LastSlot && fifo_count <= fifo_count_t'(Depth) &&
      slot_offset[wr_ptr] == slot_t'(fifo_count % Depth));
  lemma_head_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count == '0 || u_dut.head_q != '0);
  lemma_grant_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.credit_grant_q & (u_dut.credit_grant_q - 1'b1)) == '0);
  for (genvar s = 0; s < Depth; s++) begin : g_slot
    lemma_slot_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[s] || slot_data[s] != '0);
  end
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    lemma_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ahead_t'(queued_q[p]) == held[p] && queued_q[p] <= queued_t'(MaxRetried));
  end
  lemma_watch_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watching_q || watch_port_q < port_idx_t'(NumPorts) &&
      (in_head_q ? u_dut.head_q[watch_port_q] :
       (watch_slot_q <= LastSlot && slot_valid[watch_slot_q] && slot_data[watch_slot_q][watch_port_q])));
  lemma_watch_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watching_q || (CountW + 1)'(open_q) + (CountW + 1)'(ahead) < (CountW + 1)'(Bound));

  // The bound: the grant comes in one of the first Bound cycles with room
  // after the retry, and CreditGrant leaves in the next cycle
  grant_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_grant || (open_q + count_t'(open) <= count_t'(Bound)));
  grant_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_granted_q || credit_grant_o[watch_port_q]);

  cover_late_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_grant && open_q >= count_t'(Bound - 1));

endmodule
