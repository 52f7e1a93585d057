// Transaction unit: trackers, snoop engine and data buffer

module nhn_txn
  import nhn_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // Stage D
  input  logic                              alloc_valid_i,
  input  trk_alloc_t                        alloc_i,
  // Line CAM and busy ways
  output trk_mask_t                         cam_valid_o,
  output line_addr_t   [NumTrackers-1:0]    cam_addr_o,
  output trk_mask_t                         way_valid_o,
  output sf_set_t      [NumTrackers-1:0]    trk_set_o,
  output sf_way_t      [NumTrackers-1:0]    trk_way_o,
  output trk_mask_t                         retire_o,
  output trk_mask_t                         handover_valid_o,
  output trk_idx_t     [NumTrackers-1:0]    handover_idx_o,
  // Re-entry at stage A
  output logic                              wake_valid_o,
  output trk_idx_t                          wake_trk_o,
  output req_info_t                         wake_req_o,
  input  logic                              wake_ready_i,
  output logic                              repair_valid_o,
  output trk_idx_t                          repair_trk_o,
  output line_addr_t                        repair_addr_o,
  output repair_info_t                      repair_o,
  input  logic                              repair_ready_i,
  input  logic                              repair_done_i,
  input  trk_idx_t                          repair_done_trk_i,
  // Tracker supply
  output trk_mask_t                         trk_release_o,
  // Ports
  input  port_mask_t                        arsp_in_valid_i,
  input  arsp_msg_t    [NumPorts-1:0]       arsp_in_i,
  output port_mask_t                        arsp_in_ready_o,
  input  port_mask_t                        adat_in_valid_i,
  input  adat_msg_t    [NumPorts-1:0]       adat_in_i,
  output port_mask_t                        adat_in_ready_o,
  output core_mask_t                        snp_out_valid_o,
  output snp_msg_t     [NumCores-1:0]       snp_out_o,
  input  core_mask_t                        snp_out_ready_i,
  output port_mask_t                        hrsp_out_valid_o,
  output hrsp_msg_t    [NumPorts-1:0]       hrsp_out_o,
  input  port_mask_t                        hrsp_out_ready_i,
  output port_mask_t                        hdat_out_valid_o,
  output hdat_msg_t    [NumPorts-1:0]       hdat_out_o,
  input  port_mask_t                        hdat_out_ready_i,
  // Memory port
  output logic                              mrd_req_valid_o,
  output mem_req_t                          mrd_req_o,
  input  logic                              mrd_req_ready_i,
  input  logic                              mrd_beat_valid_i,
  input  mem_rd_beat_t                      mrd_beat_i,
  output logic                              mrd_beat_ready_o,
  input  logic                              mrd_done_valid_i,
  input  mem_done_t                         mrd_done_i,
  output logic                              mwr_req_valid_o,
  output mem_req_t                          mwr_req_o,
  input  logic                              mwr_req_ready_i,
  input  logic                              buf_rd_valid_i,
  input  buf_rd_req_t                       buf_rd_i,
  output logic                              buf_rd_ready_o,
  output beat_t                             buf_rd_data_o,
  input  logic                              mwr_done_valid_i,
  input  mem_done_t                         mwr_done_i,
  // Configuration
  input  logic [SnpTimeoutW-1:0]            snp_timeout_i,
  // Errors and status
  output logic                              err_valid_o,
  output err_report_t                       err_o,
  output logic                              idle_o
);
endmodule
