// AXI4 memory model with error injection

module nhn_axi_mem_model
  import nhn_pkg::*;
  import nhn_mem_tb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  longint unsigned                cycle_i,
    // Write address
    input  logic                           awvalid_i,
    output logic                           awready_o,
    input  axi_id_t                        awid_i,
    input  axi_addr_t                      awaddr_i,
    input  logic            [         7:0] awlen_i,
    input  logic            [         2:0] awsize_i,
    input  logic            [         1:0] awburst_i,
    // Write data
    input  logic                           wvalid_i,
    output logic                           wready_o,
    input  beat_t                          wdata_i,
    input  logic            [AxiStrbW-1:0] wstrb_i,
    input  logic                           wlast_i,
    // Write response
    output logic                           bvalid_o,
    input  logic                           bready_i,
    output axi_id_t                        bid_o,
    output logic            [         1:0] bresp_o,
    // Read address
    input  logic                           arvalid_i,
    output logic                           arready_o,
    input  axi_id_t                        arid_i,
    input  axi_addr_t                      araddr_i,
    input  logic            [         7:0] arlen_i,
    input  logic            [         2:0] arsize_i,
    input  logic            [         1:0] arburst_i,
    // Read data
    output logic                           rvalid_o,
    input  logic                           rready_i,
    output axi_id_t                        rid_o,
    output beat_t                          rdata_o,
    output logic            [         1:0] rresp_o,
    output logic                           rlast_o
);

  localparam int unsigned NumIds = 1 << AxiIdW;

  // Settings, changed by the testbench between phases
  int unsigned latency_min = 2;
  int unsigned latency_max = 40;
  int unsigned ready_pct = 75;
  int unsigned valid_pct = 80;
  bit reorder = 1'b1;
  bit interleave = 1'b1;

  // Memory contents and error plans by line. A plan counts the tries that
  // fail. Beats and response code are chosen at random unless forced.
  line_data_t mem[tb_line_t];
  int unsigned rd_fail_left[tb_line_t];
  logic [1:0] rd_fail_beats[tb_line_t];
  logic [1:0] rd_fail_resp[tb_line_t];
  int unsigned wr_fail_left[tb_line_t];
  logic [1:0] wr_fail_resp[tb_line_t];

  // Observations
  int unsigned ar_seen[tb_line_t];
  int unsigned aw_seen[tb_line_t];
  longint unsigned ar_cycles[$];
  longint unsigned aw_cycles[$];
  longint unsigned w_cycles[$];
  int unsigned r_stalls;
  int unsigned errors;

  typedef struct {
    int unsigned     serial;
    axi_id_t         id;
    tb_line_t        line;
    longint unsigned due;
    int unsigned     beat;
    line_data_t      data;
    logic [1:0]      fail_beats;
    logic [1:0]      resp;
  } rd_txn_t;

  typedef struct {
    axi_id_t  id;
    tb_line_t line;
  } aw_txn_t;

  typedef struct {
    beat_t               data;
    logic                last;
    logic [AxiStrbW-1:0] strb;
  } w_beat_t;

  typedef struct {
    int unsigned     serial;
    axi_id_t         id;
    longint unsigned due;
    logic [1:0]      resp;
  } b_txn_t;

  rd_txn_t     rd_q     [     $];
  aw_txn_t     aw_q     [     $];
  w_beat_t     w_q      [     $];
  b_txn_t      b_q      [     $];
  bit          rd_busy  [NumIds];
  bit          wr_busy  [NumIds];
  int unsigned serial;
  int unsigned r_serial;
  int unsigned b_serial;

  function automatic line_data_t read_line(tb_line_t line);
    return mem.exists(line) ? mem[line] : default_line(line);
  endfunction

  function automatic void model_error(string msg);
    errors++;
    $display("TEST FAILED: memory model: %s at cycle %0d", msg, cycle_i);
    $error("memory model: %s", msg);
  endfunction

  function automatic void check_burst(string name, axi_addr_t addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      model_error($sformatf("%s burst len %0d size %0d type %0d", name, len, size, burst));
    end
    if (addr[LineOffsetW-1:0] != '0) begin
      model_error($sformatf("%s address %h not line aligned", name, addr));
    end
  endfunction

  function automatic int find_rd(int unsigned key);
    foreach (rd_q[i]) if (rd_q[i].serial == key) return i;
    return -1;
  endfunction

  function automatic int find_b(int unsigned key);
    foreach (b_q[i]) if (b_q[i].serial == key) return i;
    return -1;
  endfunction

  function automatic longint unsigned due_time();
    return cycle_i + longint'($urandom_range(latency_max, latency_min));
  endfunction

  // Pick the read beat to present next
  function automatic int pick_read();
    int candidates[$];
    foreach (rd_q[i]) begin
      if (rd_q[i].due <= cycle_i) begin
        if (!interleave && rd_q[i].beat == 1) return i;
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return (rd_q[0].due <= cycle_i) ? 0 : -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    foreach (b_q[i]) if (b_q[i].due <= cycle_i) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    if (!reorder) return (b_q[0].due <= cycle_i) ? 0 : -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      foreach (rd_busy[i]) rd_busy[i] = 1'b0;
      foreach (wr_busy[i]) wr_busy[i] = 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
    end else begin
      // Take a read address
      if (arvalid_i && arready_o) begin
        rd_txn_t  txn;
        tb_line_t line;
        check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i);
        if (rd_busy[arid_i]) model_error($sformatf("AR on busy read ID %0d", arid_i));
        rd_busy[arid_i] = 1'b1;
        line = araddr_i[AxiAddrW-1:LineOffsetW];
        ar_seen[line] = ar_seen.exists(line) ? ar_seen[line] + 1 : 1;
        ar_cycles.push_back(cycle_i);
        txn.serial = serial++;
        txn.id = arid_i;
        txn.line = line;
        txn.due = due_time();
        txn.beat = 0;
        txn.data = read_line(line);
        txn.fail_beats = 2'b00;
        txn.resp = RespOkay;
        if (rd_fail_left.exists(line) && rd_fail_left[line] > 0) begin
          rd_fail_left[line]--;
          txn.fail_beats = (rd_fail_beats.exists(line) && rd_fail_beats[line] != 2'b00) ?
              rd_fail_beats[line] : 2'($urandom_range(3, 1));
          txn.resp = (rd_fail_resp.exists(line) && rd_fail_resp[line] != RespOkay) ?
              rd_fail_resp[line] : random_err_resp();
        end
        rd_q.push_back(txn);
      end

      // Take a write address and write data
      if (awvalid_i && awready_o) begin
        tb_line_t line;
        check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i);
        if (wr_busy[awid_i]) model_error($sformatf("AW on busy write ID %0d", awid_i));
        wr_busy[awid_i] = 1'b1;
        line = awaddr_i[AxiAddrW-1:LineOffsetW];
        aw_seen[line] = aw_seen.exists(line) ? aw_seen[line] + 1 : 1;
        aw_cycles.push_back(cycle_i);
        aw_q.push_back('{id: awid_i, line: line});
      end
      if (wvalid_i && wready_o) begin
        w_q.push_back('{data: wdata_i, last: wlast_i, strb: wstrb_i});
        w_cycles.push_back(cycle_i);
      end

      // Complete writes whose address and both beats are in
      while (aw_q.size() > 0 && w_q.size() >= 2) begin
        aw_txn_t aw;
        w_beat_t first;
        w_beat_t second;
        b_txn_t  rsp;
        aw = aw_q.pop_front();
        first = w_q.pop_front();
        second = w_q.pop_front();
        if (first.last || !second.last) model_error("WLAST not on the second beat");
        if (first.strb != '1 || second.strb != '1) model_error("write strobes not all set");
        rsp.serial = serial++;
        rsp.id = aw.id;
        rsp.due = due_time();
        rsp.resp = RespOkay;
        if (wr_fail_left.exists(aw.line) && wr_fail_left[aw.line] > 0) begin
          wr_fail_left[aw.line]--;
          rsp.resp = (wr_fail_resp.exists(aw.line) && wr_fail_resp[aw.line] != RespOkay) ?
              wr_fail_resp[aw.line] : random_err_resp();
        end else begin
          mem[aw.line] = {second.data, first.data};
        end
        b_q.push_back(rsp);
      end

      // Retire the presented read beat
      if (rvalid_o && !rready_i) r_stalls++;
      if (rvalid_o && rready_i) begin
        int i;
        i = find_rd(r_serial);
        rd_q[i].beat++;
        if (rd_q[i].beat == 2) begin
          rd_busy[rd_q[i].id] = 1'b0;
          rd_q.delete(i);
        end
        rvalid_o <= 1'b0;
      end

      // Present the next read beat, junk data on a failing beat
      if (!rvalid_o || rready_i) begin
        int i;
        i = ($urandom_range(99) < valid_pct) ? pick_read() : -1;
        if (i >= 0) begin
          bit fail;
          fail = rd_q[i].fail_beats[rd_q[i].beat];
          r_serial <= rd_q[i].serial;
          rvalid_o <= 1'b1;
          rid_o    <= rd_q[i].id;
          rdata_o  <= fail ? random_beat() : rd_q[i].data[rd_q[i].beat*BeatW+:BeatW];
          rresp_o  <= fail ? rd_q[i].resp : RespOkay;
          rlast_o  <= rd_q[i].beat == 1;
        end
      end

      // Retire and present write responses
      if (bvalid_o && bready_i) begin
        int i;
        i = find_b(b_serial);
        wr_busy[b_q[i].id] = 1'b0;
        b_q.delete(i);
        bvalid_o <= 1'b0;
      end
      if (!bvalid_o || bready_i) begin
        int i;
        i = ($urandom_range(99) < valid_pct) ? pick_write_response() : -1;
        if (i >= 0) begin
          b_serial <= b_q[i].serial;
          bvalid_o <= 1'b1;
          bid_o    <= b_q[i].id;
          bresp_o  <= b_q[i].resp;
        end
      end

      awready_o <= $urandom_range(99) < ready_pct;
      wready_o  <= $urandom_range(99) < ready_pct;
      arready_o <= $urandom_range(99) < ready_pct;
    end
  end

  // Quiet outputs from the start
  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    arready_o = 1'b0;
    bvalid_o  = 1'b0;
    rvalid_o  = 1'b0;
    bid_o     = '0;
    bresp_o   = '0;
    rid_o     = '0;
    rdata_o   = '0;
    rresp_o   = '0;
    rlast_o   = 1'b0;
    serial    = 0;
    r_serial  = 0;
    b_serial  = 0;
    r_stalls  = 0;
    errors    = 0;
  end

endmodule
