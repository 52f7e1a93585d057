// Request pipeline types

package nhn_pipe_pkg;

  import nhn_pkg::*;

  // Stages that hold an operation after A
  localparam int unsigned NumHeldStages = 4;

  // Bank-aware picks in a row before the round-robin winner is taken as it is
  localparam int unsigned BankSkipLimit = 3;
  localparam int unsigned BankSkipW = 2;

  // Cycles a waiting purge yields to other candidates before it goes first
  localparam int unsigned PurgeWaitLimit = 4;
  localparam int unsigned PurgeWaitW = 3;

  // Lines kept poisoned outside the filter
  localparam int unsigned PoisonEntries = 16;
  localparam int unsigned PoisonIdxW = $clog2(PoisonEntries);

  typedef logic [PoisonIdxW-1:0] poison_idx_t;

  // SECDED code of a filter entry, and the check bits of every way of a set
  typedef logic [SfCodeW-1:0] sf_code_t;
  typedef logic [SfCodeW-SfEntryW-1:0] sf_check_t;
  typedef sf_check_t [SfWays-1:0] sf_set_checks_t;

  // Way whose entry was found uncorrectable. The pipeline writes it back
  // invalid with the poison flag, which no other invalid entry has, so that
  // the recovery clear still reads it as uncorrectable while nothing else
  // reports it again.
  localparam sf_entry_t SfLostEntry = '{
      valid: 1'b0,
      is_unique: 1'b0,
      presence: '0,
      owner: '0,
      poison: 1'b1,
      tag: '0
  };

  // Target of a repair from the trackers. RepairEntry writes the filter way
  // named in the repair, or removes a core when the repair says so.
  typedef enum logic [1:0] {
    RepairEntry = 2'd0,
    RepairTable = 2'd1,
    RepairMark  = 2'd2
  } repair_kind_e;

  // Line CAM hit carried from R to D
  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
  } cam_hit_t;

  // Move a carried hit to the waiter that takes over its line, or drop it
  function automatic cam_hit_t follow_line(cam_hit_t hit, trk_mask_t retire,
                                           trk_mask_t handover_valid,
                                           trk_idx_t [NumTrackers-1:0] handover_idx);
    cam_hit_t moved;
    moved = hit;
    if (hit.valid && retire[hit.trk]) begin
      moved.valid = handover_valid[hit.trk];
      moved.trk   = handover_idx[hit.trk];
    end
    return moved;
  endfunction

  // Operation held in a stage register. A region purge travels as a
  // maintenance operation (OpScrub) with purge set, and a poison mark of the
  // re-encryption sequencer as a RepairMark repair with mark set. A MAC
  // mismatch check travels as a mark with check set, and its key ID and port
  // in the request.
  typedef struct packed {
    logic         valid;
    pipe_op_t     op;
    sf_set_t      set;
    repair_kind_e kind;
    logic         mark;
    logic         check;
    logic         purge;
    region_t      region;
  } stage_op_t;

  // Error found in the set read, reported in D whatever the decision
  typedef struct packed {
    logic       valid;
    err_class_e cls;
    line_addr_t addr;
  } set_report_t;

  // Outcome decided in C for an operation that becomes the active tracker
  typedef struct packed {
    flow_e flow;
    core_mask_t   snp_targets;
    snp_op_e      snp_op;
    logic         fwd;
    core_idx_t    owner;
    logic         mem_read;
    cache_state_e grant_state;
    logic         poison;
    logic         err;
    sf_way_t      way;
    logic         way_valid;
    logic         takes_way;
    logic         no_way;
    logic         need_victim;
    victim_info_t victim;
    core_mask_t   holders_before;
    logic         unique_before;
    keyid_t       owner_before;
    logic         wr_valid;
    sf_way_t      wr_way;
    sf_entry_t    wr_entry;
    logic         table_wr;
    logic         table_new;
    poison_idx_t  table_slot;
    logic         table_victim;
    logic         table_drop;
    logic         report;
    err_class_e   report_cls;
    logic         lock_refused;
    logic         fenced;
    logic         purge_more;
    logic         line_way_valid;
    sf_way_t      line_way;
  } decision_t;

endpackage
