// Functional cover points of the test plan

module tb_cover;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  // Kinds of request for the crosses
  localparam int unsigned KindRead = 0;
  localparam int unsigned KindWriteUnique = 1;
  localparam int unsigned KindWriteBack = 2;
  localparam int unsigned KindOther = 3;

  // Filter state that a request was decided on
  localparam int unsigned FilterMiss = 0;
  localparam int unsigned FilterShared = 1;
  localparam int unsigned FilterUnique = 2;

  // Recovery sequence steps: the states of the sequence, and the cycles after its clear in
  // which the suspended requests replay
  localparam int unsigned RcvStepIdle = 0;
  localparam int unsigned RcvStepReplay = 5;
  localparam int unsigned ReplayWindow = 64;

  // Page re-encryption steps: leaf and key ID lines loading, lines being re-encrypted, leaf
  // update and unlock. The page lock rises with the load step and falls as the done step ends, so
  // these are the sequencer's states while the lock is held.
  localparam int unsigned ReencStepNone = 0;
  localparam int unsigned ReencStepLoad = 1;
  localparam int unsigned ReencStepRun = 2;
  localparam int unsigned ReencStepDone = 3;

  // Flow conditions of Retry and CreditGrant
  localparam int unsigned FullNone = 0;
  localparam int unsigned FullTrackers = 1;
  localparam int unsigned FullAgentList = 2;

  function automatic int unsigned request_kind(req_op_e op);
    case (op)
      ReqReadShared, ReqReadUnique, ReqReadOnce, ReqCleanUnique: return KindRead;
      ReqWriteUnique: return KindWriteUnique;
      ReqWriteBack: return KindWriteBack;
      default: return KindOther;
    endcase
  endfunction

  covergroup cg_request_state with function sample (int unsigned op, int unsigned state);
    cp_op: coverpoint op {
      bins read_shared = {ReqReadShared};
      bins read_unique = {ReqReadUnique};
      bins clean_unique = {ReqCleanUnique};
      bins read_once = {ReqReadOnce};
      bins write_unique = {ReqWriteUnique};
      bins write_back = {ReqWriteBack};
      bins evict = {ReqEvict};
    }
    cp_state: coverpoint state {
      bins miss = {FilterMiss}; bins shared = {FilterShared}; bins unique_holder = {FilterUnique};
    }
    x_op_state: cross cp_op, cp_state;
  endgroup

  covergroup cg_region_mode with function sample (int unsigned mode, int unsigned kind);
    cp_mode: coverpoint mode {
      bins plaintext = {ModePlain};
      bins encrypt_only = {ModeEncrypt};
      bins integrity = {ModeIntegrity};
    }
    cp_kind: coverpoint kind {
      bins read = {KindRead};
      bins write_unique = {KindWriteUnique};
      bins write_back = {KindWriteBack};
    }
    x_mode_kind: cross cp_mode, cp_kind;
  endgroup

  covergroup cg_error_class with function sample (int unsigned cls);
    cp_class: coverpoint cls {
      bins correctable = {1};
      bins sf_uncorrectable = {2};
      bins md_uncorrectable = {3};
      bins data_mac = {4};
      bins tree_mac = {5};
      bins ownership = {6};
      bins memory_read = {7};
      bins memory_write = {8};
      bins snoop_timeout = {9};
      bins protocol = {10};
      bins init_refused = {11};
    }
  endgroup

  covergroup cg_recovery_step with function sample (int unsigned step, int unsigned kind);
    cp_step: coverpoint step {
      bins drain = {1};
      bins flush = {2};
      bins settle = {3};
      bins clear = {4};
      bins replay = {RcvStepReplay};
    }
    cp_kind: coverpoint kind {bins other_request = {0}; bins writeback_or_evict = {1};}
    x_step_kind: cross cp_step, cp_kind;
  endgroup

  covergroup cg_reenc_step with function sample (int unsigned step, int unsigned kind);
    cp_step: coverpoint step {
      bins load = {ReencStepLoad}; bins run = {ReencStepRun}; bins done = {ReencStepDone};
    }
    cp_kind: coverpoint kind {
      bins read = {KindRead};
      bins write_unique = {KindWriteUnique};
      bins write_back = {KindWriteBack};
    }
    x_step_kind: cross cp_step, cp_kind;
  endgroup

  covergroup cg_retry_full with function sample (int unsigned op, int unsigned full);
    cp_op: coverpoint op {bins retry = {0}; bins credit_grant = {1};}
    cp_full: coverpoint full {
      bins no_tracker = {FullTrackers}; bins agent_list_full = {FullAgentList};
    }
    x_op_full: cross cp_op, cp_full;
  endgroup

  cg_request_state u_request_state = new();
  cg_region_mode u_region_mode = new();
  cg_error_class u_error_class = new();
  cg_recovery_step u_recovery_step = new();
  cg_reenc_step u_reenc_step = new();
  cg_retry_full u_retry_full = new();

  // Agent's retried requests not yet sent again
  function automatic int unsigned retried_count(int unsigned p);
    case (p)
      0: return tb_top.gen_core[0].u_bfm.u_link.retry_q.size();
      1: return tb_top.gen_core[1].u_bfm.u_link.retry_q.size();
      2: return tb_top.gen_core[2].u_bfm.u_link.retry_q.size();
      3: return tb_top.gen_core[3].u_bfm.u_link.retry_q.size();
      4: return tb_top.u_dma.u_link.retry_q.size();
      default: return tb_top.u_dbg.u_link.retry_q.size();
    endcase
  endfunction

  int unsigned rcv_state_prev;
  longint unsigned rcv_end_t;

  // Sample at each clock edge the values that the block held in the cycle before it
  always @(posedge tb_top.clk) begin
    int unsigned rcv_state;
    int unsigned rcv_step;
    int unsigned seq_state;
    int unsigned reenc_step;
    page_addr_t  lock_page;
    if (!tb_top.bfm_rst_n) begin
      rcv_end_t = 0;
      rcv_state_prev = RcvStepIdle;
    end else begin

      // Request decisions
      if (tb_top.dut.u_coh_sub.alloc_valid && tb_top.dut.u_coh_sub.alloc.kind == AllocActive &&
          tb_top.dut.u_coh_sub.alloc.req.op <= ReqEvict) begin
        int unsigned state;
        if (tb_top.dut.u_coh_sub.alloc.holders_before == '0) state = FilterMiss;
        else if (tb_top.dut.u_coh_sub.alloc.unique_before) state = FilterUnique;
        else state = FilterShared;
        u_request_state.sample(int'(tb_top.dut.u_coh_sub.alloc.req.op), state);
        u_region_mode.sample(int'(tb_ref_pkg::mp_mode[line_region(
                             tb_top.dut.u_coh_sub.alloc.req.addr)]), request_kind(
                             tb_top.dut.u_coh_sub.alloc.req.op));
      end

      // Error reports
      for (int s = 0; s < NumErrSources; s++)
      if (tb_top.dut.err_valid[s]) u_error_class.sample(int'(tb_top.dut.err[s].cls));

      // Recovery and re-encryption steps at each arriving request
      rcv_state = int'(tb_top.dut.u_coh_sub.u_recovery.rcv_state_q);
      rcv_step  = rcv_state;
      if (rcv_state == RcvStepIdle && rcv_end_t != 0 && cycle < rcv_end_t + ReplayWindow)
        rcv_step = RcvStepReplay;
      if (rcv_state == RcvStepIdle && rcv_state_prev != RcvStepIdle) rcv_end_t = cycle;
      rcv_state_prev = rcv_state;
      seq_state = int'(tb_top.dut.u_mp_sub.u_ctr_ser.u_lock.u_seq.state_q);
      lock_page = tb_top.dut.u_mp_sub.u_ctr_ser.u_lock.page_lock_page_o;
      reenc_step = ReencStepNone;
      if (tb_top.dut.u_mp_sub.u_ctr_ser.u_lock.page_lock_valid_o) reenc_step = seq_state;
      for (int p = 0; p < NumPorts; p++) begin
        int unsigned kind;
        if (!tb_top.req_valid[p]) continue;
        kind = request_kind(tb_top.req_msg[p].op);
        if (rcv_step != RcvStepIdle)
          u_recovery_step.sample(rcv_step, (kind inside {KindWriteBack, KindOther}) ? 1 : 0);
        if (reenc_step != ReencStepNone && line_page(tb_top.req_msg[p].addr) == lock_page)
          u_reenc_step.sample(reenc_step, kind);
      end

      // Retry and CreditGrant at full queues
      for (int p = 0; p < NumPorts; p++) begin
        int unsigned full;
        if (!tb_top.hrsp_valid[p] || !(tb_top.hrsp_msg[p].op inside {HrspRetry, HrspCreditGrant}))
          continue;
        full = FullNone;
        if (retried_count(p) >= MaxOutstanding - 1) full = FullAgentList;
        else if (!tb_top.dut.u_coh_sub.u_trk_supply.a_new_avail_o) full = FullTrackers;
        if (full != FullNone)
          u_retry_full.sample((tb_top.hrsp_msg[p].op == HrspRetry) ? 0 : 1, full);
      end
    end
  end

endmodule
