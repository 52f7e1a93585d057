// Agent port

module nhn_port
  import nhn_pkg::*;
#(
  parameter port_idx_t PortIdx = '0,
  parameter bit IsCore = 1'b1
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      init_done_i,
  // Agent link
  input  logic      req_valid_i,
  input  req_msg_t  req_i,
  output logic      req_credit_o,
  input  logic      arsp_valid_i,
  input  arsp_msg_t arsp_i,
  output logic      arsp_credit_o,
  input  logic      adat_valid_i,
  input  adat_msg_t adat_i,
  output logic      adat_credit_o,
  output logic      snp_valid_o,
  output snp_msg_t  snp_o,
  input  logic      snp_credit_i,
  output logic      hrsp_valid_o,
  output hrsp_msg_t hrsp_o,
  input  logic      hrsp_credit_i,
  output logic      hdat_valid_o,
  output hdat_msg_t hdat_o,
  input  logic      hdat_credit_i,
  // Request pipeline
  output logic      pipe_req_valid_o,
  output req_info_t pipe_req_o,
  output logic      pipe_req_granted_o,
  input  logic      pipe_req_ready_i,
  // Tracker supply
  input  logic      new_ok_i,
  input  logic      grant_ok_i,
  output logic      retry_o,
  input  logic      credit_grant_i,
  // Transaction unit
  output logic      arsp_in_valid_o,
  output arsp_msg_t arsp_in_o,
  input  logic      arsp_in_ready_i,
  output logic      adat_in_valid_o,
  output adat_msg_t adat_in_o,
  input  logic      adat_in_ready_i,
  input  logic      snp_out_valid_i,
  input  snp_msg_t  snp_out_i,
  output logic      snp_out_ready_o,
  input  logic      hrsp_out_valid_i,
  input  hrsp_msg_t hrsp_out_i,
  output logic      hrsp_out_ready_o,
  input  logic      hdat_out_valid_i,
  input  hdat_msg_t hdat_out_i,
  output logic      hdat_out_ready_o
);
endmodule
