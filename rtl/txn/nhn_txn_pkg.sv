// Transaction unit types

package nhn_txn_pkg;

  import nhn_pkg::*;

  // Trackers per group of the two-level arbiters
  localparam int unsigned TrkGroupSize = 8;

  localparam int unsigned NumErrKinds = 3;
  localparam int unsigned ErrKindTimeout = 0;
  localparam int unsigned ErrKindMemRead = 1;
  localparam int unsigned ErrKindMemWrite = 2;

  // Readers of one buffer bank: the memory port, then the six ports
  localparam int unsigned NumBufReaders = NumPorts + 1;
  localparam int unsigned BufReaderMem = NumPorts;

  typedef logic [1:0] beat_mask_t;
  typedef logic [BeatBytes-1:0] beat_sel_t;

  // Flow state of a tracker
  typedef logic [NumErrKinds-1:0] err_kinds_t;

  typedef struct packed {
    logic         run;
    logic         victim;
    flow_e flow;
    logic         fwd;
    snp_op_e      snp_op;
    cache_state_e grant;
    logic         poison;
    logic         need_ack;
    logic         full_mask;
    core_mask_t   holders_before;
    logic         unique_before;
    keyid_t       owner_before;
    logic         src_owner;
    logic         mrd_todo;
    logic         mrd_busy;
    logic         mrd_done;
    logic         mrd_err;
    logic         mrd_owed;
    logic         mrd_keep;
    beat_mask_t   beat_in;
    beat_mask_t   base_in;
    beat_mask_t   wd_in;
    logic         wd_exp;
    logic         wd_bad;
    logic         wd_drop;
    logic         copy;
    logic         wgo_todo;
    logic         comp_todo;
    logic         comp_err;
    cache_state_e comp_state;
    logic         cd_todo;
    logic         cd_go;
    logic         cd_zero;
    cache_state_e cd_state;
    beat_mask_t   cd_out;
    logic         ack_rcvd;
    logic         mwr_started;
    logic         mwr_todo;
    logic         mwr_busy;
    logic         mwr_err;
    err_kinds_t   err_todo;
    logic         rep_todo;
    logic         rep_busy;
    logic         rep_remove;
    logic         rep_table;
    logic         mark_todo;
    logic         marked;
    logic         aborted;
  } trk_state_t;

  // Start a flow from stage D. The line, way and victim fields are the CAM's.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_state_t start_flow(trk_alloc_t a);
    /* verilator lint_on UNUSEDSIGNAL */
    trk_state_t s;
    s = '0;
    s.run = 1'b1;
    s.flow = a.flow;
    s.fwd = a.fwd;
    s.snp_op = a.snp_op;
    s.grant = a.grant_state;
    s.poison = a.poison;
    // A writer on a poisoned line can have taken the mark out of the filter, so it marks the line
    s.marked = a.poison && (a.flow == FlowWriteUnique || a.flow == FlowWriteBack);
    s.need_ack = is_core_port(a.req.port) &&
        (a.req.op == ReqReadShared || a.req.op == ReqReadUnique || a.req.op == ReqCleanUnique);
    s.full_mask = &a.req.mask;
    s.holders_before = a.holders_before;
    s.unique_before = a.unique_before;
    s.owner_before = a.owner_before;
    s.comp_state = StateI;
    s.comp_err = a.err;
    s.cd_state = StateI;
    case (a.flow)
      FlowRead, FlowReadOnce: begin
        s.cd_todo  = 1'b1;
        s.cd_state = (a.flow == FlowReadOnce) ? StateI : a.grant_state;
        if (a.fwd) begin
          s.src_owner = 1'b1;
        end else if (a.poison) begin
          s.cd_zero  = 1'b1;
          s.cd_state = StateI;
        end else begin
          s.mrd_todo = 1'b1;
        end
      end
      FlowCleanUnique: begin
        s.comp_todo  = 1'b1;
        s.comp_state = StateE;
      end
      FlowWriteUnique: begin
        s.wgo_todo  = 1'b1;
        s.wd_exp    = 1'b1;
        s.comp_todo = 1'b1;
        if (!(&a.req.mask)) begin
          if (a.snp_op == SnpCleanInvalid && a.snp_targets != '0) begin
            s.src_owner = 1'b1;
          end else begin
            s.mrd_todo = 1'b1;
          end
        end
      end
      FlowWriteBack, FlowFlushWriteBack: begin
        s.wgo_todo = 1'b1;
        s.wd_exp   = 1'b1;
        // A fenced core's WriteBack gets WriteGo, and its data can be older than the line's
        s.wd_drop  = a.err;
      end
      FlowPoisonData: begin
        s.cd_todo  = 1'b1;
        s.cd_go    = 1'b1;
        s.cd_zero  = 1'b1;
        s.cd_state = StateI;
      end
      FlowErrorComp: begin
        s.comp_todo = 1'b1;
        s.comp_err  = 1'b1;
      end
      default: begin
        s.comp_todo = 1'b1;
      end
    endcase
    return s;
  endfunction

  // Back-invalidate a victim line and write back its dirty data
  function automatic trk_state_t start_victim(core_mask_t holders, logic is_unique, keyid_t owner);
    trk_state_t v;
    v                = '0;
    v.run            = 1'b1;
    v.victim         = 1'b1;
    v.flow           = FlowRead;
    v.snp_op         = SnpCleanInvalid;
    v.src_owner      = holders != '0;
    v.holders_before = holders;
    v.unique_before  = is_unique;
    v.owner_before   = owner;
    return v;
  endfunction

  // A victim reports errors under its owner key ID and lowest holder
  function automatic req_info_t victim_req(line_addr_t addr, keyid_t owner, core_idx_t holder);
    req_info_t r;
    r       = '0;
    r.op    = ReqEvict;
    r.addr  = addr;
    r.keyid = owner;
    r.port  = port_idx_t'(holder);
    return r;
  endfunction

  // What a tracker does with SnpData
  typedef enum logic [1:0] {
    SdDrop    = 2'd0,
    SdForward = 2'd1,
    SdCapture = 2'd2,
    SdBase    = 2'd3
  } snp_dat_mode_e;

  // Tracker fields used to steer incoming beats
  typedef struct packed {
    logic          run;
    port_idx_t     port;
    txn_id_t       txn_id;
    snp_dat_mode_e snp_mode;
    logic          fwd_copy;
    cache_state_e  fwd_clean;
    cache_state_e  fwd_dirty;
    beat_mask_t    wd_want;
    logic          wd_unique;
    logic          wd_partial;
    beat_mask_t    wd_merge;
    beat_mask_t    base_merge;
    logic          cd_first_out;
  } trk_dat_view_t;

  // Snoop state of a tracker
  typedef struct packed {
    logic         done;
    logic         data;
    logic         nodata;
    logic         tmo;
    logic         tmo_fire;
    logic         tmo_next;
    logic         lost;
    logic         settled;
    core_mask_t   targets;
    core_mask_t   silent;
    core_mask_t   accept;
    beat_mask_t   dat_rcvd;
    core_idx_t    dat_src;
    cache_state_e dat_state;
    logic         dat_dirty;
  } snp_view_t;

  // SnpData beat taken from a core, by tracker, generation and beat
  typedef struct packed {
    trk_idx_t trk;
    trk_gen_t gen;
    logic     beat;
  } snp_beat_tag_t;

  // Snoops started in one cycle: the request's and a victim's
  localparam int unsigned NumSnpStarts = 2;

  typedef struct packed {
    logic       valid;
    trk_idx_t   trk;
    core_mask_t targets;
    logic       data;
  } snp_start_t;

  // SnpResp of a core as registered for the late-answer match
  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
    trk_gen_t gen;
    logic     fwd;
    logic     dirty;
  } snp_rsp_tag_t;

  // Beats that reached a tracker in one cycle
  typedef struct packed {
    beat_mask_t   snp_beat;
    beat_mask_t   snp_fwd;
    beat_mask_t   snp_slot;
    logic         snp_dirty;
    cache_state_e snp_state;
    core_idx_t    snp_src;
    beat_mask_t   wd_beat;
    logic         wd_valid;
    beat_mask_t   mem_beat;
  } dat_event_t;

  // CompData beat owed by a tracker
  typedef struct packed {
    logic         req;
    logic         beat;
    logic         zero;
    port_idx_t    port;
    txn_id_t      txn_id;
    cache_state_e state;
  } cd_view_t;

  // Read of one buffer beat
  typedef struct packed {
    trk_idx_t slot;
    logic     beat;
  } buf_addr_t;

  // Wake and repair outputs
  typedef struct packed {
    trk_idx_t  trk;
    req_info_t req;
  } wake_msg_t;

  typedef struct packed {
    trk_idx_t                   trk;
    line_addr_t                 addr;
    repair_info_t               info;
    nhn_pipe_pkg::repair_kind_e kind;
  } repair_msg_t;

  // Bytes of a beat taken from its mask slice
  function automatic beat_sel_t beat_slice(byte_mask_t mask, logic beat);
    return beat ? mask[LineBytes-1:BeatBytes] : mask[BeatBytes-1:0];
  endfunction

  // Merge two beats byte by byte
  function automatic beat_t merge_beat(beat_t take, beat_t keep, beat_sel_t sel);
    beat_t result;
    for (int i = 0; i < BeatBytes; i++) begin
      result[i*8+:8] = sel[i] ? take[i*8+:8] : keep[i*8+:8];
    end
    return result;
  endfunction

  function automatic core_mask_t core_bit(port_idx_t port);
    return is_core_port(port) ? core_mask_t'(1) << port[CoreIdxW-1:0] : '0;
  endfunction

endpackage
