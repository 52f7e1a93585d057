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

  // The round-robin pick is taken apart in groups of eight words: the eight
  // epochs under each root, then the eight roots
  localparam int unsigned PickGroupW = RegionsPerRoot;
  localparam int unsigned PickGroups = NumItems / PickGroupW;
  localparam int unsigned PickLowW = $clog2(PickGroupW);

  typedef logic [EpochCodeW-1:0] epoch_code_t;
  typedef logic [RootCodeW-1:0] root_code_t;
  typedef logic [NumItems-1:0] item_mask_t;
  typedef logic [NumRoots-1:0] root_mask_t;

  // Add one to a root counter in two halves, a cycle apart. The first adds
  // one to each eight-bit group alone and notes the groups of all ones, and
  // the second takes a group's sum where every group below it is all ones.
  // This keeps the carry out of the cycles of the decoder and the encoder,
  // next to which synthesis would build it as a ripple chain.
  localparam int unsigned IncrGroupW = 8;
  localparam int unsigned IncrGroups = NodeCtrW / IncrGroupW;

  typedef logic [IncrGroups-1:0] group_mask_t;

  function automatic node_ctr_t group_increment(node_ctr_t value);
    node_ctr_t sum;
    for (int g = 0; g < IncrGroups; g++) begin
      sum[g*IncrGroupW+:IncrGroupW] = value[g*IncrGroupW+:IncrGroupW] + 1'b1;
    end
    return sum;
  endfunction

  function automatic group_mask_t group_full(node_ctr_t value);
    group_mask_t full;
    for (int g = 0; g < IncrGroups; g++) begin
      full[g] = &value[g*IncrGroupW+:IncrGroupW];
    end
    return full;
  endfunction

  function automatic node_ctr_t carry_select(node_ctr_t value, node_ctr_t sum, group_mask_t full);
    node_ctr_t result;
    logic      carry;
    for (int g = 0; g < IncrGroups; g++) begin
      carry = 1'b1;
      for (int h = 0; h < g; h++) begin
        carry = carry & full[h];
      end
      result[g*IncrGroupW+:IncrGroupW] = carry ? sum[g*IncrGroupW+:IncrGroupW] :
          value[g*IncrGroupW+:IncrGroupW];
    end
    return result;
  endfunction

  function automatic node_ctr_t root_increment(node_ctr_t value);
    return carry_select(value, group_increment(value), group_full(value));
  endfunction

  // First line of a region, the address of its records
  function automatic line_addr_t region_line(region_t region);
    return {region, RegionLineW'(0)};
  endfunction

  // Region state and modes
  region_mode_e  [NumRegions-1:0] mode_q;
  region_state_e [NumRegions-1:0] state_q;

  // Flags of the stored words as they are now
  region_mask_t                   epoch_ce;
  region_mask_t                   epoch_ue;
  root_mask_t                     root_ce;
  root_mask_t                     root_ue;

  // Corrected words and their flags, one cycle behind the stored words
  epoch_t        [NumRegions-1:0] epoch_q;
  region_mask_t                   epoch_ce_q;
  region_mask_t                   epoch_ue_q;
  node_ctr_t     [  NumRoots-1:0] root_q;
  root_mask_t                     root_ce_q;
  root_mask_t                     root_ue_q;

  // First halves of the corrected root counters' increments
  node_ctr_t     [  NumRoots-1:0] root_sum_q;
  group_mask_t   [  NumRoots-1:0] root_full_q;

  // Words written at the last edge, whose corrected copies are stale, and
  // the values they were given
  region_mask_t                   epoch_lock_wr_q;
  region_mask_t                   epoch_pick_wr_q;
  region_mask_t                   epoch_raise_wr_q;
  epoch_t                         picked_epoch_q;
  epoch_t                         raised_epoch_q;
  root_mask_t                     root_incr_wr_q;
  root_mask_t                     root_pick_wr_q;

  // Each root's value and successor of the last cycle, and the first half of
  // the successor's increment
  node_ctr_t     [  NumRoots-1:0] last_now_q;
  node_ctr_t     [  NumRoots-1:0] last_next_q;
  node_ctr_t     [  NumRoots-1:0] last_sum_q;
  group_mask_t   [  NumRoots-1:0] last_full_q;

  // Current values and their successors: a word written at the last edge
  // takes the written value
  epoch_t        [NumRegions-1:0] epoch_now;
  node_ctr_t     [  NumRoots-1:0] root_now;
  node_ctr_t     [  NumRoots-1:0] root_next;
  region_mask_t                   epoch_fresh;
  root_mask_t                     root_fresh;

  // One faulty word repaired per cycle
  item_mask_t                     owed_q;
  item_mask_t                     owed_d;
  item_mask_t                     faulty_q;
  item_mask_t                     faulty_d;
  item_mask_t                     flagged_q;
  item_mask_t                     changed;
  item_mask_t                     hit_now;
  item_mask_t                     written;
  item_mask_t                     item_fresh;
  item_mask_t                     item_ue_q;
  item_mask_t                     second;
  item_mask_t                     rr_pick;
  logic          [  ItemIdxW-1:0] rr_idx;
  logic                           rr_flag;
  logic                           unused_rr_flag;
  logic                           rr_valid;
  logic          [PickGroups-1:0] rr_group_open;
  item_mask_t                     rr_take;
  region_mask_t                   epoch_any;
  root_mask_t                     root_any;
  root_mask_t                     target;
  logic                           forced;
  item_mask_t                     pick;
  logic                           pick_valid;
  logic                           pick_ue;
  region_t                        pick_region;
  region_t                        rr_region;
  region_mask_t                   pick_epoch;
  root_mask_t                     pick_root;
  root_mask_t                     pick_root_ue;
  region_mask_t                   lock_regions;

  // Write values
  epoch_t                         picked_epoch;
  epoch_t        [NumRegions-1:0] epoch_raised;
  epoch_t                         raised_epoch;
  epoch_code_t                    max_epoch_code;
  region_mask_t                   raise_mask;
  logic                           incr;
  root_mask_t                     incr_mask;
  root_mask_t                     root_write;
  root_mask_t                     value_write;

  // Reports
  logic                           err_valid_q;
  err_report_t                    err_q;
  region_mask_t                   region_lock_q;

  // Keep each epoch and root code word in its own flops. The decoder's flags
  // act at once, and its corrected word is registered, so that every new code
  // word is encoded from flops.
  for (genvar r = 0; r < NumRegions; r++) begin : g_epoch
    epoch_code_t code_q;
    epoch_t      data;
    logic        write;
    epoch_code_t write_code;
    epoch_code_t raised_code;
    epoch_code_t repair_code;

    nhn_secded_dec #(
        .DataW(EpochW)
    ) u_dec (
        .code_i(code_q),
        .data_o(data),
        .ce_o  (epoch_ce[r]),
        .ue_o  (epoch_ue[r])
    );

    // Raise this word from its current value, saturating. Each region
    // encodes its own raised value, so that the region select of the raise
    // drives only the write enables.
    assign epoch_raised[r] = (epoch_now[r] == EpochMax) ? EpochMax : epoch_now[r] + 1'b1;

    nhn_secded_enc #(
        .DataW(EpochW)
    ) u_enc_raised (
        .data_i(epoch_raised[r]),
        .code_o(raised_code)
    );

    // Encode the repair of this word from its corrected copy. A word written
    // at the last edge is never picked, so the copy is its current value, and
    // the report pick drives only the write enables.
    nhn_secded_enc #(
        .DataW(EpochW)
    ) u_enc_repair (
        .data_i(epoch_q[r]),
        .code_o(repair_code)
    );

    // Saturate a word that cannot be corrected, and the epochs under a lost
    // root, so the region refuses initialization until reset. A raise goes
    // ahead of a repair, which can meet it only on a word whose fault has
    // gone again, because both write its corrected value.
    always_comb begin
      write = 1'b1;
      write_code = code_q;
      if (lock_regions[r]) begin
        write_code = max_epoch_code;
      end else if (raise_mask[r]) begin
        write_code = raised_code;
      end else if (pick_epoch[r]) begin
        write_code = repair_code;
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

    // A clean word changed only by this block matches its current value
    `NHN_ASSERT(
        copy_matches_word,
        !epoch_ce[r] && !epoch_ue[r] && ($past(write) || $stable(code_q)) |-> epoch_now[r] == data,
        clk_i, rst_ni)

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q[r]    <= '0;
        epoch_ce_q[r] <= 1'b0;
        epoch_ue_q[r] <= 1'b0;
      end else begin
        epoch_q[r]    <= data;
        epoch_ce_q[r] <= epoch_ce[r];
        epoch_ue_q[r] <= epoch_ue[r];
      end
    end
  end

  for (genvar n = 0; n < NumRoots; n++) begin : g_root
    root_code_t code_q;
    node_ctr_t  data;
    root_code_t now_code;
    root_code_t next_code;
    root_code_t write_code;

    nhn_secded_dec #(
        .DataW(NodeCtrW)
    ) u_dec (
        .code_i(code_q),
        .data_o(data),
        .ce_o  (root_ce[n]),
        .ue_o  (root_ue[n])
    );

    // Encode the current value and its successor from flops, so that no
    // stored word reaches another root's write value in the same cycle
    nhn_secded_enc #(
        .DataW(NodeCtrW)
    ) u_enc_now (
        .data_i(root_now[n]),
        .code_o(now_code)
    );

    nhn_secded_enc #(
        .DataW(NodeCtrW)
    ) u_enc_next (
        .data_i(root_next[n]),
        .code_o(next_code)
    );

    // Write the root an increment names with its successor, or with its
    // value when the word cannot be corrected, because the increment is then
    // dropped and its regions are locked down in the same cycle. The three
    // selects are formed side by side from the decode, the increment and the
    // pick, so that none waits for another on its way to the 63 bits.
    always_comb begin
      write_code = ({RootCodeW{incr_mask[n]}} & next_code) |
          ({RootCodeW{value_write[n]}} & now_code) | ({RootCodeW{!root_write[n]}} & code_q);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        code_q <= '0;
      end else begin
        code_q <= write_code;
      end
    end

    `NHN_ASSERT(copy_matches_word,
                !root_ce[n] && !root_ue[n] && ($past(
                    incr_mask[n] || pick_root[n]
                ) || $stable(
                    code_q
                )) |-> root_now[n] == data,
                clk_i, rst_ni)
    `NHN_ASSERT(next_follows_now, root_next[n] == root_increment(root_now[n]), clk_i, rst_ni)

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        root_q[n]      <= '0;
        root_sum_q[n]  <= group_increment('0);
        root_full_q[n] <= '0;
        root_ce_q[n]   <= 1'b0;
        root_ue_q[n]   <= 1'b0;
      end else begin
        root_q[n]      <= data;
        root_sum_q[n]  <= group_increment(data);
        root_full_q[n] <= group_full(data);
        root_ce_q[n]   <= root_ce[n];
        root_ue_q[n]   <= root_ue[n];
      end
    end
  end

  // Record the writes of this edge for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_lock_wr_q  <= '0;
      epoch_pick_wr_q  <= '0;
      epoch_raise_wr_q <= '0;
      root_incr_wr_q   <= '0;
      root_pick_wr_q   <= '0;
      picked_epoch_q   <= '0;
      raised_epoch_q   <= '0;
    end else begin
      epoch_lock_wr_q  <= lock_regions;
      epoch_pick_wr_q  <= pick_epoch;
      epoch_raise_wr_q <= raise_mask;
      root_incr_wr_q   <= incr_mask;
      root_pick_wr_q   <= pick_root;
      picked_epoch_q   <= picked_epoch;
      raised_epoch_q   <= raised_epoch;
    end
  end

  // Keep every root's value and successor for the next cycle, written or
  // not, so that neither the increment's root index nor the pick selects
  // them. An increment writes the successor and a pick the value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_now_q  <= '0;
      last_next_q <= '0;
      last_sum_q  <= '0;
      last_full_q <= '0;
    end else begin
      last_now_q  <= root_now;
      last_next_q <= root_next;
      for (int n = 0; n < NumRoots; n++) begin
        last_sum_q[n]  <= group_increment(root_next[n]);
        last_full_q[n] <= group_full(root_next[n]);
      end
    end
  end

  // Take the value written at the last edge over its stale corrected copy,
  // in the order of the writes
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      epoch_fresh[r] = epoch_lock_wr_q[r] || epoch_pick_wr_q[r] || epoch_raise_wr_q[r];
      if (epoch_lock_wr_q[r]) epoch_now[r] = EpochMax;
      else if (epoch_raise_wr_q[r]) epoch_now[r] = raised_epoch_q;
      else if (epoch_pick_wr_q[r]) epoch_now[r] = picked_epoch_q;
      else epoch_now[r] = epoch_q[r];
    end
    for (int n = 0; n < NumRoots; n++) begin
      root_fresh[n] = root_incr_wr_q[n] || root_pick_wr_q[n];
      if (root_incr_wr_q[n]) begin
        root_now[n]  = last_next_q[n];
        root_next[n] = carry_select(last_next_q[n], last_sum_q[n], last_full_q[n]);
      end else if (root_pick_wr_q[n]) begin
        root_now[n]  = last_now_q[n];
        root_next[n] = last_next_q[n];
      end else begin
        root_now[n]  = root_q[n];
        root_next[n] = carry_select(root_q[n], root_sum_q[n], root_full_q[n]);
      end
    end
  end

  assign epoch_o = epoch_now;
  assign root_o = root_now;

  // Pick one faulty word per cycle from the registered flags and the words
  // that still owe a report, leaving out words written at the last edge. An
  // increment of a root that is faulty now takes the pick, so that its fault
  // is reported before it is overwritten.
  assign flagged_q = {root_ce_q | root_ue_q, epoch_ce_q | epoch_ue_q};
  assign item_fresh = {root_fresh, epoch_fresh};
  assign epoch_any = epoch_ce | epoch_ue;
  assign root_any = root_ce | root_ue;

  always_comb begin
    target = '0;
    target[root_incr_idx_i] = root_incr_valid_i;
  end

  assign forced = (target & root_any) != '0;

  nhn_mp_pick #(
      .N   (NumItems),
      .Hold(1'b0)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (faulty_q),
      .valid_o (rr_valid),
      .idx_o   (rr_idx),
      .onehot_o(rr_pick),
      .flag_i  ('0),
      .flag_o  (rr_flag),
      .take_i  (rr_valid && !forced)
  );

  assign unused_rr_flag = rr_flag;

  // Take the round-robin pick unless an increment forces one. The forced
  // pick closes nine group gates rather than 72 word gates, so that one
  // root's decode reaches another word's write enable through one wide net.
  // A gate stays open for a group with no faulty word, which the pick cannot
  // be in. That changes nothing but keeps synthesis from merging the nine
  // gates into one net, and it keeps the pick's index off the pick's path.
  always_comb begin
    for (int g = 0; g < PickGroups; g++) begin
      rr_group_open[g] = !forced || (faulty_q[g*PickGroupW+:PickGroupW] == '0);
    end
    for (int i = 0; i < NumItems; i++) begin
      rr_take[i] = rr_pick[i] && rr_group_open[i/PickGroupW];
    end
  end

  // Take the root an increment names out of turn when its word shows an
  // error now. That root is always written, with its value when the
  // increment is dropped.
  assign pick_epoch = rr_take[NumRegions-1:0];
  assign pick_root = (target & root_any) | rr_take[NumItems-1:NumRegions];
  assign root_write = target | rr_take[NumItems-1:NumRegions];
  assign value_write = (target & root_ue) | (rr_take[NumItems-1:NumRegions] & ~target);
  assign pick = {pick_root, pick_epoch};
  assign pick_valid = forced || rr_valid;

  // A forced pick is judged by the word as it is now, a round-robin pick by
  // the registered flags that chose it
  assign pick_root_ue = (target & root_ue) | (rr_take[NumItems-1:NumRegions] & root_ue_q);
  assign item_ue_q = {root_ue_q, epoch_ue_q};
  assign pick_ue = forced ? ((target & root_ue) != '0) : ((rr_pick & item_ue_q) != '0);

  // Region named by the report, and the regions a lost word locks down
  assign rr_region = (32'(rr_idx) < NumRegions) ? region_t'(rr_idx) :
      region_t'(32'(rr_idx[PickLowW-1:0]) * RegionsPerRoot);
  assign pick_region = forced ? region_t'(32'(root_incr_idx_i) * RegionsPerRoot) : rr_region;

  for (genvar r = 0; r < NumRegions; r++) begin : g_lock
    assign lock_regions[r] = (pick_epoch[r] && epoch_ue_q[r]) || pick_root_ue[r/RegionsPerRoot];
  end

  // Select the round-robin pick's epoch with AND-OR muxes. It never takes a
  // word written at the last edge, so the corrected copies are current.
  always_comb begin
    picked_epoch = '0;
    for (int r = 0; r < NumRegions; r++) begin
      if (rr_pick[r]) begin
        picked_epoch = picked_epoch | epoch_q[r];
      end
    end
  end

  nhn_secded_enc #(
      .DataW(EpochW)
  ) u_enc_max_epoch (
      .data_i(EpochMax),
      .code_o(max_epoch_code)
  );

  // Raise the epoch of the region being initialized, saturating. The raise
  // waits until the stored word is clean, so its current value is correct.
  // Each region checks its own decode, so that no other word's decode
  // reaches its write enable.
  assign init_raise_ready_o = !epoch_any[init_region_i];
  assign raised_epoch = epoch_raised[init_region_i];

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      raise_mask[r] = init_raise_i && (init_region_i == region_t'(r)) && !epoch_any[r];
    end
  end

  // Increment a root counter from its current value. A word that is faulty
  // now was clean when its copy was registered, unless the copy's flags
  // already showed the fault, so the copy is correct either way.
  assign incr = root_incr_valid_i && !root_ue[root_incr_idx_i];

  always_comb begin
    incr_mask = '0;
    incr_mask[root_incr_idx_i] = incr;
  end

  // Keep a report owed for a fault that a write would hide. A word whose
  // decode changed in the cycle of its own repair got a second fault, which
  // the repair overwrote with the value corrected before it. A word written
  // by another command while it shows an error can only be an epoch
  // saturated under a lost root. A flagged word not picked stays owed, so
  // that a fault whose bit flips back is still reported.
  assign hit_now = {root_any, epoch_any};
  assign changed = {root_ce ^ root_ce_q, epoch_ce ^ epoch_ce_q} |
      {root_ue ^ root_ue_q, epoch_ue ^ epoch_ue_q};
  assign written = {root_write, lock_regions | raise_mask | pick_epoch};
  assign second = (rr_take & ~item_ue_q & changed) | (written & ~pick & hit_now);
  assign owed_d = ((owed_q | (flagged_q & ~item_fresh)) & ~pick) | second;

  // Register the pick's requests from the flags, reports and writes of this
  // cycle, so that the write records of the last edge stay off the pick
  assign faulty_d = (hit_now | owed_d) & ~written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      faulty_q <= '0;
    end else begin
      owed_q   <= owed_d;
      faulty_q <= faulty_d;
    end
  end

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
  `NHN_ASSERT_INIT(increment_groups_cover_counter, NodeCtrW == IncrGroups * IncrGroupW)
  `NHN_ASSERT_ONEHOT0(one_pick, pick, clk_i, rst_ni)
  `NHN_ASSERT(picked_word_owed_or_flagged, pick_valid && !forced |-> (pick & faulty_q) != '0,
              clk_i, rst_ni)
  `NHN_ASSERT(faulty_matches, faulty_q == ((flagged_q | owed_q) & ~item_fresh), clk_i, rst_ni)
  `NHN_ASSERT_INIT(pick_groups_cover_words, NumItems == PickGroups * PickGroupW)
  `NHN_ASSERT(repair_not_fresh, (rr_pick & item_fresh) == '0, clk_i, rst_ni)
  `NHN_ASSERT(take_unless_forced, rr_take == (forced ? '0 : rr_pick), clk_i, rst_ni)
  `NHN_ASSERT(forced_takes_target, forced |-> pick == {target, NumRegions'(0)}, clk_i, rst_ni)
  `NHN_ASSERT(root_write_matches, root_write == (incr_mask | pick_root), clk_i, rst_ni)
  `NHN_ASSERT(value_write_matches, value_write == (root_write & ~incr_mask), clk_i, rst_ni)
  `NHN_ASSERT(hidden_fault_owed, (written & hit_now & ~pick) != '0 |=> owed_q != '0, clk_i, rst_ni)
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
