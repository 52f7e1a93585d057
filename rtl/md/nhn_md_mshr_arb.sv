// Metadata MSHR offers, installs, root increments and reports

`include "nhn_assert.svh"

module nhn_md_mshr_arb
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Entry state
    input  md_mshr_state_e                  state_i          [NumMdMshrs],
    input  md_kind_e                        kind_i           [NumMdMshrs],
    input  mshr_mask_t                      top_i,
    input  mshr_mask_t                      ctr_valid_i,
    input  mshr_mask_t                      lazy_i,
    input  mshr_mask_t                      mac_valid_i,
    input  mshr_mask_t                      op_busy_i,
    input  mac_t           [NumMdMshrs-1:0] mac_i,
    input  mshr_mask_t                      park_empty_i,
    // Links of the entries, and the entry that takes the command's links at
    // this edge with the parent and leaf MAC lines of those
    input  md_links_t      [NumMdMshrs-1:0] links_i,
    input  mshr_mask_t                      take_cmd_i,
    input  md_line_t                        cmd_parent_i,
    input  md_line_t                        cmd_lmac_i,
    // Pipeline occupancy and free resources
    input  logic           [ PipeDepth-1:0] busy_valid_i,
    input  md_set_t        [ PipeDepth-1:0] busy_set_i,
    input  logic                            issue_valid_i,
    input  logic           [     MdMshrW:0] mshr_free_i,
    input  logic           [       ParkW:0] park_free_i,
    // Walk accesses to the issue stage
    output logic                            walk_valid_o,
    output md_op_t                          walk_op_o,
    input  logic                            walk_ready_i,
    output logic                            walk_load_o,
    output md_mshr_t                        walk_idx_o,
    // Installs
    input  md_line_t       [NumMdMshrs-1:0] line_i,
    output logic                            install_valid_o,
    output md_op_t                          install_op_o,
    input  logic                            install_ready_i,
    // Root counter increments of level-7 write-backs
    input  node_ctr_t      [  NumRoots-1:0] root_i,
    output logic                            root_take_o,
    output md_mshr_t                        root_take_entry_o,
    output node_ctr_t                       root_raised_o,
    output logic                            root_incr_valid_o,
    output root_idx_t                       root_incr_idx_o,
    // Error reports, one entry at a time
    input  mshr_mask_t                      rep_pend_i,
    input  err_class_e                      rep_cls_i        [NumMdMshrs],
    output logic                            err_valid_o,
    output err_report_t                     err_o,
    input  logic                            err_ready_i,
    output md_mshr_t                        rep_idx_o
);

  typedef logic signed [MdMshrW+2:0] spare_t;

  function automatic md_op_t walk_access(md_acc_e acc, md_line_t line, page_line_t idx,
                                         md_field_e field, md_word_t value, md_mshr_t dest);
    md_op_t op;
    op       = '0;
    op.pop   = PopAccess;
    op.acc   = acc;
    op.dst   = DstWalk;
    op.mshr  = dest;
    op.field = field;
    op.line  = line;
    op.idx   = idx;
    op.value = value;
    return op;
  endfunction

  // Walk accesses of the entries, each to the parent or leaf MAC line
  mshr_mask_t                  want_op;
  mshr_mask_t                  op_lmac;
  mshr_mask_t                  want_install;
  mshr_mask_t                  want_root;
  md_op_t     [NumMdMshrs-1:0] entry_op;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      want_op[m] = 1'b0;
      op_lmac[m] = 1'b0;
      want_root[m] = state_i[m] == MsUpdCtr && top_i[m];
      want_install[m] = state_i[m] == MsReady && park_empty_i[m] &&
          !set_held(md_line_set(line_i[m]), busy_valid_i, busy_set_i);
      entry_op[m] = walk_access(AccRead, links_i[m].parent, links_i[m].parent_slot, FieldCtr, '0,
                                md_mshr_t'(m));
      case (state_i[m])
        MsFetch: begin
          if (md_needs_ctr(kind_i[m]) && !ctr_valid_i[m]) begin
            want_op[m] = !op_busy_i[m];
            if (kind_i[m] == MdKindKeyId) entry_op[m].field = FieldVersion;
          end else if (kind_i[m] == MdKindLeaf && !lazy_i[m] && !mac_valid_i[m]) begin
            want_op[m] = !op_busy_i[m];
            op_lmac[m] = 1'b1;
            entry_op[m] = walk_access(AccRead, links_i[m].lmac, links_i[m].lmac_word, FieldMac, '0,
                                      md_mshr_t'(m));
          end
        end
        MsUpdCtr: begin
          want_op[m] = !top_i[m] && !op_busy_i[m];
          if (kind_i[m] == MdKindKeyId) begin
            entry_op[m] =
                walk_access(AccRead, links_i[m].parent, '0, FieldVersion, '0, md_mshr_t'(m));
          end else begin
            entry_op[m].acc = AccIncrCtr;
          end
        end
        MsUpdMacWr: begin
          want_op[m] = !op_busy_i[m];
          op_lmac[m] = 1'b1;
          entry_op[m] = walk_access(AccSetWord, links_i[m].lmac, links_i[m].lmac_word, FieldNone,
                                    mac_i[m], md_mshr_t'(m));
        end
        default: ;
      endcase
    end
  end

  // Match a set against the pipeline's operations. Registered, the result
  // covers every operation in the pipeline a cycle later except the one
  // issued meanwhile, because the others either stay in their stage or move
  // one on. Stage 0 is matched again as it is, so that the issue choice stays
  // off the registered match.
  function automatic logic set_held(md_set_t set, logic [PipeDepth-1:0] valid,
                                    md_set_t [PipeDepth-1:0] sets);
    logic held;
    held = 1'b0;
    for (int s = 0; s < PipeDepth; s++) begin
      if (valid[s] && sets[s] == set) held = 1'b1;
    end
    return held;
  endfunction

  mshr_mask_t parent_held_q;
  mshr_mask_t lmac_held_q;
  mshr_mask_t parent_held;
  mshr_mask_t lmac_held;
  logic       cmd_parent_held;
  logic       cmd_lmac_held;

  assign cmd_parent_held = set_held(md_line_set(cmd_parent_i), busy_valid_i, busy_set_i);
  assign cmd_lmac_held   = set_held(md_line_set(cmd_lmac_i), busy_valid_i, busy_set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parent_held_q <= '1;
      lmac_held_q   <= '1;
    end else begin
      for (int m = 0; m < NumMdMshrs; m++) begin
        parent_held_q[m] <= take_cmd_i[m] ? cmd_parent_held : set_held(
            md_line_set(links_i[m].parent), busy_valid_i, busy_set_i
        );
        lmac_held_q[m] <= take_cmd_i[m] ? cmd_lmac_held : set_held(
            md_line_set(links_i[m].lmac), busy_valid_i, busy_set_i
        );
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      parent_held[m] = parent_held_q[m] ||
          busy_valid_i[0] && busy_set_i[0] == md_line_set(links_i[m].parent);
      lmac_held[m] = lmac_held_q[m] ||
          busy_valid_i[0] && busy_set_i[0] == md_line_set(links_i[m].lmac);
    end
  end

  // Spare MSHRs and park entries, one cycle ahead. An operation that takes
  // an MSHR or a park entry leaves the pipeline as it does, so the spare
  // counts fall only by the operation issued now, which is counted at once.
  int     inflight;
  int     issued;
  spare_t mshr_spare_q;
  logic   park_room_q;

  always_comb begin
    inflight = 0;
    for (int s = 0; s < PipeDepth; s++) inflight += int'(busy_valid_i[s]);
  end

  assign issued = int'(issue_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_spare_q <= '0;
      park_room_q  <= 1'b0;
    end else begin
      mshr_spare_q <= spare_t'(int'(mshr_free_i) - inflight - issued);
      park_room_q  <= int'(park_free_i) > inflight + issued;
    end
  end

  // Offer only the walk accesses that the issue stage can take now. That
  // keeps a walk that waits for MSHRs from blocking one that frees them.
  // Each step of a walk keeps back fewer MSHRs than the step that took its
  // entry, so the newest entry can always go on. A MAC line needs nothing
  // above it, so an access to it keeps none back. With seven kept back, a
  // leaf fetched for a key ID write-back could wait for its MAC forever while
  // the other write-backs of a clean-and-invalidate held the rest.
  mshr_mask_t op_ok;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      reserve_t reserve;
      logic     held;
      reserve  = op_lmac[m] ? '0 : links_i[m].parent_reserve;
      held     = op_lmac[m] ? lmac_held[m] : parent_held[m];
      op_ok[m] = want_op[m] && !held && park_room_q && mshr_spare_q > spare_t'(reserve);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t op_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       op_any;

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_op_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (op_ok),
      .advance_i(walk_load_o),
      .gnt_o    (op_gnt),
      .gnt_idx_o(walk_idx_o),
      .valid_o  (op_any)
  );

  assign walk_load_o  = op_any && walk_ready_i;
  assign walk_valid_o = op_any;
  assign walk_op_o    = entry_op[walk_idx_o];

  // Installs
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t inst_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  md_mshr_t   inst_idx;

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_install_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want_install),
      .advance_i(install_ready_i),
      .gnt_o    (inst_gnt),
      .gnt_idx_o(inst_idx),
      .valid_o  (install_valid_o)
  );

  always_comb begin
    install_op_o      = '0;
    install_op_o.pop  = PopInstall;
    install_op_o.line = line_i[inst_idx];
    install_op_o.mshr = inst_idx;
  end

  // Root counters: a level-7 write-back raises its root counter directly.
  // The pick is registered, the next cycle registers the low half of the
  // picked counter plus one with its carry, and the entry takes the sum with
  // its high half in the cycle after, so that no carry runs through all 56
  // bits in one cycle. The entry stays in its state until it takes the
  // counter, and is left out of the pick meanwhile.
  localparam int unsigned RootLowW = NodeCtrW / 2;
  localparam int unsigned RootHighW = NodeCtrW - RootLowW;

  mshr_mask_t                 root_onehot;
  mshr_mask_t                 root_want;
  md_mshr_t                   root_entry;
  logic                       root_any;
  logic                       pick_valid_q;
  mshr_mask_t                 pick_onehot_q;
  md_mshr_t                   pick_entry_q;
  root_idx_t                  pick_root_q;
  mshr_mask_t                 take_onehot_q;
  node_ctr_t                  picked_ctr;
  logic       [ RootLowW-1:0] raise_low_q;
  logic                       raise_carry_q;
  logic       [RootHighW-1:0] raise_high_q;

  assign root_want = want_root & ~(pick_valid_q ? pick_onehot_q : '0) &
      ~(root_take_o ? take_onehot_q : '0);

  nhn_prio_enc #(
      .N(NumMdMshrs)
  ) u_root_pick (
      .req_i   (root_want),
      .onehot_o(root_onehot),
      .idx_o   (root_entry),
      .valid_o (root_any)
  );

  assign picked_ctr = root_i[pick_root_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q      <= 1'b0;
      pick_onehot_q     <= '0;
      pick_entry_q      <= '0;
      pick_root_q       <= '0;
      root_take_o       <= 1'b0;
      take_onehot_q     <= '0;
      root_take_entry_o <= '0;
    end else begin
      pick_valid_q      <= root_any;
      pick_onehot_q     <= root_onehot;
      pick_entry_q      <= root_entry;
      pick_root_q       <= links_i[root_entry].root;
      root_take_o       <= pick_valid_q;
      take_onehot_q     <= pick_onehot_q;
      root_take_entry_o <= pick_entry_q;
    end
  end

  always_ff @(posedge clk_i) begin
    {raise_carry_q, raise_low_q} <= (RootLowW + 1)'(picked_ctr[RootLowW-1:0]) + (RootLowW + 1)'(1);
    raise_high_q <= picked_ctr[NodeCtrW-1:RootLowW];
  end

  assign root_raised_o = {raise_high_q + RootHighW'(raise_carry_q), raise_low_q};

  // Register the increment, which reaches the root counter after the raise
  // has read it. No other entry reads that root counter meanwhile, because
  // only this entry holds its level-7 node.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_incr_valid_o <= 1'b0;
      root_incr_idx_o   <= '0;
    end else begin
      root_incr_valid_o <= pick_valid_q;
      root_incr_idx_o   <= pick_root_q;
    end
  end

  // Error reports
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t rep_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nhn_rr_arb #(
      .N(NumMdMshrs)
  ) u_rep_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rep_pend_i),
      .advance_i(err_ready_i),
      .gnt_o    (rep_gnt),
      .gnt_idx_o(rep_idx_o),
      .valid_o  (err_valid_o)
  );

  assign err_o = '{
          cls: rep_cls_i[rep_idx_o],
          addr: links_i[rep_idx_o].first,
          keyid: '0,
          port: '0
      };

  // The registered checks hold for the pipeline as it is now
  for (genvar m = 0; m < NumMdMshrs; m++) begin : g_offer
    `NHN_ASSERT(offer_set_idle,
                op_ok[m] |-> !set_held(md_line_set(entry_op[m].line), busy_valid_i, busy_set_i),
                clk_i, rst_ni)
    `NHN_ASSERT(
        offer_line_linked,
        want_op[m] |-> entry_op[m].line == (op_lmac[m] ? links_i[m].lmac : links_i[m].parent),
        clk_i, rst_ni)
  end

  `NHN_ASSERT(offer_spare, walk_valid_o |-> int'(mshr_free_i) - inflight > int'(md_walk_reserve(
                           walk_op_o.line)) && int'(park_free_i) > inflight, clk_i, rst_ni)

endmodule
