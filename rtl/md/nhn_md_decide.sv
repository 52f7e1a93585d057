// Metadata cache victim and action choice

`include "nhn_assert.svh"

module nhn_md_decide
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Operation in stage 2 and what stage 1 found
    input  logic         valid_i,
    // The decision uses the kind, line and flags of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input  md_op_t       op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  md_tag_row_t  row_i,
    input  md_way_mask_t ce_i,
    input  md_way_mask_t ue_i,
    input  logic         mshr_hit_i,
    input  logic         mshr_ready_i,
    input  logic         mshr_writeback_i,
    input  logic         mshr_fail_i,
    input  logic         park_empty_i,
    input  logic         mshr_client_i,
    input  logic         mshr_dirty_i,
    input  region_mask_t region_locked_i,
    // Region of the line and whether it is a level-7 node
    input  region_t      line_region_i,
    input  logic         line_top_i,
    input  md_way_mask_t pin_way_i,
    input  logic         self_pinned_i,
    input  md_way_mask_t parent_seen_i,
    // Decision
    output md_act_e      act_o,
    output md_way_t      way_o,
    output logic         read_o,
    output md_tag_row_t  row_o,
    output logic         wr_tag_o,
    output logic         evict_o,
    output md_line_t     evict_line_o,
    output logic         replace_node_o,
    output logic         tag_ce_o
);

  md_set_t      set;
  logic         hit;
  md_way_mask_t hit_mask;
  md_way_mask_t usable;
  md_way_t      hit_way;
  logic         locked;
  logic         zero;
  md_way_mask_t pinned;
  logic         self_pinned;

  assign set = md_line_set(op_i.line);

  always_comb begin
    usable   = '0;
    hit_mask = '0;
    for (int w = 0; w < MdWays; w++) begin
      usable[w]   = row_i[w].valid && !ue_i[w];
      hit_mask[w] = usable[w] && row_i[w].tag == md_line_ctag(op_i.line);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  md_way_mask_t hit_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  // A clear reads rows that were never written
  md_way_mask_t hit_req;

  assign hit_req = (valid_i && op_i.pop != PopClear) ? hit_mask : '0;

  nhn_prio_enc #(
      .N(MdWays)
  ) u_hit_way (
      .req_i   (hit_req),
      .onehot_o(hit_onehot),
      .idx_o   (hit_way),
      .valid_o (hit)
  );

  // Ways and the installed line held by a pin
  assign pinned      = pin_way_i & usable;
  assign self_pinned = self_pinned_i;

  assign tag_ce_o    = ce_i != '0;

  // Let the zero node of an initialization through, because the region's lock
  // clears only after it
  assign zero        = op_i.acc == AccZero;
  assign locked      = region_locked_i[line_region_i] && !line_top_i && !zero;

  // Way classes for the victim and sweep choices
  md_way_mask_t invalid_ways;
  md_way_mask_t clean_ways;
  md_way_mask_t mac_ways;
  md_way_mask_t parent_ways;
  md_way_mask_t dirty_ways;
  md_way_mask_t pick;
  logic         client_line;
  md_way_t      pick_way;
  logic         pick_any;
  /* verilator lint_off UNUSEDSIGNAL */
  md_way_mask_t pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int w = 0; w < MdWays; w++) begin
      invalid_ways[w] = !usable[w];
      clean_ways[w] = usable[w] && !row_i[w].dirty && !pinned[w];
      dirty_ways[w] = usable[w] && row_i[w].dirty && !pinned[w];
      mac_ways[w]     = dirty_ways[w] && (row_i[w].kind == MdKindDataMac ||
                                          row_i[w].kind == MdKindLeafMac);
      parent_ways[w]  = dirty_ways[w] && parent_seen_i[w] &&
          (row_i[w].kind == MdKindLeaf || row_i[w].kind == MdKindNode);
    end
  end

  // Install: invalid, then clean, then for client lines a dirty MAC line, a
  // dirty leaf or node whose parent is cached, whose write-back raises a
  // cached counter, and any dirty line. A pinned line must stay, so it takes
  // a dirty way even after a write-back left its MSHR without the client
  // mark. A clean sweep writes back one dirty way.
  assign client_line = mshr_client_i || self_pinned;

  always_comb begin
    pick = '0;
    if (op_i.pop == PopInstall) begin
      if (invalid_ways != '0) pick = invalid_ways;
      else if (clean_ways != '0) pick = clean_ways;
      else if (client_line && mac_ways != '0) pick = mac_ways;
      else if (client_line && parent_ways != '0) pick = parent_ways;
      else if (client_line) pick = dirty_ways;
    end else if (op_i.pop == PopSweep && op_i.clean) begin
      pick = dirty_ways;
    end
    if (!valid_i) pick = '0;
  end

  nhn_prio_enc #(
      .N(MdWays)
  ) u_pick_way (
      .req_i   (pick),
      .onehot_o(pick_onehot),
      .idx_o   (pick_way),
      .valid_o (pick_any)
  );

  always_comb begin
    act_o          = ActNone;
    way_o          = hit_way;
    read_o         = 1'b0;
    row_o          = row_i;
    wr_tag_o       = tag_ce_o || (ue_i != '0);
    evict_o        = 1'b0;
    evict_line_o   = '0;
    replace_node_o = 1'b0;

    // Ways with an uncorrectable tag are dropped
    for (int w = 0; w < MdWays; w++) begin
      if (ue_i[w]) row_o[w] = '0;
    end

    case (op_i.pop)
      PopAccess: begin
        if (op_i.fail || locked) begin
          act_o = ActFail;
        end else if (hit) begin
          act_o  = ActCache;
          read_o = 1'b1;
        end else if (mshr_hit_i) begin
          if (op_i.replay || (mshr_ready_i && park_empty_i)) begin
            act_o = mshr_fail_i ? ActFail : ActMshr;
          end else if (op_i.acc == AccRead && mshr_writeback_i && park_empty_i) begin
            // Read a line under write-back from its MSHR. Changes wait for
            // the write response.
            act_o = ActMshr;
          end else begin
            act_o = ActPark;
          end
        end else if (op_i.acc == AccZero) begin
          act_o = ActZeroNew;
        end else begin
          act_o = ActFetch;
        end
      end
      PopInstall: begin
        act_o = ActNone;
        if (pick_any) begin
          way_o = pick_way;
          act_o = ActCache;
          row_o[way_o] = '{
              valid: 1'b1,
              dirty: mshr_dirty_i,
              kind: md_line_kind(op_i.line),
              tag: md_line_ctag(op_i.line)
          };
          wr_tag_o = 1'b1;
          evict_line_o = md_way_line(row_i[way_o].tag, set);
          replace_node_o = usable[way_o] && row_i[way_o].kind == MdKindNode;
          if (dirty_ways[way_o]) begin
            read_o  = 1'b1;
            evict_o = 1'b1;
          end
        end
      end
      PopSweep: begin
        if (op_i.clean) begin
          // Write back one dirty way and drop the clean ones
          for (int w = 0; w < MdWays; w++) begin
            if (clean_ways[w]) row_o[w].valid = 1'b0;
          end
          if (pick_any) begin
            way_o              = pick_way;
            read_o             = 1'b1;
            evict_o            = 1'b1;
            evict_line_o       = md_way_line(row_i[way_o].tag, set);
            row_o[way_o].valid = 1'b0;
          end
          wr_tag_o = wr_tag_o || (usable != '0);
        end else begin
          // Drop the region's lines without write-back
          for (int w = 0; w < MdWays; w++) begin
            if (usable[w] && md_line_region(
                    md_way_line(row_i[w].tag, set)
                ) == op_i.region && !md_is_top(
                    md_way_line(row_i[w].tag, set)
                )) begin
              row_o[w].valid = 1'b0;
              wr_tag_o = 1'b1;
            end
          end
        end
      end
      PopClear: begin
        row_o = '0;
        wr_tag_o = 1'b1;
      end
      default: ;
    endcase
  end

  `NHN_ASSERT(install_misses, valid_i && op_i.pop == PopInstall |-> !hit, clk_i, rst_ni)
  `NHN_ASSERT(one_hit_way, valid_i |-> $onehot0(hit_mask), clk_i, rst_ni)
  `NHN_ASSERT(line_in_cache_or_mshr, valid_i && op_i.pop == PopAccess && hit |-> !mshr_hit_i,
              clk_i, rst_ni)
  `NHN_ASSERT(pinned_line_finds_way,
              valid_i && op_i.pop == PopInstall && self_pinned |-> act_o == ActCache, clk_i, rst_ni)
  `NHN_ASSERT(no_pin_in_sweep, valid_i && op_i.pop == PopSweep |-> pinned == '0, clk_i, rst_ni)

endmodule
