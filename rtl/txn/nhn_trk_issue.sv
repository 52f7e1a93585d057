// Tracker requests and views

`include "nhn_assert.svh"

module nhn_trk_issue
  import nhn_pkg::*;
  import nhn_txn_pkg::*;
  import nhn_pipe_pkg::*;
(
    // Tracker state
    input  trk_state_t    [NumTrackers-1:0] trk_i,
    input  req_info_t     [NumTrackers-1:0] req_i,
    input  trk_mask_t                       is_read_i,
    input  trk_mask_t                       is_unique_wr_i,
    input  trk_mask_t                       comp_go_i,
    // Beats including last cycle's
    input  beat_mask_t    [NumTrackers-1:0] wd_in_i,
    input  beat_mask_t    [NumTrackers-1:0] base_in_i,
    input  beat_mask_t    [NumTrackers-1:0] beat_in_i,
    input  beat_mask_t    [NumTrackers-1:0] cd_out_i,
    // Snoops and filter ways
    input  snp_view_t     [NumTrackers-1:0] snp_i,
    input  sf_way_t       [NumTrackers-1:0] trk_way_i,
    // Requests to the output picks
    output trk_mask_t                       mrd_want_o,
    output trk_rd_req_t   [NumTrackers-1:0] mrd_data_o,
    output trk_mask_t                       mwr_want_o,
    output mem_req_t      [NumTrackers-1:0] mwr_data_o,
    output trk_mask_t                       err_want_o,
    output err_report_t   [NumTrackers-1:0] err_data_o,
    output err_kinds_t    [NumTrackers-1:0] err_pick_o,
    output trk_mask_t                       rep_want_o,
    output repair_msg_t   [NumTrackers-1:0] rep_data_o,
    output trk_mask_t     [   NumPorts-1:0] hrsp_want_o,
    output hrsp_msg_t     [NumTrackers-1:0] hrsp_data_o,
    // Views
    output trk_mask_t                       run_o,
    output trk_dat_view_t [NumTrackers-1:0] view_o,
    output cd_view_t      [NumTrackers-1:0] cd_o
);

  // Requests to the output picks
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      core_mask_t  requester;
      core_mask_t  keep;
      core_mask_t  d_kept;
      hrsp_msg_t   h;
      err_report_t er;
      requester = trk_i[t].victim ? '0 : core_bit(req_i[t].port);

      run_o[t] = trk_i[t].run;
      mrd_want_o[t] = trk_i[t].run && trk_i[t].mrd_todo;
      mrd_data_o[t] = '{
          req: '{
              slot: trk_idx_t'(t),
              addr: line_axi_addr(req_i[t].addr),
              keyid: req_i[t].keyid,
              port: req_i[t].port,
              unique_wr: 1'b0
          },
          poisoned: trk_i[t].poison
      };
      mwr_want_o[t] = trk_i[t].run && trk_i[t].mwr_todo;
      mwr_data_o[t] = '{
          slot: trk_idx_t'(t),
          addr: line_axi_addr(req_i[t].addr),
          keyid: req_i[t].keyid,
          port: req_i[t].port,
          unique_wr: is_unique_wr_i[t]
      };

      // Oldest kind of error first
      err_pick_o[t] = '0;
      if (trk_i[t].err_todo[ErrKindTimeout]) begin
        err_pick_o[t][ErrKindTimeout] = 1'b1;
      end else if (trk_i[t].err_todo[ErrKindMemRead]) begin
        err_pick_o[t][ErrKindMemRead] = 1'b1;
      end else if (trk_i[t].err_todo[ErrKindMemWrite]) begin
        err_pick_o[t][ErrKindMemWrite] = 1'b1;
      end
      er.cls = err_pick_o[t][ErrKindTimeout] ? ErrSnpTimeout :
          err_pick_o[t][ErrKindMemRead] ? ErrMemRead : ErrMemWrite;
      er.addr = req_i[t].addr;
      er.keyid = req_i[t].keyid;
      er.port = req_i[t].port;
      err_want_o[t] = trk_i[t].run && (trk_i[t].err_todo != '0);
      err_data_o[t] = er;

      // Repair: silent cores as before the snoop, the others as stage D wrote them
      d_kept = (trk_i[t].flow == FlowReadOnce || trk_i[t].snp_op == SnpShared) ?
          trk_i[t].holders_before : '0;
      keep = (trk_i[t].holders_before & snp_i[t].silent) | (d_kept & ~snp_i[t].silent);
      rep_want_o[t] = trk_i[t].run && (trk_i[t].rep_todo || trk_i[t].mark_todo) &&
          !trk_i[t].rep_busy;
      rep_data_o[t].trk = trk_idx_t'(t);
      rep_data_o[t].addr = req_i[t].addr;
      rep_data_o[t].info = '0;
      rep_data_o[t].kind = RepairEntry;
      if (!trk_i[t].rep_todo) begin
        // Poison the line after a failed data write
        rep_data_o[t].kind = RepairMark;
        rep_data_o[t].info.owner = trk_i[t].owner_before;
      end else if (trk_i[t].rep_remove) begin
        rep_data_o[t].info.remove = 1'b1;
        rep_data_o[t].info.core   = req_i[t].port[CoreIdxW-1:0];
      end else begin
        rep_data_o[t].info.way = trk_way_i[t];
        rep_data_o[t].info.presence = keep & ~requester;
        rep_data_o[t].info.is_unique = trk_i[t].unique_before &&
            ((keep & ~requester) == trk_i[t].holders_before);
        rep_data_o[t].info.owner = trk_i[t].owner_before;
        if (trk_i[t].rep_table) begin
          rep_data_o[t].kind     = RepairTable;
          rep_data_o[t].info.way = '0;
        end
      end

      // WriteGo or Comp
      h = '0;
      h.txn_id = req_i[t].txn_id;
      h.trk = trk_idx_t'(t);
      if (trk_i[t].wgo_todo) begin
        h.op    = HrspWriteGo;
        h.state = StateI;
      end else begin
        h.op    = HrspComp;
        h.state = trk_i[t].comp_err ? StateI : trk_i[t].comp_state;
        h.err   = trk_i[t].comp_err;
      end
      hrsp_data_o[t] = h;
      for (int p = 0; p < NumPorts; p++) begin
        hrsp_want_o[p][t] = (trk_i[t].wgo_todo || comp_go_i[t]) && trk_i[t].run &&
            (req_i[t].port == port_idx_t'(p));
      end

    end
  end

  // Tracker views for beat steering and CompData
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      view_o[t].run = trk_i[t].run;
      view_o[t].port = req_i[t].port;
      view_o[t].txn_id = req_i[t].txn_id;
      if (trk_i[t].victim) begin
        view_o[t].snp_mode = SdCapture;
      end else if (is_read_i[t] && trk_i[t].fwd) begin
        view_o[t].snp_mode = SdForward;
      end else if (is_unique_wr_i[t] && !trk_i[t].full_mask && trk_i[t].snp_op == SnpCleanInvalid) begin
        view_o[t].snp_mode = SdBase;
      end else begin
        view_o[t].snp_mode = SdDrop;
      end
      view_o[t].fwd_copy = trk_i[t].flow == FlowRead && trk_i[t].snp_op == SnpShared;
      view_o[t].fwd_clean = (trk_i[t].flow == FlowReadOnce) ? StateI :
          (trk_i[t].snp_op == SnpShared) ? StateS : StateE;
      view_o[t].fwd_dirty = (trk_i[t].flow == FlowReadOnce) ? StateI :
          (trk_i[t].snp_op == SnpShared) ? StateS : StateM;
      view_o[t].wd_want = trk_i[t].wd_exp ? ~wd_in_i[t] : '0;
      view_o[t].wd_unique = is_unique_wr_i[t];
      view_o[t].wd_partial = is_unique_wr_i[t] && !trk_i[t].full_mask;
      view_o[t].wd_merge = (is_unique_wr_i[t] && !trk_i[t].full_mask) ? base_in_i[t] : '0;
      view_o[t].base_merge = is_unique_wr_i[t] ? wd_in_i[t] : '0;
      view_o[t].cd_first_out = cd_out_i[t][0];

      // CompData beats
      cd_o[t].beat = cd_out_i[t][0];
      cd_o[t].zero = trk_i[t].cd_zero;
      cd_o[t].req    = trk_i[t].run && trk_i[t].cd_todo && trk_i[t].cd_go && (cd_out_i[t] != 2'b11) &&
          (trk_i[t].cd_zero || beat_in_i[t][cd_out_i[t][0]]);
      cd_o[t].port = req_i[t].port;
      cd_o[t].txn_id = req_i[t].txn_id;
      cd_o[t].state = trk_i[t].cd_zero ? StateI : trk_i[t].cd_state;
    end
  end

endmodule
