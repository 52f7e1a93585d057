// Error unit

`include "nhn_assert.svh"

module nhn_err_unit
  import nhn_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Reports
    input  logic        [NumErrSources-1:0] err_valid_i,
    input  err_report_t [NumErrSources-1:0] err_i,
    // Records
    output err_record_t [NumErrRecords-1:0] records_o,
    output logic        [    ErrCountW-1:0] overflow_count_o,
    output logic        [    ErrCountW-1:0] correctable_count_o,
    input  logic        [NumErrRecords-1:0] record_clear_i,
    input  logic                            overflow_clear_i,
    input  logic                            correctable_clear_i,
    input  logic        [         SfWayW:0] correctable_extra_i,
    // Interrupt
    input  logic        [NumErrClasses-1:0] irq_enable_i,
    output logic                            irq_o,
    // Lockdown
    input  logic        [    NumKeyIds-1:0] keyid_policy_i,
    input  logic        [    NumKeyIds-1:0] keyid_unlock_i,
    output logic        [    NumKeyIds-1:0] keyid_locked_o,
    input  logic        [   NumRegions-1:0] region_lock_i,
    input  logic        [   NumRegions-1:0] region_unlock_i,
    output logic        [   NumRegions-1:0] region_locked_o
);

  localparam int unsigned SourceDepth = 4;
  localparam int unsigned SourceCountW = $clog2(SourceDepth + 1);
  localparam int unsigned ReportW = $bits(err_report_t);
  localparam int unsigned SourceIdxW = NumErrSources > 1 ? $clog2(NumErrSources) : 1;
  localparam int unsigned LostW = $clog2(NumErrSources + 2);
  // Corrected ways of the pipeline beside one correctable report per source
  localparam int unsigned CeAmountW = $clog2((1 << (SfWayW + 1)) + NumErrSources);
  localparam int unsigned AmountW = LostW > CeAmountW ? LostW : CeAmountW;

  typedef logic [ErrCountW-1:0] err_count_t;
  typedef logic [NumErrRecords-1:0] record_mask_t;

  // Saturating add of a small amount
  function automatic err_count_t add_sat(err_count_t value, logic [AmountW-1:0] amount);
    logic [ErrCountW:0] sum;
    sum = {1'b0, value} + (ErrCountW + 1)'(amount);
    return sum[ErrCountW] ? '1 : sum[ErrCountW-1:0];
  endfunction

  // Source queues
  logic         [        NumErrSources-1:0] source_ready;
  logic         [        NumErrSources-1:0] source_push;
  logic         [        NumErrSources-1:0] ce_arrive;
  logic         [        NumErrSources-1:0] source_valid;
  logic         [        NumErrSources-1:0] source_pop;
  logic         [        NumErrSources-1:0] source_drop;
  err_report_t  [        NumErrSources-1:0] source_head;
  logic         [           SourceIdxW-1:0] pick_idx;
  logic                                     pick_valid;
  err_report_t                              pick_report;

  // Report in process
  logic                                     report_valid_q;
  err_report_t                              report_q;

  // Clear pulses, taken one cycle after they arrive
  record_mask_t                             record_clear_q;
  logic                                     overflow_clear_q;
  logic                                     correctable_clear_q;

  // Records
  err_record_t  [        NumErrRecords-1:0] records_q;
  err_record_t  [        NumErrRecords-1:0] view;
  record_mask_t                             took_q;
  keyid_t                                   took_keyid_q;
  port_idx_t                                took_port_q;
  record_mask_t                             live;
  record_mask_t                             match;
  record_mask_t                             alloc;
  record_mask_t                             free_record;
  // Only the one-hot result is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(NumErrRecords)-1:0] free_idx;
  logic                                     free_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     report_lost;
  logic         [                LostW-1:0] lost_count;
  logic         [                LostW-1:0] lost_count_q;
  logic         [                LostW-1:0] lost_prev_q;
  logic         [              AmountW-1:0] ce_added;
  logic         [              AmountW-1:0] ce_added_q;
  err_count_t                               overflow_q;
  err_count_t                               overflow_now;
  err_count_t                               correctable_q;
  err_count_t                               correctable_now;
  logic                                     irq_q;

  // Lockdown
  logic         [            NumKeyIds-1:0] keyid_lock_set;
  logic         [           NumRegions-1:0] region_lock_set;
  logic         [            NumKeyIds-1:0] keyid_locked_q;
  logic         [           NumRegions-1:0] region_locked_q;

  // Queue each source's records, counting a report that finds its queue
  // full. A correctable error only counts and never takes a queue slot.
  for (genvar s = 0; s < NumErrSources; s++) begin : g_source
    logic [ReportW-1:0] head_bits;
    logic [SourceCountW-1:0] fill;

    assign ce_arrive[s]   = err_valid_i[s] && (err_i[s].cls == ErrCorrectable);
    assign source_push[s] = err_valid_i[s] && !ce_arrive[s];

    nhn_fifo #(
        .Width(ReportW),
        .Depth(SourceDepth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(source_push[s] && source_ready[s]),
        .push_data_i (err_i[s]),
        .push_ready_o(source_ready[s]),
        .pop_valid_o (source_valid[s]),
        .pop_data_o  (head_bits),
        .pop_ready_i (source_pop[s]),
        .count_o     (fill)
    );

    assign source_head[s] = err_report_t'(head_bits);
    assign source_drop[s] = source_push[s] && !source_ready[s];

    `NHN_ASSERT(report_has_class, err_valid_i[s] |-> err_i[s].cls != ErrNone, clk_i, rst_ni)
    `NHN_ASSERT(drop_only_full, source_drop[s] |-> fill == SourceCountW'(SourceDepth), clk_i,
                rst_ni)
  end

  // Drain one report per cycle in round robin
  nhn_rr_arb #(
      .N(NumErrSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (source_valid),
      .advance_i(pick_valid),
      .gnt_o    (source_pop),
      .gnt_idx_o(pick_idx),
      .valid_o  (pick_valid)
  );

  // Select the granted head with an AND-OR mux
  always_comb begin
    pick_report = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      if (source_pop[s]) begin
        pick_report = pick_report | source_head[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_q       <= '0;
    end else begin
      report_valid_q <= pick_valid;
      if (pick_valid) begin
        report_q <= pick_report;
      end
    end
  end

  // Register the clear pulses, which keeps the register decode out of the
  // record update. A clear takes effect in the cycle after its pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_clear_q      <= '0;
      overflow_clear_q    <= 1'b0;
      correctable_clear_q <= 1'b0;
    end else begin
      record_clear_q      <= record_clear_i;
      overflow_clear_q    <= overflow_clear_i;
      correctable_clear_q <= correctable_clear_i;
    end
  end

  // Show a record whose clear is pending as already cleared, so that a
  // register read in the cycle after the clear sees the new value. A report
  // that the record took in the cycle of the clear pulse is not lost: it
  // stays as a fresh record with a count of 1.
  always_comb begin
    for (int n = 0; n < NumErrRecords; n++) begin
      view[n] = records_q[n];
      if (record_clear_q[n]) begin
        view[n] = '0;
        if (took_q[n]) begin
          view[n].valid = 1'b1;
          view[n].cls   = records_q[n].cls;
          view[n].addr  = records_q[n].addr;
          view[n].keyid = took_keyid_q;
          view[n].port  = took_port_q;
          view[n].count = err_count_t'(1);
        end
      end
    end
  end

  // Match the report against the records shown this cycle. A record whose
  // clear is pending no longer matches, so the report opens a new one.
  always_comb begin
    for (int n = 0; n < NumErrRecords; n++) begin
      live[n] = view[n].valid;
      match[n] = live[n] && (records_q[n].cls == report_q.cls) &&
          (records_q[n].addr == report_q.addr);
    end
  end

  // Take the lowest free record when nothing matches
  nhn_prio_enc #(
      .N(NumErrRecords)
  ) u_free_pick (
      .req_i   (~live),
      .onehot_o(free_record),
      .idx_o   (free_idx),
      .valid_o (free_any)
  );

  assign alloc = (report_valid_q && (match == '0)) ? free_record : '0;

  assign report_lost = report_valid_q && (match == '0) && (live == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
    end else begin
      for (int n = 0; n < NumErrRecords; n++) begin
        if (alloc[n]) begin
          records_q[n].valid <= 1'b1;
          records_q[n].cls   <= report_q.cls;
          records_q[n].addr  <= report_q.addr;
          records_q[n].keyid <= report_q.keyid;
          records_q[n].port  <= report_q.port;
          records_q[n].count <= err_count_t'(1);
        end else if (report_valid_q && match[n]) begin
          records_q[n]       <= view[n];
          records_q[n].count <= add_sat(view[n].count, AmountW'(1));
        end else begin
          records_q[n] <= view[n];
        end
      end
    end
  end

  // Note the record that took the report, for a clear pulse in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q <= '0;
    end else begin
      took_q <= alloc | (report_valid_q ? match : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    took_keyid_q <= report_q.keyid;
    took_port_q  <= report_q.port;
  end

  assign records_o = view;

  // Counters
  always_comb begin
    lost_count = LostW'(report_lost);
    for (int s = 0; s < NumErrSources; s++) begin
      lost_count = lost_count + LostW'(source_drop[s]);
    end
  end

  always_comb begin
    ce_added = AmountW'(correctable_extra_i);
    for (int s = 0; s < NumErrSources; s++) begin
      ce_added = ce_added + AmountW'(ce_arrive[s]);
    end
  end

  // Start a count again from what was added in the cycle of its clear pulse.
  // The counts then read as if the clear had taken effect with its pulse.
  assign overflow_now = overflow_clear_q ? err_count_t'(lost_prev_q) : overflow_q;
  assign correctable_now = correctable_clear_q ? err_count_t'(ce_added_q) : correctable_q;

  // Count lost reports one cycle late, which keeps the record match out of
  // the counter's carry path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q  <= '0;
      lost_prev_q   <= '0;
      ce_added_q    <= '0;
      overflow_q    <= '0;
      correctable_q <= '0;
    end else begin
      lost_count_q  <= lost_count;
      lost_prev_q   <= lost_count_q;
      ce_added_q    <= ce_added;
      overflow_q    <= add_sat(overflow_now, AmountW'(lost_count_q));
      correctable_q <= add_sat(correctable_now, ce_added);
    end
  end

  assign overflow_count_o    = overflow_now;
  assign correctable_count_o = correctable_now;

  // Interrupt level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= 1'b0;
      for (int n = 0; n < NumErrRecords; n++) begin
        if (view[n].valid && irq_enable_i[view[n].cls]) begin
          irq_q <= 1'b1;
        end
      end
    end
  end

  assign irq_o = irq_q;

  // Lock on arrival, ahead of the queues, so a report lost to a full queue
  // still locks. A lock and an unlock in one cycle leave the lock set. Lost
  // root counters and epochs lock their regions through region_lock_i.
  always_comb begin
    keyid_lock_set  = '0;
    region_lock_set = region_lock_i;
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_valid_i[s] && (err_i[s].cls == ErrDataMac) && keyid_policy_i[err_i[s].keyid]) begin
        keyid_lock_set[err_i[s].keyid] = 1'b1;
      end
      // Metadata uncorrectable errors lock through region_lock_i, because
      // only their source knows whether the lost line was dirty
      if (err_valid_i[s] && (err_i[s].cls == ErrTreeMac)) begin
        region_lock_set[line_region(err_i[s].addr)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keyid_locked_q  <= '0;
      region_locked_q <= '0;
    end else begin
      keyid_locked_q  <= (keyid_locked_q & ~keyid_unlock_i) | keyid_lock_set;
      region_locked_q <= (region_locked_q & ~region_unlock_i) | region_lock_set;
    end
  end

  assign keyid_locked_o  = keyid_locked_q;
  assign region_locked_o = region_locked_q;

  // Record invariants
  `NHN_ASSERT(pick_index_matches, pick_valid |-> pick_idx < SourceIdxW'(NumErrSources), clk_i,
              rst_ni)
  `NHN_ASSERT_ONEHOT0(alloc_onehot, alloc, clk_i, rst_ni)
  `NHN_ASSERT(no_correctable_record, report_valid_q |-> report_q.cls != ErrCorrectable, clk_i,
              rst_ni)
  `NHN_ASSERT_ONEHOT0(match_onehot, match, clk_i, rst_ni)

  for (genvar n = 0; n < NumErrRecords; n++) begin : g_record_check
    `NHN_ASSERT(valid_has_count, view[n].valid |-> view[n].count != '0, clk_i, rst_ni)
    `NHN_ASSERT(valid_has_class,
                view[n].valid |-> view[n].cls != ErrNone && view[n].cls != ErrCorrectable, clk_i,
                rst_ni)
    `NHN_ASSERT(took_was_valid, took_q[n] |-> records_q[n].valid, clk_i, rst_ni)
    for (genvar m = n + 1; m < NumErrRecords; m++) begin : g_pair
      `NHN_ASSERT(no_duplicate,
                  !(view[n].valid && view[m].valid && (view[n].cls == view[m].cls) &&
                    (view[n].addr == view[m].addr)),
                  clk_i, rst_ni)
    end
  end

endmodule
