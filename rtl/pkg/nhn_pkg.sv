// Naturalist-HN shared types

package nhn_pkg;

  // Build size
`ifdef NHN_LAYOUT
  localparam int unsigned SfSets = 256;
  localparam int unsigned MdCacheBytes = 8192;
`else
  localparam int unsigned SfSets = 2048;
  localparam int unsigned MdCacheBytes = 32768;
`endif

  // Agents
  localparam int unsigned NumPorts = 6;
  localparam int unsigned NumCores = 4;
  localparam int unsigned PortDma = 4;
  localparam int unsigned PortDebug = 5;
  localparam int unsigned PortIdxW = 3;
  localparam int unsigned CoreIdxW = 2;

  // Addresses and identifiers
  localparam int unsigned PhysAddrW = 36;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineAddrW = PhysAddrW - LineOffsetW;
  localparam int unsigned PageLineW = 6;
  localparam int unsigned PageAddrW = LineAddrW - PageLineW;
  localparam int unsigned RegionW = 6;
  localparam int unsigned NumRegions = 1 << RegionW;
  localparam int unsigned KeyIdW = 6;
  localparam int unsigned NumKeyIds = 1 << KeyIdW;
  localparam int unsigned TxnIdW = 8;

  // Data
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned LineW = BeatW * BeatsPerLine;
  localparam int unsigned LineBytes = LineW / 8;
  localparam int unsigned BeatBytes = BeatW / 8;

  // Trackers
  localparam int unsigned NumTrackers = 64;
  localparam int unsigned TrkIdxW = 6;
  localparam int unsigned TrkGenW = 8;
  localparam int unsigned InternalReserve = 8;
  localparam int unsigned SequencerReserve = 24;

  // Snoop filter
  localparam int unsigned SfWays = 16;
  localparam int unsigned SfWayW = 4;
  localparam int unsigned SfBanks = 4;
  localparam int unsigned SfBankW = 2;
  localparam int unsigned SfSetW = $clog2(SfSets);
  localparam int unsigned SfTagW = LineAddrW - SfSetW;
  localparam int unsigned SfClearCycles = SfSets / SfBanks;

  // Link credits per home-node input buffer
  localparam int unsigned ReqCredits = 4;
  localparam int unsigned ArspCredits = 4;
  localparam int unsigned AdatCredits = 4;
  localparam int unsigned LinkCreditW = 4;

  // Memory port
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiIdW = 5;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam logic [AxiAddrW-1:0] MdBaseReset = AxiAddrW'(64'h10_0000_0000);

  // Crypto engine
  localparam int unsigned CryptoLatency = 16;
  localparam int unsigned CryptoCtrW = 88;
  localparam int unsigned MacW = 64;

  // Error unit
  localparam int unsigned NumErrRecords = 16;
  localparam int unsigned ErrCountW = 16;
  localparam int unsigned NumErrSources = 7;
  localparam int unsigned ErrSrcPipe = 0;
  localparam int unsigned ErrSrcTxn = 1;
  localparam int unsigned ErrSrcMem = 2;
  localparam int unsigned ErrSrcData = 3;
  localparam int unsigned ErrSrcMd = 4;
  localparam int unsigned ErrSrcInit = 5;
  localparam int unsigned ErrSrcPipeSet = 6;

  // Registers
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned SnpTimeoutW = 16;
  localparam int unsigned ScrubIntervalW = 24;

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [KeyIdW-1:0] keyid_t;
  typedef logic [TxnIdW-1:0] txn_id_t;
  typedef logic [PortIdxW-1:0] port_idx_t;
  typedef logic [CoreIdxW-1:0] core_idx_t;
  typedef logic [NumCores-1:0] core_mask_t;
  typedef logic [NumPorts-1:0] port_mask_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;
  typedef logic [TrkGenW-1:0] trk_gen_t;
  typedef logic [NumTrackers-1:0] trk_mask_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [LineW-1:0] line_data_t;
  typedef logic [LineBytes-1:0] byte_mask_t;
  typedef logic [SfSetW-1:0] sf_set_t;
  typedef logic [SfTagW-1:0] sf_tag_t;
  typedef logic [SfWayW-1:0] sf_way_t;
  typedef logic [SfWays-1:0] sf_way_mask_t;
  typedef logic [SfBankW-1:0] sf_bank_t;
  typedef logic [RegionW-1:0] region_t;
  typedef logic [AxiIdW-1:0] axi_id_t;
  typedef logic [AxiAddrW-1:0] axi_addr_t;

  // Cache line states seen by agents
  typedef enum logic [1:0] {
    StateI = 2'd0,
    StateS = 2'd1,
    StateE = 2'd2,
    StateM = 2'd3
  } cache_state_e;

  // Request channel, agent to home
  typedef enum logic [2:0] {
    ReqReadShared = 3'd0,
    ReqReadUnique = 3'd1,
    ReqCleanUnique = 3'd2,
    ReqReadOnce = 3'd3,
    ReqWriteUnique = 3'd4,
    ReqWriteBack = 3'd5,
    ReqEvict = 3'd6,
    ReqReserved = 3'd7
  } req_op_e;

  typedef struct packed {
    req_op_e    op;
    line_addr_t addr;
    keyid_t     keyid;
    txn_id_t    txn_id;
    logic       granted;
    byte_mask_t mask;
  } req_msg_t;

  // Snoop channel, home to core
  typedef enum logic [2:0] {
    SnpShared = 3'd0,
    SnpUnique = 3'd1,
    SnpOnce = 3'd2,
    SnpInvalidate = 3'd3,
    SnpCleanInvalid = 3'd4,
    SnpFlushAll = 3'd5
  } snp_op_e;

  typedef struct packed {
    snp_op_e    op;
    line_addr_t addr;
    trk_idx_t   trk;
    trk_gen_t   gen;
  } snp_msg_t;

  // Response channel, home to agent
  typedef enum logic [1:0] {
    HrspComp = 2'd0,
    HrspWriteGo = 2'd1,
    HrspRetry = 2'd2,
    HrspCreditGrant = 2'd3
  } hrsp_op_e;

  typedef struct packed {
    hrsp_op_e     op;
    txn_id_t      txn_id;
    trk_idx_t     trk;
    cache_state_e state;
    logic         err;
  } hrsp_msg_t;

  // Response channel, agent to home
  typedef enum logic [1:0] {
    ArspSnpResp   = 2'd0,
    ArspCompAck   = 2'd1,
    ArspFlushDone = 2'd2
  } arsp_op_e;

  typedef struct packed {
    arsp_op_e     op;
    trk_idx_t     trk;
    trk_gen_t     gen;
    cache_state_e state;
    logic         fwd;
    logic         dirty;
  } arsp_msg_t;

  // Data channel, home to agent
  typedef struct packed {
    txn_id_t      txn_id;
    trk_idx_t     trk;
    cache_state_e state;
    logic         poison;
    logic         beat;
    beat_t        data;
  } hdat_msg_t;

  // Data channel, agent to home
  typedef enum logic {
    AdatWriteData = 1'b0,
    AdatSnpData   = 1'b1
  } adat_op_e;

  typedef struct packed {
    adat_op_e     op;
    trk_idx_t     trk;
    trk_gen_t     gen;
    logic         valid;
    cache_state_e state;
    logic         dirty;
    logic         beat;
    beat_t        data;
  } adat_msg_t;

  // Region modes
  typedef enum logic [1:0] {
    ModePlain = 2'd0,
    ModeEncrypt = 2'd1,
    ModeIntegrity = 2'd2,
    ModeReserved = 2'd3
  } region_mode_e;

  // Snoop filter entry
  typedef struct packed {
    logic       valid;
    logic       is_unique;
    core_mask_t presence;
    keyid_t     owner;
    logic       poison;
    sf_tag_t    tag;
  } sf_entry_t;

  localparam int unsigned SfEntryW = $bits(sf_entry_t);

  // Check bits of a Hamming code with an overall parity bit
  function automatic int unsigned secded_parity_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned SfCodeW = SfEntryW + secded_parity_w(SfEntryW);
  localparam int unsigned SfRowW = SfCodeW * SfWays;

  typedef sf_entry_t [SfWays-1:0] sf_set_entries_t;

  // Pipeline operation sources
  typedef enum logic [1:0] {
    OpPort   = 2'd0,
    OpWake   = 2'd1,
    OpRepair = 2'd2,
    OpScrub  = 2'd3
  } pipe_src_e;

  // Request as held by the pipeline and the trackers
  typedef struct packed {
    req_op_e    op;
    line_addr_t addr;
    keyid_t     keyid;
    txn_id_t    txn_id;
    port_idx_t  port;
    byte_mask_t mask;
  } req_info_t;

  // Filter repair after a snoop timeout, or removal of a poisoned requester
  typedef struct packed {
    logic       remove;
    core_idx_t  core;
    sf_way_t    way;
    core_mask_t presence;
    logic       is_unique;
    keyid_t     owner;
  } repair_info_t;

  typedef struct packed {
    pipe_src_e    src;
    trk_idx_t     trk;
    logic         granted;
    req_info_t    req;
    repair_info_t repair;
    sf_set_t      scrub_set;
  } pipe_op_t;

  // Tracker flows chosen in stage D
  typedef enum logic [3:0] {
    FlowRead = 4'd0,
    FlowCleanUnique = 4'd1,
    FlowReadOnce = 4'd2,
    FlowWriteUnique = 4'd3,
    FlowWriteBack = 4'd4,
    FlowWriteBackLost = 4'd5,
    FlowEvict = 4'd6,
    FlowErrorComp = 4'd7,
    FlowPoisonData = 4'd8,
    FlowFlushWriteBack = 4'd9
  } flow_e;

  // AllocPageWait: the line's page is locked for re-encryption. AllocSuspend:
  // held by the recovery sequence until it ends.
  typedef enum logic [2:0] {
    AllocActive   = 3'd0,
    AllocWait     = 3'd1,
    AllocPark     = 3'd2,
    AllocPageWait = 3'd3,
    AllocSuspend  = 3'd4
  } alloc_kind_e;

  // Victim back-invalidation
  typedef struct packed {
    logic       valid;
    trk_idx_t   trk;
    line_addr_t addr;
    core_mask_t holders;
    logic       is_unique;
    keyid_t     owner;
    logic       poison;
  } victim_info_t;

  // Stage D to trackers
  typedef struct packed {
    trk_idx_t     trk;
    alloc_kind_e  kind;
    trk_idx_t     line_trk;
    req_info_t    req;
    flow_e flow;
    core_mask_t   snp_targets;
    snp_op_e      snp_op;
    logic         fwd;
    core_idx_t    owner;
    logic         mem_read;
    cache_state_e grant_state;
    logic         poison;
    logic         err;
    sf_set_t      set;
    sf_way_t      way;
    logic         way_valid;
    core_mask_t   holders_before;
    logic         unique_before;
    keyid_t       owner_before;
    victim_info_t victim;
  } trk_alloc_t;

  // Memory port requests. keyid is the key ID that owns the line's data and
  // port the agent whose request it serves, for error records. unique_wr
  // marks the memory write of a WriteUnique, which must fail rather than be
  // discarded when its region is locked.
  typedef struct packed {
    trk_idx_t  slot;
    axi_addr_t addr;
    keyid_t    keyid;
    port_idx_t port;
    logic      unique_wr;
  } mem_req_t;

  // Memory read of a tracker. poisoned: the line is marked poisoned, so its
  // memory data is not valid and is not checked against its data MAC.
  typedef struct packed {
    mem_req_t req;
    logic     poisoned;
  } trk_rd_req_t;

  // Line sent to the pipeline by the re-encryption sequencer or a late
  // answer. A mark poisons the line. A check marks nothing: it records a data
  // MAC mismatch found during re-encryption under keyid and port, unless the
  // line is already poisoned.
  typedef struct packed {
    line_addr_t addr;
    logic       check;
    keyid_t     keyid;
    port_idx_t  port;
  } line_mark_t;

  typedef struct packed {
    trk_idx_t slot;
    logic     beat;
    beat_t    data;
  } mem_rd_beat_t;

  // err: the transfer failed. wfail: a read refused for a failed write.
  // mp_fail: memory protection failed the transfer and has recorded it.
  typedef struct packed {
    trk_idx_t slot;
    logic     err;
    logic     wfail;
    logic     mp_fail;
  } mem_done_t;

  typedef struct packed {
    trk_idx_t slot;
    logic     beat;
  } buf_rd_req_t;

  // Error classes
  typedef enum logic [3:0] {
    ErrNone = 4'd0,
    ErrCorrectable = 4'd1,
    ErrSfUncorrectable = 4'd2,
    ErrMdUncorrectable = 4'd3,
    ErrDataMac = 4'd4,
    ErrTreeMac = 4'd5,
    ErrOwnership = 4'd6,
    ErrMemRead = 4'd7,
    ErrMemWrite = 4'd8,
    ErrSnpTimeout = 4'd9,
    ErrProtocol = 4'd10
  } err_class_e;

  localparam int unsigned NumErrClasses = 16;

  typedef struct packed {
    err_class_e cls;
    line_addr_t addr;
    keyid_t     keyid;
    port_idx_t  port;
  } err_report_t;

  typedef struct packed {
    logic                 valid;
    err_class_e           cls;
    line_addr_t           addr;
    keyid_t               keyid;
    port_idx_t            port;
    logic [ErrCountW-1:0] count;
  } err_record_t;

  // Crypto engine
  typedef enum logic [1:0] {
    CryEncrypt = 2'd0,
    CryDecrypt = 2'd1,
    CryMac = 2'd2
  } cry_op_e;

  typedef struct packed {
    cry_op_e               op;
    keyid_t                keyid;
    axi_addr_t             addr;
    logic [CryptoCtrW-1:0] counter;
    line_data_t            data;
  } cry_req_t;

  typedef struct packed {
    line_data_t      data;
    logic [MacW-1:0] mac;
  } cry_rsp_t;

  // Address helpers
  function automatic sf_set_t line_set(line_addr_t addr);
    return addr[SfSetW-1:0];
  endfunction

  function automatic sf_tag_t line_tag(line_addr_t addr);
    return addr[LineAddrW-1:SfSetW];
  endfunction

  function automatic sf_bank_t set_bank(sf_set_t set);
    return set[SfBankW-1:0];
  endfunction

  function automatic region_t line_region(line_addr_t addr);
    return addr[LineAddrW-1-:RegionW];
  endfunction

  function automatic axi_addr_t line_axi_addr(line_addr_t addr);
    return {{(AxiAddrW - PhysAddrW) {1'b0}}, addr, {LineOffsetW{1'b0}}};
  endfunction

  function automatic logic is_core_port(port_idx_t port);
    return port < port_idx_t'(NumCores);
  endfunction

endpackage
