// Snoop filter array

module nhn_sf
  import nhn_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // Clear of every set
  input  logic                        clear_req_i,
  output logic                        busy_o,
  // Stage R read, data in stage E
  input  logic                        rd_en_i,
  input  sf_set_t                     rd_set_i,
  output sf_set_entries_t             rd_entries_o,
  output sf_way_mask_t                rd_ce_o,
  output sf_way_mask_t                rd_ue_o,
  // Stage D write
  input  logic                        wr_en_i,
  input  sf_set_t                     wr_set_i,
  input  sf_set_entries_t             wr_entries_i,
  // Scrubber
  input  logic [ScrubIntervalW-1:0]   scrub_interval_i,
  output logic                        scrub_req_o,
  output sf_set_t                     scrub_set_o,
  input  logic                        scrub_ack_i
);
endmodule
