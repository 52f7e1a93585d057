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
    core_mask_t   targets;
    core_mask_t   silent;
    core_mask_t   accept;
    beat_mask_t   dat_rcvd;
    core_idx_t    dat_src;
    cache_state_e dat_state;
    logic         dat_dirty;
  } snp_view_t;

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
    trk_idx_t     trk;
    line_addr_t   addr;
    repair_info_t info;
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
