// Transaction unit proof harness

module nhn_txn_formal
  import nhn_pkg::*;
#(
    // Line address bits that stage D may use
    parameter int unsigned LineBits = LineAddrW
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           alloc_valid_i,
    input trk_alloc_t                     alloc_free_i,
    input logic                           wake_ready_i,
    input logic                           repair_ready_i,
    input logic                           repair_done_i,
    input trk_idx_t                       repair_done_trk_i,
    input port_mask_t                     arsp_in_valid_i,
    input arsp_msg_t    [   NumPorts-1:0] arsp_in_i,
    input port_mask_t                     adat_in_valid_i,
    input adat_msg_t    [   NumPorts-1:0] adat_in_i,
    input core_mask_t                     snp_out_ready_i,
    input port_mask_t                     hrsp_out_ready_i,
    input port_mask_t                     hdat_out_ready_i,
    input logic                           mrd_req_ready_i,
    input logic                           mrd_beat_valid_i,
    input mem_rd_beat_t                   mrd_beat_i,
    input logic                           mrd_done_valid_i,
    input mem_done_t                      mrd_done_i,
    input logic                           mwr_req_ready_i,
    input logic                           buf_rd_valid_i,
    input buf_rd_req_t                    buf_rd_i,
    input logic                           mwr_done_valid_i,
    input mem_done_t                      mwr_done_i,
    input logic         [SnpTimeoutW-1:0] snp_timeout_i
);

  // The byte mask only steers data, which is cut from this proof. Stage D
  // uses the lines that LineBits leaves open. The unit stores lines and never
  // compares them, so a few lines behave as many.
  trk_alloc_t alloc_i;

  always_comb begin
    alloc_i             = alloc_free_i;
    alloc_i.req.mask    = '0;
    alloc_i.req.addr    = line_addr_t'(alloc_free_i.req.addr[LineBits-1:0]);
    alloc_i.victim.addr = line_addr_t'(alloc_free_i.victim.addr[LineBits-1:0]);
  end

  trk_mask_t                                    cam_valid_o;
  line_addr_t                 [NumTrackers-1:0] cam_addr_o;
  trk_mask_t                                    cam_mark_o;
  trk_mask_t                                    way_valid_o;
  sf_set_t                    [NumTrackers-1:0] trk_set_o;
  sf_way_t                    [NumTrackers-1:0] trk_way_o;
  trk_mask_t                                    retire_o;
  trk_mask_t                                    handover_valid_o;
  trk_idx_t                   [NumTrackers-1:0] handover_idx_o;
  logic                                         wake_valid_o;
  trk_idx_t                                     wake_trk_o;
  req_info_t                                    wake_req_o;
  logic                                         repair_valid_o;
  trk_idx_t                                     repair_trk_o;
  line_addr_t                                   repair_addr_o;
  repair_info_t                                 repair_o;
  nhn_pipe_pkg::repair_kind_e                   repair_kind_o;
  trk_mask_t                                    trk_release_o;
  port_mask_t                                   arsp_in_ready_o;
  port_mask_t                                   adat_in_ready_o;
  core_mask_t                                   snp_out_valid_o;
  snp_msg_t                   [   NumCores-1:0] snp_out_o;
  port_mask_t                                   hrsp_out_valid_o;
  hrsp_msg_t                  [   NumPorts-1:0] hrsp_out_o;
  port_mask_t                                   hdat_out_valid_o;
  hdat_msg_t                  [   NumPorts-1:0] hdat_out_o;
  logic                                         mrd_req_valid_o;
  trk_rd_req_t                                  mrd_req_o;
  logic                                         mrd_beat_ready_o;
  logic                                         mwr_req_valid_o;
  mem_req_t                                     mwr_req_o;
  logic                                         buf_rd_ready_o;
  beat_t                                        buf_rd_data_o;
  logic                                         err_valid_o;
  err_report_t                                  err_o;
  logic                                         idle_o;
  core_mask_t                                   fence_req_o;

  // Send every snoop on its link the cycle after the port takes it
  core_mask_t                                   snp_link_valid_i;
  trk_idx_t                   [   NumCores-1:0] snp_link_trk_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_link_valid_i <= '0;
      snp_link_trk_i   <= '0;
    end else begin
      snp_link_valid_i <= snp_out_valid_o & snp_out_ready_i;
      for (int c = 0; c < NumCores; c++) snp_link_trk_i[c] <= snp_out_o[c].trk;
    end
  end

  // The page lock, the recovery sequence and the cache flush stay out of this proof
  logic       page_lock_valid_i;
  logic       rcv_active_i;
  core_mask_t flush_snp_req_i;
  logic       drain_busy_o;
  core_mask_t flush_snp_sent_o;
  core_mask_t flush_done_o;

  assign page_lock_valid_i = 1'b0;
  assign rcv_active_i      = 1'b0;
  assign flush_snp_req_i   = '0;

  // Snoop credits, fences, fence records and poison marks stay out too
  core_mask_t  snp_credit_i;
  core_mask_t  fenced_i;
  logic        rcv_err_valid_i;
  err_report_t rcv_err_i;
  logic        seq_mark_valid_i;
  line_mark_t  seq_mark_i;
  logic        seq_mark_ready_o;
  logic        seq_mark_done_o;
  logic        mark_valid_o;
  line_mark_t  mark_o;
  logic        mark_ready_i;
  logic        mark_done_i;

  assign snp_credit_i     = '0;
  assign fenced_i         = '0;
  assign rcv_err_valid_i  = 1'b0;
  assign rcv_err_i        = '0;
  assign seq_mark_valid_i = 1'b0;
  assign seq_mark_i       = '0;
  assign mark_ready_i     = 1'b0;
  assign mark_done_i      = 1'b0;

  nhn_txn u_dut (.*);

  // Pick a line and a tracker for the checks, free at the start and then held
  line_addr_t pick_line_i;
  trk_idx_t   pick_trk_i;

  always_ff @(posedge clk_i) begin
    pick_line_i <= pick_line_i;
    pick_trk_i  <= pick_trk_i;
  end

  nhn_txn_props u_props (.*);

  // Tracker phases of the wait lists, of which the proof needs re-entry
  localparam logic [2:0] PhReenter = 3'd4;

  logic [2:0] phase[NumTrackers];

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) phase[t] = u_dut.u_wait.phase_q[t];
  end

  // The proof cuts the tracker flows, so that a running flow may finish in
  // any cycle, and the wake-up pick, so that a woken tracker may re-enter in
  // any cycle. Only a running flow finishes and only a woken tracker re-enters.
  flow_finish_running :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (u_dut.fin & ~u_dut.run) == '0);
  reenter_only_woken :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.u_wait.wake_take & ~u_dut.u_wait.woken) == '0);

  // Stage D takes a free tracker, or one that re-enters with its own request.
  // This allows more than the wake-up handshake does.
  trk_idx_t trk;
  assign trk = alloc_i.trk;

  env_alloc_free_or_reentry :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_valid_i || !u_props.busy_q[trk] || phase[trk] == PhReenter);
  env_reentry_same_line :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(alloc_valid_i && phase[trk] == PhReenter) || alloc_i.req.addr == cam_addr_o[trk]);

endmodule
