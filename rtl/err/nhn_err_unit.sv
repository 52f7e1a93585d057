// Error unit

module nhn_err_unit
  import nhn_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  // Reports
  input  logic        [NumErrSources-1:0]          err_valid_i,
  input  err_report_t [NumErrSources-1:0]          err_i,
  // Records
  output err_record_t [NumErrRecords-1:0]          records_o,
  output logic        [ErrCountW-1:0]              overflow_count_o,
  output logic        [ErrCountW-1:0]              correctable_count_o,
  input  logic        [NumErrRecords-1:0]          record_clear_i,
  input  logic                                     overflow_clear_i,
  // Interrupt
  input  logic        [NumErrClasses-1:0]          irq_enable_i,
  output logic                                     irq_o,
  // Lockdown
  input  logic        [NumKeyIds-1:0]              keyid_policy_i,
  input  logic        [NumKeyIds-1:0]              keyid_unlock_i,
  output logic        [NumKeyIds-1:0]              keyid_locked_o,
  input  logic        [NumRegions-1:0]             region_unlock_i,
  output logic        [NumRegions-1:0]             region_locked_o,
  // Write-failure match
  input  line_addr_t                               wfail_addr_i,
  output logic                                     wfail_hit_o
);
endmodule
