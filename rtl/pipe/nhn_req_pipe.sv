// Request pipeline

module nhn_req_pipe
  import nhn_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // Ports
  input  port_mask_t                        port_req_valid_i,
  input  req_info_t    [NumPorts-1:0]       port_req_i,
  input  port_mask_t                        port_req_granted_i,
  output port_mask_t                        port_req_ready_o,
  // Tracker supply
  input  logic                              a_new_avail_i,
  input  trk_idx_t                          a_trk_idx_i,
  output logic                              a_take_o,
  output logic                              a_take_granted_o,
  output port_idx_t                         a_take_port_o,
  input  logic                              d_rsv_avail_i,
  input  trk_idx_t                          d_rsv_idx_i,
  output logic                              d_take_rsv_o,
  // Woken waiters and filter repairs from the trackers
  input  logic                              wake_valid_i,
  input  trk_idx_t                          wake_trk_i,
  input  req_info_t                         wake_req_i,
  output logic                              wake_ready_o,
  input  logic                              repair_valid_i,
  input  trk_idx_t                          repair_trk_i,
  input  line_addr_t                        repair_addr_i,
  input  repair_info_t                      repair_i,
  output logic                              repair_ready_o,
  output logic                              repair_done_o,
  output trk_idx_t                          repair_done_trk_o,
  // Line CAM and busy ways from the trackers
  input  trk_mask_t                         cam_valid_i,
  input  line_addr_t   [NumTrackers-1:0]    cam_addr_i,
  input  trk_mask_t                         way_valid_i,
  input  sf_set_t      [NumTrackers-1:0]    trk_set_i,
  input  sf_way_t      [NumTrackers-1:0]    trk_way_i,
  input  trk_mask_t                         retire_i,
  input  trk_mask_t                         handover_valid_i,
  input  trk_idx_t     [NumTrackers-1:0]    handover_idx_i,
  // Stage D to the trackers
  output logic                              alloc_valid_o,
  output trk_alloc_t                        alloc_o,
  // Snoop filter
  output logic                              sf_rd_en_o,
  output sf_set_t                           sf_rd_set_o,
  input  sf_set_entries_t                   sf_rd_entries_i,
  input  sf_way_mask_t                      sf_rd_ce_i,
  input  sf_way_mask_t                      sf_rd_ue_i,
  output logic                              sf_wr_en_o,
  output sf_set_t                           sf_wr_set_o,
  output sf_set_entries_t                   sf_wr_entries_o,
  input  logic                              sf_busy_i,
  input  logic                              scrub_req_i,
  input  sf_set_t                           scrub_set_i,
  output logic                              scrub_ack_o,
  // Region and key ID state
  input  region_mode_e [NumRegions-1:0]     region_mode_i,
  input  logic         [NumRegions-1:0]     region_locked_i,
  input  logic         [NumKeyIds-1:0]      keyid_locked_i,
  // Errors and status
  output logic                              err_valid_o,
  output err_report_t                       err_o,
  output logic                              idle_o
);
endmodule
