// APB4 register block

module nhn_regs
  import nhn_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  // APB4 slave
  input  logic                                     psel_i,
  input  logic                                     penable_i,
  input  logic                                     pwrite_i,
  input  logic        [ApbAddrW-1:0]               paddr_i,
  input  logic        [ApbDataW-1:0]               pwdata_i,
  input  logic        [ApbDataW/8-1:0]             pstrb_i,
  input  logic        [2:0]                        pprot_i,
  output logic        [ApbDataW-1:0]               prdata_o,
  output logic                                     pready_o,
  output logic                                     pslverr_o,
  // Status
  input  logic                                     init_done_i,
  input  logic                                     idle_i,
  // Configuration
  output logic        [SnpTimeoutW-1:0]            snp_timeout_o,
  output logic        [ScrubIntervalW-1:0]         scrub_interval_o,
  output axi_addr_t                                md_base_o,
  output keyid_t                                   tree_keyid_o,
  output region_mode_e [NumRegions-1:0]            region_mode_o,
  output logic        [NumKeyIds-1:0]              keyid_policy_o,
  // Error unit
  input  err_record_t [NumErrRecords-1:0]          records_i,
  input  logic        [ErrCountW-1:0]              overflow_count_i,
  input  logic        [ErrCountW-1:0]              correctable_count_i,
  output logic        [NumErrRecords-1:0]          record_clear_o,
  output logic                                     overflow_clear_o,
  output logic        [NumErrClasses-1:0]          irq_enable_o,
  input  logic                                     irq_i,
  input  logic        [NumKeyIds-1:0]              keyid_locked_i,
  output logic        [NumKeyIds-1:0]              keyid_unlock_o,
  input  logic        [NumRegions-1:0]             region_locked_i,
  output logic        [NumRegions-1:0]             region_unlock_o
);
endmodule
