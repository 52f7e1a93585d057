// Metadata subsystem types

package nhn_md_pkg;

  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mem_pkg::*;

  // Cache shape
  localparam int unsigned MdWays = 8;
  localparam int unsigned MdWayW = 3;
  localparam int unsigned MdLines = MdCacheBytes / LineBytes;
  localparam int unsigned MdSets = MdLines / MdWays;
  localparam int unsigned MdSetW = $clog2(MdSets);
  localparam int unsigned MdCacheTagW = MdLineW - MdSetW;

  // SECDED words of the data array, one line per row
  localparam int unsigned MdWordCodeW = MdWordBits + secded_parity_w(MdWordBits);
  localparam int unsigned MdDataRowW = MdWordCodeW * MdWordsPerLine;

  // Parked operations, shared by all MSHRs
  localparam int unsigned NumParks = 32;
  localparam int unsigned ParkW = $clog2(NumParks);

  // Free MSHRs kept back from client misses, so that every walk can climb
  // to the root, and free park entries kept back for walk operations
  localparam int unsigned ClientMshrReserve = TreeLevels + 1;
  localparam int unsigned ClientParkReserve = NumMdMshrs;

  // Key ID lines held in the cache between their update and the increment
  // of their leaf. No more than a set's ways, so that a pinned line always
  // finds a way that is not pinned.
  localparam int unsigned NumPins = MdWays;

  // Parent hints: each way of a leaf or node keeps a flag that its parent was
  // cached when it was installed and a short hash of the parent line. The
  // children of a node share one group of eight sets, whose flags with the
  // node's hash clear when the node leaves the cache.
  localparam int unsigned ParentHashW = 4;
  localparam int unsigned SetGroups = MdSets / TreeArity;
  localparam int unsigned SetGroupW = $clog2(SetGroups);

  // Pipeline stages after issue that hold an operation
  localparam int unsigned PipeDepth = 5;

  // Event outputs
  localparam int unsigned MdEventW = 4;
  localparam int unsigned MdEvtHit = 0;
  localparam int unsigned MdEvtMiss = 1;
  localparam int unsigned MdEvtWriteback = 2;
  localparam int unsigned MdEvtWalk = 3;

  // Error reports waiting for the output
  localparam int unsigned ErrQueueDepth = 8;

  typedef logic [MdSetW-1:0] md_set_t;
  typedef logic [MdWayW-1:0] md_way_t;
  typedef logic [MdWays-1:0] md_way_mask_t;
  typedef logic [MdCacheTagW-1:0] md_ctag_t;
  typedef logic [ParkW-1:0] park_idx_t;
  typedef logic [NumMdMshrs-1:0] mshr_mask_t;
  typedef logic [KidVersionW-1:0] kid_version_t;
  typedef logic [ParentHashW-1:0] parent_hash_t;
  typedef logic [SetGroupW-1:0] set_group_t;

  // Value handed to a walk: a node counter, a MAC word or a key ID version
  typedef logic [KidVersionW-1:0] walk_value_t;

  // Tag entry
  typedef struct packed {
    logic     valid;
    logic     dirty;
    md_kind_e kind;
    md_ctag_t tag;
  } md_tag_entry_t;

  localparam int unsigned MdTagEntryW = $bits(md_tag_entry_t);
  localparam int unsigned MdTagCodeW = MdTagEntryW + secded_parity_w(MdTagEntryW);
  localparam int unsigned MdTagRowW = MdTagCodeW * MdWays;

  typedef md_tag_entry_t [MdWays-1:0] md_tag_row_t;

  // Pipeline operations
  typedef enum logic [2:0] {
    PopAccess  = 3'd0,
    PopInstall = 3'd1,
    PopSweep   = 3'd2,
    PopClear   = 3'd3,
    PopDone    = 3'd4
  } md_pop_e;

  // Accesses to one line
  typedef enum logic [2:0] {
    AccRead      = 3'd0,
    AccIncrMinor = 3'd1,
    AccSetKeyId  = 3'd2,
    AccSetWord   = 3'd3,
    AccZero      = 3'd4,
    AccIncrCtr   = 3'd5,
    AccRekey     = 3'd6,
    AccTouch     = 3'd7
  } md_acc_e;

  // Receiver of the result. An access of the subsystem's own, such as the
  // key ID line touch ahead of a leaf rekey, has none.
  typedef enum logic [1:0] {
    DstSer  = 2'd0,
    DstInit = 2'd1,
    DstWalk = 2'd2,
    DstNone = 2'd3
  } md_dst_e;

  // Field of the line that a walk takes from its access
  typedef enum logic [1:0] {
    FieldNone    = 2'd0,
    FieldCtr     = 2'd1,
    FieldMac     = 2'd2,
    FieldVersion = 2'd3
  } md_field_e;

  typedef struct packed {
    md_pop_e    pop;
    md_acc_e    acc;
    md_dst_e    dst;
    md_tag_t    tag;
    md_mshr_t   mshr;
    md_field_e  field;
    md_line_t   line;
    page_line_t idx;
    md_word_t   value;
    region_t    region;
    logic       clean;
    logic       replay;
    logic       fail;
  } md_op_t;

  // Action of an operation in the pipeline
  typedef enum logic [2:0] {
    ActNone,
    ActCache,
    ActMshr,
    ActPark,
    ActFetch,
    ActZeroNew,
    ActFail
  } md_act_e;

  // MSHR states: a fetch is verified and made ready for its install, and a
  // write-back raises its parent counter, takes its new MAC and is written
  typedef enum logic [3:0] {
    MsIdle,
    MsFetch,
    MsVerify,
    MsReady,
    MsFail,
    MsUpdCtr,
    MsUpdMac,
    MsUpdMacWr,
    MsWrite,
    MsDone
  } md_mshr_state_e;

  // Commands from the pipeline to the MSHR table
  typedef enum logic [2:0] {
    MshrNone    = 3'd0,
    MshrFetch   = 3'd1,
    MshrZero    = 3'd2,
    MshrApply   = 3'd3,
    MshrEvict   = 3'd4,
    MshrRelease = 3'd5
  } md_mshr_cmd_e;

  // MSHRs that a walk to a line keeps free, one for each level above it, so
  // that every walk can climb to the root
  localparam int unsigned ReserveW = $clog2(TreeLevels + 1);

  typedef logic [ReserveW-1:0] reserve_t;

  // What the walk steps, requests and reports of an MSHR need of its line,
  // decoded as the line is loaded
  typedef struct packed {
    md_line_t   parent;
    page_line_t parent_slot;
    reserve_t   parent_reserve;
    md_line_t   lmac;
    page_line_t lmac_word;
    root_idx_t  root;
    axi_addr_t  addr;
    line_addr_t first;
  } md_links_t;

  // Fetch: a missing line. Zero: a trusted all-zero dirty line. Apply: the
  // line after an access. Evict: write the given dirty line back. Release:
  // the line went into the cache.
  typedef struct packed {
    md_mshr_cmd_e cmd;
    md_mshr_t     idx;
    md_line_t     line;
    region_mask_t regions;
    region_t      region;
    line_data_t   data;
    logic         dirty;
    logic         client;
    md_links_t    links;
  } md_mshr_cmd_t;

  // Result of a walk access
  typedef struct packed {
    md_mshr_t    idx;
    walk_value_t value;
    logic        fail;
  } md_walk_rsp_t;

  // Line held in a way of a set
  function automatic md_line_t md_way_line(md_ctag_t tag, md_set_t set);
    return {tag, set};
  endfunction

  // Line kind and tree level
  function automatic md_kind_e md_line_kind(md_line_t line);
    if (line < MdLeafBase) return MdKindDataMac;
    if (line < MdLmacBase) return MdKindLeaf;
    if (line < MdKidBase) return MdKindLeafMac;
    if (line < MdNodeBase[1]) return MdKindKeyId;
    return MdKindNode;
  endfunction

  function automatic tree_level_t md_line_level(md_line_t line);
    tree_level_t level;
    level = '0;
    for (int k = 1; k <= TreeLevels; k++) begin
      if (line >= MdNodeBase[k]) level = tree_level_t'(k);
    end
    return level;
  endfunction

  // Index of a node within its level
  function automatic md_line_t md_node_index(md_line_t line);
    md_line_t index;
    index = '0;
    for (int k = 1; k <= TreeLevels; k++) begin
      if (line >= MdNodeBase[k]) index = line - MdNodeBase[k];
    end
    return index;
  endfunction

  // Page of a leaf or key ID line
  function automatic page_addr_t md_line_page(md_line_t line);
    if (line < MdLmacBase) return page_addr_t'(line - MdLeafBase);
    return page_addr_t'(line - MdKidBase);
  endfunction

  // First data line that a metadata line covers
  function automatic line_addr_t md_first_data(md_line_t line);
    md_kind_e   kind;
    md_line_t   offset;
    line_addr_t first;
    kind  = md_line_kind(line);
    first = '0;
    case (kind)
      MdKindDataMac: first = line_addr_t'(line) << MdWordW;
      MdKindLeaf: begin
        offset = line - MdLeafBase;
        first  = line_addr_t'(offset) << PageLineW;
      end
      MdKindLeafMac: begin
        offset = line - MdLmacBase;
        first  = line_addr_t'(offset) << (PageLineW + MdWordW);
      end
      MdKindKeyId: begin
        offset = line - MdKidBase;
        first  = line_addr_t'(offset) << PageLineW;
      end
      default: begin
        for (int k = 1; k <= TreeLevels; k++) begin
          if (md_line_level(line) == tree_level_t'(k)) begin
            first = line_addr_t'(md_node_index(line)) << (PageLineW + TreeSlotW * k);
          end
        end
      end
    endcase
    return first;
  endfunction

  function automatic region_t md_line_region(md_line_t line);
    return line_region(md_first_data(line));
  endfunction

  // Regions that a line covers: eight for a level-7 node, otherwise one
  function automatic region_mask_t md_line_regions(md_line_t line);
    region_mask_t mask;
    mask = region_mask_t'(1) << md_line_region(line);
    if (md_line_kind(line) == MdKindNode && md_line_level(line) == tree_level_t'(TreeLevels)) begin
      mask = region_mask_t'(8'hFF) << md_line_region(line);
    end
    return mask;
  endfunction

  function automatic logic md_is_top(md_line_t line);
    return md_line_kind(line) == MdKindNode && md_line_level(line) == tree_level_t'(TreeLevels);
  endfunction

  // Parent of a leaf or node, and the counter slot that covers the line
  function automatic md_line_t md_parent_line(md_line_t line);
    if (md_line_kind(line) == MdKindLeaf) return md_node_line(tree_level_t'(1), md_line_page(line));
    if (md_line_kind(line) == MdKindKeyId) return md_leaf_line(md_line_page(line));
    for (int k = 1; k < TreeLevels; k++) begin
      if (md_line_level(line) == tree_level_t'(k)) begin
        return MdNodeBase[k+1] + (md_node_index(line) >> TreeSlotW);
      end
    end
    return '0;
  endfunction

  function automatic tree_slot_t md_parent_slot(md_line_t line);
    if (md_line_kind(line) == MdKindLeaf) return tree_slot_t'(md_line_page(line));
    return tree_slot_t'(md_node_index(line));
  endfunction

  // Hash of a parent node for the parent hints: its level and the index bits
  // above those that select its children's set group
  function automatic parent_hash_t md_parent_hash(md_line_t node);
    return parent_hash_t'(md_node_index(node) >> SetGroupW) ^ parent_hash_t'(md_line_level(node));
  endfunction

  // Parent hash of a leaf or node, from its own index and level
  function automatic parent_hash_t md_child_hash(md_line_t line);
    md_line_t    index;
    tree_level_t level;
    if (md_line_kind(line) == MdKindLeaf) begin
      index = md_line_t'(md_line_page(line));
      level = tree_level_t'(1);
    end else begin
      index = md_node_index(line);
      level = md_line_level(line) + tree_level_t'(1);
    end
    return parent_hash_t'(index >> (TreeSlotW + SetGroupW)) ^ parent_hash_t'(level);
  endfunction

  // Set group that holds the children of a node
  function automatic set_group_t md_child_group(md_line_t node);
    return set_group_t'(md_node_index(node));
  endfunction

  // Key ID version of a leaf: low major bits and the sum of the minors
  function automatic kid_version_t leaf_version(line_data_t data);
    logic [MinorSumW-1:0] sum;
    sum = '0;
    for (int i = 0; i < LinesPerPage; i++) begin
      sum = sum + MinorSumW'(leaf_minor(data, page_line_t'(i)));
    end
    return {data[KidMajorW-1:0], sum};
  endfunction

  // Sums of a leaf's minor counters in groups of eight. Stage 3 takes them
  // beside the access, so that the last stage adds only the groups for a
  // key ID version.
  localparam int unsigned MinorGroupN = 8;
  localparam int unsigned MinorGroups = LinesPerPage / MinorGroupN;
  localparam int unsigned MinorGroupSumW = MinorW + $clog2(MinorGroupN);

  typedef logic [MinorGroups-1:0][MinorGroupSumW-1:0] minor_sums_t;

  function automatic minor_sums_t md_minor_sums(line_data_t data);
    minor_sums_t sums;
    for (int g = 0; g < MinorGroups; g++) begin
      sums[g] = '0;
      for (int i = 0; i < MinorGroupN; i++) begin
        sums[g] = sums[g] + MinorGroupSumW'(leaf_minor(data, page_line_t'(MinorGroupN * g + i)));
      end
    end
    return sums;
  endfunction

  function automatic kid_version_t md_sums_version(logic [KidMajorW-1:0] major, minor_sums_t sums);
    logic [MinorSumW-1:0] sum;
    sum = '0;
    for (int g = 0; g < MinorGroups; g++) sum = sum + MinorSumW'(sums[g]);
    return {major, sum};
  endfunction

  // Apply an access to a trusted line, all but the wide counter increments,
  // which the last stage makes
  function automatic line_data_t md_apply(md_acc_e acc, page_line_t idx, md_word_t value,
                                          line_data_t line, output logic modified,
                                          output logic overflow);
    line_data_t result;
    result   = line;
    modified = 1'b0;
    overflow = 1'b0;
    case (acc)
      AccIncrMinor: begin
        if (leaf_minor(line, idx) == MinorMax) begin
          overflow = 1'b1;
        end else begin
          result[MajorW+MinorW*idx+:MinorW] = leaf_minor(line, idx) + minor_t'(1);
          modified = 1'b1;
        end
      end
      AccSetKeyId: begin
        result[KeyIdW*idx+:KeyIdW] = value[KeyIdW-1:0];
        modified = 1'b1;
      end
      AccSetWord: begin
        result[MacW*idx[MdWordW-1:0]+:MacW] = value;
        modified = 1'b1;
      end
      AccZero: begin
        result   = '0;
        modified = 1'b1;
      end
      // Raised by md_raise
      AccIncrCtr: modified = 1'b1;
      AccRekey: begin
        for (int i = 0; i < LinesPerPage; i++) begin
          result[MajorW+MinorW*i+:MinorW] = minor_t'(leaf_minor(line, page_line_t'(i)) != '0);
        end
        modified = 1'b1;
      end
      // Mark the line dirty without a change, so that it is written back
      AccTouch: modified = 1'b1;
      default: ;
    endcase
    return result;
  endfunction

  // Accesses whose wide counter increment the last stage makes
  function automatic logic md_raises(md_acc_e acc);
    return acc == AccIncrCtr || acc == AccRekey;
  endfunction

  // A raise flips the counter bits that every bit below them in the counter
  // holds set. Stage 3 finds the groups of eight bits that the carry enters,
  // and the last stage carries into the bits of those groups, so that
  // neither stage holds a carry of the whole counter.
  localparam int unsigned RaiseW = NodeCtrW * TreeArity;
  localparam int unsigned RaiseGroupW = 8;
  localparam int unsigned RaiseGroups = RaiseW / RaiseGroupW;
  localparam int unsigned CtrGroups = NodeCtrW / RaiseGroupW;
  localparam int unsigned MajorGroups = MajorW / RaiseGroupW;

  typedef logic [RaiseW-1:0] raise_mask_t;
  typedef logic [RaiseGroups-1:0] raise_groups_t;

  // Counter raised: a bit for each slot, then one for the major counter
  typedef logic [TreeArity:0] raise_sel_t;

  function automatic raise_sel_t md_raise_sel(md_acc_e acc, tree_slot_t slot);
    raise_sel_t sel;
    sel = '0;
    if (acc == AccRekey) sel[TreeArity] = 1'b1;
    for (int s = 0; s < TreeArity; s++) begin
      if (acc == AccIncrCtr && slot == tree_slot_t'(s)) sel[s] = 1'b1;
    end
    return sel;
  endfunction

  // Groups of the counter raised that the carry enters
  function automatic raise_groups_t md_raise_carry(raise_sel_t sel, line_data_t line);
    raise_groups_t full;
    raise_groups_t carry;
    logic          run;
    for (int k = 0; k < RaiseGroups; k++) full[k] = &line[RaiseGroupW*k+:RaiseGroupW];
    carry = '0;
    for (int s = 0; s < TreeArity; s++) begin
      run = sel[s];
      for (int j = 0; j < CtrGroups; j++) begin
        carry[CtrGroups*s+j] = carry[CtrGroups*s+j] | run;
        run = run & full[CtrGroups*s+j];
      end
    end
    run = sel[TreeArity];
    for (int j = 0; j < MajorGroups; j++) begin
      carry[j] = carry[j] | run;
      run = run & full[j];
    end
    return carry;
  endfunction

  // Bits that the carry flips in the groups it enters
  function automatic raise_mask_t md_raise_mask(raise_groups_t carry, line_data_t line);
    raise_mask_t mask;
    logic        run;
    for (int k = 0; k < RaiseGroups; k++) begin
      run = carry[k];
      for (int i = 0; i < RaiseGroupW; i++) begin
        mask[RaiseGroupW*k+i] = run;
        run = run & line[RaiseGroupW*k+i];
      end
    end
    return mask;
  endfunction

  // Raised line, the reference for the mask
  function automatic line_data_t md_raise(md_acc_e acc, tree_slot_t slot, line_data_t line);
    line_data_t result;
    result = line;
    if (acc == AccRekey) begin
      result[MajorW-1:0] = leaf_major(line) + major_t'(1);
    end else if (acc == AccIncrCtr) begin
      result[NodeCtrW*slot+:NodeCtrW] = node_ctr(line, slot) + node_ctr_t'(1);
    end
    return result;
  endfunction

  // Field of a line that a walk takes, the key ID version from the group
  // sums of its minors
  function automatic walk_value_t md_walk_field(md_field_e field, md_word_idx_t idx,
                                                line_data_t line, minor_sums_t sums);
    case (field)
      FieldCtr: return walk_value_t'(node_ctr(line, tree_slot_t'(idx)));
      FieldMac: return walk_value_t'(mac_word(line, md_word_idx_t'(idx)));
      FieldVersion: return md_sums_version(line[KidMajorW-1:0], sums);
      default: return '0;
    endcase
  endfunction

  // Kinds checked against a parent counter
  function automatic logic md_needs_ctr(md_kind_e kind);
    return kind == MdKindLeaf || kind == MdKindKeyId || kind == MdKindNode;
  endfunction

  // MSHRs kept free by a walk to a line. A MAC line is checked against
  // nothing, so its fetch needs no MSHR beyond its own.
  function automatic reserve_t md_walk_reserve(md_line_t line);
    if (md_line_kind(line) == MdKindDataMac || md_line_kind(line) == MdKindLeafMac) return '0;
    if (md_line_kind(line) != MdKindNode) return reserve_t'(TreeLevels);
    return reserve_t'(TreeLevels - int'(md_line_level(line)));
  endfunction

  // AXI address of a metadata line, the sum of md_axi_addr split in two. The
  // carry of the low half chooses between two sums of the high half, so that
  // no carry runs the whole width.
  localparam int unsigned AddrSumW = AxiAddrW - LineOffsetW;
  localparam int unsigned AddrLowW = AddrSumW / 2;
  localparam int unsigned AddrHighW = AddrSumW - AddrLowW;

  function automatic axi_addr_t md_line_addr(axi_addr_t md_base, md_line_t line);
    logic [AddrSumW-1:0]  base;
    logic [AddrSumW-1:0]  offset;
    logic [AddrLowW:0]    low;
    logic [AddrHighW-1:0] high;
    logic [AddrHighW-1:0] high_carry;
    base       = md_base[AxiAddrW-1:LineOffsetW];
    offset     = AddrSumW'(line);
    low        = (AddrLowW + 1)'(base[AddrLowW-1:0]) + (AddrLowW + 1)'(offset[AddrLowW-1:0]);
    high       = base[AddrSumW-1:AddrLowW] + offset[AddrSumW-1:AddrLowW];
    high_carry = base[AddrSumW-1:AddrLowW] + offset[AddrSumW-1:AddrLowW] + AddrHighW'(1);
    return {low[AddrLowW] ? high_carry : high, low[AddrLowW-1:0], md_base[LineOffsetW-1:0]};
  endfunction

  function automatic md_links_t md_mshr_links(md_line_t line, axi_addr_t md_base);
    md_links_t links;
    links.parent = md_parent_line(line);
    links.parent_slot = page_line_t'(md_parent_slot(line));
    // A leaf's parent is a level-1 node, a key ID line's is its leaf
    links.parent_reserve = reserve_t'(TreeLevels);
    if (md_line_kind(line) == MdKindLeaf) links.parent_reserve = reserve_t'(TreeLevels - 1);
    if (md_line_kind(line) == MdKindNode && !md_is_top(line)) begin
      links.parent_reserve = reserve_t'(TreeLevels - 1 - int'(md_line_level(line)));
    end
    links.lmac = md_lmac_line(md_line_page(line));
    links.lmac_word = page_line_t'(md_line_page(line) & page_addr_t'(TreeArity - 1));
    links.root = root_idx_t'(md_node_index(line));
    links.addr = md_line_addr(md_base, line);
    links.first = md_first_data(line);
    return links;
  endfunction

  // Set and tag of a line, each taking one field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic md_set_t md_line_set(md_line_t line);
    return line[MdSetW-1:0];
  endfunction

  function automatic md_ctag_t md_line_ctag(md_line_t line);
    return line[MdLineW-1:MdSetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
