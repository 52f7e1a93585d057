// Memory port types

package nhn_mem_pkg;

  import nhn_pkg::*;

  // ID pool
  localparam int unsigned NumAxiIds = 1 << AxiIdW;

  // Metadata MSHRs, each holding its write-back line until the response
  localparam int unsigned NumMdMshrs = 16;
  localparam int unsigned MdMshrW = $clog2(NumMdMshrs);

  // Line-aligned AXI address
  localparam int unsigned AxiLineW = AxiAddrW - LineOffsetW;

  // Fixed burst shape: one line of two 32-byte beats
  localparam logic [7:0] AxiLenLine = 8'd1;
  localparam logic [2:0] AxiSizeBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Response codes with bit 1 set are SLVERR and DECERR
  localparam int unsigned AxiRespErrBit = 1;

  // Queue depths
  localparam int unsigned CmdQueueDepth = 2;
  localparam int unsigned AddrQueueDepth = 2;
  localparam int unsigned RespQueueDepth = 2;
  localparam int unsigned WQueueDepth = 4;

  typedef logic [AxiLineW-1:0] axi_line_t;
  typedef logic [NumAxiIds-1:0] axi_id_mask_t;
  typedef logic [MdMshrW-1:0] md_mshr_t;

  typedef enum logic {
    OwnerTrk = 1'b0,
    OwnerMd  = 1'b1
  } mem_owner_e;

  // Owner of an ID, held until the transfer is done
  typedef struct packed {
    mem_owner_e owner;
    trk_idx_t   slot;
  } mem_owner_t;

  // Queued write or retry
  typedef struct packed {
    axi_id_t id;
    mem_owner_e owner;
    trk_idx_t slot;
    axi_line_t line;
  } mem_wcmd_t;

  // AR and AW
  typedef struct packed {
    axi_id_t   id;
    axi_line_t line;
  } mem_ax_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    logic       last;
    beat_t      data;
  } mem_r_t;

  // Read beat with its owner looked up on arrival
  typedef struct packed {
    axi_id_t    id;
    mem_owner_t owner;
    logic [1:0] resp;
    logic       last;
    beat_t      data;
  } mem_r_owned_t;

  typedef struct packed {
    logic  last;
    beat_t data;
  } mem_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } mem_b_t;

  // Write response with its owner and retry decision looked up on arrival
  typedef struct packed {
    axi_id_t    id;
    mem_owner_t owner;
    logic       err;
    logic       retry;
  } mem_b_owned_t;

endpackage
