// Error unit properties

`include "nhn_assert.svh"

module nhn_err_unit_props
  import nhn_pkg::*;
#(
    // Sources that send reports, all of them unless a proof limits them
    parameter int unsigned ActiveSources = NumErrSources
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic        [NumErrSources-1:0] err_valid_i,
    input err_report_t [NumErrSources-1:0] err_i,
    input err_record_t [NumErrRecords-1:0] records_o,
    input logic        [    ErrCountW-1:0] overflow_count_o,
    input logic        [    ErrCountW-1:0] correctable_count_o,
    input logic        [NumErrRecords-1:0] record_clear_i,
    input logic                            overflow_clear_i,
    input logic                            correctable_clear_i,
    input logic        [         SfWayW:0] correctable_extra_i
);

  // Reports still inside the unit: three source queues of four, the report
  // being matched, and the lost reports not yet added to the overflow count
  localparam int unsigned MaxInFlight = ActiveSources * 4 + 1 + ActiveSources + 1;
  // Quiet cycles after which every report has left the unit
  localparam int unsigned DrainCycles = ActiveSources * 4 + 3;
  localparam int unsigned TallyW = 8;
  localparam int unsigned QuietW = 5;

  typedef logic [TallyW-1:0] tally_t;

  // Count modulo 2^TallyW: reports that arrived, counts removed by clears,
  // and counts now held in the records and the overflow counter
  tally_t              arrived_q;
  tally_t              cleared_q;
  tally_t              arrived_now;
  tally_t              cleared_now;
  tally_t              held;
  tally_t              in_flight;
  logic   [QuietW-1:0] quiet_q;
  logic                unique_ok;
  logic                no_saturation;
  logic                exact_q;

  // The same for correctable errors, which count without a record
  tally_t              ce_arrived_q;
  tally_t              ce_cleared_q;
  tally_t              ce_arrived_now;
  tally_t              ce_in_flight;
  logic                ce_exact_q;
  logic                correctable_recorded;

  // Sum the record counts in a balanced tree, node n over nodes 2n and 2n + 1
  function automatic tally_t count_sum(tally_t [NumErrRecords-1:0] leaf);
    tally_t [2*NumErrRecords-1:1] node;
    for (int n = 0; n < NumErrRecords; n++) node[NumErrRecords+n] = leaf[n];
    for (int n = NumErrRecords - 1; n >= 1; n--) node[n] = node[2*n] + node[2*n+1];
    return node[1];
  endfunction

  tally_t [NumErrRecords-1:0] record_count;
  tally_t [NumErrRecords-1:0] clear_count;

  always_comb begin
    arrived_now = '0;
    ce_arrived_now = tally_t'(correctable_extra_i);
    for (int s = 0; s < NumErrSources; s++) begin
      arrived_now = arrived_now + tally_t'(err_valid_i[s] && (err_i[s].cls != ErrCorrectable));
      ce_arrived_now = ce_arrived_now +
          tally_t'(err_valid_i[s] && (err_i[s].cls == ErrCorrectable));
    end
    correctable_recorded = 1'b0;
    for (int n = 0; n < NumErrRecords; n++) begin
      if (records_o[n].valid && records_o[n].cls == ErrCorrectable) correctable_recorded = 1'b1;
    end
    for (int n = 0; n < NumErrRecords; n++) begin
      record_count[n] = records_o[n].valid ? tally_t'(records_o[n].count) : '0;
      clear_count[n]  = record_clear_i[n] ? record_count[n] : '0;
    end
    cleared_now = count_sum(clear_count) + (overflow_clear_i ? tally_t'(overflow_count_o) : '0);
    held        = count_sum(record_count) + tally_t'(overflow_count_o);
  end

  assign in_flight = arrived_q - cleared_q - held;

  // A correctable error shows in the count in the cycle after it arrives
  assign ce_in_flight = ce_arrived_q - ce_cleared_q - tally_t'(correctable_count_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      cleared_q <= '0;
      quiet_q <= '0;
      exact_q <= 1'b1;
      ce_arrived_q <= '0;
      ce_cleared_q <= '0;
      ce_exact_q <= 1'b1;
    end else begin
      ce_exact_q <= ce_exact_q && (correctable_count_o != '1);
      ce_arrived_q <= ce_arrived_q + ce_arrived_now;
      ce_cleared_q <= ce_cleared_q + (correctable_clear_i ? tally_t'(correctable_count_o) : '0);
      exact_q <= exact_q && no_saturation;
      arrived_q <= arrived_q + arrived_now;
      cleared_q <= cleared_q + cleared_now;
      if (err_valid_i != '0) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // No two valid records share class and line
  always_comb begin
    unique_ok = 1'b1;
    for (int n = 0; n < NumErrRecords; n++) begin
      for (int m = n + 1; m < NumErrRecords; m++) begin
        if (records_o[n].valid && records_o[m].valid && records_o[n].cls == records_o[m].cls &&
            records_o[n].addr == records_o[m].addr) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  // Saturated counts drop reports by design, so the count checks hold until
  // the first count saturates
  always_comb begin
    no_saturation = overflow_count_o != '1;
    for (int n = 0; n < NumErrRecords; n++) begin
      if (records_o[n].valid && records_o[n].count == '1) no_saturation = 1'b0;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk_i) first <= 1'b0;
  always_comb if (first) assume (!rst_ni);

  env_below_saturation :
  assume property (@(posedge clk_i) disable iff (!rst_ni) no_saturation);
  env_active_sources :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (err_valid_i >> ActiveSources) == '0);

  // Properties
  records_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unique_ok);
  reports_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= tally_t'(MaxInFlight));
  reports_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiet_q < QuietW'(DrainCycles) || in_flight == '0);
  correctable_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_in_flight == '0);
  correctable_no_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !correctable_recorded);

  cover_overflow_after_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      overflow_count_o != '0 && records_o[0].count > 16'd1);
`else
  // Properties
  `NHN_ASSERT(records_unique, unique_ok, clk_i, rst_ni)
  `NHN_ASSERT(reports_accounted, exact_q && no_saturation |-> in_flight <= tally_t'(MaxInFlight),
              clk_i, rst_ni)
  `NHN_ASSERT(reports_drained,
              exact_q && no_saturation && quiet_q >= QuietW'(DrainCycles) |-> in_flight == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(correctable_counted, ce_exact_q && correctable_count_o != '1 |-> ce_in_flight == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(correctable_no_record, !correctable_recorded, clk_i, rst_ni)
`endif

endmodule
