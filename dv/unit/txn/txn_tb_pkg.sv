// Transaction unit testbench types

package txn_tb_pkg;

  import nhn_pkg::*;

  // Line held by a core model
  typedef struct {
    cache_state_e state;
    line_data_t   data;
  } cline_t;

  // How a core model answers snoops
  typedef struct {
    int unsigned delay;
    bit          data_first;
    bit          drop_resp;
    bit          drop_data;
    int unsigned late;
  } snp_knob_t;

  // Response or data line queued by an agent model
  typedef struct {
    int unsigned due;
    arsp_msg_t   msg;
  } arsp_item_t;

  typedef struct {
    int unsigned due;
    adat_msg_t   hdr;
    line_data_t  data;
  } adat_item_t;

  // Expected answers at a port
  typedef struct {
    bit           valid;
    cache_state_e state;
    bit           poison;
    line_data_t   data;
  } exp_cd_t;

  typedef struct {
    bit           valid;
    cache_state_e state;
    bit           err;
  } exp_comp_t;

  typedef struct {
    bit         valid;
    line_data_t data;
    bit         data_valid;
  } exp_wgo_t;

  // Expected filter repair
  typedef struct packed {
    trk_idx_t     trk;
    line_addr_t   addr;
    repair_info_t info;
  } exp_rep_t;

  // Memory model jobs
  typedef struct {
    trk_idx_t    slot;
    line_addr_t  addr;
    int unsigned due;
    int          next_beat;
    bit          err;
    bit          wfail;
    line_data_t  data;
    int unsigned fails;
    bit          retried;
  } rd_job_t;

  // CompData line logged where a test accepts either of two outcomes
  typedef struct {
    port_idx_t    port;
    txn_id_t      txn_id;
    trk_idx_t     trk;
    cache_state_e state;
    bit           poison0;
    bit           poison1;
    line_data_t   data;
  } free_cd_t;

  typedef struct {
    trk_idx_t    slot;
    line_addr_t  addr;
    int          next_beat;
    int unsigned due;
    line_data_t  data;
    bit          err;
  } wr_job_t;

  // Record of a line sent on a home data output
  typedef struct {
    int unsigned first_cycle;
    int unsigned last_cycle;
    trk_idx_t    trk;
    txn_id_t     txn_id;
  } cd_seen_t;

  function automatic line_data_t random_line();
    line_data_t line;
    for (int i = 0; i < LineW / 32; i++) begin
      line[i*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic byte_mask_t random_mask();
    return {$urandom, $urandom};
  endfunction

  // Reference merge of WriteUnique bytes over a line
  function automatic line_data_t merge_line(byte_mask_t mask, line_data_t wdata, line_data_t base);
    line_data_t result;
    for (int i = 0; i < LineBytes; i++) begin
      result[i*8+:8] = mask[i] ? wdata[i*8+:8] : base[i*8+:8];
    end
    return result;
  endfunction

  function automatic bit acks(req_op_e op, port_idx_t port);
    return is_core_port(port) &&
        (op == ReqReadShared || op == ReqReadUnique || op == ReqCleanUnique);
  endfunction

endpackage
