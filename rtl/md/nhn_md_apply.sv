// Metadata cache data correction and access

`include "nhn_assert.svh"

module nhn_md_apply
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Operation in stage 3 and what stage 2 decided, of which the access
    // uses the kind, line, fields and flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  md_op_t                             op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  md_act_e                            act_i,
    input  md_mshr_t                           mshr_i,
    input  md_way_t                            way_i,
    input  logic                               read_i,
    input  md_tag_row_t                        row_i,
    input  logic                               wr_tag_i,
    input  logic                               evict_i,
    input  md_line_t                           evict_line_i,
    input  logic                               tag_ce_i,
    input  logic                               tag_ue_i,
    input  logic                               lost_i,
    input  logic                               replace_node_i,
    // Line taken from an access ahead
    input  logic                               fwd_i,
    input  logic                               drop_i,
    input  logic                               drop_fail_i,
    input  line_data_t                         fwd_line_i,
    // Data array read
    input  line_data_t                         ram_line_i,
    input  logic          [MdWordsPerLine-1:0] word_ce_i,
    input  logic          [MdWordsPerLine-1:0] word_ue_i,
    // Operation in stage 4 and the tag row it writes. Whether it is an
    // access to this line or its set was compared a stage early.
    input  logic                               ahead_same_line_i,
    input  logic                               ahead_same_set_i,
    input  md_act_e                            ahead_act_i,
    input  md_mshr_t                           ahead_mshr_i,
    input  md_mshr_t                           free_mshr_i,
    input  logic                               tag_we_i,
    input  md_tag_row_t                        ahead_row_i,
    // Line of the operation in stage 2, for the MSHR lookup of the next cycle
    input  md_line_t                           behind_line_i,
    // MSHRs and parking
    input  mshr_mask_t                         mshr_valid_i,
    input  md_line_t      [    NumMdMshrs-1:0] mshr_line_i,
    input  mshr_mask_t                         mshr_take_cmd_i,
    input  md_line_t                           cmd_line_i,
    input  line_data_t    [    NumMdMshrs-1:0] mshr_data_i,
    input  mshr_mask_t                         park_empty_i,
    input  region_mask_t                       region_encrypted_i,
    input  region_t                            line_region_i,
    input  logic                               line_top_i,
    // Outcome
    output md_act_e                            act_o,
    output md_mshr_t                           mshr_o,
    output md_tag_row_t                        row_o,
    output logic                               wr_tag_o,
    output logic                               wr_data_o,
    output logic                               evict_o,
    output line_data_t                         out_line_o,
    output logic                               raise_o,
    output raise_groups_t                      raise_carry_o,
    output minor_sums_t                        minor_sums_o,
    output logic                               modified_o,
    output logic                               overflow_o,
    output logic                               err_o,
    output err_class_e                         err_cls_o,
    output line_addr_t                         err_addr_o,
    output region_mask_t                       lock_o,
    output logic                               line_held_o,
    output logic                               left_node_o,
    output md_line_t                           left_line_o,
    output logic                               clear_hints_o
);

  line_data_t  line;
  line_data_t  new_line;
  logic        data_ce;
  logic        data_ue;
  md_line_t    report_line;
  logic        tag_report;
  md_mshr_t    held_mshr;
  md_tag_row_t base_row;
  logic        dirty;
  logic        behind_park;
  logic        tag_fail;

  // A line found uncorrectable by an earlier read may already have its fetch
  // under way, because accesses follow reads that hit. Park on that fetch
  // instead of allocating a second MSHR for the line. The MSHR lines are
  // compared a stage early, with the operation behind and the lines the
  // MSHRs hold after this edge, which are their own or the command's.
  mshr_mask_t  held_match_q;
  mshr_mask_t  held_now;
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_mask_t  held_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  md_mshr_t    held_idx;
  logic        held_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_match_q <= '0;
    end else begin
      for (int m = 0; m < NumMdMshrs; m++) begin
        held_match_q[m] <= mshr_take_cmd_i[m] ? cmd_line_i == behind_line_i :
            mshr_line_i[m] == behind_line_i;
      end
    end
  end

  assign held_now = held_match_q & mshr_valid_i;

  nhn_prio_enc #(
      .N(NumMdMshrs)
  ) u_held (
      .req_i   (held_now),
      .onehot_o(held_onehot),
      .idx_o   (held_idx),
      .valid_o (held_any)
  );

  always_comb begin
    line_held_o = held_any;
    held_mshr   = held_idx;
    if (ahead_same_line_i) begin
      if (ahead_act_i == ActFetch || ahead_act_i == ActZeroNew) begin
        line_held_o = 1'b1;
        held_mshr   = free_mshr_i;
      end else if (ahead_act_i == ActPark) begin
        line_held_o = 1'b1;
        held_mshr   = ahead_mshr_i;
      end
    end
  end

  assign data_ce = read_i && (word_ce_i != '0);
  assign data_ue = read_i && (word_ue_i != '0);
  assign line = (fwd_i && !drop_i) ? fwd_line_i :
      (act_i == ActMshr) ? mshr_data_i[mshr_i] : ram_line_i;

  // Tag row and dirty flag as the accesses ahead left them
  assign base_row = (tag_we_i && ahead_same_set_i && op_i.pop == PopAccess) ? ahead_row_i : row_i;
  assign dirty = base_row[way_i].dirty;

  // An access that found its line in a ready MSHR parks behind accesses that
  // parked on that MSHR after its own lookup, to keep the line's order
  assign behind_park = !op_i.replay && (!park_empty_i[mshr_i] ||
      ahead_same_line_i && ahead_act_i == ActPark);

  // Fail an access that finds a lost tag in its set when the lockdown it
  // raises covers the line, even on a hit in a sound way, and every access
  // behind it that the lockdown covers. Stage 2 decided before the lock, and
  // an encrypt-only read needs no other line to fail it.
  assign tag_fail = lost_i || (tag_ue_i && op_i.pop == PopAccess && op_i.acc != AccZero &&
                                !line_top_i && region_encrypted_i[line_region_i]);

  always_comb begin
    new_line = md_apply(op_i.acc, op_i.idx, op_i.value, line, modified_o, overflow_o);
  end

  // Find where the carry of the raise that the next stage makes enters the
  // counter. An access leaves the counter it raises as it found it, so the
  // carry is taken from the line before the access, beside md_apply.
  raise_sel_t raise_sel;

  assign raise_o = md_raises(op_i.acc) && !(op_i.pop == PopInstall && act_i == ActCache);
  assign raise_sel = raise_o ? md_raise_sel(op_i.acc, op_i.idx[TreeSlotW-1:0]) : '0;
  assign raise_carry_o = md_raise_carry(raise_sel, line);

  // Sum the minors for a key ID version, which only a read takes
  assign minor_sums_o = md_minor_sums(line);

  always_comb begin
    act_o       = act_i;
    row_o       = base_row;
    wr_tag_o    = wr_tag_i;
    wr_data_o   = 1'b0;
    evict_o     = evict_i;
    out_line_o  = new_line;
    err_o       = 1'b0;
    err_cls_o   = ErrNone;
    lock_o      = '0;
    report_line = op_i.line;
    mshr_o      = mshr_i;

    if (act_i == ActCache && op_i.pop == PopAccess && fwd_i && drop_i) begin
      // The access ahead lost the line, so follow it to its fetch or failure
      if (drop_fail_i) begin
        act_o = ActFail;
      end else begin
        act_o  = ActPark;
        mshr_o = held_mshr;
      end
    end else if (act_i == ActCache && op_i.pop == PopAccess) begin
      if (data_ue) begin
        row_o[way_i].valid = 1'b0;
        wr_tag_o = 1'b1;
        if (dirty) begin
          act_o  = ActFail;
          lock_o = md_line_regions(op_i.line);
        end else if (line_held_o) begin
          act_o  = ActPark;
          mshr_o = held_mshr;
        end else begin
          act_o = ActFetch;
        end
      end else if (tag_fail) begin
        act_o = ActFail;
      end else begin
        wr_data_o = modified_o || data_ce;
        if (modified_o && !dirty) begin
          row_o[way_i].dirty = 1'b1;
          wr_tag_o = 1'b1;
        end
      end
    end

    // A line dropped by an access just ahead may already be fetched, because
    // this operation looked up the MSHRs before that fetch started
    if ((act_i == ActFetch || act_i == ActZeroNew) && line_held_o) begin
      act_o  = ActPark;
      mshr_o = held_mshr;
    end

    if (act_i == ActMshr && tag_fail) act_o = ActFail;
    else if (act_i == ActMshr && behind_park) act_o = ActPark;

    // An installed line comes from its MSHR, and a dirty victim leaves
    if (op_i.pop == PopInstall && act_i == ActCache) begin
      wr_data_o  = 1'b1;
      out_line_o = mshr_data_i[mshr_i];
    end

    // A victim whose data cannot be corrected is lost with its region
    if (evict_i) begin
      report_line = evict_line_i;
      if (data_ue) begin
        evict_o = 1'b0;
        lock_o  = md_line_regions(evict_line_i);
      end
    end

    // One report per operation, the most severe first. A tag error names
    // no line, because a bad tag may name one the way does not hold.
    tag_report = 1'b0;
    if (data_ue && (dirty || evict_i)) begin
      err_o = 1'b1;
      err_cls_o = ErrMdUncorrectable;
    end else if (tag_ue_i) begin
      err_o = 1'b1;
      err_cls_o = ErrMdUncorrectable;
      tag_report = 1'b1;
    end else if (data_ue) begin
      err_o = 1'b1;
      err_cls_o = ErrMdUncorrectable;
    end else if (tag_ce_i) begin
      err_o = 1'b1;
      err_cls_o = ErrCorrectable;
      tag_report = 1'b1;
    end else if (data_ce) begin
      err_o = 1'b1;
      err_cls_o = ErrCorrectable;
    end

    // Lock every encrypted region on a lost tag, because the lines it held
    // may have been dirty
    if (tag_ue_i) lock_o = lock_o | region_encrypted_i;
    err_addr_o = tag_report ? '0 : md_first_data(report_line);
  end

  // Nodes that leave the cache, for the parent hints of their children. A lost
  // tag row and a sweep clear every hint.
  assign left_node_o = op_i.pop == PopInstall && act_i == ActCache && replace_node_i ||
      op_i.pop == PopAccess && act_i == ActCache && !fwd_i && data_ue &&
      md_line_kind(
      op_i.line
  ) == MdKindNode;
  assign left_line_o = op_i.pop == PopInstall ? evict_line_i : op_i.line;
  assign clear_hints_o = tag_ue_i || op_i.pop == PopSweep || op_i.pop == PopClear;


endmodule
