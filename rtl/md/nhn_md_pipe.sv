// Metadata cache pipeline

`include "nhn_assert.svh"

module nhn_md_pipe
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Issue
    input  logic                            issue_valid_i,
    input  md_op_t                          issue_op_i,
    output logic                            issue_ready_o,
    output logic         [   PipeDepth-1:0] busy_valid_o,
    output md_set_t      [   PipeDepth-1:0] busy_set_o,
    output logic         [   PipeDepth-1:0] busy_access_o,
    // MSHR table
    input  mshr_mask_t                      mshr_valid_i,
    input  md_line_t     [  NumMdMshrs-1:0] mshr_line_i,
    input  mshr_mask_t                      mshr_take_cmd_i,
    input  mshr_mask_t                      mshr_ready_i,
    input  mshr_mask_t                      mshr_writeback_i,
    input  mshr_mask_t                      mshr_verified_i,
    input  mshr_mask_t                      mshr_fail_i,
    input  mshr_mask_t                      mshr_dirty_i,
    input  mshr_mask_t                      mshr_client_i,
    input  line_data_t   [  NumMdMshrs-1:0] mshr_data_i,
    input  mshr_mask_t                      park_empty_i,
    output logic                            mshr_cmd_valid_o,
    output md_mshr_cmd_t                    mshr_cmd_o,
    // Parking
    output logic                            park_push_o,
    output md_mshr_t                        park_mshr_o,
    output md_op_t                          park_op_o,
    // Results
    output logic         [NumMdClients-1:0] rsp_valid_o,
    output md_rsp_t      [NumMdClients-1:0] rsp_o,
    output logic                            walk_rsp_valid_o,
    output md_walk_rsp_t                    walk_rsp_o,
    output mshr_mask_t                      walk_rsp_to_o,
    output logic                            sweep_found_o,
    output logic                            client_done_o,
    output logic                            lookup_hit_o,
    output logic                            lookup_miss_o,
    output md_op_t                          client_done_op_o,
    // Pinned key ID lines, never chosen as victims
    input  logic         [     NumPins-1:0] pin_valid_i,
    input  md_line_t     [     NumPins-1:0] pin_line_i,
    // Configuration
    input  axi_addr_t                       md_base_i,
    input  region_mask_t                    region_locked_i,
    input  region_mask_t                    region_encrypted_i,
    // Errors
    output logic                            err_valid_o,
    output err_report_t                     err_o,
    output region_mask_t                    region_lock_o
);

  typedef logic [MdWordsPerLine-1:0][MdWordCodeW-1:0] data_code_t;
  typedef logic [MdWays-1:0][MdTagCodeW-1:0] tag_code_t;

  // Stage registers
  logic                              p0_valid_q;
  md_op_t                            p0_op_q;
  logic                              p1_valid_q;
  md_op_t                            p1_op_q;
  logic                              p1_held_q;
  tag_code_t                         p1_hold_q;
  logic                              p1_fwd_q;
  md_tag_row_t                       p1_fwd_row_q;
  logic                              p2_valid_q;
  md_op_t                            p2_op_q;
  md_tag_row_t                       p2_row_q;
  md_way_mask_t                      p2_ce_q;
  md_way_mask_t                      p2_ue_q;
  logic                              p2_mshr_hit_q;
  md_mshr_t                          p2_mshr_q;
  logic                              p2_mshr_ready_q;
  logic                              p2_mshr_writeback_q;
  md_way_mask_t                      p2_seen_q;
  logic                              p3_replace_node_q;
  logic                              p3_left_node;
  md_line_t                          p3_left_line;
  logic                              p3_clear_hints;

  logic                              p2_mshr_fail_q;
  region_t                           p2_region_q;
  logic                              p2_top_q;
  region_t                           p3_region_q;
  logic                              p3_top_q;
  logic                              p2_park_empty_q;
  logic                              p2_mshr_client_q;
  logic                              p2_mshr_dirty_q;
  md_way_mask_t                      p2_pin_way_q;
  logic                              p2_self_pinned_q;
  logic                              p3_valid_q;
  md_op_t                            p3_op_q;
  md_mshr_t                          p3_mshr_q;
  md_act_e                           p3_act_q;
  md_way_t                           p3_way_q;
  logic                              p3_read_q;
  md_tag_row_t                       p3_row_q;
  logic                              p3_wr_tag_q;
  logic                              p3_evict_q;
  md_line_t                          p3_evict_line_q;
  logic                              p3_tag_ce_q;
  logic                              p3_tag_ue_q;
  logic                              p3_lost_q;
  logic                              p3_fwd_q;
  logic                              p3_near_q;
  logic                              p3_drop_q;
  logic                              p3_drop_fail_q;
  line_data_t                        p3_fwd_line_q;
  logic                              p3_ahead_line_q;
  logic                              p3_ahead_set_q;
  md_links_t                         p3_op_links_q;

  // Stage 4, held in its own module
  logic                              p4_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  md_op_t                            p4_op;
  /* verilator lint_on UNUSEDSIGNAL */
  md_act_e                           p4_act;
  md_mshr_t                          p4_mshr;
  md_set_t                           p4_set;
  md_way_t                           p4_way;
  md_tag_row_t                       p4_row;
  logic                              p4_wr_tag;
  logic                              p4_wr_data;
  line_data_t                        p4_line;
  logic                              p4_modified;

  // Stage control
  logic                              p0_move;
  logic                              p1_move;
  logic                              p2_stall;
  logic                              p2_read;
  md_way_t                           p2_read_way;

  // Tag array
  logic                              tag_en;
  logic                              tag_we;
  md_set_t                           tag_addr;
  tag_code_t                         tag_wdata;
  tag_code_t                         tag_rdata;
  tag_code_t                         p1_code;
  md_tag_row_t                       p1_row;
  md_way_mask_t                      p1_ce;
  md_way_mask_t                      p1_ue;
  logic                              p1_fwd_now;
  logic                              p1_fwd;
  md_tag_row_t                       p1_fwd_row;
  md_way_mask_t                      p1_seen;
  logic                              p1_mshr_hit;
  md_mshr_t                          p1_mshr;

  // Data array
  logic                              data_en;
  logic                              data_we;
  logic         [ MdSetW+MdWayW-1:0] data_addr;
  data_code_t                        data_wdata;
  data_code_t                        data_rdata;
  line_data_t                        p3_ram_line;
  logic         [MdWordsPerLine-1:0] p3_word_ce;
  logic         [MdWordsPerLine-1:0] p3_word_ue;

  // Pipeline occupancy for the issue interlock. Accesses to a set may follow
  // accesses to it, because every stage takes the tag row and the line that
  // the accesses ahead leave.
  assign busy_valid_o = {p4_valid, p3_valid_q, p2_valid_q, p1_valid_q, p0_valid_q};
  assign busy_set_o = {
    p4_set,
    md_line_set(p3_op_q.line),
    md_line_set(p2_op_q.line),
    md_line_set(p1_op_q.line),
    md_line_set(p0_op_q.line)
  };
  assign busy_access_o = {
    p4_valid && p4_op.pop == PopAccess,
    p3_valid_q && p3_op_q.pop == PopAccess,
    p2_valid_q && p2_op_q.pop == PopAccess,
    p1_valid_q && p1_op_q.pop == PopAccess,
    p0_valid_q && p0_op_q.pop == PopAccess
  };

  // Move stage 0 only when stage 1 surely moves or is empty. The check leaves
  // out the stage 2 decision, so the issue handshake starts from flops, and
  // it costs a bubble only when stage 4 writes data under a stage 2 that
  // reads none.
  logic p2_fwd;

  assign p1_move = p1_valid_q && !(p2_valid_q && p2_stall);
  assign p0_move = p0_valid_q && !p4_wr_tag &&
      (!p1_valid_q || !(p2_valid_q && !p2_fwd && p4_valid && p4_wr_data));
  assign issue_ready_o = !p0_valid_q || p0_move;

  // Tag array: reads for stage 0 while no tag is written, writes from the
  // last stage. Stage 1 takes the row read as its operation moved in.
  assign tag_we = p4_valid && p4_wr_tag;
  assign tag_en = tag_we || p0_valid_q;
  assign tag_addr = tag_we ? p4_set : md_line_set(p0_op_q.line);

  for (genvar w = 0; w < MdWays; w++) begin : g_tag_code
    nhn_secded_enc #(
        .DataW(MdTagEntryW)
    ) u_enc (
        .data_i(p4_row[w]),
        .code_o(tag_wdata[w])
    );

    nhn_secded_dec #(
        .DataW(MdTagEntryW)
    ) u_dec (
        .code_i(p1_code[w]),
        .data_o(p1_row[w]),
        .ce_o  (p1_ce[w]),
        .ue_o  (p1_ue[w])
    );
  end

  nhn_ram_sp #(
      .Depth(MdSets),
      .Width(MdTagRowW)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .en_i   (tag_en),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wdata_i(tag_wdata),
      .rdata_o(tag_rdata)
  );

  // Stage 1: decode the tag row and look up the MSHRs
  assign p1_code = p1_held_q ? p1_hold_q : tag_rdata;

  // Stage 1 lookups in the MSHRs and the pins. The pins are compared with
  // the row and the line a stage early, so that the victim choice starts from
  // flops. Only installs and sweeps use them, and neither shares the pipeline
  // with a key ID update of its set, so a pin set meanwhile never names a way
  // of their row.
  md_way_mask_t p1_pin_way;
  logic         p1_self_pinned;

  nhn_md_lookup u_lookup (
      .op_i         (p1_op_q),
      .row_i        (p1_fwd ? p1_fwd_row : p1_row),
      .mshr_valid_i (mshr_valid_i),
      .mshr_line_i  (mshr_line_i),
      .pin_valid_i  (pin_valid_i),
      .pin_line_i   (pin_line_i),
      .mshr_hit_o   (p1_mshr_hit),
      .mshr_o       (p1_mshr),
      .pin_way_o    (p1_pin_way),
      .self_pinned_o(p1_self_pinned)
  );

  // A replay of the line's MSHR issued just behind has left its list already,
  // but it is older than this access, which must park behind it
  logic p1_replay_behind;

  assign p1_replay_behind = p0_valid_q && p0_op_q.replay && p0_op_q.line == p1_op_q.line;

  // Stage 0: registered issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p0_op_q    <= '0;
    end else begin
      if (issue_valid_i && issue_ready_o) begin
        p0_valid_q <= 1'b1;
        p0_op_q    <= issue_op_i;
      end else if (p0_move) begin
        p0_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_op_q    <= '0;
      p1_held_q  <= 1'b0;
    end else begin
      if (p0_move) begin
        p1_valid_q <= 1'b1;
        p1_op_q    <= p0_op_q;
      end else if (p1_move) begin
        p1_valid_q <= 1'b0;
      end
      p1_held_q <= p1_valid_q && !p1_move;
    end
  end

  // Copy every row read while nothing is held, so that the stall of stage 2
  // stays off the enable. The copy is used only once stage 1 held.
  always_ff @(posedge clk_i) begin
    if (!p1_held_q) begin
      p1_hold_q <= tag_rdata;
    end
  end

  // Forward a tag row written under stage 1. An operation reaches stage 1
  // behind a read that hit, and that read rewrites the row when its data turns
  // out uncorrectable, so the row stage 1 read is stale.
  assign p1_fwd_now = p1_valid_q && tag_we && p4_set == md_line_set(p1_op_q.line);
  assign p1_fwd = p1_fwd_now || p1_fwd_q;
  assign p1_fwd_row = p1_fwd_now ? p4_row : p1_fwd_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_fwd_q <= 1'b0;
    end else begin
      p1_fwd_q <= p1_fwd && !p0_move && !p1_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_fwd_now) begin
      p1_fwd_row_q <= p4_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_op_q    <= '0;
    end else if (!(p2_valid_q && p2_stall)) begin
      p2_valid_q <= p1_move;
      if (p1_move) begin
        p2_op_q <= p1_op_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_move) begin
      p2_row_q            <= p1_fwd ? p1_fwd_row : p1_row;
      p2_ce_q             <= (p1_op_q.pop == PopClear || p1_fwd) ? '0 : p1_ce;
      p2_ue_q             <= (p1_op_q.pop == PopClear || p1_fwd) ? '0 : p1_ue;
      p2_mshr_hit_q       <= p1_mshr_hit;
      p2_mshr_q           <= p1_mshr;
      p2_mshr_ready_q     <= mshr_ready_i[p1_mshr];
      p2_mshr_writeback_q <= mshr_writeback_i[p1_mshr];
      p2_seen_q           <= p1_seen;
      p2_mshr_fail_q      <= mshr_fail_i[p1_mshr];
      p2_park_empty_q     <= park_empty_i[p1_mshr] && !p1_replay_behind;
      p2_mshr_client_q    <= mshr_client_i[p1_mshr];
      p2_mshr_dirty_q     <= mshr_dirty_i[p1_mshr];
      p2_pin_way_q        <= p1_pin_way;
      p2_self_pinned_q    <= p1_self_pinned;
      // Region of the line, decoded a stage early for the lock checks
      p2_region_q         <= md_line_region(p1_op_q.line);
      p2_top_q            <= md_is_top(p1_op_q.line);
    end else if (p2_valid_q && tag_we && p4_set == md_line_set(
            p2_op_q.line
        ) && p2_op_q.pop == PopAccess) begin
      // Take a row written while this access waits for the data array
      p2_row_q <= p4_row;
      p2_ce_q  <= '0;
      p2_ue_q  <= '0;
    end
  end

  // Stage 3 outcome
  logic          p3_modified;
  logic          p3_overflow;
  logic          p3_raise;
  raise_groups_t p3_raise_carry;
  minor_sums_t   p3_minor_sums;
  md_act_e       p3_act;
  md_tag_row_t   p3_row;
  logic          p3_wr_tag;
  logic          p3_wr_data;
  logic          p3_evict;
  logic          p3_err;
  err_class_e    p3_err_cls;
  line_addr_t    p3_err_addr;
  region_mask_t  p3_lock;
  line_data_t    p3_out_line;
  md_mshr_t      p3_mshr;
  md_mshr_t      p4_free_mshr;

  // Stage 2: compare tags, choose the action and the data read
  md_set_t       p2_set;
  logic          p2_decided_read;
  md_act_e       p2_act;
  md_way_t       p2_way;
  md_tag_row_t   p2_new_row;
  logic          p2_wr_tag;
  logic          p2_evict;
  md_line_t      p2_evict_line;
  logic          p2_replace_node;
  logic          p2_tag_ce;

  assign p2_set = md_line_set(p2_op_q.line);

  nhn_md_decide u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (p2_valid_q),
      .op_i            (p2_op_q),
      .row_i           (p2_row_q),
      .ce_i            (p2_ce_q),
      .ue_i            (p2_ue_q),
      .mshr_hit_i      (p2_mshr_hit_q),
      .mshr_ready_i    (p2_mshr_ready_q),
      .mshr_writeback_i(p2_mshr_writeback_q),
      .mshr_fail_i     (p2_mshr_fail_q),
      .park_empty_i    (p2_park_empty_q),
      .mshr_client_i   (p2_mshr_client_q),
      .mshr_dirty_i    (p2_mshr_dirty_q),
      .region_locked_i (region_locked_i),
      .line_region_i   (p2_region_q),
      .line_top_i      (p2_top_q),
      .pin_way_i       (p2_pin_way_q),
      .self_pinned_i   (p2_self_pinned_q),
      .parent_seen_i   (p2_seen_q),
      .act_o           (p2_act),
      .way_o           (p2_way),
      .read_o          (p2_decided_read),
      .row_o           (p2_new_row),
      .wr_tag_o        (p2_wr_tag),
      .evict_o         (p2_evict),
      .evict_line_o    (p2_evict_line),
      .replace_node_o  (p2_replace_node),
      .tag_ce_o        (p2_tag_ce)
  );

  // Take the line from an access to it one or two stages ahead instead of
  // the data array, so that back-to-back read-modify-writes on one line
  // follow each other every cycle. A stage 4 access has not written the array
  // yet when this one reads it, and a stage 3 access has not even applied its
  // change. The nearer access holds the newer line.
  logic p2_ahead3;
  logic p2_ahead4;

  // Compare the lines as the operations move into stages 2 to 4, so that the
  // forwarding choice, and with it the issue handshake, starts from flops. A
  // stall in stage 2 leaves a bubble in stage 3 and moves stage 3 on.
  logic p2_same3_q;
  logic p2_same4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_same3_q <= 1'b0;
      p2_same4_q <= 1'b0;
    end else if (p2_valid_q && p2_stall) begin
      p2_same3_q <= 1'b0;
      p2_same4_q <= p2_same3_q;
    end else begin
      p2_same3_q <= p2_valid_q && p2_op_q.pop == PopAccess && p1_op_q.pop == PopAccess &&
          p2_op_q.line == p1_op_q.line;
      p2_same4_q <= p3_valid_q && p3_op_q.pop == PopAccess && p1_op_q.pop == PopAccess &&
          p3_op_q.line == p1_op_q.line;
    end
  end

  assign p2_ahead3 = p2_same3_q;
  assign p2_ahead4 = p2_same4_q;
  assign p2_fwd = p2_ahead3 ? (p3_act_q == ActCache || p3_act_q == ActMshr) :
      p2_ahead4 && (p4_act == ActCache || p4_act == ActMshr);

  // A hit two stages behind an access that lost the line reads nothing and
  // follows that access, so that the bad line is reported once
  logic p2_follow;

  assign p2_follow = !p2_ahead3 && p2_ahead4 && !(p4_act == ActCache || p4_act == ActMshr) &&
      p2_act == ActCache;
  assign p2_read = p2_decided_read && !p2_fwd && !p2_follow;

  assign p2_read_way = p2_way;
  assign p2_stall = p2_read && p4_valid && p4_wr_data;

  // Fail every access behind one that found a lost tag, until the lockdown
  // reaches the decision in stage 2. The lock takes three cycles to come back
  // through the error unit, so each covered region is held here until
  // region_locked_i shows it, and the flag is registered into stage 3 to keep
  // it off the stage 3 outcome.
  region_mask_t tag_lost_q;
  region_mask_t tag_lost_now;
  logic         p2_lost;

  assign tag_lost_now = tag_lost_q | ((p3_valid_q && p3_tag_ue_q) ? region_encrypted_i : '0);
  assign p2_lost = p2_op_q.pop == PopAccess && p2_op_q.acc != AccZero && !p2_top_q &&
      tag_lost_now[p2_region_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_lost_q <= '0;
    end else begin
      tag_lost_q <= tag_lost_now & ~region_locked_i;
    end
  end

  // Stage 3 takes the operation in stage 2 even as it stalls, which keeps the
  // stall off the enables of these registers. The valid flag alone holds the
  // bubble.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p3_op_q    <= '0;
      p3_act_q   <= ActNone;
      p3_lost_q  <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q && !p2_stall;
      if (p2_valid_q) begin
        p3_op_q   <= p2_op_q;
        p3_act_q  <= p2_act;
        p3_lost_q <= p2_lost;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_mshr_q <= p2_mshr_q;
      p3_way_q <= p2_way;
      p3_read_q <= p2_read;
      p3_fwd_q <= p2_fwd || p2_follow;
      // A tag row written now is newer than the one this access compared
      p3_row_q <= (tag_we && p4_set == p2_set && p2_op_q.pop == PopAccess) ? p4_row : p2_new_row;
      p3_wr_tag_q <= p2_wr_tag;
      p3_evict_q <= p2_evict;
      p3_evict_line_q <= p2_evict_line;
      p3_replace_node_q <= p2_replace_node;
      p3_tag_ce_q <= p2_tag_ce;
      p3_tag_ue_q <= p2_ue_q != '0;
      p3_region_q <= p2_region_q;
      p3_top_q <= p2_top_q;
      p3_near_q <= p2_ahead3;
      p3_fwd_line_q <= p4_line;
      p3_drop_q <= !(p4_act == ActCache || p4_act == ActMshr);
      p3_drop_fail_q <= p4_act == ActFail;
      p3_ahead_line_q <= p3_valid_q && p3_op_q.pop == PopAccess && p3_op_q.line == p2_op_q.line;
      p3_ahead_set_q <= md_line_set(p3_op_q.line) == p2_set;
      // Links of the line for an MSHR that stage 4 may allocate, decoded
      // here to keep the arithmetic out of stage 3
      p3_op_links_q <= md_mshr_links(p2_op_q.line, md_base_i);
    end
  end

  // An access right behind takes the line as stage 4 holds it, and one two
  // stages behind the copy taken as it passed. The access right behind is
  // in stage 4 now, because stage 3 never stalls.
  logic       p3_drop;
  logic       p3_drop_fail;
  line_data_t p3_fwd_line;

  assign p3_drop = p3_near_q ? !(p4_act == ActCache || p4_act == ActMshr) : p3_drop_q;
  assign p3_drop_fail = p3_near_q ? p4_act == ActFail : p3_drop_fail_q;
  assign p3_fwd_line = p3_near_q ? p4_line : p3_fwd_line_q;

  // Data array: reads in stage 2, writes from the last stage
  assign data_we = p4_valid && p4_wr_data;
  assign data_en = data_we || (p2_valid_q && p2_read && !p2_stall);
  assign data_addr = data_we ? {p4_set, p4_way} : {p2_set, p2_read_way};

  for (genvar i = 0; i < MdWordsPerLine; i++) begin : g_data_code
    nhn_secded_enc #(
        .DataW(MdWordBits)
    ) u_enc (
        .data_i(p4_line[i*MdWordBits+:MdWordBits]),
        .code_o(data_wdata[i])
    );

    nhn_secded_dec #(
        .DataW(MdWordBits)
    ) u_dec (
        .code_i(data_rdata[i]),
        .data_o(p3_ram_line[i*MdWordBits+:MdWordBits]),
        .ce_o  (p3_word_ce[i]),
        .ue_o  (p3_word_ue[i])
    );
  end

  nhn_ram_sp #(
      .Depth(MdLines),
      .Width(MdDataRowW)
  ) u_data_ram (
      .clk_i  (clk_i),
      .en_i   (data_en),
      .we_i   (data_we),
      .addr_i (data_addr),
      .wdata_i(data_wdata),
      .rdata_o(data_rdata)
  );

  // Stage 3: correct the data and apply the access
  logic p3_line_held;

  nhn_md_apply u_apply (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_i              (p3_op_q),
      .act_i             (p3_act_q),
      .mshr_i            (p3_mshr_q),
      .way_i             (p3_way_q),
      .read_i            (p3_read_q),
      .row_i             (p3_row_q),
      .wr_tag_i          (p3_wr_tag_q),
      .evict_i           (p3_evict_q),
      .evict_line_i      (p3_evict_line_q),
      .tag_ce_i          (p3_tag_ce_q),
      .tag_ue_i          (p3_tag_ue_q),
      .lost_i            (p3_lost_q),
      .replace_node_i    (p3_replace_node_q),
      .fwd_i             (p3_fwd_q),
      .drop_i            (p3_drop),
      .drop_fail_i       (p3_drop_fail),
      .fwd_line_i        (p3_fwd_line),
      .ram_line_i        (p3_ram_line),
      .word_ce_i         (p3_word_ce),
      .word_ue_i         (p3_word_ue),
      .ahead_same_line_i (p4_valid && p3_ahead_line_q),
      .ahead_same_set_i  (p3_ahead_set_q),
      .ahead_act_i       (p4_act),
      .ahead_mshr_i      (p4_mshr),
      .free_mshr_i       (p4_free_mshr),
      .tag_we_i          (tag_we),
      .ahead_row_i       (p4_row),
      .behind_line_i     (p2_op_q.line),
      .mshr_valid_i      (mshr_valid_i),
      .mshr_line_i       (mshr_line_i),
      .mshr_take_cmd_i   (mshr_take_cmd_i),
      .cmd_line_i        (mshr_cmd_o.line),
      .mshr_data_i       (mshr_data_i),
      .park_empty_i      (park_empty_i),
      .region_encrypted_i(region_encrypted_i),
      .line_region_i     (p3_region_q),
      .line_top_i        (p3_top_q),
      .act_o             (p3_act),
      .mshr_o            (p3_mshr),
      .row_o             (p3_row),
      .wr_tag_o          (p3_wr_tag),
      .wr_data_o         (p3_wr_data),
      .evict_o           (p3_evict),
      .out_line_o        (p3_out_line),
      .raise_o           (p3_raise),
      .raise_carry_o     (p3_raise_carry),
      .minor_sums_o      (p3_minor_sums),
      .modified_o        (p3_modified),
      .overflow_o        (p3_overflow),
      .err_o             (p3_err),
      .err_cls_o         (p3_err_cls),
      .err_addr_o        (p3_err_addr),
      .lock_o            (p3_lock),
      .line_held_o       (p3_line_held),
      .left_node_o       (p3_left_node),
      .left_line_o       (p3_left_line),
      .clear_hints_o     (p3_clear_hints)
  );

  // Stage 4: write, answer, park and hand lines to the MSHRs
  nhn_md_finish u_finish (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (p3_valid_q),
      .in_op_i         (p3_op_q),
      .in_act_i        (p3_act),
      .in_mshr_i       (p3_mshr),
      .in_way_i        (p3_way_q),
      .in_row_i        (p3_row),
      .in_wr_tag_i     (p3_wr_tag),
      .in_wr_data_i    (p3_wr_data),
      .in_line_i       (p3_out_line),
      .in_raise_i      (p3_raise),
      .in_raise_carry_i(p3_raise_carry),
      .in_minor_sums_i (p3_minor_sums),
      .in_modified_i   (p3_modified),
      .in_overflow_i   (p3_overflow),
      .in_evict_i      (p3_evict),
      .in_evict_line_i (p3_evict_line_q),
      .in_evict_links_i(md_mshr_links(p3_evict_line_q, md_base_i)),
      .in_op_links_i   (p3_op_links_q),
      .in_evict_data_i (p3_ram_line),
      .in_err_i        (p3_err),
      .in_err_cls_i    (p3_err_cls),
      .in_err_addr_i   (p3_err_addr),
      .in_lock_i       (p3_lock),
      .in_left_i       (p3_left_node),
      .in_left_line_i  (p3_left_line),
      .in_clear_hints_i(p3_clear_hints),
      .valid_o         (p4_valid),
      .op_o            (p4_op),
      .act_o           (p4_act),
      .mshr_o          (p4_mshr),
      .set_o           (p4_set),
      .way_o           (p4_way),
      .row_o           (p4_row),
      .wr_tag_o        (p4_wr_tag),
      .wr_data_o       (p4_wr_data),
      .line_o          (p4_line),
      .modified_o      (p4_modified),
      .read_set_i      (md_line_set(p1_op_q.line)),
      .seen_o          (p1_seen),
      .mshr_valid_i    (mshr_valid_i),
      .mshr_dirty_i    (mshr_dirty_i),
      .mshr_verified_i (mshr_verified_i),
      .mshr_data_i     (mshr_data_i),
      .free_mshr_o     (p4_free_mshr),
      .mshr_cmd_valid_o(mshr_cmd_valid_o),
      .mshr_cmd_o      (mshr_cmd_o),
      .park_push_o     (park_push_o),
      .park_mshr_o     (park_mshr_o),
      .park_op_o       (park_op_o),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .walk_rsp_valid_o(walk_rsp_valid_o),
      .walk_rsp_o      (walk_rsp_o),
      .walk_rsp_to_o   (walk_rsp_to_o),
      .sweep_found_o   (sweep_found_o),
      .client_done_o   (client_done_o),
      .client_done_op_o(client_done_op_o),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .region_lock_o   (region_lock_o)
  );

  // First lookup of a client access
  logic p2_lookup;

  assign p2_lookup = p2_valid_q && !p2_stall && p2_op_q.pop == PopAccess && !p2_op_q.replay &&
      (p2_op_q.dst == DstSer || p2_op_q.dst == DstInit);
  assign lookup_hit_o = p2_lookup && p2_act == ActCache;
  assign lookup_miss_o = p2_lookup && (p2_act == ActMshr || p2_act == ActPark ||
                                       p2_act == ActFetch || p2_act == ActZeroNew);

  // Stage invariants
  `NHN_ASSERT(
      walk_reads_or_counts,
      walk_rsp_valid_o |-> p4_op.acc == AccRead || (p4_op.acc == AccIncrCtr && p4_op.field == FieldCtr) || (p4_op.acc == AccSetWord && p4_op.field == FieldNone),
      clk_i, rst_ni)
  // Forwarding: no access takes a line older than the one an access ahead holds
  logic p4_same_line;
  logic p0_ahead_other;

  assign p4_same_line = p3_valid_q && p4_valid && p3_op_q.pop == PopAccess &&
      p4_op.pop == PopAccess && p4_op.line == p3_op_q.line;

  always_comb begin
    p0_ahead_other = 1'b0;
    if (p1_valid_q && p1_op_q.pop != PopAccess && md_line_set(
            p1_op_q.line
        ) == md_line_set(
            p0_op_q.line
        ))
      p0_ahead_other = 1'b1;
    if (p2_valid_q && p2_op_q.pop != PopAccess && md_line_set(
            p2_op_q.line
        ) == md_line_set(
            p0_op_q.line
        ))
      p0_ahead_other = 1'b1;
    if (p3_valid_q && p3_op_q.pop != PopAccess && md_line_set(
            p3_op_q.line
        ) == md_line_set(
            p0_op_q.line
        ))
      p0_ahead_other = 1'b1;
    if (p4_valid && p4_op.pop != PopAccess && p4_set == md_line_set(p0_op_q.line))
      p0_ahead_other = 1'b1;
  end

  `NHN_ASSERT(no_stale_array_line, p4_same_line && p4_act == ActCache |-> !p3_read_q, clk_i, rst_ni)
  `NHN_ASSERT(no_stale_mshr_line,
              p4_same_line && p4_act == ActMshr && p4_modified && p3_act_q == ActMshr |-> p3_fwd_q,
              clk_i, rst_ni)
  `NHN_ASSERT(
      dropped_line_held,
      p3_valid_q && p3_act_q == ActCache && p3_fwd_q && p3_drop && !p3_drop_fail |-> p3_line_held,
      clk_i, rst_ni)
  `NHN_ASSERT(
      same_line_ahead3,
      p2_valid_q && p2_ahead3 |-> p3_valid_q && p3_op_q.pop == PopAccess && p2_op_q.pop == PopAccess && p3_op_q.line == p2_op_q.line,
      clk_i, rst_ni)
  `NHN_ASSERT(
      same_line_ahead4,
      p2_valid_q |-> p2_ahead4 == (p4_valid && p4_op.pop == PopAccess && p2_op_q.pop == PopAccess && p4_op.line == p2_op_q.line),
      clk_i, rst_ni)
  `NHN_ASSERT(
      same_line_ahead3_found,
      p2_valid_q && p3_valid_q && p3_op_q.pop == PopAccess && p2_op_q.pop == PopAccess && p3_op_q.line == p2_op_q.line |-> p2_ahead3,
      clk_i, rst_ni)
  `NHN_ASSERT(near_access_ahead,
              p3_valid_q && p3_fwd_q && p3_near_q |-> p4_valid && p3_ahead_line_q, clk_i, rst_ni)
  // Counters by line kind, on which reading the minors before a raise relies
  `NHN_ASSERT(node_ctr_on_node,
              p3_valid_q && p3_op_q.pop == PopAccess && p3_op_q.acc == AccIncrCtr |-> md_line_kind(
              p3_op_q.line) == MdKindNode, clk_i, rst_ni)
  `NHN_ASSERT(
      minor_on_leaf,
      p3_valid_q && p3_op_q.pop == PopAccess && (p3_op_q.acc == AccIncrMinor || p3_op_q.acc == AccRekey) |-> md_line_kind(
      p3_op_q.line) == MdKindLeaf, clk_i, rst_ni)
  `NHN_ASSERT(access_follows_accesses, p0_valid_q && p0_op_q.pop == PopAccess |-> !p0_ahead_other,
              clk_i, rst_ni)
  `NHN_ASSERT(no_read_write_clash, !(data_we && p2_valid_q && p2_read && !p2_stall), clk_i, rst_ni)
  `NHN_ASSERT(no_tag_clash, !(tag_we && p0_move), clk_i, rst_ni)
  `NHN_ASSERT(lost_access_not_served,
              p3_valid_q && p3_lost_q |-> p3_act != ActCache && p3_act != ActMshr, clk_i, rst_ni)
  `NHN_ASSERT(region_follows_line, p2_valid_q |-> p2_region_q == md_line_region(p2_op_q.line
                                   ) && p2_top_q == md_is_top(p2_op_q.line), clk_i, rst_ni)
  `NHN_ASSERT(region_follows_line3, p3_valid_q |-> p3_region_q == md_line_region(p3_op_q.line
                                    ) && p3_top_q == md_is_top(p3_op_q.line), clk_i, rst_ni)
  `NHN_ASSERT(stage1_room, p0_move |-> !p1_valid_q || p1_move, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(stage_valid_known, {p0_valid_q, p1_valid_q, p2_valid_q, p3_valid_q, p4_valid},
                    clk_i, rst_ni)

endmodule
