// Event counters

`include "nhn_assert.svh"

module nhn_evt_ctr
  import nhn_evt_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Event counts of this cycle
    input  logic     [NumEvents-1:0][EvtIncW-1:0] inc_i,
    // Register read
    input  evt_idx_t                              rd_idx_i,
    output evt_ctr_t                              rd_data_o,
    // Clears
    input  logic                                  clear_valid_i,
    input  evt_idx_t                              clear_idx_i,
    input  logic                                  clear_all_i
);

  localparam evt_ctr_t CtrMax = '1;

  evt_inc_t [NumEvents-1:0] inc_q;
  evt_ctr_t [NumEvents-1:0] ctr_q;

  // Register the counts, which come from across the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc_i;
    end
  end

  // Add and saturate, a clear taking precedence over the count of its cycle
  for (genvar e = 0; e < NumEvents; e++) begin : g_ctr
    logic [EvtCtrW:0] sum;
    logic             clear;

    assign sum   = {1'b0, ctr_q[e]} + (EvtCtrW + 1)'(inc_q[e]);
    assign clear = clear_all_i || (clear_valid_i && (clear_idx_i == evt_idx_t'(e)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctr_q[e] <= '0;
      end else if (clear) begin
        ctr_q[e] <= '0;
      end else if (inc_q[e] != '0) begin
        ctr_q[e] <= sum[EvtCtrW] ? CtrMax : sum[EvtCtrW-1:0];
      end
    end
  end

  // Read a counter, zero past the last
  always_comb begin
    rd_data_o = '0;
    for (int unsigned e = 0; e < NumEvents; e++) begin
      if (rd_idx_i == evt_idx_t'(e)) begin
        rd_data_o = ctr_q[e];
      end
    end
  end

  `NHN_ASSERT_INIT(indices_fit, NumEvents <= (1 << EvtIdxW))
  `NHN_ASSERT_KNOWN(clears_known, {clear_valid_i, clear_all_i}, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(counts_known, inc_i, clk_i, rst_ni)
  `NHN_ASSERT(clear_in_range, clear_valid_i |-> 32'(clear_idx_i) < NumEvents, clk_i, rst_ni)

  for (genvar e = 0; e < NumEvents; e++) begin : g_check
    `NHN_ASSERT(only_clear_lowers,
                !$past(
                    clear_all_i
                ) && !($past(
                    clear_valid_i
                ) && $past(
                    clear_idx_i
                ) == evt_idx_t'(e)) |-> ctr_q[e] >= $past(
                    ctr_q[e]
                ),
                clk_i, rst_ni)
  end

endmodule
