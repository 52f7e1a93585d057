// Memory protection data path types

package nhn_mp_data_pkg;

  import nhn_pkg::*;
  import nhn_mp_pkg::*;

  // Operation table
  localparam int unsigned NumOps = 64;
  localparam int unsigned OpIdxW = $clog2(NumOps);

  // Counter requests queued toward the serializer
  localparam int unsigned CtrQueueDepth = 2;

  // Staging lines of the writes' plaintext, a power of two
  localparam int unsigned StageLines = 4;
  localparam int unsigned StagePtrW = $clog2(StageLines);

  typedef logic [OpIdxW-1:0] op_idx_t;
  typedef logic [StagePtrW-1:0] stage_ptr_t;
  typedef logic [NumOps-1:0] op_mask_t;

  // Steps of one operation. A read goes Ctr, Mem, Decrypt, Cry, Beat0,
  // Beat1, Done. A write goes Ctr, Fetch, Encrypt, Cry, Mem, Done. A
  // re-encryption reads as Mem, Decrypt, Cry, then writes as Encrypt, Cry,
  // Mem, Done, its encrypt taking the plaintext from the result bank. Err
  // holds an entry whose done has gone until its error report has gone too.
  typedef enum logic [3:0] {
    PhFree    = 4'd0,
    PhCtr     = 4'd1,
    PhFetch   = 4'd2,
    PhEncrypt = 4'd3,
    PhMem     = 4'd4,
    PhDecrypt = 4'd5,
    PhCry     = 4'd6,
    PhBeat0   = 4'd7,
    PhBeat1   = 4'd8,
    PhDone    = 4'd9,
    PhErr     = 4'd10
  } op_phase_e;

  // Source of a crypto request's data: the ciphertext bank, the result bank
  // in the first cycle of a line operation's encrypt, its copy after that,
  // or the staged plaintext
  typedef enum logic [1:0] {
    CrySrcCipher = 2'd0,
    CrySrcResult = 2'd1,
    CrySrcCopy   = 2'd2,
    CrySrcStage  = 2'd3
  } cry_src_e;

  // zero: the beats to deliver are zeros. discard: a request to an
  // initializing or locked region, which takes no counter. poisoned: a read
  // of a line marked poisoned, whose memory data is not valid, so it reads no
  // data MAC and its decrypt is not checked. done_err, done_wfail and
  // done_mp_fail: the done event to report. reenc: a line operation of page
  // re-encryption, whose write flag rises after the read and whose
  // done_mp_fail means that the line gets a MAC that cannot match.
  // done_mismatch: that failure was a data MAC mismatch.
  typedef struct packed {
    op_phase_e  phase;
    logic       reenc;
    logic       write;
    logic       integrity;
    logic       poisoned;
    logic       discard;
    trk_idx_t   slot;
    line_addr_t line;
    keyid_t     keyid;
    port_idx_t  port;
    logic       zero;
    logic       mem_todo;
    logic       mem_busy;
    logic       mac_todo;
    logic       mac_busy;
    logic       done_err;
    logic       done_wfail;
    logic       done_mp_fail;
    logic       done_mismatch;
    logic       err_todo;
    err_class_e err_cls;
  } op_t;

  // Shared steps that an operation waits for
  typedef struct packed {
    logic mrd;
    logic mwr;
    logic mac;
    logic fetch;
    logic dec;
    logic reenc_enc;
    logic dlv;
    logic rd_done;
    logic wr_done;
    logic reenc_done;
    logic err;
  } op_want_t;

  // A line operation reports its error before its done, so that the record
  // exists when the sequencer ends the page. Only the step fields of an
  // operation are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic op_want_t op_wants(op_t op);
    op_want_t want;
    logic     mem;
    logic     done;
    mem             = op.phase == PhMem;
    done            = op.phase == PhDone;
    want.mrd        = mem && !op.write && op.mem_todo;
    want.mwr        = mem && op.write && op.mem_todo;
    want.mac        = mem && op.mac_todo;
    want.fetch      = op.phase == PhFetch;
    want.dec        = op.phase == PhDecrypt;
    want.reenc_enc  = (op.phase == PhEncrypt) && op.reenc;
    want.dlv        = op.phase == PhBeat0;
    want.rd_done    = done && !op.reenc && !op.write;
    want.wr_done    = done && !op.reenc && op.write;
    want.reenc_done = done && op.reenc && !op.err_todo;
    want.err        = op.err_todo;
    return want;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Line of a data request, whose address lies below the metadata
  /* verilator lint_off UNUSEDSIGNAL */
  // Counter serializer: metadata operations in flight, one tag each
  localparam int unsigned NumSerTags = 1 << MdTagW;
  localparam int unsigned MdQueueDepth = 2;

  // Requesters of the serializer, in the order of their arbiter inputs
  localparam int unsigned NumSerSources = 2;
  localparam int unsigned SerSrcCtr = 0;
  localparam int unsigned SerSrcMac = 1;

  typedef logic [NumSerTags-1:0] ser_tag_mask_t;

  typedef enum logic [2:0] {
    SerCtrRead  = 3'd0,
    SerCtrIncr  = 3'd1,
    SerMacRead  = 3'd2,
    SerMacWrite = 3'd3,
    SerSetKeyId = 3'd4
  } ser_kind_e;

  // One operation of the serializer. value: the MAC of a MAC write.
  typedef struct packed {
    ser_kind_e  kind;
    mp_tag_t    up_tag;
    line_addr_t line;
    keyid_t     keyid;
    mac_t       value;
  } ser_op_t;

  // Metadata operation that carries out a serializer operation
  function automatic md_req_t ser_md_req(ser_op_t op, md_tag_t tag);
    md_req_t req;
    req        = '0;
    req.tag    = tag;
    req.region = line_region(op.line);
    req.idx    = line_in_page(op.line);
    case (op.kind)
      SerCtrIncr: begin
        req.op   = MdOpIncrMinor;
        req.line = md_leaf_line(line_page(op.line));
      end
      SerMacRead: begin
        req.op   = MdOpRead;
        req.line = md_dmac_line(op.line);
      end
      SerMacWrite: begin
        req.op    = MdOpSetWord;
        req.line  = md_dmac_line(op.line);
        req.idx   = page_line_t'(op.line[MdWordW-1:0]);
        req.value = op.value;
      end
      SerSetKeyId: begin
        req.op    = MdOpSetKeyId;
        req.line  = md_kid_line(line_page(op.line));
        req.value = md_word_t'(op.keyid);
      end
      default: begin
        req.op   = MdOpRead;
        req.line = md_leaf_line(line_page(op.line));
      end
    endcase
    return req;
  endfunction

  function automatic line_addr_t req_line(mem_req_t req);
    return req.addr[PhysAddrW-1:LineOffsetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
