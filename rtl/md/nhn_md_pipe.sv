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
    output logic                            sweep_found_o,
    output logic                            client_done_o,
    output logic                            lookup_hit_o,
    output logic                            lookup_miss_o,
    output md_op_t                          client_done_op_o,
    // Pinned key ID lines, never chosen as victims
    input  logic         [     NumPins-1:0] pin_valid_i,
    input  md_line_t     [     NumPins-1:0] pin_line_i,
    // Configuration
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
  logic                              p4_left_q;
  set_group_t                        p4_left_group_q;
  parent_hash_t                      p4_left_hash_q;
  parent_hash_t                      p4_child_hash_q;
  region_mask_t                      p4_op_regions_q;
  region_t                           p4_op_region_q;
  region_mask_t                      p4_evict_regions_q;
  region_t                           p4_evict_region_q;
  logic                              p4_clear_hints_q;
  logic                              p3_left_node;
  md_line_t                          p3_left_line;
  logic                              p3_clear_hints;

  // Parent hints of the cached lines
  md_way_mask_t                      seen_q              [MdSets];
  parent_hash_t                      hash_q              [MdSets] [MdWays];
  logic                              p2_mshr_fail_q;
  logic                              p2_park_empty_q;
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
  logic                              p3_fwd_q;
  logic                              p3_drop_q;
  logic                              p3_drop_fail_q;
  line_data_t                        p3_fwd_line_q;
  logic                              p4_valid_q;
  md_op_t                            p4_op_q;
  md_mshr_t                          p4_mshr_q;
  md_act_e                           p4_act_q;
  md_set_t                           p4_set_q;
  md_way_t                           p4_way_q;
  md_tag_row_t                       p4_row_q;
  logic                              p4_wr_tag_q;
  logic                              p4_wr_data_q;
  line_data_t                        p4_line_q;
  logic                              p4_modified_q;
  logic                              p4_overflow_q;
  walk_value_t                       p4_value_q;
  logic                              p4_evict_q;
  md_line_t                          p4_evict_line_q;
  line_data_t                        p4_evict_data_q;
  logic                              p4_err_q;
  err_class_e                        p4_err_cls_q;
  line_addr_t                        p4_err_addr_q;
  region_mask_t                      p4_lock_q;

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
  assign busy_valid_o = {p4_valid_q, p3_valid_q, p2_valid_q, p1_valid_q, p0_valid_q};
  assign busy_set_o = {
    p4_set_q,
    md_line_set(p3_op_q.line),
    md_line_set(p2_op_q.line),
    md_line_set(p1_op_q.line),
    md_line_set(p0_op_q.line)
  };
  assign busy_access_o = {
    p4_valid_q && p4_op_q.pop == PopAccess,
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
  assign p0_move = p0_valid_q && !p4_wr_tag_q &&
      (!p1_valid_q || !(p2_valid_q && !p2_fwd && p4_valid_q && p4_wr_data_q));
  assign issue_ready_o = !p0_valid_q || p0_move;

  // Tag array: reads for stage 0 while no tag is written, writes from the
  // last stage. Stage 1 takes the row read as its operation moved in.
  assign tag_we = p4_valid_q && p4_wr_tag_q;
  assign tag_en = tag_we || p0_valid_q;
  assign tag_addr = tag_we ? p4_set_q : md_line_set(p0_op_q.line);

  for (genvar w = 0; w < MdWays; w++) begin : g_tag_code
    nhn_secded_enc #(
        .DataW(MdTagEntryW)
    ) u_enc (
        .data_i(p4_row_q[w]),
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

  always_comb begin
    p1_mshr_hit = 1'b0;
    p1_mshr     = '0;
    for (int m = 0; m < NumMdMshrs; m++) begin
      if (mshr_valid_i[m] && mshr_line_i[m] == p1_op_q.line) begin
        p1_mshr_hit = 1'b1;
        p1_mshr     = md_mshr_t'(m);
      end
    end
    if (p1_op_q.pop == PopInstall) begin
      p1_mshr_hit = 1'b0;
      p1_mshr     = p1_op_q.mshr;
    end
  end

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

  always_ff @(posedge clk_i) begin
    if (p1_valid_q && !p1_move && !p1_held_q) begin
      p1_hold_q <= tag_rdata;
    end
  end

  // Forward a tag row written under stage 1. An operation reaches stage 1
  // behind a read that hit, and that read rewrites the row when its data turns
  // out uncorrectable, so the row stage 1 read is stale.
  assign p1_fwd_now = p1_valid_q && tag_we && p4_set_q == md_line_set(p1_op_q.line);
  assign p1_fwd = p1_fwd_now || p1_fwd_q;
  assign p1_fwd_row = p1_fwd_now ? p4_row_q : p1_fwd_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_fwd_q <= 1'b0;
    end else begin
      p1_fwd_q <= p1_fwd && !p0_move && !p1_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_fwd_now) begin
      p1_fwd_row_q <= p4_row_q;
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
      p2_seen_q           <= seen_q[md_line_set(p1_op_q.line)];
      p2_mshr_fail_q      <= mshr_fail_i[p1_mshr];
      p2_park_empty_q     <= park_empty_i[p1_mshr] && !p1_replay_behind;
    end else if (p2_valid_q && tag_we && p4_set_q == md_line_set(
            p2_op_q.line
        ) && p2_op_q.pop == PopAccess) begin
      // Take a row written while this access waits for the data array
      p2_row_q <= p4_row_q;
      p2_ce_q  <= '0;
      p2_ue_q  <= '0;
    end
  end

  // Stage 3: correct the data and apply the access
  line_data_t   p3_line;
  line_data_t   p3_new_line;
  logic         p3_modified;
  logic         p3_overflow;
  logic         p3_data_ce;
  logic         p3_data_ue;
  md_act_e      p3_act;
  md_tag_row_t  p3_row;
  logic         p3_wr_tag;
  logic         p3_wr_data;
  logic         p3_evict;
  logic         p3_err;
  err_class_e   p3_err_cls;
  line_addr_t   p3_err_addr;
  region_mask_t p3_lock;
  line_data_t   p3_out_line;
  md_line_t     p3_report_line;
  logic         p3_tag_report;
  md_mshr_t     p3_mshr;
  md_mshr_t     p4_free_mshr;
  logic         p3_line_held;
  md_mshr_t     p3_held_mshr;
  md_tag_row_t  p3_base_row;
  logic         p3_dirty;
  logic         p3_behind_park;

  // Stage 2: compare tags, choose the action and the data read
  md_set_t      p2_set;
  logic         p2_decided_read;
  md_act_e      p2_act;
  md_way_t      p2_way;
  md_tag_row_t  p2_new_row;
  logic         p2_wr_tag;
  logic         p2_evict;
  md_line_t     p2_evict_line;
  logic         p2_replace_node;
  logic         p2_tag_ce;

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
      .mshr_i          (p2_mshr_q),
      .mshr_ready_i    (p2_mshr_ready_q),
      .mshr_writeback_i(p2_mshr_writeback_q),
      .mshr_fail_i     (p2_mshr_fail_q),
      .park_empty_i    (p2_park_empty_q),
      .mshr_client_i   (mshr_client_i),
      .mshr_dirty_i    (mshr_dirty_i),
      .region_locked_i (region_locked_i),
      .pin_valid_i     (pin_valid_i),
      .pin_line_i      (pin_line_i),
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

  assign p2_ahead3 = p3_valid_q && p3_op_q.pop == PopAccess && p2_op_q.pop == PopAccess &&
      p3_op_q.line == p2_op_q.line;
  assign p2_ahead4 = p4_valid_q && p4_op_q.pop == PopAccess && p2_op_q.pop == PopAccess &&
      p4_op_q.line == p2_op_q.line;
  assign p2_fwd = p2_ahead3 ? (p3_act_q == ActCache || p3_act_q == ActMshr) :
      p2_ahead4 && (p4_act_q == ActCache || p4_act_q == ActMshr);

  // A hit two stages behind an access that lost the line reads nothing and
  // follows that access, so that the bad line is reported once
  logic p2_follow;

  assign p2_follow = !p2_ahead3 && p2_ahead4 && !(p4_act_q == ActCache || p4_act_q == ActMshr) &&
      p2_act == ActCache;
  assign p2_read = p2_decided_read && !p2_fwd && !p2_follow;

  assign p2_read_way = p2_way;
  assign p2_stall = p2_read && p4_valid_q && p4_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p3_op_q    <= '0;
      p3_act_q   <= ActNone;
    end else begin
      p3_valid_q <= p2_valid_q && !p2_stall;
      if (p2_valid_q && !p2_stall) begin
        p3_op_q  <= p2_op_q;
        p3_act_q <= p2_act;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q && !p2_stall) begin
      p3_mshr_q <= p2_mshr_q;
      p3_way_q <= p2_way;
      p3_read_q <= p2_read;
      p3_fwd_q <= p2_fwd || p2_follow;
      // A tag row written now is newer than the one this access compared
      p3_row_q        <= (tag_we && p4_set_q == p2_set && p2_op_q.pop == PopAccess) ?
          p4_row_q : p2_new_row;
      p3_wr_tag_q <= p2_wr_tag;
      p3_evict_q <= p2_evict;
      p3_evict_line_q <= p2_evict_line;
      p3_replace_node_q <= p2_replace_node;
      p3_tag_ce_q <= p2_tag_ce;
      p3_tag_ue_q <= p2_ue_q != '0;
      if (p2_ahead3) begin
        p3_fwd_line_q  <= p3_out_line;
        p3_drop_q      <= !(p3_act == ActCache || p3_act == ActMshr);
        p3_drop_fail_q <= p3_act == ActFail;
      end else begin
        p3_fwd_line_q  <= p4_line_q;
        p3_drop_q      <= !(p4_act_q == ActCache || p4_act_q == ActMshr);
        p3_drop_fail_q <= p4_act_q == ActFail;
      end
    end
  end

  // Data array: reads in stage 2, writes from the last stage
  assign data_we   = p4_valid_q && p4_wr_data_q;
  assign data_en   = data_we || (p2_valid_q && p2_read && !p2_stall);
  assign data_addr = data_we ? {p4_set_q, p4_way_q} : {p2_set, p2_read_way};

  for (genvar i = 0; i < MdWordsPerLine; i++) begin : g_data_code
    nhn_secded_enc #(
        .DataW(MdWordBits)
    ) u_enc (
        .data_i(p4_line_q[i*MdWordBits+:MdWordBits]),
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

  // A line found uncorrectable by an earlier read may already have its fetch
  // under way, because accesses follow reads that hit. Park on that fetch
  // instead of allocating a second MSHR for the line.
  always_comb begin
    p3_line_held = 1'b0;
    p3_held_mshr = '0;
    for (int m = 0; m < NumMdMshrs; m++) begin
      if (mshr_valid_i[m] && mshr_line_i[m] == p3_op_q.line) begin
        p3_line_held = 1'b1;
        p3_held_mshr = md_mshr_t'(m);
      end
    end
    if (p4_valid_q && p4_op_q.line == p3_op_q.line && p4_op_q.pop == PopAccess) begin
      if (p4_act_q == ActFetch || p4_act_q == ActZeroNew) begin
        p3_line_held = 1'b1;
        p3_held_mshr = p4_free_mshr;
      end else if (p4_act_q == ActPark) begin
        p3_line_held = 1'b1;
        p3_held_mshr = p4_mshr_q;
      end
    end
  end

  assign p3_data_ce = p3_read_q && (p3_word_ce != '0);
  assign p3_data_ue = p3_read_q && (p3_word_ue != '0);
  assign p3_line = (p3_fwd_q && !p3_drop_q) ? p3_fwd_line_q :
      (p3_act_q == ActMshr) ? mshr_data_i[p3_mshr_q] : p3_ram_line;

  // Tag row and dirty flag as the accesses ahead left them
  assign p3_base_row = (tag_we && p4_set_q == md_line_set(
      p3_op_q.line
  ) && p3_op_q.pop == PopAccess) ? p4_row_q : p3_row_q;
  assign p3_dirty = p3_base_row[p3_way_q].dirty;

  // An access that found its line in a ready MSHR parks behind accesses that
  // parked on that MSHR after its own lookup, to keep the line's order
  assign p3_behind_park = !p3_op_q.replay && (!park_empty_i[p3_mshr_q] ||
      p4_valid_q && p4_op_q.pop == PopAccess && p4_op_q.line == p3_op_q.line &&
      p4_act_q == ActPark);

  always_comb begin
    p3_new_line =
        md_apply(p3_op_q.acc, p3_op_q.idx, p3_op_q.value, p3_line, p3_modified, p3_overflow);
  end

  // Take a walk's field from the line before the access and add the
  // increment, so the field select does not wait for the updated line. A walk
  // only reads, or raises the counter that it reads.
  walk_value_t p3_value;
  node_ctr_t   p3_next_ctr;

  assign p3_next_ctr = node_ctr(p3_line, tree_slot_t'(p3_op_q.idx)) + node_ctr_t'(1);

  always_comb begin
    p3_value = md_walk_field(p3_op_q.field, p3_op_q.idx[MdWordW-1:0], p3_line);
    if (p3_op_q.acc == AccIncrCtr && p3_op_q.field == FieldCtr) begin
      p3_value = walk_value_t'(p3_next_ctr);
    end
  end

  always_comb begin
    p3_act         = p3_act_q;
    p3_row         = p3_base_row;
    p3_wr_tag      = p3_wr_tag_q;
    p3_wr_data     = 1'b0;
    p3_evict       = p3_evict_q;
    p3_out_line    = p3_new_line;
    p3_err         = 1'b0;
    p3_err_cls     = ErrNone;
    p3_lock        = '0;
    p3_report_line = p3_op_q.line;
    p3_mshr        = p3_mshr_q;

    if (p3_act_q == ActCache && p3_op_q.pop == PopAccess && p3_fwd_q && p3_drop_q) begin
      // The access ahead lost the line, so follow it to its fetch or failure
      if (p3_drop_fail_q) begin
        p3_act = ActFail;
      end else begin
        p3_act  = ActPark;
        p3_mshr = p3_held_mshr;
      end
    end else if (p3_act_q == ActCache && p3_op_q.pop == PopAccess) begin
      if (p3_data_ue) begin
        p3_row[p3_way_q].valid = 1'b0;
        p3_wr_tag = 1'b1;
        if (p3_dirty) begin
          p3_act  = ActFail;
          p3_lock = md_line_regions(p3_op_q.line);
        end else if (p3_line_held) begin
          p3_act  = ActPark;
          p3_mshr = p3_held_mshr;
        end else begin
          p3_act = ActFetch;
        end
      end else begin
        p3_wr_data = p3_modified || p3_data_ce;
        if (p3_modified && !p3_dirty) begin
          p3_row[p3_way_q].dirty = 1'b1;
          p3_wr_tag = 1'b1;
        end
      end
    end

    // A line dropped by an access just ahead may already be fetched, because
    // this operation looked up the MSHRs before that fetch started
    if ((p3_act_q == ActFetch || p3_act_q == ActZeroNew) && p3_line_held) begin
      p3_act  = ActPark;
      p3_mshr = p3_held_mshr;
    end

    if (p3_act_q == ActMshr && p3_behind_park) p3_act = ActPark;

    // An installed line comes from its MSHR, and a dirty victim leaves
    if (p3_op_q.pop == PopInstall && p3_act_q == ActCache) begin
      p3_wr_data  = 1'b1;
      p3_out_line = mshr_data_i[p3_mshr_q];
    end

    // A victim whose data cannot be corrected is lost with its region
    if (p3_evict_q) begin
      p3_report_line = p3_evict_line_q;
      if (p3_data_ue) begin
        p3_evict = 1'b0;
        p3_lock  = md_line_regions(p3_evict_line_q);
      end
    end

    // One report per operation, the most severe first. A tag error names
    // no line, because a bad tag may name one the way does not hold.
    p3_tag_report = 1'b0;
    if (p3_data_ue && (p3_dirty || p3_evict_q)) begin
      p3_err = 1'b1;
      p3_err_cls = ErrMdUncorrectable;
    end else if (p3_tag_ue_q) begin
      p3_err = 1'b1;
      p3_err_cls = ErrMdUncorrectable;
      p3_tag_report = 1'b1;
    end else if (p3_data_ue) begin
      p3_err = 1'b1;
      p3_err_cls = ErrMdUncorrectable;
    end else if (p3_tag_ce_q) begin
      p3_err = 1'b1;
      p3_err_cls = ErrCorrectable;
      p3_tag_report = 1'b1;
    end else if (p3_data_ce) begin
      p3_err = 1'b1;
      p3_err_cls = ErrCorrectable;
    end

    // Lock every encrypted region on a lost tag, because the lines it held
    // may have been dirty
    if (p3_tag_ue_q) p3_lock = p3_lock | region_encrypted_i;
    p3_err_addr = p3_tag_report ? '0 : md_first_data(p3_report_line);
  end

  // Nodes that leave the cache, for the parent hints of their children. A lost
  // tag row and a sweep clear every hint.
  assign p3_left_node = p3_op_q.pop == PopInstall && p3_act_q == ActCache && p3_replace_node_q ||
      p3_op_q.pop == PopAccess && p3_act_q == ActCache && !p3_fwd_q && p3_data_ue &&
      md_line_kind(
      p3_op_q.line
  ) == MdKindNode;
  assign p3_left_line = p3_op_q.pop == PopInstall ? p3_evict_line_q : p3_op_q.line;
  assign p3_clear_hints = p3_tag_ue_q || p3_op_q.pop == PopSweep || p3_op_q.pop == PopClear;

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
    end else begin
      p4_valid_q <= p3_valid_q;
      if (p3_valid_q) begin
        p4_op_q          <= p3_op_q;
        p4_act_q         <= p3_act;
        p4_set_q         <= md_line_set(p3_op_q.line);
        p4_wr_tag_q      <= p3_wr_tag;
        p4_wr_data_q     <= p3_wr_data;
        p4_evict_q       <= p3_evict;
        p4_err_q         <= p3_err;
        p4_lock_q        <= p3_lock;
        p4_left_q        <= p3_left_node;
        p4_clear_hints_q <= p3_clear_hints;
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
    if (p3_valid_q) begin
      p4_mshr_q          <= p3_mshr;
      p4_way_q           <= p3_way_q;
      p4_row_q           <= p3_row;
      p4_line_q          <= p3_out_line;
      p4_modified_q      <= p3_modified;
      p4_overflow_q      <= p3_overflow;
      p4_value_q         <= p3_value;
      p4_evict_line_q    <= p3_evict_line_q;
      p4_left_group_q    <= md_child_group(p3_left_line);
      p4_left_hash_q     <= md_parent_hash(p3_left_line);
      p4_child_hash_q    <= md_child_hash(p3_op_q.line);
      // Regions of the lines that the MSHR commands name, decoded a stage early
      p4_op_regions_q    <= md_line_regions(p3_op_q.line);
      p4_op_region_q     <= md_line_region(p3_op_q.line);
      p4_evict_regions_q <= md_line_regions(p3_evict_line_q);
      p4_evict_region_q  <= md_line_region(p3_evict_line_q);
      p4_evict_data_q    <= p3_ram_line;
      p4_err_cls_q       <= p3_err_cls;
      p4_err_addr_q      <= p3_err_addr;
    end
  end

  // Parent hints, written with the tag row. An installed leaf or node had its
  // parent cached when it was checked against it.
  logic hint_install;
  logic hint_seen;

  assign hint_install = p4_valid_q && p4_op_q.pop == PopInstall && p4_act_q == ActCache;
  assign hint_seen = mshr_verified_i[p4_mshr_q] && (md_line_kind(
      p4_op_q.line
  ) == MdKindLeaf || md_line_kind(
      p4_op_q.line
  ) == MdKindNode);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < MdSets; s++) seen_q[s] <= '0;
    end else begin
      for (int s = 0; s < MdSets; s++) begin
        if (p4_valid_q && p4_clear_hints_q) begin
          seen_q[s] <= '0;
        end else if (p4_valid_q && p4_left_q && set_group_t'(s >> TreeSlotW) == p4_left_group_q)
        begin
          for (int w = 0; w < MdWays; w++) begin
            if (hash_q[s][w] == p4_left_hash_q) seen_q[s][w] <= 1'b0;
          end
        end
      end
      if (hint_install) seen_q[p4_set_q][p4_way_q] <= hint_seen;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hint_install) hash_q[p4_set_q][p4_way_q] <= p4_child_hash_q;
  end

  // Stage 4: write, answer, park and hand lines to the MSHRs
  logic p4_respond;
  logic p4_fail;

  always_comb begin
    p4_free_mshr = '0;
    for (int m = NumMdMshrs - 1; m >= 0; m--) begin
      if (!mshr_valid_i[m]) p4_free_mshr = md_mshr_t'(m);
    end
  end

  assign p4_fail = p4_act_q == ActFail;
  assign p4_respond = p4_valid_q && (p4_op_q.pop == PopDone || (p4_op_q.pop == PopAccess &&
      (p4_act_q == ActCache || p4_act_q == ActMshr || p4_act_q == ActFail ||
       p4_act_q == ActZeroNew)));

  always_comb begin
    rsp_valid_o = '0;
    rsp_o = '0;
    for (int c = 0; c < NumMdClients; c++) begin
      rsp_o[c] = '{
          tag: p4_op_q.tag,
          data: p4_fail ? '0 : p4_line_q,
          fail: p4_fail,
          overflow: p4_overflow_q && !p4_fail && p4_op_q.pop == PopAccess
      };
    end
    if (p4_respond && p4_op_q.dst == DstSer) rsp_valid_o[MdClientSer] = 1'b1;
    if (p4_respond && p4_op_q.dst == DstInit) rsp_valid_o[MdClientInit] = 1'b1;
  end

  assign walk_rsp_valid_o = p4_respond && p4_op_q.dst == DstWalk;
  assign walk_rsp_o = '{idx: p4_op_q.mshr, value: p4_value_q, fail: p4_fail};

  // Park on the line's MSHR, which a miss allocates first
  assign park_push_o = p4_valid_q && (p4_act_q == ActPark || p4_act_q == ActFetch);
  assign park_mshr_o = (p4_act_q == ActFetch) ? p4_free_mshr : p4_mshr_q;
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
        data: p4_line_q,
        dirty: 1'b0,
        client: p4_op_q.dst != DstWalk
    };
    if (p4_valid_q) begin
      case (p4_act_q)
        ActFetch: begin
          mshr_cmd_valid_o = 1'b1;
          mshr_cmd_o.cmd   = MshrFetch;
          mshr_cmd_o.idx   = p4_free_mshr;
        end
        ActZeroNew: begin
          mshr_cmd_valid_o = 1'b1;
          mshr_cmd_o.cmd   = MshrZero;
          mshr_cmd_o.idx   = p4_free_mshr;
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
        mshr_cmd_o.idx = p4_free_mshr;
        mshr_cmd_o.line = p4_evict_line_q;
        mshr_cmd_o.regions = p4_evict_regions_q;
        mshr_cmd_o.region = p4_evict_region_q;
        mshr_cmd_o.data = p4_evict_data_q;
        mshr_cmd_o.dirty = 1'b1;
        mshr_cmd_o.client = 1'b0;
      end
    end
  end

  assign sweep_found_o = p4_valid_q && p4_op_q.pop == PopSweep && p4_wr_tag_q;

  // First lookup of a client access
  logic p2_lookup;

  assign p2_lookup = p2_valid_q && !p2_stall && p2_op_q.pop == PopAccess && !p2_op_q.replay &&
      (p2_op_q.dst == DstSer || p2_op_q.dst == DstInit);
  assign lookup_hit_o = p2_lookup && p2_act == ActCache;
  assign lookup_miss_o = p2_lookup && (p2_act == ActMshr || p2_act == ActPark ||
                                       p2_act == ActFetch || p2_act == ActZeroNew);

  assign client_done_o = p4_respond && p4_op_q.dst != DstWalk;
  assign client_done_op_o = p4_op_q;

  assign err_valid_o = p4_valid_q && p4_err_q;
  assign err_o = '{cls: p4_err_cls_q, addr: p4_err_addr_q, keyid: '0, port: '0};
  assign region_lock_o = p4_valid_q ? p4_lock_q : '0;

  // Stage invariants
  `NHN_ASSERT(
      walk_reads_or_counts,
      walk_rsp_valid_o |-> p4_op_q.acc == AccRead || (p4_op_q.acc == AccIncrCtr && p4_op_q.field == FieldCtr) || (p4_op_q.acc == AccSetWord && p4_op_q.field == FieldNone),
      clk_i, rst_ni)
  `NHN_ASSERT(
      alloc_has_free_mshr,
      p4_valid_q && (p4_act_q == ActFetch || p4_act_q == ActZeroNew || (p4_op_q.pop == PopSweep && p4_evict_q)) |-> !mshr_valid_i[p4_free_mshr],
      clk_i, rst_ni)
  // Forwarding: no access takes a line older than the one an access ahead holds
  logic p4_same_line;
  logic p0_ahead_other;

  assign p4_same_line = p3_valid_q && p4_valid_q && p3_op_q.pop == PopAccess &&
      p4_op_q.pop == PopAccess && p4_op_q.line == p3_op_q.line;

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
    if (p4_valid_q && p4_op_q.pop != PopAccess && p4_set_q == md_line_set(p0_op_q.line))
      p0_ahead_other = 1'b1;
  end

  `NHN_ASSERT(no_stale_array_line, p4_same_line && p4_act_q == ActCache |-> !p3_read_q, clk_i,
              rst_ni)
  `NHN_ASSERT(
      no_stale_mshr_line,
      p4_same_line && p4_act_q == ActMshr && p4_modified_q && p3_act_q == ActMshr |-> p3_fwd_q,
      clk_i, rst_ni)
  `NHN_ASSERT(
      dropped_line_held,
      p3_valid_q && p3_act_q == ActCache && p3_fwd_q && p3_drop_q && !p3_drop_fail_q |-> p3_line_held,
      clk_i, rst_ni)
  `NHN_ASSERT(access_follows_accesses, p0_valid_q && p0_op_q.pop == PopAccess |-> !p0_ahead_other,
              clk_i, rst_ni)
  `NHN_ASSERT(no_read_write_clash, !(data_we && p2_valid_q && p2_read && !p2_stall), clk_i, rst_ni)
  `NHN_ASSERT(no_tag_clash, !(tag_we && p0_move), clk_i, rst_ni)
  `NHN_ASSERT(stage1_room, p0_move |-> !p1_valid_q || p1_move, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(stage_valid_known, {p0_valid_q, p1_valid_q, p2_valid_q, p3_valid_q, p4_valid_q
                    }, clk_i, rst_ni)

endmodule
