// AXI4 memory slave with latency, reordering, errors and an attacker port

module tb_axi_mem
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     awvalid_i,
    output logic                     awready_o,
    input  axi_id_t                  awid_i,
    input  axi_addr_t                awaddr_i,
    input  logic      [         7:0] awlen_i,
    input  logic      [         2:0] awsize_i,
    input  logic      [         1:0] awburst_i,
    input  logic                     wvalid_i,
    output logic                     wready_o,
    input  logic      [AxiDataW-1:0] wdata_i,
    input  logic      [AxiStrbW-1:0] wstrb_i,
    input  logic                     wlast_i,
    output logic                     bvalid_o,
    input  logic                     bready_i,
    output axi_id_t                  bid_o,
    output logic      [         1:0] bresp_o,
    input  logic                     arvalid_i,
    output logic                     arready_o,
    input  axi_id_t                  arid_i,
    input  axi_addr_t                araddr_i,
    input  logic      [         7:0] arlen_i,
    input  logic      [         2:0] arsize_i,
    input  logic      [         1:0] arburst_i,
    output logic                     rvalid_o,
    input  logic                     rready_i,
    output axi_id_t                  rid_o,
    output logic      [AxiDataW-1:0] rdata_o,
    output logic      [         1:0] rresp_o,
    output logic                     rlast_o
);

  localparam int unsigned WriteAhead = 8;

  // Line index of any AXI address; data lines below 64 GiB also go by their line address
  typedef logic [AxiAddrW-LineOffsetW-1:0] axi_line_t;

  typedef struct {
    axi_id_t         id;
    axi_line_t       addr;
    longint unsigned ready;
    int unsigned     beat;
    logic [1:0]      resp;
    line_data_t      data;
  } read_t;

  typedef struct {
    axi_id_t   id;
    axi_line_t addr;
  } aw_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic                last;
  } w_beat_t;

  typedef struct {
    axi_id_t         id;
    axi_line_t       addr;
    longint unsigned ready;
    logic [1:0]      resp;
  } bresp_t;

  typedef struct {
    bit          write;
    line_addr_t  addr;
    logic [1:0]  resp;
    int unsigned count;
  } err_rule_t;

  // Storage and attacker copies: data lines, and lines above the data (metadata)
  line_data_t mem[line_addr_t];
  line_data_t saved[line_addr_t];
  line_data_t high_mem[axi_line_t];
  line_data_t high_saved[axi_line_t];

  // Knobs
  int unsigned rd_lat_min;
  int unsigned rd_lat_max;
  int unsigned wr_lat_min;
  int unsigned wr_lat_max;
  bit reorder;
  bit interleave;
  int unsigned stall_pct;
  bit hold_bresp;
  err_rule_t rules[$];
  line_data_t err_data;

  // State
  read_t reads[$];
  aw_t aws[$];
  w_beat_t wbeats[$];
  bresp_t bresps[$];
  int r_cur;
  int b_cur;

  // Statistics
  int unsigned rd_count[line_addr_t];
  int unsigned wr_count[line_addr_t];
  int unsigned high_rd_count[axi_line_t];
  int unsigned high_wr_count[axi_line_t];
  int unsigned reads_total;
  int unsigned writes_total;
  int unsigned errors_injected;
  int unsigned max_reads_out;

  initial begin
    rd_lat_min = 60;
    rd_lat_max = 60;
    wr_lat_min = 60;
    wr_lat_max = 60;
    reorder = 0;
    interleave = 0;
    stall_pct = 0;
    hold_bresp = 0;
    err_data = {16{32'hBAD0_BAD0}};
  end

  function automatic line_data_t peek(line_addr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return init_line(addr);
  endfunction

  function automatic bit is_high(axi_line_t line);
    return line[AxiAddrW-LineOffsetW-1-:AxiAddrW-PhysAddrW] != '0;
  endfunction

  // Contents of any line by AXI line index; never-written lines hold stale patterns
  function automatic line_data_t peek_line(axi_line_t line);
    if (!is_high(line)) return peek(line_addr_t'(line));
    if (high_mem.exists(line)) return high_mem[line];
    return ~init_line(line_addr_t'(line));
  endfunction

  function automatic void store_line(axi_line_t line, line_data_t data);
    if (is_high(line)) high_mem[line] = data;
    else mem[line_addr_t'(line)] = data;
  endfunction

  function automatic void count_access(bit write, axi_line_t line);
    if (is_high(line)) begin
      if (write) begin
        if (!high_wr_count.exists(line)) high_wr_count[line] = 0;
        high_wr_count[line]++;
      end else begin
        if (!high_rd_count.exists(line)) high_rd_count[line] = 0;
        high_rd_count[line]++;
      end
    end else if (write) begin
      if (!wr_count.exists(line_addr_t'(line))) wr_count[line_addr_t'(line)] = 0;
      wr_count[line_addr_t'(line)]++;
    end else begin
      if (!rd_count.exists(line_addr_t'(line))) rd_count[line_addr_t'(line)] = 0;
      rd_count[line_addr_t'(line)]++;
    end
  endfunction

  function automatic int unsigned reads_of(axi_line_t line);
    if (is_high(line)) return high_rd_count.exists(line) ? high_rd_count[line] : 0;
    return rd_count.exists(line_addr_t'(line)) ? rd_count[line_addr_t'(line)] : 0;
  endfunction

  function automatic int unsigned writes_of(axi_line_t line);
    if (is_high(line)) return high_wr_count.exists(line) ? high_wr_count[line] : 0;
    return wr_count.exists(line_addr_t'(line)) ? wr_count[line_addr_t'(line)] : 0;
  endfunction

  function automatic void set_latency(int unsigned rmin, int unsigned rmax, int unsigned wmin,
                                      int unsigned wmax);
    rd_lat_min = rmin;
    rd_lat_max = (rmax < rmin) ? rmin : rmax;
    wr_lat_min = wmin;
    wr_lat_max = (wmax < wmin) ? wmin : wmax;
  endfunction

  // Answer the next count transfers of a line with an error response
  function automatic void inject(bit write, line_addr_t addr, logic [1:0] resp, int unsigned count);
    err_rule_t r;
    r.write = write;
    r.addr  = addr;
    r.resp  = resp;
    r.count = count;
    rules.push_back(r);
  endfunction

  // Answer the next count transfers of any line, metadata included, with an error response
  typedef struct {
    bit          write;
    axi_line_t   line;
    logic [1:0]  resp;
    int unsigned count;
  } line_rule_t;

  line_rule_t line_rules[$];

  function automatic void inject_line(bit write, axi_line_t line, logic [1:0] resp,
                                      int unsigned count);
    line_rule_t r;
    r.write = write;
    r.line  = line;
    r.resp  = resp;
    r.count = count;
    line_rules.push_back(r);
  endfunction

  function automatic int unsigned line_rules_left();
    int unsigned n = 0;
    foreach (line_rules[i]) n += line_rules[i].count;
    return n;
  endfunction

  function automatic logic [1:0] take_rule(bit write, axi_line_t line);
    line_addr_t addr = line_addr_t'(line);
    foreach (line_rules[i]) begin
      if (line_rules[i].write == write && line_rules[i].line == line && line_rules[i].count != 0)
      begin
        line_rules[i].count--;
        errors_injected++;
        return line_rules[i].resp;
      end
    end
    if (is_high(line)) return AxiOkay;
    foreach (rules[i]) begin
      if (rules[i].write == write && rules[i].addr == addr && rules[i].count != 0) begin
        rules[i].count--;
        errors_injected++;
        return rules[i].resp;
      end
    end
    return AxiOkay;
  endfunction

  function automatic void clear_rules();
    rules.delete();
    line_rules.delete();
  endfunction

  function automatic int unsigned rules_left();
    int unsigned n = 0;
    foreach (rules[i]) n += rules[i].count;
    return n;
  endfunction

  // Attacker port
  function automatic void attack_rewrite(line_addr_t addr, line_data_t data);
    mem[addr] = data;
  endfunction

  function automatic void attack_save(line_addr_t addr);
    saved[addr] = peek(addr);
  endfunction

  function automatic void attack_replay(line_addr_t addr);
    if (saved.exists(addr)) mem[addr] = saved[addr];
  endfunction

  // Attacker port on any line by AXI line index
  function automatic void save_line(axi_line_t line);
    if (is_high(line)) high_saved[line] = peek_line(line);
    else saved[line_addr_t'(line)] = peek_line(line);
  endfunction

  function automatic void replay_line(axi_line_t line);
    if (is_high(line)) begin
      if (high_saved.exists(line)) high_mem[line] = high_saved[line];
      else tb_error($sformatf("attacker: no saved copy of line %h", line));
    end else begin
      if (saved.exists(line_addr_t'(line))) mem[line_addr_t'(line)] = saved[line_addr_t'(line)];
      else tb_error($sformatf("attacker: no saved copy of line %h", line));
    end
  endfunction

  function automatic void flip_line_bit(axi_line_t line, int unsigned bit_index);
    line_data_t d = peek_line(line);
    d[bit_index] = ~d[bit_index];
    store_line(line, d);
  endfunction

  // Metadata lines, placed from MD_BASE as software set it
  function automatic axi_line_t md_line_index(md_line_t line);
    return addr_line(md_axi_addr(tb_ref_pkg::md_base, line));
  endfunction

  function automatic line_data_t md_peek(md_line_t line);
    return peek_line(md_line_index(line));
  endfunction

  function automatic void md_poke(md_line_t line, line_data_t data);
    store_line(md_line_index(line), data);
  endfunction

  function automatic void md_save(md_line_t line);
    save_line(md_line_index(line));
  endfunction

  function automatic void md_replay(md_line_t line);
    replay_line(md_line_index(line));
  endfunction

  function automatic void md_flip(md_line_t line, int unsigned bit_index);
    flip_line_bit(md_line_index(line), bit_index);
  endfunction

  function automatic int unsigned md_reads(md_line_t line);
    return reads_of(md_line_index(line));
  endfunction

  function automatic int unsigned md_writes(md_line_t line);
    return writes_of(md_line_index(line));
  endfunction

  // Where each field of a data line's metadata sits
  function automatic md_line_t dmac_line_of(line_addr_t addr);
    return md_dmac_line(addr);
  endfunction

  function automatic int unsigned dmac_bit_of(line_addr_t addr);
    return MacW * int'(addr[MdWordW-1:0]);
  endfunction

  function automatic md_line_t leaf_line_of(line_addr_t addr);
    return md_leaf_line(line_page(addr));
  endfunction

  function automatic int unsigned minor_bit_of(line_addr_t addr);
    return MajorW + MinorW * int'(line_in_page(addr));
  endfunction

  function automatic md_line_t lmac_line_of(line_addr_t addr);
    return md_lmac_line(line_page(addr));
  endfunction

  function automatic int unsigned lmac_bit_of(line_addr_t addr);
    page_addr_t page = line_page(addr);
    return MacW * int'(page[MdWordW-1:0]);
  endfunction

  function automatic md_line_t kid_line_of(line_addr_t addr);
    return md_kid_line(line_page(addr));
  endfunction

  function automatic md_line_t node_line_of(int unsigned level, line_addr_t addr);
    return md_node_line(tree_level_t'(level), line_page(addr));
  endfunction

  function automatic int unsigned node_ctr_bit_of(int unsigned level, line_addr_t addr);
    return NodeCtrW * int'(md_node_slot(tree_level_t'(level), line_page(addr)));
  endfunction

  localparam int unsigned NodeMacBit = LineW - MacW;

  // Fields as DRAM holds them
  function automatic minor_t dram_minor(line_addr_t addr);
    return leaf_minor(md_peek(leaf_line_of(addr)), line_in_page(addr));
  endfunction

  function automatic major_t dram_major(line_addr_t addr);
    return leaf_major(md_peek(leaf_line_of(addr)));
  endfunction

  function automatic keyid_t dram_keyid(line_addr_t addr);
    return kid_keyid(md_peek(kid_line_of(addr)), line_in_page(addr));
  endfunction

  function automatic mac_t dram_dmac(line_addr_t addr);
    return mac_word(md_peek(dmac_line_of(addr)), md_word_idx_t'(addr[MdWordW-1:0]));
  endfunction

  function automatic node_ctr_t dram_node_ctr(int unsigned level, line_addr_t addr);
    return node_ctr(md_peek(node_line_of(level, addr)),
                    md_node_slot(tree_level_t'(level), line_page(addr)));
  endfunction

  // Flip one bit of a data line or of one of its metadata fields
  function automatic void flip_data(line_addr_t addr, int unsigned bit_index);
    flip_line_bit(axi_line_t'(addr), bit_index);
  endfunction

  function automatic void flip_dmac(line_addr_t addr, int unsigned bit_index);
    md_flip(dmac_line_of(addr), dmac_bit_of(addr) + bit_index);
  endfunction

  function automatic void flip_minor(line_addr_t addr, int unsigned bit_index);
    md_flip(leaf_line_of(addr), minor_bit_of(addr) + bit_index);
  endfunction

  function automatic void flip_lmac(line_addr_t addr, int unsigned bit_index);
    md_flip(lmac_line_of(addr), lmac_bit_of(addr) + bit_index);
  endfunction

  function automatic void flip_node_ctr(int unsigned level, line_addr_t addr,
                                        int unsigned bit_index);
    md_flip(node_line_of(level, addr), node_ctr_bit_of(level, addr) + bit_index);
  endfunction

  function automatic void flip_node_mac(int unsigned level, line_addr_t addr,
                                        int unsigned bit_index);
    md_flip(node_line_of(level, addr), NodeMacBit + bit_index);
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && aws.size() == 0 && wbeats.size() == 0 && bresps.size() == 0;
  endfunction

  function automatic bit stall();
    return $urandom_range(0, 99) < stall_pct;
  endfunction

  function automatic axi_line_t addr_line(axi_addr_t a);
    return a[AxiAddrW-1:LineOffsetW];
  endfunction

  // Pick the next transfer among those that are due
  function automatic int pick_read();
    int due[$];
    foreach (reads[i]) begin
      if (!interleave && reads[i].beat == 1) return i;
    end
    if (!reorder) return (reads.size() != 0 && reads[0].ready <= cycle) ? 0 : -1;
    foreach (reads[i]) if (reads[i].ready <= cycle) due.push_back(i);
    if (due.size() == 0) return -1;
    return due[$urandom_range(0, due.size()-1)];
  endfunction

  // Send no write response while responses are held
  function automatic int pick_bresp();
    int due[$];
    if (hold_bresp) return -1;
    if (!reorder) return (bresps.size() != 0 && bresps[0].ready <= cycle) ? 0 : -1;
    foreach (bresps[i]) if (bresps[i].ready <= cycle) due.push_back(i);
    if (due.size() == 0) return -1;
    return due[$urandom_range(0, due.size()-1)];
  endfunction

  // Read address and data
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      reads.delete();
      r_cur = -1;
    end else begin
      if (arvalid_i && arready_o) begin
        read_t r;
        r.id = arid_i;
        r.addr = addr_line(araddr_i);
        r.ready = cycle + $urandom_range(rd_lat_min, rd_lat_max);
        r.beat = 0;
        r.resp = take_rule(1'b0, r.addr);
        r.data = (r.resp == AxiOkay) ? peek_line(r.addr) : err_data;
        reads.push_back(r);
        count_access(1'b0, r.addr);
        reads_total++;
        if (reads.size() > max_reads_out) max_reads_out = reads.size();
        tb_debug($sformatf("axi: AR id %0d line %h resp %0d", r.id, r.addr, r.resp));
      end
      arready_o <= !stall();

      // Retire the beat that was accepted, then offer the next
      if (rvalid_o && rready_i) begin
        reads[r_cur].beat++;
        if (reads[r_cur].beat == BeatsPerLine) reads.delete(r_cur);
        r_cur = -1;
      end
      if (!(rvalid_o && !rready_i)) begin
        r_cur = pick_read();
        if (r_cur >= 0) begin
          rvalid_o <= 1'b1;
          rid_o <= reads[r_cur].id;
          rdata_o <= reads[r_cur].data[reads[r_cur].beat*BeatW+:BeatW];
          rresp_o <= reads[r_cur].resp;
          rlast_o <= (reads[r_cur].beat == BeatsPerLine - 1);
        end else begin
          rvalid_o <= 1'b0;
          rdata_o  <= {8{$urandom()}};
        end
      end
    end
  end

  // Write address, data and response
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      aws.delete();
      wbeats.delete();
      bresps.delete();
      b_cur = -1;
    end else begin
      if (awvalid_i && awready_o) begin
        aw_t a;
        a.id   = awid_i;
        a.addr = addr_line(awaddr_i);
        aws.push_back(a);
      end
      if (wvalid_i && wready_o) begin
        w_beat_t w;
        w.data = wdata_i;
        w.last = wlast_i;
        wbeats.push_back(w);
      end
      awready_o <= !stall();
      wready_o  <= !stall() && wbeats.size() < WriteAhead;

      // Complete a write once its address and both beats are in
      if (aws.size() != 0 && wbeats.size() >= BeatsPerLine) begin
        aw_t a;
        line_data_t d;
        bresp_t b;
        a = aws.pop_front();
        d[0+:BeatW] = wbeats.pop_front().data;
        d[BeatW+:BeatW] = wbeats.pop_front().data;
        b.id = a.id;
        b.addr = a.addr;
        b.ready = cycle + $urandom_range(wr_lat_min, wr_lat_max);
        b.resp = take_rule(1'b1, a.addr);
        count_access(1'b1, a.addr);
        writes_total++;
        if (b.resp == AxiOkay) begin
          store_line(a.addr, d);
          tb_ref_pkg::mem_write_axi({a.addr, LineOffsetW'(0)}, d);
        end
        bresps.push_back(b);
        tb_debug($sformatf("axi: write id %0d line %h resp %0d", a.id, a.addr, b.resp));
      end

      if (bvalid_o && bready_i) begin
        if (bresps[b_cur].resp == AxiOkay && !is_high(bresps[b_cur].addr))
          tb_ref_pkg::mem_bresp(line_addr_t'(bresps[b_cur].addr));
        bresps.delete(b_cur);
        b_cur = -1;
      end
      if (!(bvalid_o && !bready_i)) begin
        b_cur = pick_bresp();
        if (b_cur >= 0) begin
          bvalid_o <= 1'b1;
          bid_o <= bresps[b_cur].id;
          bresp_o <= bresps[b_cur].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
