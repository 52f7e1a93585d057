// Error unit proof harness

module nhn_err_unit_formal
  import nhn_pkg::*;
#(
    parameter int unsigned ActiveSources = NumErrSources
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic        [NumErrSources-1:0] err_valid_i,
    input err_report_t [NumErrSources-1:0] err_i,
    input logic        [NumErrRecords-1:0] record_clear_i,
    input logic                            overflow_clear_i,
    input logic                            correctable_clear_i,
    input logic        [         SfWayW:0] correctable_extra_i,
    input logic        [NumErrClasses-1:0] irq_enable_i,
    input logic        [    NumKeyIds-1:0] keyid_policy_i,
    input logic        [    NumKeyIds-1:0] keyid_unlock_i,
    input logic        [   NumRegions-1:0] region_unlock_i,
    input logic        [   NumRegions-1:0] region_lock_i,
    input line_addr_t                      wfail_addr_i
);

  err_record_t [NumErrRecords-1:0] records_o;
  logic        [    ErrCountW-1:0] overflow_count_o;
  logic        [    ErrCountW-1:0] correctable_count_o;
  logic                            irq_o;
  logic        [    NumKeyIds-1:0] keyid_locked_o;
  logic        [   NumRegions-1:0] region_locked_o;
  logic                            wfail_hit_o;

  nhn_err_unit u_dut (.*);

  nhn_err_unit_props #(.ActiveSources(ActiveSources)) u_props (.*);

endmodule
