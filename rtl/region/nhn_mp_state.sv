// Region modes, epochs and root counters

`include "nhn_assert.svh"

module nhn_mp_state
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Commands of the initialization sequencer
    input  logic                          init_start_i,
    input  logic                          init_raise_i,
    input  logic                          init_finish_i,
    input  region_t                       init_region_i,
    input  region_mode_e                  init_mode_i,
    output logic                          init_raise_ready_o,
    // Root counter increments
    input  logic                          root_incr_valid_i,
    input  root_idx_t                     root_incr_idx_i,
    // Decoded state
    output region_mode_e [NumRegions-1:0] region_mode_o,
    output region_mask_t                  region_init_o,
    output epoch_t       [NumRegions-1:0] epoch_o,
    output node_ctr_t    [  NumRoots-1:0] root_o,
    // Errors
    output logic                          err_valid_o,
    output err_report_t                   err_o,
    output region_mask_t                  region_lock_o
);

  localparam int unsigned EpochCodeW = EpochW + secded_parity_w(EpochW);
  localparam int unsigned RootCodeW = NodeCtrW + secded_parity_w(NodeCtrW);
  localparam int unsigned RegionsPerRoot = NumRegions / NumRoots;
  localparam int unsigned NumItems = NumRegions + NumRoots;
  localparam int unsigned ItemIdxW = $clog2(NumItems);
  localparam int unsigned RegionLineW = LineAddrW - RegionW;

  typedef logic [EpochCodeW-1:0] epoch_code_t;
  typedef logic [RootCodeW-1:0] root_code_t;
  typedef logic [NumItems-1:0] item_mask_t;

  // First line of a region, the address of its records
  function automatic line_addr_t region_line(region_t region);
    return {region, RegionLineW'(0)};
  endfunction

  // Region state and modes
  region_mode_e  [NumRegions-1:0] mode_q;
  region_state_e [NumRegions-1:0] state_q;

  // Decoded epochs and roots
  epoch_t        [NumRegions-1:0] epoch_data;
  logic          [NumRegions-1:0] epoch_ce;
  logic          [NumRegions-1:0] epoch_ue;
  node_ctr_t     [  NumRoots-1:0] root_data;
  logic          [  NumRoots-1:0] root_ce;
  logic          [  NumRoots-1:0] root_ue;

  // One faulty word repaired per cycle
  item_mask_t                     faulty;
  item_mask_t                     rr_pick;
  logic          [  ItemIdxW-1:0] rr_idx;
  logic                           unused_rr_idx;
  logic                           rr_valid;
  logic                           forced;
  item_mask_t                     pick;
  logic                           pick_valid;
  logic                           pick_ue;
  region_t                        pick_region;
  logic          [NumRegions-1:0] pick_epoch;
  logic          [  NumRoots-1:0] pick_root;
  region_mask_t                   lock_regions;

  // Write values
  epoch_t                         picked_epoch;
  epoch_code_t                    picked_epoch_code;
  epoch_t                         raised_epoch;
  epoch_code_t                    raised_epoch_code;
  epoch_code_t                    max_epoch_code;
  logic                           raise;
  node_ctr_t                      picked_root;
  root_code_t                     picked_root_code;
  node_ctr_t                      incr_root;
  root_code_t                     incr_root_code;
  logic                           incr;

  // Reports
  logic                           err_valid_q;
  err_report_t                    err_q;
  region_mask_t                   region_lock_q;

`ifndef SYNTHESIS
  int unsigned preset_region;
  epoch_t      preset_value;
  epoch_code_t preset_code;
  event        preset_request;

  nhn_secded_enc #(
      .DataW(EpochW)
  ) u_enc_preset (
      .data_i(preset_value),
      .code_o(preset_code)
  );

  // Load a region's epoch with its check bits, for tests by hierarchical
  // call. The load lands after the encoder has settled, in the same time
  // step, so call it away from the clock edge.
  task automatic preset_epoch(input int unsigned region, input logic [15:0] value);
    if (region >= NumRegions) begin
      $error("%m: preset_epoch(%0d, %0d) outside %0d regions", region, value, NumRegions);
    end else begin
      preset_region = region;
      preset_value  = epoch_t'(value);
      ->>preset_request;
    end
  endtask
`endif

  // Keep each epoch and root code word in its own flops and decode it
  for (genvar r = 0; r < NumRegions; r++) begin : g_epoch
    epoch_code_t code_q;
    logic        write;
    epoch_code_t write_code;

    nhn_secded_dec #(
        .DataW(EpochW)
    ) u_dec (
        .code_i(code_q),
        .data_o(epoch_data[r]),
        .ce_o  (epoch_ce[r]),
        .ue_o  (epoch_ue[r])
    );

    // Saturate a word that cannot be corrected, and the epochs under a lost
    // root, so the region refuses initialization until reset
    always_comb begin
      write = 1'b1;
      write_code = code_q;
      if (lock_regions[r]) begin
        write_code = max_epoch_code;
      end else if (pick_epoch[r]) begin
        write_code = picked_epoch_code;
      end else if (raise && (init_region_i == region_t'(r))) begin
        write_code = raised_epoch_code;
      end else begin
        write = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        code_q <= '0;
      end else if (write) begin
        code_q <= write_code;
      end
    end

`ifndef SYNTHESIS
    // Released at once, the flops keep the preset word until next written.
    // The linter takes the force for a second driver of the flops.
    /* verilator lint_off MULTIDRIVEN */
    always @(preset_request) begin
      if (preset_region == r) begin
        force code_q = preset_code;
        release code_q;
      end
    end
    /* verilator lint_on MULTIDRIVEN */
`endif
  end

  for (genvar n = 0; n < NumRoots; n++) begin : g_root
    root_code_t code_q;

    nhn_secded_dec #(
        .DataW(NodeCtrW)
    ) u_dec (
        .code_i(code_q),
        .data_o(root_data[n]),
        .ce_o  (root_ce[n]),
        .ue_o  (root_ue[n])
    );

    // An increment of a word that cannot be corrected is dropped, because
    // its regions are locked down in the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        code_q <= '0;
      end else if (incr && (root_incr_idx_i == root_idx_t'(n))) begin
        code_q <= incr_root_code;
      end else if (pick_root[n]) begin
        code_q <= picked_root_code;
      end
    end
  end

  assign epoch_o = epoch_data;
  assign root_o  = root_data;

  // Pick one faulty word per cycle, the incremented root first because the
  // increment rewrites it
  assign faulty  = {root_ce | root_ue, epoch_ce | epoch_ue};
  assign forced  = root_incr_valid_i && faulty[NumRegions+int'(root_incr_idx_i)];

  nhn_rr_arb #(
      .N(NumItems)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (faulty),
      .advance_i(!forced),
      .gnt_o    (rr_pick),
      .gnt_idx_o(rr_idx),
      .valid_o  (rr_valid)
  );

  assign unused_rr_idx = ^rr_idx;

  always_comb begin
    pick = rr_pick;
    if (forced) begin
      pick = '0;
      pick[NumRegions+int'(root_incr_idx_i)] = 1'b1;
    end
  end

  assign pick_valid = forced || rr_valid;
  assign pick_epoch = pick[NumRegions-1:0];
  assign pick_root  = pick[NumItems-1:NumRegions];
  assign pick_ue    = ((pick_epoch & epoch_ue) != '0) || ((pick_root & root_ue) != '0);

  // Region named by the report, and the regions a lost word locks down
  always_comb begin
    pick_region  = '0;
    lock_regions = '0;
    for (int r = 0; r < NumRegions; r++) begin
      if (pick_epoch[r]) begin
        pick_region = pick_region | region_t'(r);
        lock_regions[r] = epoch_ue[r];
      end
    end
    for (int n = 0; n < NumRoots; n++) begin
      if (pick_root[n]) begin
        pick_region = pick_region | region_t'(n * RegionsPerRoot);
        lock_regions[n*RegionsPerRoot+:RegionsPerRoot] = {RegionsPerRoot{root_ue[n]}};
      end
    end
  end

  // Select the picked words with AND-OR muxes and encode their corrections
  always_comb begin
    picked_epoch = '0;
    for (int r = 0; r < NumRegions; r++) begin
      if (pick_epoch[r]) begin
        picked_epoch = picked_epoch | epoch_data[r];
      end
    end
    picked_root = '0;
    for (int n = 0; n < NumRoots; n++) begin
      if (pick_root[n]) begin
        picked_root = picked_root | root_data[n];
      end
    end
  end

  nhn_secded_enc #(
      .DataW(EpochW)
  ) u_enc_picked_epoch (
      .data_i(picked_epoch),
      .code_o(picked_epoch_code)
  );

  nhn_secded_enc #(
      .DataW(EpochW)
  ) u_enc_max_epoch (
      .data_i(EpochMax),
      .code_o(max_epoch_code)
  );

  nhn_secded_enc #(
      .DataW(NodeCtrW)
  ) u_enc_picked_root (
      .data_i(picked_root),
      .code_o(picked_root_code)
  );

  // Raise the epoch of the region being initialized, saturating
  assign init_raise_ready_o = !epoch_ce[init_region_i] && !epoch_ue[init_region_i];
  assign raise = init_raise_i && init_raise_ready_o;
  assign raised_epoch = (epoch_data[init_region_i] == EpochMax) ? EpochMax :
      epoch_data[init_region_i] + 1'b1;

  nhn_secded_enc #(
      .DataW(EpochW)
  ) u_enc_raised_epoch (
      .data_i(raised_epoch),
      .code_o(raised_epoch_code)
  );

  // Increment a root counter from its corrected value
  assign incr = root_incr_valid_i && !root_ue[root_incr_idx_i];
  assign incr_root = root_data[root_incr_idx_i] + 1'b1;

  nhn_secded_enc #(
      .DataW(NodeCtrW)
  ) u_enc_incr_root (
      .data_i(incr_root),
      .code_o(incr_root_code)
  );

  // Region state and mode, the new mode taking force when initialization ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= {NumRegions{ModePlain}};
      state_q <= {NumRegions{RegionActive}};
    end else if (init_start_i) begin
      state_q[init_region_i] <= RegionInit;
    end else if (init_finish_i) begin
      state_q[init_region_i] <= RegionActive;
      mode_q[init_region_i]  <= init_mode_i;
    end
  end

  assign region_mode_o = mode_q;

  for (genvar r = 0; r < NumRegions; r++) begin : g_init
    assign region_init_o[r] = state_q[r] == RegionInit;
  end

  // Report the repaired word and lock down what a lost word covers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q   <= 1'b0;
      err_q         <= '0;
      region_lock_q <= '0;
    end else begin
      err_valid_q   <= pick_valid;
      region_lock_q <= lock_regions;
      if (pick_valid) begin
        err_q.cls   <= pick_ue ? ErrMdUncorrectable : ErrCorrectable;
        err_q.addr  <= region_line(pick_region);
        err_q.keyid <= '0;
        err_q.port  <= '0;
      end
    end
  end

  assign err_valid_o   = err_valid_q;
  assign err_o         = err_q;
  assign region_lock_o = region_lock_q;

  `NHN_ASSERT_INIT(roots_cover_regions, NumRegions == NumRoots * RegionsPerRoot)
  `NHN_ASSERT_ONEHOT0(one_pick, pick, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_command, {init_start_i, init_raise_i, init_finish_i}, clk_i, rst_ni)
  `NHN_ASSERT(start_active_region, init_start_i |-> state_q[init_region_i] == RegionActive, clk_i,
              rst_ni)
  `NHN_ASSERT(raise_initializing_region, init_raise_i |-> state_q[init_region_i] == RegionInit,
              clk_i, rst_ni)
  `NHN_ASSERT(finish_initializing_region, init_finish_i |-> state_q[init_region_i] == RegionInit,
              clk_i, rst_ni)
  `NHN_ASSERT(finish_mode_defined, init_finish_i |-> init_mode_i != ModeReserved, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(commands_known, {init_start_i, init_raise_i, init_finish_i, root_incr_valid_i},
                    clk_i, rst_ni)

  for (genvar r = 0; r < NumRegions; r++) begin : g_check
    `NHN_ASSERT(mode_defined, mode_q[r] != ModeReserved, clk_i, rst_ni)
    `NHN_ASSERT(state_defined, state_q[r] inside {RegionActive, RegionInit}, clk_i, rst_ni)
  end

endmodule
