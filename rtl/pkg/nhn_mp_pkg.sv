// Memory protection types

package nhn_mp_pkg;

  import nhn_pkg::*;

  // Metadata lines, counted from MD_BASE
  localparam int unsigned MdLineW = 28;
  localparam int unsigned MdWordsPerLine = 8;
  localparam int unsigned MdWordW = 3;
  localparam int unsigned MdWordBits = 64;

  // Tree shape
  localparam int unsigned TreeArity = 8;
  localparam int unsigned TreeSlotW = 3;
  localparam int unsigned TreeLevels = 7;
  localparam int unsigned TreeLevelW = 3;
  localparam int unsigned NodeCtrW = 56;
  localparam int unsigned NumRoots = 8;
  localparam int unsigned RootIdxW = 3;
  localparam int unsigned RegionLevel = 6;

  // Leaf counter line: major counter, then one minor per data line of the page
  localparam int unsigned MajorW = 64;
  localparam int unsigned MinorW = 7;
  localparam int unsigned LinesPerPage = 1 << PageLineW;
  localparam logic [MinorW-1:0] MinorMax = '1;

  // Key ID line: one key ID per data line of the page, MAC in the top word
  localparam int unsigned KidMajorW = 59;
  localparam int unsigned MinorSumW = 13;
  localparam int unsigned KidVersionW = KidMajorW + MinorSumW;

  // Region epochs
  localparam int unsigned EpochW = 16;
  localparam logic [EpochW-1:0] EpochMax = '1;

  // Metadata layout, in lines from MD_BASE
  localparam logic [MdLineW-1:0] MdDmacBase = 28'h000_0000;
  localparam logic [MdLineW-1:0] MdLeafBase = 28'h800_0000;
  localparam logic [MdLineW-1:0] MdLmacBase = 28'h900_0000;
  localparam logic [MdLineW-1:0] MdKidBase = 28'h920_0000;
  localparam logic [MdLineW-1:0] MdNodeBase[1:TreeLevels] = '{
      28'hA20_0000,
      28'hA40_0000,
      28'hA44_0000,
      28'hA44_8000,
      28'hA44_9000,
      28'hA44_9200,
      28'hA44_9240
  };
  localparam logic [MdLineW-1:0] MdEnd = 28'hA44_9248;

  // Tags between units
  localparam int unsigned MpTagW = 6;
  localparam int unsigned MdTagW = 6;
  localparam int unsigned CryTagW = 6;

  // Metadata subsystem clients
  localparam int unsigned NumMdClients = 2;
  localparam int unsigned MdClientSer = 0;
  localparam int unsigned MdClientInit = 1;

  // Crypto interface clients
  localparam int unsigned NumCryClients = 2;
  localparam int unsigned CryClientData = 0;
  localparam int unsigned CryClientMd = 1;

  typedef logic [MdLineW-1:0] md_line_t;
  typedef logic [MdWordW-1:0] md_word_idx_t;
  typedef logic [MdWordBits-1:0] md_word_t;
  typedef logic [TreeLevelW-1:0] tree_level_t;
  typedef logic [TreeSlotW-1:0] tree_slot_t;
  typedef logic [NodeCtrW-1:0] node_ctr_t;
  typedef logic [RootIdxW-1:0] root_idx_t;
  typedef logic [MajorW-1:0] major_t;
  typedef logic [MinorW-1:0] minor_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [PageAddrW-1:0] page_addr_t;
  typedef logic [PageLineW-1:0] page_line_t;
  typedef logic [MacW-1:0] mac_t;
  typedef logic [CryptoCtrW-1:0] cry_ctr_t;
  typedef logic [MpTagW-1:0] mp_tag_t;
  typedef logic [MdTagW-1:0] md_tag_t;
  typedef logic [CryTagW-1:0] cry_tag_t;
  typedef logic [NumRegions-1:0] region_mask_t;

  // Kinds of metadata line
  typedef enum logic [2:0] {
    MdKindDataMac = 3'd0,
    MdKindLeaf    = 3'd1,
    MdKindLeafMac = 3'd2,
    MdKindKeyId   = 3'd3,
    MdKindNode    = 3'd4
  } md_kind_e;

  // Region state kept beside the mode
  typedef enum logic [1:0] {
    RegionActive = 2'd0,
    RegionInit   = 2'd1
  } region_state_e;

  // Counter serializer, requests from the data path
  typedef enum logic {
    CtrRead = 1'b0,
    CtrIncr = 1'b1
  } ctr_op_e;

  typedef struct packed {
    ctr_op_e    op;
    line_addr_t line;
    keyid_t     keyid;
    port_idx_t  port;
    mp_tag_t    tag;
  } ctr_req_t;

  // Counter for the engine, composed with the region epoch. On an increment
  // it is the new counter. zero: minor counter 0, the line reads as zeros.
  // fail: the counter could not be trusted, the request is poisoned and the
  // failure already recorded. overflow: the minor counter is at its maximum
  // and nothing was changed.
  typedef struct packed {
    mp_tag_t  tag;
    cry_ctr_t ctr;
    logic     zero;
    logic     fail;
    logic     overflow;
  } ctr_rsp_t;

  // Data MAC access from the data path
  typedef enum logic {
    MacRead  = 1'b0,
    MacWrite = 1'b1
  } mac_op_e;

  typedef struct packed {
    mac_op_e    op;
    line_addr_t line;
    mac_t       mac;
    mp_tag_t    tag;
  } mac_req_t;

  typedef struct packed {
    mp_tag_t tag;
    mac_t    mac;
    logic    fail;
  } mac_rsp_t;

  // Operations of the metadata subsystem. Operations on one line complete
  // in arrival order. Every operation on a line of a verified kind sees
  // only trusted contents.
  typedef enum logic [2:0] {
    MdOpRead      = 3'd0,
    MdOpIncrMinor = 3'd1,
    MdOpSetKeyId  = 3'd2,
    MdOpSetWord   = 3'd3,
    MdOpInvRegion = 3'd4,
    MdOpZeroNode  = 3'd5,
    MdOpCleanInv  = 3'd6,
    MdOpRekeyLeaf = 3'd7
  } md_op_e;

  // MdOpRekeyLeaf raises the major counter of a leaf by one and sets every
  // minor that is not zero to one.
  // idx: minor or key ID index (MdOpIncrMinor, MdOpSetKeyId) or word index
  // (MdOpSetWord). value: the key ID or the word. region: MdOpInvRegion and
  // MdOpZeroNode.
  typedef struct packed {
    md_op_e     op;
    md_line_t   line;
    page_line_t idx;
    md_word_t   value;
    region_t    region;
    md_tag_t    tag;
  } md_req_t;

  // data: the line after the operation. overflow: MdOpIncrMinor found the
  // minor at its maximum and left the line unchanged. fail: the line could
  // not be trusted or its region is locked.
  typedef struct packed {
    md_tag_t    tag;
    line_data_t data;
    logic       fail;
    logic       overflow;
  } md_rsp_t;

  // Page re-encryption, one line on a tracker taken by the sequencer.
  // old_ctr and new_ctr are composed with the region epoch. keyid is the
  // line's entry in the page's key ID line, port the overflowing writer's.
  typedef struct packed {
    trk_idx_t   slot;
    line_addr_t line;
    keyid_t     keyid;
    port_idx_t  port;
    cry_ctr_t   old_ctr;
    cry_ctr_t   new_ctr;
  } reenc_req_t;

  // fail: memory protection failed the line, and it was written with a MAC
  // that cannot match. mismatch: that failure was a data MAC mismatch, which
  // is not recorded here. err: a read or write failed twice on AXI, recorded,
  // and the line must be marked poisoned.
  typedef struct packed {
    trk_idx_t slot;
    logic     fail;
    logic     mismatch;
    logic     err;
  } reenc_done_t;

  // Crypto interface client request. The client has reserved room for the
  // result before it asks. check: compare the result MAC with expect_mac.
  typedef struct packed {
    cry_req_t req;
    cry_tag_t tag;
    logic     check;
    mac_t     expect_mac;
  } cry_client_req_t;

  typedef struct packed {
    cry_tag_t   tag;
    line_data_t data;
    mac_t       mac;
    logic       mac_ok;
  } cry_client_rsp_t;

  // Layout of metadata lines
  function automatic page_addr_t line_page(line_addr_t line);
    return line[LineAddrW-1:PageLineW];
  endfunction

  function automatic page_line_t line_in_page(line_addr_t line);
    return line[PageLineW-1:0];
  endfunction

  function automatic md_line_t md_dmac_line(line_addr_t line);
    return MdDmacBase + md_line_t'(line[LineAddrW-1:MdWordW]);
  endfunction

  function automatic md_line_t md_leaf_line(page_addr_t page);
    return MdLeafBase + md_line_t'(page);
  endfunction

  function automatic md_line_t md_lmac_line(page_addr_t page);
    return MdLmacBase + md_line_t'(page[PageAddrW-1:MdWordW]);
  endfunction

  function automatic md_line_t md_kid_line(page_addr_t page);
    return MdKidBase + md_line_t'(page);
  endfunction

  // Node of a level (1 to 7) that covers a page, and the counter slot in it
  // that covers the child on the path to the page
  function automatic md_line_t md_node_line(tree_level_t level, page_addr_t page);
    md_line_t line;
    line = '0;
    for (int k = 1; k <= TreeLevels; k++) begin
      if (level == tree_level_t'(k)) begin
        line = MdNodeBase[k] + (md_line_t'(page) >> (TreeSlotW * k));
      end
    end
    return line;
  endfunction

  function automatic tree_slot_t md_node_slot(tree_level_t level, page_addr_t page);
    tree_slot_t slot;
    slot = '0;
    for (int k = 1; k <= TreeLevels; k++) begin
      if (level == tree_level_t'(k)) begin
        slot = tree_slot_t'(page >> (TreeSlotW * (k - 1)));
      end
    end
    return slot;
  endfunction

  // Fields of leaf counter lines
  function automatic major_t leaf_major(line_data_t data);
    return data[MajorW-1:0];
  endfunction

  function automatic minor_t leaf_minor(line_data_t data, page_line_t idx);
    return data[MajorW+MinorW*idx+:MinorW];
  endfunction

  // Fields of tree nodes
  function automatic node_ctr_t node_ctr(line_data_t data, tree_slot_t slot);
    return data[NodeCtrW*slot+:NodeCtrW];
  endfunction

  function automatic mac_t line_mac(line_data_t data);
    return data[LineW-1-:MacW];
  endfunction

  // Fields of key ID lines
  function automatic keyid_t kid_keyid(line_data_t data, page_line_t idx);
    return data[KeyIdW*idx+:KeyIdW];
  endfunction

  // Fields of MAC lines
  function automatic mac_t mac_word(line_data_t data, md_word_idx_t word);
    return data[MacW*word+:MacW];
  endfunction

  // Counters given to the engine
  function automatic cry_ctr_t data_ctr(epoch_t epoch, major_t major, minor_t minor);
    return {1'b0, epoch, major, minor};
  endfunction

  function automatic cry_ctr_t node_ctr_region(epoch_t epoch, node_ctr_t parent);
    return {epoch, 16'h0, parent};
  endfunction

  function automatic cry_ctr_t node_ctr_root(node_ctr_t root);
    return {32'h0, root};
  endfunction

  function automatic cry_ctr_t kid_ctr(epoch_t epoch, logic [KidVersionW-1:0] version);
    return {epoch, version};
  endfunction

  // AXI address of a metadata line
  function automatic axi_addr_t md_axi_addr(axi_addr_t md_base, md_line_t line);
    return md_base + AxiAddrW'({line, {LineOffsetW{1'b0}}});
  endfunction

endpackage
