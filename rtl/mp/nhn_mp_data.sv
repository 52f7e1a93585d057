// Memory protection data path

`include "nhn_assert.svh"

module nhn_mp_data
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Trackers
    input  logic                             mrd_req_valid_i,
    input  mem_req_t                         mrd_req_i,
    output logic                             mrd_req_ready_o,
    output logic                             mrd_beat_valid_o,
    output mem_rd_beat_t                     mrd_beat_o,
    input  logic                             mrd_beat_ready_i,
    output logic                             mrd_done_valid_o,
    output mem_done_t                        mrd_done_o,
    input  logic                             mwr_req_valid_i,
    input  mem_req_t                         mwr_req_i,
    output logic                             mwr_req_ready_o,
    output logic                             mwr_done_valid_o,
    output mem_done_t                        mwr_done_o,
    output logic                             buf_rd_valid_o,
    output buf_rd_req_t                      buf_rd_o,
    input  logic                             buf_rd_ready_i,
    input  beat_t                            buf_rd_data_i,
    // Memory port
    output logic                             mem_mrd_req_valid_o,
    output mem_req_t                         mem_mrd_req_o,
    input  logic                             mem_mrd_req_ready_i,
    input  logic                             mem_mrd_beat_valid_i,
    input  mem_rd_beat_t                     mem_mrd_beat_i,
    output logic                             mem_mrd_beat_ready_o,
    input  logic                             mem_mrd_done_valid_i,
    input  mem_done_t                        mem_mrd_done_i,
    output logic                             mem_mwr_req_valid_o,
    output mem_req_t                         mem_mwr_req_o,
    input  logic                             mem_mwr_req_ready_i,
    input  logic                             mem_buf_rd_valid_i,
    input  buf_rd_req_t                      mem_buf_rd_i,
    output logic                             mem_buf_rd_ready_o,
    output beat_t                            mem_buf_rd_data_o,
    input  logic                             mem_mwr_done_valid_i,
    input  mem_done_t                        mem_mwr_done_i,
    // Counter serializer
    output logic                             ctr_req_valid_o,
    output ctr_req_t                         ctr_req_o,
    input  logic                             ctr_req_ready_i,
    input  logic                             ctr_rsp_valid_i,
    input  ctr_rsp_t                         ctr_rsp_i,
    output logic                             mac_req_valid_o,
    output mac_req_t                         mac_req_o,
    input  logic                             mac_req_ready_i,
    input  logic                             mac_rsp_valid_i,
    input  mac_rsp_t                         mac_rsp_i,
    // Crypto client
    output logic                             cry_valid_o,
    output cry_client_req_t                  cry_o,
    input  logic                             cry_ready_i,
    input  logic                             cry_rsp_valid_i,
    input  cry_client_rsp_t                  cry_rsp_i,
    // Region state
    input  region_mode_e    [NumRegions-1:0] region_mode_i,
    input  region_mask_t                     region_init_i,
    input  region_mask_t                     region_locked_i,
    // Errors and status
    output logic                             err_valid_o,
    output err_report_t                      err_o,
    output region_mask_t                     region_busy_o,
    output logic                             idle_o
);

  import nhn_mp_data_pkg::*;

  localparam int unsigned CtrCountW = $clog2(CtrQueueDepth + 1);

  logic                        enable_q;

  // Operation table
  op_t       [     NumOps-1:0] op_q;
  op_t       [     NumOps-1:0] op_d;
  cry_ctr_t  [     NumOps-1:0] ctr_q;
  mac_t      [     NumOps-1:0] mac_q;
  op_idx_t   [NumTrackers-1:0] slot_op_q;
  trk_mask_t                   slot_busy_q;
  trk_mask_t                   rd_owned_q;
  trk_mask_t                   wr_owned_q;
  op_mask_t                    op_free;
  logic                        free_any;
  op_idx_t                     free_idx;

  // Requests from the trackers
  region_t                     rd_region;
  region_t                     wr_region;
  logic                        rd_blocked;
  logic                        wr_blocked;
  logic                        rd_plain;
  logic                        wr_plain;
  logic                        rd_pass;
  logic                        wr_pass;
  logic                        rd_own;
  logic                        wr_own;
  logic                        wr_first;
  logic                        take_rd;
  logic                        take_wr;
  logic                        take_any;
  mem_req_t                    take_req;
  logic                        take_write;
  logic                        take_blocked;
  logic                        take_integrity;

  // Counter requests
  logic                        ctr_push;
  logic                        ctr_push_ready;
  ctr_req_t                    ctr_push_data;
  logic      [  CtrCountW-1:0] ctr_count;
  op_idx_t                     ctr_op;
  op_idx_t                     mac_op;
  op_idx_t                     cry_op;

  // Memory reads and writes of our own
  op_mask_t                    mrd_want;
  op_mask_t                    mwr_want;
  logic                        my_rd_valid;
  op_idx_t                     my_rd_idx;
  logic                        my_wr_valid;
  op_idx_t                     my_wr_idx;
  logic                        sel_my_rd;
  logic                        sel_my_wr;
  logic                        my_rd_take;
  logic                        my_wr_take;
  logic                        rd_lock_q;
  logic                        rd_lock_mine_q;
  logic                        wr_lock_q;
  logic                        wr_lock_mine_q;
  logic                        rd_favor_mine_q;
  logic                        wr_favor_mine_q;
  logic                        pt_rd;
  logic                        pt_wr;

  // MAC requests
  op_mask_t                    mac_want;
  logic                        mac_pick_valid;
  op_idx_t                     mac_idx;
  logic                        mac_take;

  // Done events
  logic                        own_rd_done;
  logic                        own_wr_done;
  op_idx_t                     own_rd_op;
  op_idx_t                     own_wr_op;
  logic                        pt_rd_done;
  logic                        pt_wr_done;
  op_mask_t                    rd_done_want;
  op_mask_t                    wr_done_want;
  logic                        rd_done_any;
  logic                        wr_done_any;
  op_idx_t                     rd_done_idx;
  op_idx_t                     wr_done_idx;
  logic                        rd_done_take;
  logic                        wr_done_take;

  // Error reports
  op_mask_t                    err_want;
  logic                        err_any;
  op_idx_t                     err_idx;

  // Only the index outputs of the arbiters are used
  /* verilator lint_off UNUSEDSIGNAL */
  op_mask_t                    rd_done_gnt;
  op_mask_t                    wr_done_gnt;
  op_mask_t                    err_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Line buffer steps
  op_mask_t                    fetch_want;
  op_mask_t                    dec_want;
  op_mask_t                    dlv_want;
  logic                        fetch_take;
  op_idx_t                     fetch_idx;
  logic                        cry_take;
  op_idx_t                     cry_idx;
  logic                        dlv_take;
  op_idx_t                     dlv_idx;
  logic                        lbuf_idle;

  // Take nothing of our own until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Classify tracker requests by the region of their line
  assign rd_region  = line_region(req_line(mrd_req_i));
  assign wr_region  = line_region(req_line(mwr_req_i));
  assign rd_blocked = region_init_i[rd_region] || region_locked_i[rd_region];
  assign wr_blocked = region_init_i[wr_region] || region_locked_i[wr_region];
  assign rd_plain   = (region_mode_i[rd_region] == ModePlain) && !rd_blocked;
  assign wr_plain   = (region_mode_i[wr_region] == ModePlain) && !wr_blocked;

  // A plaintext request shown to the memory port stays plaintext until taken
  assign rd_pass    = rd_plain || (rd_lock_q && !rd_lock_mine_q);
  assign wr_pass    = wr_plain || (wr_lock_q && !wr_lock_mine_q);
  assign pt_rd      = mrd_req_valid_i && rd_pass;
  assign pt_wr      = mwr_req_valid_i && wr_pass;

  // Take one request of our own per cycle, the lower slot first
  always_comb begin
    op_free = '0;
    for (int i = 0; i < NumOps; i++) begin
      op_free[i] = op_q[i].phase == PhFree;
    end
  end

  always_comb begin
    free_idx = '0;
    for (int i = NumOps - 1; i >= 0; i--) begin
      if (op_free[i]) free_idx = op_idx_t'(i);
    end
  end

  assign free_any = op_free != '0;
  assign rd_own = mrd_req_valid_i && !rd_pass;
  assign wr_own = mwr_req_valid_i && !wr_pass;
  assign wr_first = wr_own && (!rd_own || (mwr_req_i.slot < mrd_req_i.slot));
  assign take_rd = enable_q && rd_own && !wr_first && free_any && (rd_blocked || ctr_push_ready);
  assign take_wr = enable_q && wr_own && wr_first && free_any && (wr_blocked || ctr_push_ready);
  assign take_any = take_rd || take_wr;
  assign take_write = take_wr;
  assign take_req = take_wr ? mwr_req_i : mrd_req_i;
  assign take_blocked = take_wr ? wr_blocked : rd_blocked;
  assign take_integrity = take_wr ? (region_mode_i[wr_region] == ModeIntegrity) :
      (region_mode_i[rd_region] == ModeIntegrity);

  // Choose between the trackers' plaintext request and one of our own
  assign sel_my_rd = rd_lock_q ? rd_lock_mine_q : (my_rd_valid && (!pt_rd || rd_favor_mine_q));
  assign sel_my_wr = wr_lock_q ? wr_lock_mine_q : (my_wr_valid && (!pt_wr || wr_favor_mine_q));

  assign mem_mrd_req_valid_o = sel_my_rd || pt_rd;
  assign mem_mwr_req_valid_o = sel_my_wr || pt_wr;
  always_comb begin
    if (sel_my_rd) begin
      mem_mrd_req_o = '{
          slot: op_q[my_rd_idx].slot,
          addr: line_axi_addr(op_q[my_rd_idx].line),
          keyid: op_q[my_rd_idx].keyid,
          port: op_q[my_rd_idx].port
      };
    end else begin
      mem_mrd_req_o = mrd_req_i;
    end
    if (sel_my_wr) begin
      mem_mwr_req_o = '{
          slot: op_q[my_wr_idx].slot,
          addr: line_axi_addr(op_q[my_wr_idx].line),
          keyid: op_q[my_wr_idx].keyid,
          port: op_q[my_wr_idx].port
      };
    end else begin
      mem_mwr_req_o = mwr_req_i;
    end
  end

  assign my_rd_take = sel_my_rd && mem_mrd_req_ready_i;
  assign my_wr_take = sel_my_wr && mem_mwr_req_ready_i;
  assign mrd_req_ready_o = rd_pass ? (!sel_my_rd && mem_mrd_req_ready_i) : take_rd;
  assign mwr_req_ready_o = wr_pass ? (!sel_my_wr && mem_mwr_req_ready_i) : take_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lock_q       <= 1'b0;
      rd_lock_mine_q  <= 1'b0;
      wr_lock_q       <= 1'b0;
      wr_lock_mine_q  <= 1'b0;
      rd_favor_mine_q <= 1'b0;
      wr_favor_mine_q <= 1'b0;
    end else begin
      rd_lock_q      <= mem_mrd_req_valid_o && !mem_mrd_req_ready_i;
      rd_lock_mine_q <= sel_my_rd;
      wr_lock_q      <= mem_mwr_req_valid_o && !mem_mwr_req_ready_i;
      wr_lock_mine_q <= sel_my_wr;
      if (my_rd_take) begin
        rd_favor_mine_q <= 1'b0;
      end else if (my_rd_valid && pt_rd && mem_mrd_req_ready_i) begin
        rd_favor_mine_q <= 1'b1;
      end
      if (my_wr_take) begin
        wr_favor_mine_q <= 1'b0;
      end else if (my_wr_valid && pt_wr && mem_mwr_req_ready_i) begin
        wr_favor_mine_q <= 1'b1;
      end
    end
  end

  // Queue counter requests in arrival order
  assign ctr_push = take_any && !take_blocked;
  assign ctr_push_data = '{
          op: take_write ? CtrIncr : CtrRead,
          line: req_line(take_req),
          keyid: take_req.keyid,
          port: take_req.port,
          tag: mp_tag_t'(free_idx)
      };

  nhn_fifo #(
      .Width($bits(ctr_req_t)),
      .Depth(CtrQueueDepth)
  ) u_ctr_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ctr_push),
      .push_data_i (ctr_push_data),
      .push_ready_o(ctr_push_ready),
      .pop_valid_o (ctr_req_valid_o),
      .pop_data_o  (ctr_req_o),
      .pop_ready_i (ctr_req_ready_i),
      .count_o     (ctr_count)
  );

  // Steps that wait for a shared resource
  always_comb begin
    mrd_want     = '0;
    mwr_want     = '0;
    mac_want     = '0;
    fetch_want   = '0;
    dec_want     = '0;
    dlv_want     = '0;
    rd_done_want = '0;
    wr_done_want = '0;
    err_want     = '0;
    for (int i = 0; i < NumOps; i++) begin
      mrd_want[i]     = (op_q[i].phase == PhMem) && !op_q[i].write && op_q[i].mem_todo;
      mwr_want[i]     = (op_q[i].phase == PhMem) && op_q[i].write && op_q[i].mem_todo;
      mac_want[i]     = (op_q[i].phase == PhMem) && op_q[i].mac_todo;
      fetch_want[i]   = op_q[i].phase == PhFetch;
      dec_want[i]     = op_q[i].phase == PhDecrypt;
      dlv_want[i]     = op_q[i].phase == PhBeat0;
      rd_done_want[i] = (op_q[i].phase == PhDone) && !op_q[i].write;
      wr_done_want[i] = (op_q[i].phase == PhDone) && op_q[i].write;
      err_want[i]     = op_q[i].err_todo;
    end
  end

  nhn_mp_pick #(
      .N(NumOps)
  ) u_mrd_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mrd_want),
      .valid_o(my_rd_valid),
      .idx_o  (my_rd_idx),
      .take_i (my_rd_take)
  );

  nhn_mp_pick #(
      .N(NumOps)
  ) u_mwr_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mwr_want),
      .valid_o(my_wr_valid),
      .idx_o  (my_wr_idx),
      .take_i (my_wr_take)
  );

  // Data MAC reads and writes
  nhn_mp_pick #(
      .N(NumOps)
  ) u_mac_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mac_want),
      .valid_o(mac_pick_valid),
      .idx_o  (mac_idx),
      .take_i (mac_take)
  );

  assign mac_req_valid_o = mac_pick_valid;
  assign mac_req_o = '{
          op: op_q[mac_idx].write ? MacWrite : MacRead,
          line: op_q[mac_idx].line,
          mac: mac_q[mac_idx],
          tag: mp_tag_t'(mac_idx)
      };
  assign mac_take = mac_req_valid_o && mac_req_ready_i;

  // Separate memory port done events of our slots from the rest
  assign own_rd_done = mem_mrd_done_valid_i && rd_owned_q[mem_mrd_done_i.slot];
  assign own_wr_done = mem_mwr_done_valid_i && wr_owned_q[mem_mwr_done_i.slot];
  assign own_rd_op = slot_op_q[mem_mrd_done_i.slot];
  assign own_wr_op = slot_op_q[mem_mwr_done_i.slot];
  assign pt_rd_done = mem_mrd_done_valid_i && !own_rd_done;
  assign pt_wr_done = mem_mwr_done_valid_i && !own_wr_done;

  // Report our done events in cycles the memory port leaves free
  nhn_rr_arb #(
      .N(NumOps)
  ) u_rd_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_done_want),
      .advance_i(rd_done_take),
      .gnt_o    (rd_done_gnt),
      .gnt_idx_o(rd_done_idx),
      .valid_o  (rd_done_any)
  );

  nhn_rr_arb #(
      .N(NumOps)
  ) u_wr_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_done_want),
      .advance_i(wr_done_take),
      .gnt_o    (wr_done_gnt),
      .gnt_idx_o(wr_done_idx),
      .valid_o  (wr_done_any)
  );

  assign rd_done_take = rd_done_any && !pt_rd_done;
  assign wr_done_take = wr_done_any && !pt_wr_done;
  assign mrd_done_valid_o = pt_rd_done || rd_done_take;
  assign mwr_done_valid_o = pt_wr_done || wr_done_take;
  always_comb begin
    if (pt_rd_done) begin
      mrd_done_o = mem_mrd_done_i;
    end else begin
      mrd_done_o = '{
          slot: op_q[rd_done_idx].slot,
          err: op_q[rd_done_idx].done_err,
          wfail: op_q[rd_done_idx].done_wfail,
          mp_fail: op_q[rd_done_idx].done_mp_fail
      };
    end
    if (pt_wr_done) begin
      mwr_done_o = mem_mwr_done_i;
    end else begin
      mwr_done_o = '{
          slot: op_q[wr_done_idx].slot,
          err: op_q[wr_done_idx].done_err,
          wfail: 1'b0,
          mp_fail: op_q[wr_done_idx].done_mp_fail
      };
    end
  end

  // Report errors, one a cycle
  nhn_rr_arb #(
      .N(NumOps)
  ) u_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (err_want),
      .advance_i(err_any),
      .gnt_o    (err_gnt),
      .gnt_idx_o(err_idx),
      .valid_o  (err_any)
  );

  assign err_valid_o = err_any;
  assign err_o = '{
          cls: op_q[err_idx].err_cls,
          addr: op_q[err_idx].line,
          keyid: op_q[err_idx].keyid,
          port: op_q[err_idx].port
      };

  // Line buffer, beats, buffer reads and crypto requests
  nhn_mp_lbuf u_lbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .op_i                (op_q),
      .ctr_i               (ctr_q),
      .mac_i               (mac_q),
      .fetch_want_i        (fetch_want),
      .dec_want_i          (dec_want),
      .dlv_want_i          (dlv_want),
      .rd_owned_i          (rd_owned_q),
      .wr_owned_i          (wr_owned_q),
      .slot_op_i           (slot_op_q),
      .fetch_take_o        (fetch_take),
      .fetch_idx_o         (fetch_idx),
      .cry_take_o          (cry_take),
      .cry_idx_o           (cry_idx),
      .dlv_take_o          (dlv_take),
      .dlv_idx_o           (dlv_idx),
      .mem_mrd_beat_valid_i(mem_mrd_beat_valid_i),
      .mem_mrd_beat_i      (mem_mrd_beat_i),
      .mem_mrd_beat_ready_o(mem_mrd_beat_ready_o),
      .mrd_beat_valid_o    (mrd_beat_valid_o),
      .mrd_beat_o          (mrd_beat_o),
      .mrd_beat_ready_i    (mrd_beat_ready_i),
      .mem_buf_rd_valid_i  (mem_buf_rd_valid_i),
      .mem_buf_rd_i        (mem_buf_rd_i),
      .mem_buf_rd_ready_o  (mem_buf_rd_ready_o),
      .mem_buf_rd_data_o   (mem_buf_rd_data_o),
      .buf_rd_valid_o      (buf_rd_valid_o),
      .buf_rd_o            (buf_rd_o),
      .buf_rd_ready_i      (buf_rd_ready_i),
      .buf_rd_data_i       (buf_rd_data_i),
      .cry_valid_o         (cry_valid_o),
      .cry_o               (cry_o),
      .cry_ready_i         (cry_ready_i),
      .cry_rsp_valid_i     (cry_rsp_valid_i),
      .cry_rsp_op_i        (cry_op),
      .cry_rsp_data_i      (cry_rsp_i.data),
      .idle_o              (lbuf_idle)
  );

  // Next state of every operation
  assign ctr_op = op_idx_t'(ctr_rsp_i.tag);
  assign mac_op = op_idx_t'(mac_rsp_i.tag);
  assign cry_op = op_idx_t'(cry_rsp_i.tag);

  always_comb begin
    op_d = op_q;
    for (int i = 0; i < NumOps; i++) begin
      op_idx_t idx;
      idx = op_idx_t'(i);

      // New request
      if (take_any && free_idx == idx) begin
        op_d[i] = '0;
        op_d[i].write = take_write;
        op_d[i].integrity = take_integrity;
        op_d[i].discard = take_blocked;
        op_d[i].slot = take_req.slot;
        op_d[i].line = req_line(take_req);
        op_d[i].keyid = take_req.keyid;
        op_d[i].port = take_req.port;
        op_d[i].err_cls = ErrNone;
        if (!take_blocked) begin
          op_d[i].phase = PhCtr;
        end else if (take_write) begin
          op_d[i].phase = PhDone;
        end else begin
          op_d[i].phase        = PhBeat0;
          op_d[i].zero         = 1'b1;
          op_d[i].done_err     = 1'b1;
          op_d[i].done_mp_fail = 1'b1;
        end
      end

      // Counter
      if (ctr_rsp_valid_i && ctr_op == idx) begin
        if (op_q[i].write) begin
          if (ctr_rsp_i.fail || ctr_rsp_i.overflow) begin
            op_d[i].phase        = PhDone;
            op_d[i].done_err     = 1'b1;
            op_d[i].done_mp_fail = 1'b1;
            op_d[i].err_todo     = !ctr_rsp_i.fail;
            op_d[i].err_cls      = ErrMemWrite;
          end else begin
            op_d[i].phase = PhFetch;
          end
        end else if (ctr_rsp_i.fail || ctr_rsp_i.zero) begin
          op_d[i].phase        = PhBeat0;
          op_d[i].zero         = 1'b1;
          op_d[i].done_err     = ctr_rsp_i.fail;
          op_d[i].done_mp_fail = ctr_rsp_i.fail;
        end else begin
          op_d[i].phase    = PhMem;
          op_d[i].mem_todo = 1'b1;
          op_d[i].mac_todo = op_q[i].integrity;
        end
      end

      // Memory access and data MAC
      if (my_rd_take && my_rd_idx == idx) begin
        op_d[i].mem_todo = 1'b0;
        op_d[i].mem_busy = 1'b1;
      end
      if (my_wr_take && my_wr_idx == idx) begin
        op_d[i].mem_todo = 1'b0;
        op_d[i].mem_busy = 1'b1;
      end
      if (own_rd_done && own_rd_op == idx) begin
        op_d[i].mem_busy = 1'b0;
        if (mem_mrd_done_i.err) begin
          op_d[i].done_err   = 1'b1;
          op_d[i].done_wfail = mem_mrd_done_i.wfail;
        end
      end
      if (own_wr_done && own_wr_op == idx) begin
        op_d[i].mem_busy = 1'b0;
        if (mem_mwr_done_i.err) begin
          op_d[i].done_err = 1'b1;
        end
      end
      if (mac_take && mac_idx == idx) begin
        op_d[i].mac_todo = 1'b0;
        op_d[i].mac_busy = 1'b1;
      end
      if (mac_rsp_valid_i && mac_op == idx) begin
        op_d[i].mac_busy = 1'b0;
        if (mac_rsp_i.fail) begin
          op_d[i].done_mp_fail = 1'b1;
        end
      end

      // End of the memory step. A memory error goes to the tracker to record,
      // a metadata failure has been recorded already.
      if (op_q[i].phase == PhMem && !op_q[i].mem_todo && !op_q[i].mem_busy &&
          !op_q[i].mac_todo && !op_q[i].mac_busy) begin
        op_d[i].done_mp_fail = op_q[i].done_mp_fail && !op_q[i].done_err;
        op_d[i].done_err     = op_q[i].done_err || op_q[i].done_mp_fail;
        if (op_q[i].write) begin
          op_d[i].phase = PhDone;
        end else if (op_q[i].done_err || op_q[i].done_mp_fail) begin
          op_d[i].phase = PhBeat0;
          op_d[i].zero  = 1'b1;
        end else begin
          op_d[i].phase = PhDecrypt;
        end
      end

      // Plaintext fetch and crypto
      if (fetch_take && fetch_idx == idx) begin
        op_d[i].phase = PhEncrypt;
      end
      if (cry_take && cry_idx == idx) begin
        op_d[i].phase = PhCry;
      end
      if (cry_rsp_valid_i && cry_op == idx) begin
        if (op_q[i].write) begin
          op_d[i].phase    = PhMem;
          op_d[i].mem_todo = 1'b1;
          op_d[i].mac_todo = op_q[i].integrity;
        end else if (op_q[i].integrity && !cry_rsp_i.mac_ok) begin
          op_d[i].phase        = PhBeat0;
          op_d[i].zero         = 1'b1;
          op_d[i].done_err     = 1'b1;
          op_d[i].done_mp_fail = 1'b1;
          op_d[i].err_todo     = 1'b1;
          op_d[i].err_cls      = ErrDataMac;
        end else begin
          op_d[i].phase = PhBeat0;
        end
      end

      // Beats and done
      if (dlv_take && dlv_idx == idx) begin
        op_d[i].phase = (op_q[i].phase == PhBeat0) ? PhBeat1 : PhDone;
      end
      if (err_any && err_idx == idx) begin
        op_d[i].err_todo = 1'b0;
        if (op_q[i].phase == PhErr) begin
          op_d[i].phase = PhFree;
        end
      end
      if ((rd_done_take && rd_done_idx == idx) || (wr_done_take && wr_done_idx == idx)) begin
        op_d[i].phase = (op_q[i].err_todo && !(err_any && err_idx == idx)) ? PhErr : PhFree;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  // Counters and MACs of each operation
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumOps; i++) begin
      if (ctr_rsp_valid_i && ctr_op == op_idx_t'(i)) begin
        ctr_q[i] <= ctr_rsp_i.ctr;
      end
      if (mac_rsp_valid_i && mac_op == op_idx_t'(i) && !op_q[i].write) begin
        mac_q[i] <= mac_rsp_i.mac;
      end else if (cry_rsp_valid_i && cry_op == op_idx_t'(i) && op_q[i].write) begin
        mac_q[i] <= cry_rsp_i.mac;
      end
    end
  end

  // Slot map and the slots whose memory traffic we own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_op_q   <= '0;
      slot_busy_q <= '0;
      rd_owned_q  <= '0;
      wr_owned_q  <= '0;
    end else begin
      for (int i = 0; i < NumOps; i++) begin
        if (op_q[i].phase != PhFree && op_d[i].phase == PhFree) begin
          slot_busy_q[op_q[i].slot] <= 1'b0;
        end
      end
      if (take_any) begin
        slot_op_q[take_req.slot]   <= free_idx;
        slot_busy_q[take_req.slot] <= 1'b1;
      end
      if (my_rd_take) rd_owned_q[op_q[my_rd_idx].slot] <= 1'b1;
      if (own_rd_done) rd_owned_q[mem_mrd_done_i.slot] <= 1'b0;
      if (my_wr_take) wr_owned_q[op_q[my_wr_idx].slot] <= 1'b1;
      if (own_wr_done) wr_owned_q[mem_mwr_done_i.slot] <= 1'b0;
    end
  end

  // Regions with an encrypted operation in flight
  always_comb begin
    region_busy_o = '0;
    for (int i = 0; i < NumOps; i++) begin
      if (op_q[i].phase != PhFree && !op_q[i].discard) begin
        region_busy_o[line_region(op_q[i].line)] = 1'b1;
      end
    end
  end

  assign idle_o = !(|(~op_free)) && (ctr_count == '0) && lbuf_idle && (rd_owned_q == '0) &&
      (wr_owned_q == '0);

  // Handshakes with the trackers, the memory port and the serializer
  `NHN_ASSERT_HANDSHAKE(mrd_req_hold, mrd_req_valid_i, mrd_req_ready_o, mrd_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mwr_req_hold, mwr_req_valid_i, mwr_req_ready_o, mwr_req_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mem_mrd_req_hold, mem_mrd_req_valid_o, mem_mrd_req_ready_i, mem_mrd_req_o,
                        clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mem_mwr_req_hold, mem_mwr_req_valid_o, mem_mwr_req_ready_i, mem_mwr_req_o,
                        clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(ctr_req_hold, ctr_req_valid_o, ctr_req_ready_i, ctr_req_o, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(mac_req_hold, mac_req_valid_o, mac_req_ready_i, mac_req_o, clk_i, rst_ni)
  `NHN_ASSERT(mrd_req_data_space, mrd_req_valid_i |-> mrd_req_i.addr[AxiAddrW-1:PhysAddrW] == '0,
              clk_i, rst_ni)
  `NHN_ASSERT(mwr_req_data_space, mwr_req_valid_i |-> mwr_req_i.addr[AxiAddrW-1:PhysAddrW] == '0,
              clk_i, rst_ni)

  `NHN_ASSERT(nothing_taken_before_enable, !enable_q |-> !mrd_req_ready_o && !mwr_req_ready_o,
              clk_i, rst_ni)

  // No slot owned twice, and every answer for an operation that waits for it
  `NHN_ASSERT(slot_taken_once, take_any |-> !slot_busy_q[take_req.slot], clk_i, rst_ni)
  `NHN_ASSERT(slot_read_or_write, (rd_owned_q & wr_owned_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(owned_slot_busy, ((rd_owned_q | wr_owned_q) & ~slot_busy_q) == '0, clk_i, rst_ni)
  `NHN_ASSERT(my_read_slot_free, my_rd_take |-> !rd_owned_q[op_q[my_rd_idx].slot], clk_i, rst_ni)
  `NHN_ASSERT(my_write_slot_free, my_wr_take |-> !wr_owned_q[op_q[my_wr_idx].slot], clk_i, rst_ni)
  `NHN_ASSERT(plain_slot_not_ours, (mrd_req_valid_i && rd_pass) |-> !slot_busy_q[mrd_req_i.slot],
              clk_i, rst_ni)
  `NHN_ASSERT(ctr_rsp_expected, ctr_rsp_valid_i |-> op_q[ctr_op].phase == PhCtr, clk_i, rst_ni)
  `NHN_ASSERT(ctr_rsp_overflow_on_write,
              ctr_rsp_valid_i && ctr_rsp_i.overflow |-> op_q[ctr_op].write, clk_i, rst_ni)
  `NHN_ASSERT(mac_rsp_expected, mac_rsp_valid_i |-> op_q[mac_op].mac_busy, clk_i, rst_ni)
  `NHN_ASSERT(own_rd_done_expected, own_rd_done |-> op_q[own_rd_op].mem_busy, clk_i, rst_ni)
  `NHN_ASSERT(own_wr_done_expected, own_wr_done |-> op_q[own_wr_op].mem_busy, clk_i, rst_ni)
  `NHN_ASSERT(mac_tag_in_range, mac_rsp_valid_i |-> 32'(mac_rsp_i.tag) < NumOps, clk_i, rst_ni)
  `NHN_ASSERT(ctr_tag_in_range, ctr_rsp_valid_i |-> 32'(ctr_rsp_i.tag) < NumOps, clk_i, rst_ni)
  `NHN_ASSERT(cry_tag_in_range, cry_rsp_valid_i |-> 32'(cry_rsp_i.tag) < NumOps, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(done_one_per_op_rd, {rd_done_take, pt_rd_done}, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(done_one_per_op_wr, {wr_done_take, pt_wr_done}, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(valid_known, {mrd_req_ready_o, mwr_req_ready_o, mem_mrd_req_valid_o,
                                  mem_mwr_req_valid_o, mrd_done_valid_o, mwr_done_valid_o,
                                  ctr_req_valid_o, mac_req_valid_o, err_valid_o}, clk_i, rst_ni)

endmodule
