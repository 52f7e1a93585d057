// Metadata MSHRs and tree walks

`include "nhn_assert.svh"

module nhn_md_mshr
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;
  import nhn_md_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Configuration
    input  keyid_t                           tree_keyid_i,
    input  epoch_t          [NumRegions-1:0] epoch_i,
    input  node_ctr_t       [  NumRoots-1:0] root_i,
    output logic                             root_incr_valid_o,
    output root_idx_t                        root_incr_idx_o,
    // Commands and results from the pipeline
    input  logic                             cmd_valid_i,
    input  md_mshr_cmd_t                     cmd_i,
    input  logic                             walk_rsp_valid_i,
    input  md_walk_rsp_t                     walk_rsp_i,
    // Entry that the walk response names, one-hot
    input  mshr_mask_t                       walk_rsp_to_i,
    // A walk access that missed, and a region whose metadata was zeroed
    input  logic                             walk_miss_valid_i,
    input  md_mshr_t                         walk_miss_idx_i,
    input  logic                             region_zero_valid_i,
    input  region_t                          region_zero_i,
    // Pipeline occupancy, so that no entry frees under an operation
    input  logic            [ PipeDepth-1:0] busy_valid_i,
    input  md_set_t         [ PipeDepth-1:0] busy_set_i,
    input  logic                             issue_valid_i,
    // State seen by the pipeline
    output mshr_mask_t                       valid_o,
    output md_line_t        [NumMdMshrs-1:0] line_o,
    output mshr_mask_t                       take_cmd_o,
    output mshr_mask_t                       ready_o,
    output mshr_mask_t                       writeback_o,
    output mshr_mask_t                       verified_o,
    output mshr_mask_t                       fail_o,
    output mshr_mask_t                       dirty_o,
    output mshr_mask_t                       client_o,
    output line_data_t      [NumMdMshrs-1:0] data_o,
    output logic            [     MdMshrW:0] free_o,
    input  mshr_mask_t                       park_empty_i,
    input  logic            [       ParkW:0] park_free_i,
    // Walk accesses and installs
    output logic                             walk_valid_o,
    output md_op_t                           walk_op_o,
    input  logic                             walk_ready_i,
    output logic                             install_valid_o,
    output md_op_t                           install_op_o,
    input  logic                             install_ready_i,
    // Memory port
    output logic                             rd_req_valid_o,
    output mem_req_t                         rd_req_o,
    input  logic                             rd_req_ready_i,
    input  logic                             rd_beat_valid_i,
    input  mem_rd_beat_t                     rd_beat_i,
    input  logic                             rd_done_valid_i,
    // Done events use slot and err only, the crypto result its tag and MAC
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_done_t                        rd_done_i,
    output logic                             wr_req_valid_o,
    output mem_req_t                         wr_req_o,
    input  logic                             wr_req_ready_i,
    input  logic                             wr_done_valid_i,
    input  mem_done_t                        wr_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             buf_rd_valid_i,
    input  buf_rd_req_t                      buf_rd_i,
    output beat_t                            buf_rd_data_o,
    // Crypto client
    output logic                             cry_valid_o,
    output cry_client_req_t                  cry_o,
    input  logic                             cry_ready_i,
    input  logic                             cry_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cry_client_rsp_t                  cry_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Errors
    output logic                             err_valid_o,
    output err_report_t                      err_o,
    input  logic                             err_ready_i,
    output region_mask_t                     region_lock_o,
    output region_mask_t                     region_busy_o
);

  md_mshr_state_e                  state_q     [NumMdMshrs];
  md_line_t       [NumMdMshrs-1:0] line_q;
  line_data_t     [NumMdMshrs-1:0] data_q;
  mshr_mask_t                      dirty_q;
  mshr_mask_t                      client_q;
  region_mask_t                    regions_q   [NumMdMshrs];
  region_t        [NumMdMshrs-1:0] region_q;
  mshr_mask_t                      rd_pend_q;
  mshr_mask_t                      rd_busy_q;
  mshr_mask_t                      rd_err_q;
  mshr_mask_t                      wr_busy_q;
  mshr_mask_t                      ctr_valid_q;
  walk_value_t    [NumMdMshrs-1:0] ctr_q;
  mshr_mask_t                      mac_valid_q;
  mac_t           [NumMdMshrs-1:0] mac_q;
  mshr_mask_t                      op_busy_q;
  mshr_mask_t                      cry_busy_q;
  mshr_mask_t                      rep_pend_q;
  mshr_mask_t                      early_q;
  // Kind of each entry's line, kept so that no decode of the line sits
  // in front of the entry's next state
  md_kind_e                        kind_q      [NumMdMshrs];
  mshr_mask_t                      top_q;
  region_mask_t                    written_q;
  err_class_e                      rep_cls_q   [NumMdMshrs];
  md_links_t      [NumMdMshrs-1:0] links_q;
  md_links_t      [NumMdMshrs-1:0] links_next;

  // Requests of each entry
  mshr_mask_t                      want_rd;
  mshr_mask_t                      want_wr;
  mshr_mask_t                      want_cry;

  // Memory requests of the entries; walk accesses, installs and root
  // increments are chosen by the arbiters
  mshr_mask_t                      lazy;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      lazy[m] = ctr_valid_q[m] && ctr_q[m] == '0;
      // Read memory once the parent counter says the line was written, or at
      // once while the parent is fetched too, so that the reads of a cold walk
      // overlap. A region that had written nothing back when the parent missed
      // holds only zero counters, so its lines are not read ahead.
      want_rd[m] = state_q[m] == MsFetch && rd_pend_q[m] && !lazy[m] &&
          (ctr_valid_q[m] || !md_needs_ctr(kind_q[m]) || early_q[m]);
      want_wr[m] = state_q[m] == MsWrite && !wr_busy_q[m];
      want_cry[m] = (state_q[m] == MsVerify || state_q[m] == MsUpdMac) && !cry_busy_q[m];
    end
  end

  // Entries whose set has an operation in the pipeline must not free. The
  // match with the stages is registered, and every operation in the pipeline
  // now was there a cycle ago or sits in stage 0, which is matched as it is.
  // That keeps the issue choice off the match. An entry's line changes only
  // when it is taken, never while it waits to free.
  mshr_mask_t set_busy_q;
  mshr_mask_t set_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_busy_q <= '1;
    end else begin
      for (int m = 0; m < NumMdMshrs; m++) begin
        set_busy_q[m] <= 1'b0;
        for (int s = 0; s < PipeDepth; s++) begin
          if (busy_valid_i[s] && busy_set_i[s] == md_line_set(line_q[m])) set_busy_q[m] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      set_busy[m] = set_busy_q[m] || busy_valid_i[0] && busy_set_i[0] == md_line_set(line_q[m]);
    end
  end

  // Entries that free this cycle, and entries that a command takes or frees
  mshr_mask_t frees;
  mshr_mask_t releases;
  logic       allocates;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      frees[m] = 1'b0;
      if (state_q[m] == MsFail) begin
        frees[m] = park_empty_i[m] && !rep_pend_q[m] && !set_busy[m] && !rd_busy_q[m] &&
            !op_busy_q[m];
      end
      if (state_q[m] == MsDone) frees[m] = park_empty_i[m] && !set_busy[m];
      releases[m] = frees[m] ||
          cmd_valid_i && cmd_i.cmd == MshrRelease && cmd_i.idx == md_mshr_t'(m);
    end
  end

  assign allocates = cmd_valid_i && state_q[cmd_i.idx] == MsIdle &&
      (cmd_i.cmd == MshrFetch || cmd_i.cmd == MshrZero || cmd_i.cmd == MshrEvict);

  // Links of the lines that commands bring in
  md_links_t cmd_links;

  assign cmd_links = cmd_i.links;

  // Entry that takes the command's line and links at this edge. Checks of
  // the lines held after the edge compare the command's line once and the
  // entries' own lines apart, and this mask chooses between them last.
  always_comb begin
    take_cmd_o = '0;
    if (cmd_valid_i && (cmd_i.cmd == MshrFetch || cmd_i.cmd == MshrZero ||
                        cmd_i.cmd == MshrEvict)) begin
      take_cmd_o[cmd_i.idx] = 1'b1;
    end
  end

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) links_next[m] = take_cmd_o[m] ? cmd_links : links_q[m];
  end

  always_ff @(posedge clk_i) begin
    links_q <= links_next;
  end

  // Walk offers, installs, root increments and reports
  logic      walk_load;
  md_mshr_t  op_idx;
  logic      root_take;
  md_mshr_t  root_take_entry;
  node_ctr_t root_raised;
  md_mshr_t  rep_idx;

  nhn_md_mshr_arb u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .state_i          (state_q),
      .kind_i           (kind_q),
      .top_i            (top_q),
      .ctr_valid_i      (ctr_valid_q),
      .lazy_i           (lazy),
      .mac_valid_i      (mac_valid_q),
      .op_busy_i        (op_busy_q),
      .mac_i            (mac_q),
      .park_empty_i     (park_empty_i),
      .links_i          (links_q),
      .take_cmd_i       (take_cmd_o),
      .cmd_parent_i     (cmd_links.parent),
      .cmd_lmac_i       (cmd_links.lmac),
      .busy_valid_i     (busy_valid_i),
      .busy_set_i       (busy_set_i),
      .issue_valid_i    (issue_valid_i),
      .mshr_free_i      (free_o),
      .park_free_i      (park_free_i),
      .walk_valid_o     (walk_valid_o),
      .walk_op_o        (walk_op_o),
      .walk_ready_i     (walk_ready_i),
      .walk_load_o      (walk_load),
      .walk_idx_o       (op_idx),
      .line_i           (line_q),
      .install_valid_o  (install_valid_o),
      .install_op_o     (install_op_o),
      .install_ready_i  (install_ready_i),
      .root_i           (root_i),
      .root_take_o      (root_take),
      .root_take_entry_o(root_take_entry),
      .root_raised_o    (root_raised),
      .root_incr_valid_o(root_incr_valid_o),
      .root_incr_idx_o  (root_incr_idx_o),
      .rep_pend_i       (rep_pend_q),
      .rep_cls_i        (rep_cls_q),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o),
      .err_ready_i      (err_ready_i),
      .rep_idx_o        (rep_idx)
  );

  // Memory and crypto requests
  md_mshr_t   rd_idx;
  logic       rd_load;
  md_mshr_t   wr_idx;
  logic       wr_load;
  md_mshr_t   cry_idx;
  logic       cry_load;
  mshr_mask_t verify;

  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) verify[m] = state_q[m] == MsVerify;
  end

  nhn_md_mshr_req u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tree_keyid_i  (tree_keyid_i),
      .epoch_i       (epoch_i),
      .want_rd_i     (want_rd),
      .want_wr_i     (want_wr),
      .want_cry_i    (want_cry),
      .verify_i      (verify),
      .kind_i        (kind_q),
      .top_i         (top_q),
      .links_i       (links_q),
      .data_i        (data_q),
      .ctr_i         (ctr_q),
      .mac_i         (mac_q),
      .region_i      (region_q),
      .rd_load_o     (rd_load),
      .rd_idx_o      (rd_idx),
      .wr_load_o     (wr_load),
      .wr_idx_o      (wr_idx),
      .cry_load_o    (cry_load),
      .cry_idx_o     (cry_idx),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_req_ready_i(rd_req_ready_i),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_req_ready_i(wr_req_ready_i),
      .buf_rd_valid_i(buf_rd_valid_i),
      .buf_rd_i      (buf_rd_i),
      .buf_rd_data_o (buf_rd_data_o),
      .cry_valid_o   (cry_valid_o),
      .cry_o         (cry_o),
      .cry_ready_i   (cry_ready_i)
  );

  // Regions to lock on a tree MAC failure or a lost write-back
  region_mask_t lock;

  always_comb begin
    lock = '0;
    for (int m = 0; m < NumMdMshrs; m++) begin
      if (state_q[m] == MsVerify && cry_rsp_valid_i && !cry_rsp_i.mac_ok &&
          md_mshr_t'(cry_rsp_i.tag) == md_mshr_t'(m)) begin
        lock = lock | regions_q[m];
      end
      if (state_q[m] == MsWrite && wr_done_valid_i && wr_done_i.err &&
          md_mshr_t'(wr_done_i.slot) == md_mshr_t'(m)) begin
        lock = lock | regions_q[m];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_lock_o <= '0;
    end else begin
      region_lock_o <= lock;
    end
  end

  // Mark a region written a cycle after its write-back is taken, so that
  // the request choice stays off the marks. The entry keeps its line until
  // the write is answered.
  logic     wr_mark_q;
  md_mshr_t wr_mark_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_mark_q     <= 1'b0;
      wr_mark_idx_q <= '0;
    end else begin
      wr_mark_q     <= wr_load;
      wr_mark_idx_q <= wr_idx;
    end
  end

  // Entry state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMdMshrs; m++) begin
        state_q[m]   <= MsIdle;
        kind_q[m]    <= MdKindDataMac;
        line_q[m]    <= '0;
        regions_q[m] <= '0;
        region_q[m]  <= '0;
        ctr_q[m]     <= '0;
        mac_q[m]     <= '0;
        rep_cls_q[m] <= ErrNone;
      end
      dirty_q     <= '0;
      client_q    <= '0;
      rd_pend_q   <= '0;
      rd_busy_q   <= '0;
      rd_err_q    <= '0;
      wr_busy_q   <= '0;
      ctr_valid_q <= '0;
      mac_valid_q <= '0;
      op_busy_q   <= '0;
      cry_busy_q  <= '0;
      rep_pend_q  <= '0;
      early_q     <= '0;
      top_q       <= '0;
      written_q   <= '0;
    end else begin
      // Regions with metadata in memory. A level-7 node lies above the regions.
      for (int r = 0; r < NumRegions; r++) begin
        if (wr_mark_q && !top_q[wr_mark_idx_q] && region_q[wr_mark_idx_q] == region_t'(r)) begin
          written_q[r] <= 1'b1;
        end else if (region_zero_valid_i && region_zero_i == region_t'(r)) begin
          written_q[r] <= 1'b0;
        end
      end

      for (int m = 0; m < NumMdMshrs; m++) begin
        md_kind_e kind;
        logic     deps_ready;
        kind = kind_q[m];

        // Requests taken
        if (rd_load && rd_idx == md_mshr_t'(m)) begin
          rd_pend_q[m] <= 1'b0;
          rd_busy_q[m] <= 1'b1;
        end
        if (wr_load && wr_idx == md_mshr_t'(m)) wr_busy_q[m] <= 1'b1;
        if (walk_miss_valid_i && walk_miss_idx_i == md_mshr_t'(m) && state_q[m] == MsFetch &&
            !ctr_valid_q[m] && written_q[region_q[m]]) begin
          early_q[m] <= 1'b1;
        end
        if (walk_load && op_idx == md_mshr_t'(m)) op_busy_q[m] <= 1'b1;
        if (cry_load && cry_idx == md_mshr_t'(m)) cry_busy_q[m] <= 1'b1;
        if (err_valid_o && err_ready_i && rep_idx == md_mshr_t'(m)) rep_pend_q[m] <= 1'b0;

        // Fill
        if (rd_done_valid_i && md_mshr_t'(rd_done_i.slot) == md_mshr_t'(m)) begin
          rd_busy_q[m] <= 1'b0;
          rd_err_q[m]  <= rd_done_i.err;
        end

        case (state_q[m])
          MsFetch: begin
            if (walk_rsp_to_i[m]) begin
              op_busy_q[m] <= 1'b0;
              if (walk_rsp_i.fail) begin
                state_q[m] <= MsFail;
              end else if (!ctr_valid_q[m]) begin
                ctr_valid_q[m] <= 1'b1;
                ctr_q[m]       <= walk_rsp_i.value;
              end else begin
                mac_valid_q[m] <= 1'b1;
                mac_q[m]       <= mac_t'(walk_rsp_i.value);
              end
            end
            deps_ready = !md_needs_ctr(kind_q[m]) ||
                (ctr_valid_q[m] && (kind != MdKindLeaf || ctr_q[m] == '0 || mac_valid_q[m]));
            if (!walk_rsp_to_i[m] && deps_ready &&
                !rd_busy_q[m] && !(rd_pend_q[m] && !(md_needs_ctr(
                    kind_q[m]
                ) && ctr_q[m] == '0))) begin
              if (md_needs_ctr(kind_q[m]) && ctr_q[m] == '0) begin
                // A zero parent counter: the line was never written
                data_q[m]  <= '0;
                state_q[m] <= MsReady;
              end else if (rd_err_q[m]) begin
                state_q[m]    <= MsFail;
                rep_pend_q[m] <= 1'b1;
                rep_cls_q[m]  <= ErrMemRead;
              end else if (!md_needs_ctr(kind_q[m])) begin
                state_q[m] <= MsReady;
              end else begin
                state_q[m] <= MsVerify;
              end
            end
          end
          MsVerify: begin
            if (cry_rsp_valid_i && md_mshr_t'(cry_rsp_i.tag) == md_mshr_t'(m)) begin
              cry_busy_q[m] <= 1'b0;
              if (cry_rsp_i.mac_ok) begin
                // A trusted line keeps no MAC, which is made again on write-back
                if (kind != MdKindLeaf) data_q[m][LineW-1-:MacW] <= '0;
                state_q[m] <= MsReady;
              end else begin
                state_q[m]    <= MsFail;
                rep_pend_q[m] <= 1'b1;
                rep_cls_q[m]  <= ErrTreeMac;
              end
            end
          end
          MsFail: begin
            if (frees[m]) state_q[m] <= MsIdle;
          end
          MsDone: begin
            if (!park_empty_i[m]) state_q[m] <= MsReady;
            else if (frees[m]) state_q[m] <= MsIdle;
          end
          MsUpdCtr: begin
            if (root_take && root_take_entry == md_mshr_t'(m)) begin
              ctr_q[m]   <= walk_value_t'(root_raised);
              state_q[m] <= MsUpdMac;
            end
            if (walk_rsp_to_i[m]) begin
              op_busy_q[m] <= 1'b0;
              ctr_q[m]     <= walk_rsp_i.value;
              state_q[m]   <= walk_rsp_i.fail ? MsFail : MsUpdMac;
            end
          end
          MsUpdMac: begin
            if (cry_rsp_valid_i && md_mshr_t'(cry_rsp_i.tag) == md_mshr_t'(m)) begin
              cry_busy_q[m] <= 1'b0;
              if (kind == MdKindLeaf) begin
                mac_q[m]   <= cry_rsp_i.mac;
                state_q[m] <= MsUpdMacWr;
              end else begin
                data_q[m][LineW-1-:MacW] <= cry_rsp_i.mac;
                state_q[m] <= MsWrite;
              end
            end
          end
          MsUpdMacWr: begin
            if (walk_rsp_to_i[m]) begin
              op_busy_q[m] <= 1'b0;
              state_q[m]   <= walk_rsp_i.fail ? MsFail : MsWrite;
            end
          end
          MsWrite: begin
            if (wr_done_valid_i && md_mshr_t'(wr_done_i.slot) == md_mshr_t'(m)) begin
              wr_busy_q[m] <= 1'b0;
              state_q[m]   <= MsDone;
              dirty_q[m]   <= 1'b0;
              if (kind == MdKindNode || kind == MdKindKeyId) data_q[m][LineW-1-:MacW] <= '0;
              if (wr_done_i.err) begin
                // The line is lost to memory, so its regions are locked
                rep_pend_q[m] <= 1'b1;
                rep_cls_q[m]  <= ErrMemWrite;
                state_q[m]    <= MsFail;
              end
            end
          end
          default: ;
        endcase

        // Commands from the pipeline
        if (cmd_valid_i && cmd_i.idx == md_mshr_t'(m)) begin
          case (cmd_i.cmd)
            MshrFetch: begin
              state_q[m]     <= MsFetch;
              line_q[m]      <= cmd_i.line;
              kind_q[m]      <= md_line_kind(cmd_i.line);
              top_q[m]       <= md_is_top(cmd_i.line);
              regions_q[m]   <= cmd_i.regions;
              region_q[m]    <= cmd_i.region;
              dirty_q[m]     <= 1'b0;
              client_q[m]    <= cmd_i.client;
              rd_pend_q[m]   <= 1'b1;
              rd_err_q[m]    <= 1'b0;
              early_q[m]     <= 1'b0;
              mac_valid_q[m] <= 1'b0;
              op_busy_q[m]   <= 1'b0;
              ctr_valid_q[m] <= md_is_top(cmd_i.line);
              ctr_q[m]       <= walk_value_t'(root_i[cmd_links.root]);
            end
            MshrZero: begin
              state_q[m]   <= MsReady;
              ctr_valid_q[m] <= 1'b0;
              line_q[m]    <= cmd_i.line;
              kind_q[m] <= md_line_kind(cmd_i.line);
              top_q[m] <= md_is_top(cmd_i.line);
              regions_q[m] <= cmd_i.regions;
              region_q[m]  <= cmd_i.region;
              data_q[m]    <= '0;
              dirty_q[m]   <= 1'b1;
              client_q[m]  <= cmd_i.client;
            end
            MshrApply: begin
              data_q[m]  <= cmd_i.data;
              dirty_q[m] <= cmd_i.dirty;
            end
            MshrEvict: begin
              line_q[m]    <= cmd_i.line;
              kind_q[m] <= md_line_kind(cmd_i.line);
              top_q[m] <= md_is_top(cmd_i.line);
              regions_q[m] <= cmd_i.regions;
              region_q[m]  <= cmd_i.region;
              data_q[m]    <= cmd_i.data;
              dirty_q[m]   <= 1'b1;
              client_q[m]  <= 1'b0;
              op_busy_q[m] <= 1'b0;
              if (md_line_kind(
                      cmd_i.line
                  ) == MdKindDataMac || md_line_kind(
                      cmd_i.line
                  ) == MdKindLeafMac) begin
                state_q[m] <= MsWrite;
              end else begin
                state_q[m] <= MsUpdCtr;
              end
            end
            MshrRelease: begin
              state_q[m] <= MsIdle;
            end
            default: ;
          endcase
        end

        // Fill beats
        if (rd_beat_valid_i && md_mshr_t'(rd_beat_i.slot) == md_mshr_t'(m) &&
            state_q[m] == MsFetch) begin
          data_q[m][rd_beat_i.beat*BeatW+:BeatW] <= rd_beat_i.data;
        end
      end
    end
  end

  // Outputs to the pipeline
  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      valid_o[m] = state_q[m] != MsIdle;
      ready_o[m] = state_q[m] == MsReady;
      writeback_o[m] = state_q[m] == MsUpdCtr || state_q[m] == MsUpdMac ||
          state_q[m] == MsUpdMacWr || state_q[m] == MsWrite || state_q[m] == MsDone;
      fail_o[m] = state_q[m] == MsFail;
    end
  end

  // Count free entries and mark busy regions in flops. An entry taken now
  // leaves the count at once, and one that frees joins it a cycle late, so
  // the count never exceeds the free entries. The regions of entries that
  // free now and of a line that a command brings in stay marked for a cycle.
  logic         [MdMshrW:0] free_next;
  mshr_mask_t               released_q;
  region_mask_t             busy_next;

  always_comb begin
    free_next = free_o - (MdMshrW + 1)'(allocates);
    busy_next = '0;
    for (int m = 0; m < NumMdMshrs; m++) begin
      free_next += (MdMshrW + 1)'(released_q[m]);
      if (state_q[m] != MsIdle) busy_next = busy_next | regions_q[m];
    end
    if (cmd_valid_i && (cmd_i.cmd == MshrFetch || cmd_i.cmd == MshrZero ||
                        cmd_i.cmd == MshrEvict)) begin
      busy_next = busy_next | cmd_i.regions;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_o        <= (MdMshrW + 1)'(NumMdMshrs);
      released_q    <= '0;
      region_busy_o <= '0;
    end else begin
      free_o        <= free_next;
      released_q    <= releases;
      region_busy_o <= busy_next;
    end
  end

  function automatic logic [MdMshrW:0] count_idle(md_mshr_state_e state[NumMdMshrs]);
    logic [MdMshrW:0] count;
    count = '0;
    for (int m = 0; m < NumMdMshrs; m++) count += (MdMshrW + 1)'(state[m] == MsIdle);
    return count;
  endfunction

  assign line_o = line_q;
  assign dirty_o = dirty_q;
  assign verified_o = ctr_valid_q;
  assign client_o = client_q;
  // A node or key ID line holds its new MAC while it is written, which reads
  // of the line under write-back must not see
  always_comb begin
    for (int m = 0; m < NumMdMshrs; m++) begin
      data_o[m] = data_q[m];
      if (state_q[m] == MsWrite && (kind_q[m] == MdKindNode || kind_q[m] == MdKindKeyId)) begin
        data_o[m][LineW-1-:MacW] = '0;
      end
    end
  end

  // Kept kinds match the lines, no line twice, and commands only where they
  // fit the state
  for (genvar a = 0; a < NumMdMshrs; a++) begin : g_kind
    `NHN_ASSERT(kind_kept,
                state_q[a] != MsIdle |-> kind_q[a] == md_line_kind(
                    line_q[a]
                ) && top_q[a] == md_is_top(
                    line_q[a]
                ),
                clk_i, rst_ni)
  end

  for (genvar a = 0; a < NumMdMshrs; a++) begin : g_unique
    for (genvar b = a + 1; b < NumMdMshrs; b++) begin : g_pair
      `NHN_ASSERT(line_once,
                  !(state_q[a] != MsIdle && state_q[b] != MsIdle && line_q[a] == line_q[b]), clk_i,
                  rst_ni)
    end
  end

  `NHN_ASSERT(free_count_exact, free_o + (MdMshrW + 1)'($countones(released_q)) == count_idle(
              state_q), clk_i, rst_ni)
  `NHN_ASSERT(cmd_regions_decoded, cmd_valid_i |-> cmd_i.regions == md_line_regions(cmd_i.line
                                   ) && cmd_i.region == md_line_region(cmd_i.line), clk_i, rst_ni)
  `NHN_ASSERT(
      alloc_idle,
      cmd_valid_i && (cmd_i.cmd == MshrFetch || cmd_i.cmd == MshrZero) |-> state_q[cmd_i.idx] == MsIdle,
      clk_i, rst_ni)
  `NHN_ASSERT(apply_ready, cmd_valid_i && cmd_i.cmd == MshrApply |-> state_q[cmd_i.idx] == MsReady,
              clk_i, rst_ni)
  `NHN_ASSERT(install_ready,
              cmd_valid_i && cmd_i.cmd == MshrRelease |-> state_q[cmd_i.idx] == MsReady, clk_i,
              rst_ni)
  `NHN_ASSERT(writeback_held, state_q[wr_done_i.slot[MdMshrW-1:0]] == MsWrite || !wr_done_valid_i,
              clk_i, rst_ni)
  `NHN_ASSERT(fill_expected, rd_beat_valid_i |-> rd_busy_q[rd_beat_i.slot[MdMshrW-1:0]], clk_i,
              rst_ni)
  `NHN_ASSERT(crypto_expected, cry_rsp_valid_i |-> cry_busy_q[cry_rsp_i.tag[MdMshrW-1:0]], clk_i,
              rst_ni)
  `NHN_ASSERT(written_mark_held, wr_mark_q |-> state_q[wr_mark_idx_q] == MsWrite, clk_i, rst_ni)
  `NHN_ASSERT(root_take_held,
              root_take |-> state_q[root_take_entry] == MsUpdCtr && top_q[root_take_entry], clk_i,
              rst_ni)
  `NHN_ASSERT(walk_rsp_expected, walk_rsp_valid_i |-> op_busy_q[walk_rsp_i.idx], clk_i, rst_ni)

endmodule
