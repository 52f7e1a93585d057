// Tracker supply and retry queue

module nhn_trk_supply
  import nhn_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  // Freed trackers
  input  trk_mask_t  trk_release_i,
  // Stage A takes a tracker for a port request
  output logic       a_new_avail_o,
  output trk_idx_t   a_trk_idx_o,
  input  logic       a_take_i,
  input  logic       a_take_granted_i,
  input  port_idx_t  a_take_port_i,
  // Stage D takes a reserve tracker for a victim
  output logic       d_rsv_avail_o,
  output trk_idx_t   d_rsv_idx_o,
  input  logic       d_take_rsv_i,
  // Ports
  output port_mask_t new_ok_o,
  output port_mask_t grant_ok_o,
  input  port_mask_t retry_i,
  output port_mask_t credit_grant_o,
  // Sequencer and recovery
  input  logic       seq_active_i,
  input  logic       flush_mode_i,
  output logic [TrkIdxW:0] free_count_o
);
endmodule
