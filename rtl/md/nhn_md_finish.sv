// Metadata cache last stage: writes, answers, parking and MSHR commands

`include "nhn_assert.svh"

module nhn_md_finish
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Outcome of stage 3
    input  logic                             in_valid_i,
    input  md_op_t                           in_op_i,
    input  md_act_e                          in_act_i,
    input  md_mshr_t                         in_mshr_i,
    input  md_way_t                          in_way_i,
    input  md_tag_row_t                      in_row_i,
    input  logic                             in_wr_tag_i,
    input  logic                             in_wr_data_i,
    input  line_data_t                       in_line_i,
    input  logic                             in_raise_i,
    input  raise_groups_t                    in_raise_carry_i,
    input  minor_sums_t                      in_minor_sums_i,
    input  logic                             in_modified_i,
    input  logic                             in_overflow_i,
    input  logic                             in_evict_i,
    input  md_line_t                         in_evict_line_i,
    input  md_links_t                        in_evict_links_i,
    input  md_links_t                        in_op_links_i,
    input  line_data_t                       in_evict_data_i,
    input  logic                             in_err_i,
    input  err_class_e                       in_err_cls_i,
    input  line_addr_t                       in_err_addr_i,
    input  region_mask_t                     in_lock_i,
    input  logic                             in_left_i,
    input  md_line_t                         in_left_line_i,
    input  logic                             in_clear_hints_i,
    // Operation in stage 4, for the arrays and the stages behind
    output logic                             valid_o,
    output md_op_t                           op_o,
    output md_act_e                          act_o,
    output md_mshr_t                         mshr_o,
    output md_set_t                          set_o,
    output md_way_t                          way_o,
    output md_tag_row_t                      row_o,
    output logic                             wr_tag_o,
    output logic                             wr_data_o,
    output line_data_t                       line_o,
    output logic                             modified_o,
    // Parent hints of a set
    input  md_set_t                          read_set_i,
    output md_way_mask_t                     seen_o,
    // MSHR table
    input  mshr_mask_t                       mshr_valid_i,
    input  mshr_mask_t                       mshr_dirty_i,
    input  mshr_mask_t                       mshr_verified_i,
    input  line_data_t    [  NumMdMshrs-1:0] mshr_data_i,
    output md_mshr_t                         free_mshr_o,
    output logic                             mshr_cmd_valid_o,
    output md_mshr_cmd_t                     mshr_cmd_o,
    // Parking
    output logic                             park_push_o,
    output md_mshr_t                         park_mshr_o,
    output md_op_t                           park_op_o,
    // Results
    output logic          [NumMdClients-1:0] rsp_valid_o,
    output md_rsp_t       [NumMdClients-1:0] rsp_o,
    output logic                             walk_rsp_valid_o,
    output md_walk_rsp_t                     walk_rsp_o,
    output mshr_mask_t                       walk_rsp_to_o,
    output logic                             sweep_found_o,
    output logic                             client_done_o,
    output md_op_t                           client_done_op_o,
    // Errors
    output logic                             err_valid_o,
    output err_report_t                      err_o,
    output region_mask_t                     region_lock_o
);

  // Stage 4 registers
  logic          p4_valid_q;
  md_op_t        p4_op_q;
  md_act_e       p4_act_q;
  md_set_t       p4_set_q;
  logic          p4_wr_tag_q;
  logic          p4_wr_data_q;
  logic          p4_evict_q;
  logic          p4_err_q;
  region_mask_t  p4_lock_q;
  logic          p4_left_q;
  logic          p4_clear_hints_q;
  md_mshr_t      p4_mshr_q;
  md_way_t       p4_way_q;
  md_tag_row_t   p4_row_q;
  line_data_t    p4_line_q;
  logic          p4_raise_q;
  raise_groups_t p4_raise_carry_q;
  minor_sums_t   p4_minor_sums_q;
  logic          p4_modified_q;
  logic          p4_overflow_q;
  md_line_t      p4_evict_line_q;
  set_group_t    p4_left_group_q;
  parent_hash_t  p4_left_hash_q;
  parent_hash_t  p4_child_hash_q;
  region_mask_t  p4_op_regions_q;
  region_t       p4_op_region_q;
  region_mask_t  p4_evict_regions_q;
  region_t       p4_evict_region_q;
  line_data_t    p4_evict_data_q;
  err_class_e    p4_err_cls_q;
  line_addr_t    p4_err_addr_q;
  md_links_t     p4_op_links_q;
  md_links_t     p4_evict_links_q;
  logic          p4_respond_q;
  mshr_mask_t    p4_walk_to_q;

  // Operations that the stage answers
  function automatic logic answers(md_pop_e pop, md_act_e act);
    return pop == PopDone || (pop == PopAccess &&
        (act == ActCache || act == ActMshr || act == ActFail || act == ActZeroNew));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q       <= 1'b0;
      p4_op_q          <= '0;
      p4_act_q         <= ActNone;
      p4_set_q         <= '0;
      p4_wr_tag_q      <= 1'b0;
      p4_wr_data_q     <= 1'b0;
      p4_evict_q       <= 1'b0;
      p4_err_q         <= 1'b0;
      p4_lock_q        <= '0;
      p4_left_q        <= 1'b0;
      p4_clear_hints_q <= 1'b0;
      p4_raise_q       <= 1'b0;
      p4_respond_q     <= 1'b0;
      p4_walk_to_q     <= '0;
    end else begin
      p4_valid_q <= in_valid_i;
      // Answer and the MSHR a walk answer goes to, decided a stage early so
      // that the answer enables start from flops
      p4_respond_q <= in_valid_i && answers(in_op_i.pop, in_act_i);
      p4_walk_to_q <= (in_valid_i && answers(
          in_op_i.pop, in_act_i
      ) && in_op_i.dst == DstWalk) ? mshr_mask_t'(1) << in_op_i.mshr : '0;
      if (in_valid_i) begin
        p4_raise_q       <= in_raise_i;
        p4_op_q          <= in_op_i;
        p4_act_q         <= in_act_i;
        p4_set_q         <= md_line_set(in_op_i.line);
        p4_wr_tag_q      <= in_wr_tag_i;
        p4_wr_data_q     <= in_wr_data_i;
        p4_evict_q       <= in_evict_i;
        p4_err_q         <= in_err_i;
        p4_lock_q        <= in_lock_i;
        p4_left_q        <= in_left_i;
        p4_clear_hints_q <= in_clear_hints_i;
      end else begin
        p4_left_q        <= 1'b0;
        p4_clear_hints_q <= 1'b0;
        p4_wr_tag_q      <= 1'b0;
        p4_wr_data_q     <= 1'b0;
        p4_evict_q       <= 1'b0;
        p4_err_q         <= 1'b0;
        p4_lock_q        <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      p4_mshr_q          <= in_mshr_i;
      p4_way_q           <= in_way_i;
      p4_row_q           <= in_row_i;
      p4_line_q          <= in_line_i;
      p4_raise_carry_q   <= in_raise_carry_i;
      p4_minor_sums_q    <= in_minor_sums_i;
      p4_modified_q      <= in_modified_i;
      p4_overflow_q      <= in_overflow_i;
      p4_evict_line_q    <= in_evict_line_i;
      p4_left_group_q    <= md_child_group(in_left_line_i);
      p4_left_hash_q     <= md_parent_hash(in_left_line_i);
      p4_child_hash_q    <= md_child_hash(in_op_i.line);
      // Regions of the lines that the MSHR commands name, decoded a stage early
      p4_op_regions_q    <= md_line_regions(in_op_i.line);
      p4_op_region_q     <= md_line_region(in_op_i.line);
      p4_evict_regions_q <= md_line_regions(in_evict_line_i);
      p4_evict_region_q  <= md_line_region(in_evict_line_i);
      p4_evict_data_q    <= in_evict_data_i;
      p4_op_links_q      <= in_op_links_i;
      p4_evict_links_q   <= in_evict_links_i;
      p4_err_cls_q       <= in_err_cls_i;
      p4_err_addr_q      <= in_err_addr_i;
    end
  end

  // Parent hints, written with the tag row. An installed leaf or node had its
  // parent cached when it was checked against it.

  nhn_md_hint u_hint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(p4_valid_q && p4_clear_hints_q),
      .left_i(p4_valid_q && p4_left_q),
      .left_group_i(p4_left_group_q),
      .left_hash_i(p4_left_hash_q),
      .install_i(p4_valid_q && p4_op_q.pop == PopInstall && p4_act_q == ActCache),
      .set_i(p4_set_q),
      .way_i(p4_way_q),
      .seen_i(mshr_verified_i[p4_mshr_q] && (md_line_kind(
          p4_op_q.line
      ) == MdKindLeaf || md_line_kind(
          p4_op_q.line
      ) == MdKindNode)),
      .child_hash_i(p4_child_hash_q),
      .read_set_i(read_set_i),
      .seen_o(seen_o)
  );


  assign valid_o   = p4_valid_q;
  assign op_o      = p4_op_q;
  assign act_o     = p4_act_q;
  assign mshr_o    = p4_mshr_q;
  assign set_o     = p4_set_q;
  assign way_o     = p4_way_q;
  assign row_o     = p4_row_q;
  assign wr_tag_o  = p4_wr_tag_q;
  assign wr_data_o = p4_wr_data_q;
  // Raise the counter from the carry that stage 3 found
  line_data_t line;

  assign line = p4_line_q ^ LineW'(md_raise_mask(p4_raise_carry_q, p4_line_q));
  assign line_o = line;
  assign modified_o = p4_modified_q;

  logic       respond;
  logic       fail;
  md_mshr_t   free_mshr_q;

  // Lowest free MSHR for the next cycle. An entry taken now is left out, and
  // one that frees now is offered a cycle later, as the free count has it.
  logic       alloc;
  mshr_mask_t free_next;
  md_mshr_t   free_next_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t free_next_onehot;
  logic       free_next_any;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc = mshr_cmd_valid_o &&
      (mshr_cmd_o.cmd == MshrFetch || mshr_cmd_o.cmd == MshrZero || mshr_cmd_o.cmd == MshrEvict);

  always_comb begin
    free_next = ~mshr_valid_i;
    if (alloc) free_next[mshr_cmd_o.idx] = 1'b0;
  end

  nhn_prio_enc #(
      .N(NumMdMshrs)
  ) u_free (
      .req_i   (free_next),
      .onehot_o(free_next_onehot),
      .idx_o   (free_next_idx),
      .valid_o (free_next_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_mshr_q <= '0;
    end else begin
      free_mshr_q <= free_next_idx;
    end
  end

  assign fail = p4_act_q == ActFail;
  assign respond = p4_respond_q;

  always_comb begin
    rsp_valid_o = '0;
    rsp_o = '0;
    for (int c = 0; c < NumMdClients; c++) begin
      rsp_o[c] = '{
          tag: p4_op_q.tag,
          data: fail ? '0 : line,
          fail: fail,
          overflow: p4_overflow_q && !fail && p4_op_q.pop == PopAccess
      };
    end
    if (respond && p4_op_q.dst == DstSer) rsp_valid_o[MdClientSer] = 1'b1;
    if (respond && p4_op_q.dst == DstInit) rsp_valid_o[MdClientInit] = 1'b1;
  end

  assign walk_rsp_valid_o = respond && p4_op_q.dst == DstWalk;
  // Select a walk's field here, off the correction. Only a raised counter
  // is taken from the raised line, to keep the sum of a key ID version off
  // the raise.
  walk_value_t walk_field;
  node_ctr_t   walk_raised;
  walk_value_t walk_value;

  assign walk_field = md_walk_field(
      p4_op_q.field, p4_op_q.idx[MdWordW-1:0], p4_line_q, p4_minor_sums_q
  );
  assign walk_raised = node_ctr(line, p4_op_q.idx[TreeSlotW-1:0]);
  assign walk_value = (p4_raise_q && p4_op_q.field == FieldCtr) ? walk_value_t'(walk_raised) :
      walk_field;
  assign walk_rsp_o = '{idx: p4_op_q.mshr, value: walk_value, fail: fail};
  assign walk_rsp_to_o = p4_walk_to_q;

  // Park on the line's MSHR, which a miss allocates first
  assign park_push_o = p4_valid_q && (p4_act_q == ActPark || p4_act_q == ActFetch);
  assign park_mshr_o = (p4_act_q == ActFetch) ? free_mshr_q : p4_mshr_q;
  always_comb begin
    park_op_o        = p4_op_q;
    park_op_o.replay = 1'b0;
  end

  // MSHR commands
  always_comb begin
    mshr_cmd_valid_o = 1'b0;
    mshr_cmd_o = '{
        cmd: MshrNone,
        idx: p4_mshr_q,
        line: p4_op_q.line,
        regions: p4_op_regions_q,
        region: p4_op_region_q,
        data: line,
        dirty: 1'b0,
        client: p4_op_q.dst != DstWalk,
        links: p4_op_links_q
    };
    if (p4_valid_q) begin
      case (p4_act_q)
        ActFetch: begin
          mshr_cmd_valid_o = 1'b1;
          mshr_cmd_o.cmd   = MshrFetch;
          mshr_cmd_o.idx   = free_mshr_q;
        end
        ActZeroNew: begin
          mshr_cmd_valid_o = 1'b1;
          mshr_cmd_o.cmd   = MshrZero;
          mshr_cmd_o.idx   = free_mshr_q;
          mshr_cmd_o.data  = '0;
          mshr_cmd_o.dirty = 1'b1;
        end
        ActMshr: begin
          mshr_cmd_valid_o = p4_modified_q;
          mshr_cmd_o.cmd   = MshrApply;
          mshr_cmd_o.dirty = 1'b1;
        end
        default: ;
      endcase
      if (p4_op_q.pop == PopInstall) begin
        mshr_cmd_valid_o  = 1'b1;
        mshr_cmd_o.client = 1'b0;
        if (p4_evict_q) begin
          mshr_cmd_o.cmd = MshrEvict;
          mshr_cmd_o.line = p4_evict_line_q;
          mshr_cmd_o.links = p4_evict_links_q;
          mshr_cmd_o.regions = p4_evict_regions_q;
          mshr_cmd_o.region = p4_evict_region_q;
          mshr_cmd_o.data = p4_evict_data_q;
          mshr_cmd_o.dirty = 1'b1;
        end else if (p4_act_q == ActCache || !mshr_dirty_i[p4_mshr_q]) begin
          mshr_cmd_o.cmd = MshrRelease;
        end else begin
          // No clean way: write the line back from its MSHR at once
          mshr_cmd_o.cmd   = MshrEvict;
          mshr_cmd_o.data  = mshr_data_i[p4_mshr_q];
          mshr_cmd_o.dirty = 1'b1;
        end
      end
      if (p4_op_q.pop == PopSweep && p4_evict_q) begin
        mshr_cmd_valid_o = 1'b1;
        mshr_cmd_o.cmd = MshrEvict;
        mshr_cmd_o.idx = free_mshr_q;
        mshr_cmd_o.line = p4_evict_line_q;
        mshr_cmd_o.links = p4_evict_links_q;
        mshr_cmd_o.regions = p4_evict_regions_q;
        mshr_cmd_o.region = p4_evict_region_q;
        mshr_cmd_o.data = p4_evict_data_q;
        mshr_cmd_o.dirty = 1'b1;
        mshr_cmd_o.client = 1'b0;
      end
    end
  end

  assign sweep_found_o = p4_valid_q && p4_op_q.pop == PopSweep && p4_wr_tag_q;

  assign client_done_o = respond && p4_op_q.dst != DstWalk;
  assign client_done_op_o = p4_op_q;

  assign err_valid_o = p4_valid_q && p4_err_q;
  assign err_o = '{cls: p4_err_cls_q, addr: p4_err_addr_q, keyid: '0, port: '0};
  assign region_lock_o = p4_valid_q ? p4_lock_q : '0;

  assign free_mshr_o = free_mshr_q;

  `NHN_ASSERT(raise_mask_adds_one, p4_valid_q && p4_raise_q |-> line == md_raise(
                                   p4_op_q.acc, p4_op_q.idx[TreeSlotW-1:0], p4_line_q), clk_i,
              rst_ni)
  `NHN_ASSERT(version_from_sums,
              walk_rsp_valid_o && p4_op_q.field == FieldVersion |-> walk_value == leaf_version(
              p4_line_q), clk_i, rst_ni)
  `NHN_ASSERT(raise_carry_only_on_raise, p4_valid_q |-> (p4_raise_carry_q != '0) == p4_raise_q,
              clk_i, rst_ni)
  `NHN_ASSERT(respond_as_decided, respond == (p4_valid_q && answers(p4_op_q.pop, p4_act_q)), clk_i,
              rst_ni)
  `NHN_ASSERT(walk_rsp_to_entry,
              walk_rsp_to_o == (walk_rsp_valid_o ? mshr_mask_t'(1) << p4_op_q.mshr : '0), clk_i,
              rst_ni)
  `NHN_ASSERT(
      walk_raises_its_field,
      walk_rsp_valid_o && p4_raise_q |-> p4_op_q.acc == AccIncrCtr && p4_op_q.field == FieldCtr,
      clk_i, rst_ni)
  `NHN_ASSERT(
      alloc_has_free_mshr,
      p4_valid_q && (p4_act_q == ActFetch || p4_act_q == ActZeroNew || (p4_op_q.pop == PopSweep && p4_evict_q)) |-> !mshr_valid_i[free_mshr_q],
      clk_i, rst_ni)

endmodule
