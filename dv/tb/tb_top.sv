// Top-level testbench

module tb_top;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import tb_pkg::*;

  localparam int unsigned ResetCycles = 20;
  localparam int unsigned DefaultWatchdog = 200000;

  typedef struct {
    int unsigned     port;
    req_msg_t        msg;
    longint unsigned t;
  } req_event_t;

  typedef struct {
    int unsigned     port;
    hrsp_msg_t       msg;
    longint unsigned t;
  } hrsp_event_t;

  typedef struct {
    int unsigned     port;
    hdat_msg_t       msg;
    longint unsigned t;
  } hdat_event_t;

  typedef struct {
    int unsigned     port;
    adat_msg_t       msg;
    longint unsigned t;
  } adat_event_t;

  typedef struct {
    int unsigned     port;
    arsp_msg_t       msg;
    longint unsigned t;
  } arsp_event_t;

  // Clock and resets
  logic clk;
  logic rst_n;
  logic bfm_rst_n;
  bit started;
  longint unsigned release_cycle;
  longint unsigned watchdog_limit;
  string test_name;
  bit random_start;

  // Hold the clock for the first cycle so that reset falls before any clock edge
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign bfm_rst_n = rst_n && started;

  // Block ports
  port_mask_t req_valid;
  req_msg_t [NumPorts-1:0] req_msg;
  port_mask_t req_credit;
  port_mask_t arsp_valid;
  arsp_msg_t [NumPorts-1:0] arsp_msg;
  port_mask_t arsp_credit;
  port_mask_t adat_valid;
  adat_msg_t [NumPorts-1:0] adat_msg;
  port_mask_t adat_credit;
  core_mask_t snp_valid;
  snp_msg_t [NumCores-1:0] snp_msg;
  core_mask_t snp_credit;
  port_mask_t hrsp_valid;
  hrsp_msg_t [NumPorts-1:0] hrsp_msg;
  port_mask_t hrsp_credit;
  port_mask_t hdat_valid;
  hdat_msg_t [NumPorts-1:0] hdat_msg;
  port_mask_t hdat_credit;

  logic awvalid;
  logic awready;
  axi_id_t awid;
  axi_addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  axi_id_t bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  axi_id_t arid;
  axi_addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  axi_id_t rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  logic cry_req_valid;
  cry_req_t cry_req;
  logic cry_rsp_valid;
  cry_rsp_t cry_rsp;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  nhn_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req_msg),
      .req_credit_o   (req_credit),
      .arsp_valid_i   (arsp_valid),
      .arsp_i         (arsp_msg),
      .arsp_credit_o  (arsp_credit),
      .adat_valid_i   (adat_valid),
      .adat_i         (adat_msg),
      .adat_credit_o  (adat_credit),
      .snp_valid_o    (snp_valid),
      .snp_o          (snp_msg),
      .snp_credit_i   (snp_credit),
      .hrsp_valid_o   (hrsp_valid),
      .hrsp_o         (hrsp_msg),
      .hrsp_credit_i  (hrsp_credit),
      .hdat_valid_o   (hdat_valid),
      .hdat_o         (hdat_msg),
      .hdat_credit_i  (hdat_credit),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .cry_req_valid_o(cry_req_valid),
      .cry_req_o      (cry_req),
      .cry_rsp_valid_i(cry_rsp_valid),
      .cry_rsp_i      (cry_rsp),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Agents
  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    tb_core_bfm #(
        .CoreIndex(c)
    ) u_bfm (
        .clk_i        (clk),
        .rst_ni       (bfm_rst_n),
        .req_valid_o  (req_valid[c]),
        .req_o        (req_msg[c]),
        .req_credit_i (req_credit[c]),
        .arsp_valid_o (arsp_valid[c]),
        .arsp_o       (arsp_msg[c]),
        .arsp_credit_i(arsp_credit[c]),
        .adat_valid_o (adat_valid[c]),
        .adat_o       (adat_msg[c]),
        .adat_credit_i(adat_credit[c]),
        .snp_valid_i  (snp_valid[c]),
        .snp_i        (snp_msg[c]),
        .snp_credit_o (snp_credit[c]),
        .hrsp_valid_i (hrsp_valid[c]),
        .hrsp_i       (hrsp_msg[c]),
        .hrsp_credit_o(hrsp_credit[c]),
        .hdat_valid_i (hdat_valid[c]),
        .hdat_i       (hdat_msg[c]),
        .hdat_credit_o(hdat_credit[c])
    );
  end

  tb_io_bfm #(
      .PortIndex(PortDma)
  ) u_dma (
      .clk_i        (clk),
      .rst_ni       (bfm_rst_n),
      .req_valid_o  (req_valid[PortDma]),
      .req_o        (req_msg[PortDma]),
      .req_credit_i (req_credit[PortDma]),
      .arsp_valid_o (arsp_valid[PortDma]),
      .arsp_o       (arsp_msg[PortDma]),
      .arsp_credit_i(arsp_credit[PortDma]),
      .adat_valid_o (adat_valid[PortDma]),
      .adat_o       (adat_msg[PortDma]),
      .adat_credit_i(adat_credit[PortDma]),
      .hrsp_valid_i (hrsp_valid[PortDma]),
      .hrsp_i       (hrsp_msg[PortDma]),
      .hrsp_credit_o(hrsp_credit[PortDma]),
      .hdat_valid_i (hdat_valid[PortDma]),
      .hdat_i       (hdat_msg[PortDma]),
      .hdat_credit_o(hdat_credit[PortDma])
  );

  tb_io_bfm #(
      .PortIndex(PortDebug)
  ) u_dbg (
      .clk_i        (clk),
      .rst_ni       (bfm_rst_n),
      .req_valid_o  (req_valid[PortDebug]),
      .req_o        (req_msg[PortDebug]),
      .req_credit_i (req_credit[PortDebug]),
      .arsp_valid_o (arsp_valid[PortDebug]),
      .arsp_o       (arsp_msg[PortDebug]),
      .arsp_credit_i(arsp_credit[PortDebug]),
      .adat_valid_o (adat_valid[PortDebug]),
      .adat_o       (adat_msg[PortDebug]),
      .adat_credit_i(adat_credit[PortDebug]),
      .hrsp_valid_i (hrsp_valid[PortDebug]),
      .hrsp_i       (hrsp_msg[PortDebug]),
      .hrsp_credit_o(hrsp_credit[PortDebug]),
      .hdat_valid_i (hdat_valid[PortDebug]),
      .hdat_i       (hdat_msg[PortDebug]),
      .hdat_credit_o(hdat_credit[PortDebug])
  );

  // Memory, crypto engine and registers
  tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (bfm_rst_n),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  tb_axi_check u_axi_check (
      .clk_i    (clk),
      .rst_ni   (bfm_rst_n),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_i (bvalid),
      .bready_i (bready),
      .bid_i    (bid),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .rid_i    (rid),
      .rlast_i  (rlast)
  );

  tb_crypto_model u_crypto (
      .clk_i      (clk),
      .rst_ni     (bfm_rst_n),
      .req_valid_i(cry_req_valid),
      .req_i      (cry_req),
      .rsp_valid_o(cry_rsp_valid),
      .rsp_o      (cry_rsp)
  );

  // Second engine model that the model self-test drives directly
  logic probe_req_valid;
  cry_req_t probe_req;
  logic probe_rsp_valid;
  cry_rsp_t probe_rsp;

  initial begin
    probe_req_valid = 1'b0;
    probe_req = '0;
  end

  tb_crypto_model #(
      .Audit(1'b0)
  ) u_crypto_probe (
      .clk_i      (clk),
      .rst_ni     (bfm_rst_n),
      .req_valid_i(probe_req_valid),
      .req_i      (probe_req),
      .rsp_valid_o(probe_rsp_valid),
      .rsp_o      (probe_rsp)
  );

  tb_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (bfm_rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // Link rules on every channel
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_check
    tb_link_check #(
        .Name      ($sformatf("port %0d request", p)),
        .MaxCredits(ReqCredits)
    ) u_req (
        .clk_i   (clk),
        .rst_ni  (bfm_rst_n),
        .valid_i (req_valid[p]),
        .credit_i(req_credit[p]),
        .beat_i  (1'b0),
        .tag_i   ('0)
    );
    tb_link_check #(
        .Name      ($sformatf("port %0d agent response", p)),
        .MaxCredits(ArspCredits)
    ) u_arsp (
        .clk_i   (clk),
        .rst_ni  (bfm_rst_n),
        .valid_i (arsp_valid[p]),
        .credit_i(arsp_credit[p]),
        .beat_i  (1'b0),
        .tag_i   ('0)
    );
    tb_link_check #(
        .Name      ($sformatf("port %0d agent data", p)),
        .MaxCredits(AdatCredits),
        .IsData    (1'b1)
    ) u_adat (
        .clk_i   (clk),
        .rst_ni  (bfm_rst_n),
        .valid_i (adat_valid[p]),
        .credit_i(adat_credit[p]),
        .beat_i  (adat_msg[p].beat),
        .tag_i   (8'(adat_msg[p].trk))
    );
    tb_link_check #(
        .Name($sformatf("port %0d home response", p))
    ) u_hrsp (
        .clk_i   (clk),
        .rst_ni  (bfm_rst_n),
        .valid_i (hrsp_valid[p]),
        .credit_i(hrsp_credit[p]),
        .beat_i  (1'b0),
        .tag_i   ('0)
    );
    tb_link_check #(
        .Name  ($sformatf("port %0d home data", p)),
        .IsData(1'b1)
    ) u_hdat (
        .clk_i   (clk),
        .rst_ni  (bfm_rst_n),
        .valid_i (hdat_valid[p]),
        .credit_i(hdat_credit[p]),
        .beat_i  (hdat_msg[p].beat),
        .tag_i   (hdat_msg[p].txn_id)
    );
  end

  for (genvar c = 0; c < NumCores; c++) begin : gen_snoop_check
    tb_link_check #(
        .Name($sformatf("core %0d snoop", c))
    ) u_snp (
        .clk_i   (clk),
        .rst_ni  (bfm_rst_n),
        .valid_i (snp_valid[c]),
        .credit_i(snp_credit[c]),
        .beat_i  (1'b0),
        .tag_i   ('0)
    );
  end

  // Snoops exist for the cores only
  initial begin
    if ($bits(snp_valid) != NumCores) tb_error("snoop channel is not limited to the cores");
  end

  // Plaintext regions use no crypto, so the engine stays idle until a region is encrypted
  crypto_idle :
  assert property (@(posedge clk) disable iff (!bfm_rst_n)
    cry_req_valid === 1'b0 || tb_ref_pkg::mp_crypto_expected)
  else tb_error("crypto request sent although no region was initialized to an encrypted mode");

  // Outputs are idle in reset and for the synchronizer cycles after it
  always @(posedge clk) begin
    if (started && (!rst_n || cycle <= release_cycle + SyncCycles)) begin
      if (req_credit !== '0 || arsp_credit !== '0 || adat_credit !== '0 || snp_valid !== '0 ||
          hrsp_valid !== '0 || hdat_valid !== '0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
          arvalid !== 1'b0 || bready !== 1'b0 || rready !== 1'b0 || pready !== 1'b0 ||
          cry_req_valid !== 1'b0)
        tb_error("an output is not idle during reset or its synchronizer cycles");
    end
  end

  // No credit before the post-reset clear has ended
  longint unsigned first_credit;
  always @(posedge clk) begin
    if (started && rst_n && (req_credit | arsp_credit | adat_credit) != '0) begin
      if (first_credit == 0) begin
        first_credit = cycle;
        tb_info($sformatf("first credit %0d cycles after reset release", cycle - 1 - release_cycle
                ));
      end
      if (cycle < release_cycle + 1 + SyncCycles + SfClearCycles)
        tb_error($sformatf(
                 "credit returned %0d cycles after reset release, before the clear",
                 cycle - release_cycle
                 ));
    end
  end

  // Event logs
  bit log_enable;
  req_event_t req_log[$];
  hrsp_event_t hrsp_log[$];
  hdat_event_t hdat_log[$];
  adat_event_t adat_log[$];
  arsp_event_t arsp_log[$];
  tb_snoop_t snoop_log[$];
  hrsp_event_t grant_log[$];
  int unsigned lines_delivered;
  int unsigned retries_total;
  int unsigned grants_total;

  always @(posedge clk) begin
    if (bfm_rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (hrsp_valid[p]) begin
          hrsp_event_t e;
          e.port = p;
          e.msg = hrsp_msg[p];
          e.t = cycle;
          if (hrsp_msg[p].op == HrspRetry) retries_total++;
          if (hrsp_msg[p].op == HrspCreditGrant) grants_total++;
          if (hrsp_msg[p].op inside {HrspRetry, HrspCreditGrant}) grant_log.push_back(e);
          if (log_enable) hrsp_log.push_back(e);
        end
        if (hdat_valid[p]) begin
          hdat_event_t e;
          e.port = p;
          e.msg = hdat_msg[p];
          e.t = cycle;
          if (hdat_msg[p].beat) lines_delivered++;
          if (log_enable) hdat_log.push_back(e);
        end
        if (log_enable && req_valid[p]) begin
          req_event_t e;
          e.port = p;
          e.msg = req_msg[p];
          e.t = cycle;
          req_log.push_back(e);
        end
        if (log_enable && adat_valid[p]) begin
          adat_event_t e;
          e.port = p;
          e.msg = adat_msg[p];
          e.t = cycle;
          adat_log.push_back(e);
        end
        if (log_enable && arsp_valid[p]) begin
          arsp_event_t e;
          e.port = p;
          e.msg = arsp_msg[p];
          e.t = cycle;
          arsp_log.push_back(e);
        end
      end
      for (int c = 0; c < NumCores; c++) begin
        if (snp_valid[c]) begin
          tb_snoop_t s;
          s.core = c;
          s.op = snp_msg[c].op;
          s.addr = snp_msg[c].addr;
          s.trk = snp_msg[c].trk;
          s.gen = snp_msg[c].gen;
          s.t = cycle;
          snoop_log.push_back(s);
          tb_debug($sformatf("snoop %s %h to core %0d", snp_name(s.op), s.addr, c));
        end
      end
    end
  end

  // Events counted at the ports and the memory port, as the event counters define them
  longint unsigned req_seen[NumPorts];
  longint unsigned evt_seen[NumEvents];
  bit hdat_poison_first[NumPorts];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (req_seen[p]) req_seen[p] = 0;
      foreach (evt_seen[e]) evt_seen[e] = 0;
      foreach (hdat_poison_first[p]) hdat_poison_first[p] = 0;
    end else if (started) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (req_valid[p]) req_seen[p]++;
        if (hrsp_valid[p] && hrsp_msg[p].op == HrspRetry) evt_seen[EvtRetry+p]++;
        if (hrsp_valid[p] && hrsp_msg[p].op == HrspCreditGrant) evt_seen[EvtGrant]++;
        if (arsp_valid[p] && arsp_msg[p].op == ArspSnpResp && arsp_msg[p].fwd)
          evt_seen[EvtSnpFwd]++;
        // Count a poisoned line once, at its second beat, whichever beat carried the poison
        if (hdat_valid[p] && !hdat_msg[p].beat) hdat_poison_first[p] = hdat_msg[p].poison;
        if (hdat_valid[p] && hdat_msg[p].beat && (hdat_poison_first[p] || hdat_msg[p].poison))
          evt_seen[EvtPoison]++;
      end
      for (int c = 0; c < NumCores; c++) if (snp_valid[c]) evt_seen[EvtSnoop]++;
      if (arvalid && arready) begin
        if (araddr >= tb_ref_pkg::md_base) evt_seen[EvtMdRead]++;
        else evt_seen[EvtDataRead]++;
      end
      if (awvalid && awready) begin
        if (awaddr >= tb_ref_pkg::md_base) evt_seen[EvtMdWrite]++;
        else evt_seen[EvtDataWrite]++;
      end
    end
  end

  function automatic void clear_logs();
    req_log.delete();
    hrsp_log.delete();
    hdat_log.delete();
    adat_log.delete();
    arsp_log.delete();
    snoop_log.delete();
    grant_log.delete();
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (watchdog_limit != 0 && cycle >= watchdog_limit) begin
      $display("[%0d] watchdog: test %s still running after %0d cycles", cycle, test_name,
               watchdog_limit);
      report_outstanding();
      $display("TEST FAILED");
      $fatal(1, "cycle watchdog expired");
    end
  end

  function automatic void report_outstanding();
    $display("  core 0:");
    gen_core[0].u_bfm.dump();
    $display("  core 1:");
    gen_core[1].u_bfm.dump();
    $display("  core 2:");
    gen_core[2].u_bfm.dump();
    $display("  core 3:");
    gen_core[3].u_bfm.dump();
    $display("  dma:");
    u_dma.dump();
    $display("  debug:");
    u_dbg.dump();
    $display("  memory: %0d reads and %0d writes pending", u_mem.reads.size(), u_mem.bresps.size());
  endfunction

  // Agent dispatch
  // Hand a command to an agent and wait for its outcome
  function automatic int unsigned post_cmd(int unsigned a, tb_cmd_t c);
    case (a)
      0: return gen_core[0].u_bfm.post(c);
      1: return gen_core[1].u_bfm.post(c);
      2: return gen_core[2].u_bfm.post(c);
      3: return gen_core[3].u_bfm.post(c);
      4: return u_dma.post(c);
      default: return u_dbg.post(c);
    endcase
  endfunction

  function automatic bit cmd_finished(int unsigned a, int unsigned id);
    case (a)
      0: return gen_core[0].u_bfm.cmd_finished(id);
      1: return gen_core[1].u_bfm.cmd_finished(id);
      2: return gen_core[2].u_bfm.cmd_finished(id);
      3: return gen_core[3].u_bfm.cmd_finished(id);
      4: return u_dma.cmd_finished(id);
      default: return u_dbg.cmd_finished(id);
    endcase
  endfunction

  function automatic tb_result_t cmd_result(int unsigned a, int unsigned id);
    case (a)
      0: return gen_core[0].u_bfm.cmd_result(id);
      1: return gen_core[1].u_bfm.cmd_result(id);
      2: return gen_core[2].u_bfm.cmd_result(id);
      3: return gen_core[3].u_bfm.cmd_result(id);
      4: return u_dma.cmd_result(id);
      default: return u_dbg.cmd_result(id);
    endcase
  endfunction

  function automatic void set_pool(int unsigned a, line_addr_t pool[$]);
    case (a)
      0: gen_core[0].u_bfm.set_pool(pool);
      1: gen_core[1].u_bfm.set_pool(pool);
      2: gen_core[2].u_bfm.set_pool(pool);
      3: gen_core[3].u_bfm.set_pool(pool);
      4: u_dma.set_pool(pool);
      default: u_dbg.set_pool(pool);
    endcase
  endfunction

  task automatic run_cmd(input int unsigned a, input tb_cmd_t c, output tb_result_t r);
    int unsigned id = post_cmd(a, c);
    while (!cmd_finished(a, id)) @(posedge clk);
    r = cmd_result(a, id);
  endtask

  task automatic agent_req(input int unsigned a, input req_op_e op, input line_addr_t addr,
                           input byte_mask_t mask, input line_data_t data, input bit raw,
                           output tb_result_t res);
    tb_cmd_t c = make_cmd(CmdReq, op, addr);
    c.mask = mask;
    c.data = data;
    c.raw  = raw;
    run_cmd(a, c, res);
  endtask

  task automatic core_store(input int unsigned c, input line_addr_t addr, output tb_result_t res);
    run_cmd(c, make_cmd(CmdStore, ReqReadUnique, addr), res);
  endtask

  task automatic core_load(input int unsigned c, input line_addr_t addr, output tb_result_t res);
    run_cmd(c, make_cmd(CmdLoad, ReqReadShared, addr), res);
  endtask

  task automatic core_evict(input int unsigned c, input line_addr_t addr, output tb_result_t res);
    run_cmd(c, make_cmd(CmdEvict, ReqEvict, addr), res);
  endtask

  task automatic core_flush(input int unsigned c);
    tb_result_t res;
    run_cmd(c, make_cmd(CmdFlush, ReqEvict, '0), res);
  endtask

  task automatic core_stream(input int unsigned c, input line_addr_t base, input int unsigned lines,
                             input req_op_e op);
    tb_result_t res;
    tb_cmd_t cmd = make_cmd(CmdStream, op, base);
    cmd.count = lines;
    run_cmd(c, cmd, res);
  endtask

  task automatic agent_random(input int unsigned a, input int unsigned ops,
                              input line_addr_t pool[$], input int unsigned gap_max,
                              input int unsigned weights[7]);
    tb_result_t res;
    tb_cmd_t cmd = make_cmd(CmdRandom, ReqReadShared, '0);
    cmd.count = ops;
    cmd.gap = gap_max;
    cmd.weights = weights;
    set_pool(a, pool);
    run_cmd(a, cmd, res);
  endtask






  function automatic cache_state_e core_state(int unsigned c, line_addr_t addr);
    case (c)
      0: return gen_core[0].u_bfm.state_of(addr);
      1: return gen_core[1].u_bfm.state_of(addr);
      2: return gen_core[2].u_bfm.state_of(addr);
      default: return gen_core[3].u_bfm.state_of(addr);
    endcase
  endfunction

  function automatic bit agent_idle(int unsigned a);
    case (a)
      0: return gen_core[0].u_bfm.idle();
      1: return gen_core[1].u_bfm.idle();
      2: return gen_core[2].u_bfm.idle();
      3: return gen_core[3].u_bfm.idle();
      4: return u_dma.idle();
      default: return u_dbg.idle();
    endcase
  endfunction

  function automatic int unsigned agent_outstanding(int unsigned a);
    case (a)
      0: return gen_core[0].u_bfm.outstanding();
      1: return gen_core[1].u_bfm.outstanding();
      2: return gen_core[2].u_bfm.outstanding();
      3: return gen_core[3].u_bfm.outstanding();
      4: return u_dma.outstanding();
      default: return u_dbg.outstanding();
    endcase
  endfunction

  // Snoop knobs of one core
  function automatic void core_snoop_knobs(int unsigned c, bit stall, int unsigned delay_max,
                                           int unsigned order);
    case (c)
      0: begin
        gen_core[0].u_bfm.snp_stall = stall;
        gen_core[0].u_bfm.snp_delay_max = delay_max;
        gen_core[0].u_bfm.snp_order = order;
      end
      1: begin
        gen_core[1].u_bfm.snp_stall = stall;
        gen_core[1].u_bfm.snp_delay_max = delay_max;
        gen_core[1].u_bfm.snp_order = order;
      end
      2: begin
        gen_core[2].u_bfm.snp_stall = stall;
        gen_core[2].u_bfm.snp_delay_max = delay_max;
        gen_core[2].u_bfm.snp_order = order;
      end
      default: begin
        gen_core[3].u_bfm.snp_stall = stall;
        gen_core[3].u_bfm.snp_delay_max = delay_max;
        gen_core[3].u_bfm.snp_order = order;
      end
    endcase
  endfunction

  function automatic void core_snoop_fault(int unsigned c, int unsigned drops,
                                           int unsigned late_cycles);
    case (c)
      0: begin
        gen_core[0].u_bfm.drop_snoops = drops;
        gen_core[0].u_bfm.late_snoop_cycles = late_cycles;
      end
      1: begin
        gen_core[1].u_bfm.drop_snoops = drops;
        gen_core[1].u_bfm.late_snoop_cycles = late_cycles;
      end
      2: begin
        gen_core[2].u_bfm.drop_snoops = drops;
        gen_core[2].u_bfm.late_snoop_cycles = late_cycles;
      end
      default: begin
        gen_core[3].u_bfm.drop_snoops = drops;
        gen_core[3].u_bfm.late_snoop_cycles = late_cycles;
      end
    endcase
  endfunction

  // Credit backpressure on the home-to-agent channels of one agent
  function automatic void agent_backpressure(int unsigned a, int unsigned size, int unsigned dmin,
                                             int unsigned dmax);
    for (int ch = 0; ch < 3; ch++) begin
      case (a)
        0: gen_core[0].u_bfm.u_link.set_backpressure(ch, size, dmin, dmax);
        1: gen_core[1].u_bfm.u_link.set_backpressure(ch, size, dmin, dmax);
        2: gen_core[2].u_bfm.u_link.set_backpressure(ch, size, dmin, dmax);
        3: gen_core[3].u_bfm.u_link.set_backpressure(ch, size, dmin, dmax);
        4: u_dma.u_link.set_backpressure(ch, size, dmin, dmax);
        default: u_dbg.u_link.set_backpressure(ch, size, dmin, dmax);
      endcase
    end
  endfunction

  // Credit return delay only, keeping each buffer's size
  function automatic void agent_credit_delay(int unsigned a, int unsigned dmin, int unsigned dmax);
    for (int ch = 0; ch < 3; ch++) begin
      case (a)
        0:
        gen_core[0].u_bfm.u_link.set_backpressure(ch, gen_core[0].u_bfm.u_link.buf_size[ch], dmin,
                                                  dmax);
        1:
        gen_core[1].u_bfm.u_link.set_backpressure(ch, gen_core[1].u_bfm.u_link.buf_size[ch], dmin,
                                                  dmax);
        2:
        gen_core[2].u_bfm.u_link.set_backpressure(ch, gen_core[2].u_bfm.u_link.buf_size[ch], dmin,
                                                  dmax);
        3:
        gen_core[3].u_bfm.u_link.set_backpressure(ch, gen_core[3].u_bfm.u_link.buf_size[ch], dmin,
                                                  dmax);
        4: u_dma.u_link.set_backpressure(ch, u_dma.u_link.buf_size[ch], dmin, dmax);
        default: u_dbg.u_link.set_backpressure(ch, u_dbg.u_link.buf_size[ch], dmin, dmax);
      endcase
    end
  endfunction

  // Hold the agent response channel, which delays CompAck and snoop responses
  function automatic void core_response_hold(int unsigned c, bit hold);
    case (c)
      0: gen_core[0].u_bfm.u_link.arsp_hold = hold;
      1: gen_core[1].u_bfm.u_link.arsp_hold = hold;
      2: gen_core[2].u_bfm.u_link.arsp_hold = hold;
      default: gen_core[3].u_bfm.u_link.arsp_hold = hold;
    endcase
  endfunction

  function automatic void agent_limits(int unsigned a, int unsigned max_out, bit rand_keyid);
    tb_ref_pkg::agent_key_known[a] = !rand_keyid;
    case (a)
      0: begin
        gen_core[0].u_bfm.max_outstanding = max_out;
        gen_core[0].u_bfm.random_keyid = rand_keyid;
      end
      1: begin
        gen_core[1].u_bfm.max_outstanding = max_out;
        gen_core[1].u_bfm.random_keyid = rand_keyid;
      end
      2: begin
        gen_core[2].u_bfm.max_outstanding = max_out;
        gen_core[2].u_bfm.random_keyid = rand_keyid;
      end
      3: begin
        gen_core[3].u_bfm.max_outstanding = max_out;
        gen_core[3].u_bfm.random_keyid = rand_keyid;
      end
      4: begin
        u_dma.max_outstanding = max_out;
        u_dma.random_keyid = rand_keyid;
      end
      default: begin
        u_dbg.max_outstanding = max_out;
        u_dbg.random_keyid = rand_keyid;
      end
    endcase
  endfunction

  // Give an agent a key ID and tell the reference model
  function automatic void agent_set_keyid(int unsigned a, keyid_t keyid);
    case (a)
      0: gen_core[0].u_bfm.keyid = keyid;
      1: gen_core[1].u_bfm.keyid = keyid;
      2: gen_core[2].u_bfm.keyid = keyid;
      3: gen_core[3].u_bfm.keyid = keyid;
      4: u_dma.keyid = keyid;
      default: u_dbg.keyid = keyid;
    endcase
    tb_ref_pkg::agent_key[a] = keyid;
  endfunction

  function automatic keyid_t agent_keyid(int unsigned a);
    case (a)
      0: return gen_core[0].u_bfm.keyid;
      1: return gen_core[1].u_bfm.keyid;
      2: return gen_core[2].u_bfm.keyid;
      3: return gen_core[3].u_bfm.keyid;
      4: return u_dma.keyid;
      default: return u_dbg.keyid;
    endcase
  endfunction



  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every agent and the memory are idle
  task automatic quiesce(input int unsigned limit);
    int unsigned quiet = 0;
    for (int unsigned i = 0; i < limit; i++) begin
      bit idle = u_mem.idle();
      for (int a = 0; a < NumAgents; a++) idle &= agent_idle(a);
      quiet = idle ? quiet + 1 : 0;
      if (quiet >= 20) return;
      @(posedge clk);
    end
    tb_error($sformatf("traffic did not drain within %0d cycles", limit));
    report_outstanding();
  endtask

  task automatic flush_all();
    fork
      core_flush(0);
      core_flush(1);
      core_flush(2);
      core_flush(3);
    join
  endtask

  // Compare memory with the latest value of every line the test touched
  function automatic void check_memory_image();
    int unsigned n = 0;
    int unsigned encrypted = 0;
    int unsigned bad = 0;
    foreach (tb_ref_pkg::versions[addr]) begin
      line_data_t expected = tb_ref_pkg::latest(addr);
      string why = "";
      if (tb_ref_pkg::poison_required.exists(addr)) continue;
      n++;
      if (tb_ref_pkg::mp_encrypted(addr)) begin
        // DRAM holds the model's encryption of the latest value, or nothing was written
        tb_ref_pkg::version_t v = tb_ref_pkg::latest_version(addr);
        encrypted++;
        if (!tb_ref_pkg::mp_lines.exists(addr)) begin
          if (v.data != '0) why = "the latest value never reached memory";
        end else begin
          tb_ref_pkg::mp_line_t m = tb_ref_pkg::mp_lines[addr];
          expected = m.cipher;
          if (m.plain != v.data || (v.key_known && m.keyid != v.keyid))
            why = $sformatf("memory holds an older value (key ID %0d)", m.keyid);
          else if (u_mem.peek(addr) != m.cipher) why = "ciphertext differs from the model's";
        end
      end else if (u_mem.peek(addr) != expected) begin
        why = "differs from the reference";
      end
      if (why != "") begin
        bad++;
        if (bad <= 8) begin
          tb_error($sformatf("memory image: line %h %s", addr, why));
          $display("  memory   %h", u_mem.peek(addr));
          $display("  expected %h", expected);
        end
      end
    end
    check_count++;
    tb_info($sformatf(
            "memory image: %0d lines compared (%0d encrypted), %0d differ", n, encrypted, bad));
    if (bad > 8) tb_error($sformatf("memory image: %0d lines differ in all", bad));
  endfunction

  // Memory protection set-up: a new key for every key ID, in the engine and the model
  function automatic void mp_load_keys();
    for (int k = 0; k < NumKeyIds; k++) begin
      cipher_key_t key = test_key(keyid_t'(k), reset_epoch);
      u_crypto.load_key(keyid_t'(k), key);
      tb_ref_pkg::mp_keys[k] = key;
      tb_ref_pkg::mp_key_valid[k] = 1;
    end
  endfunction

  task automatic mp_set_tree_keyid(input keyid_t keyid);
    u_apb.write(RegTreeKeyid, 32'(keyid));
    tb_ref_pkg::tree_keyid = keyid;
  endtask

  task automatic mp_set_md_base(input axi_addr_t base);
    u_apb.write(RegMdBaseLo, {base[31:LineOffsetW], LineOffsetW'(0)});
    u_apb.write(RegMdBaseHi, 32'(base[AxiAddrW-1:32]));
    tb_ref_pkg::md_base = {base[AxiAddrW-1:LineOffsetW], LineOffsetW'(0)};
  endtask

  // Code word of the SECDED layout: data bit i at the (i+1)th Hamming
  // position that is not a power of two, then the check bits, then the
  // overall parity
  localparam int unsigned EpochChecks = nhn_pkg::secded_parity_w(EpochW) - 1;

  function automatic logic [EpochW+EpochChecks:0] mp_epoch_code(input epoch_t value);
    logic [EpochChecks-1:0] hamming;
    int unsigned position;
    hamming  = '0;
    position = 1;
    for (int unsigned i = 0; i < EpochW; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < EpochChecks; j++) if (position[j]) hamming[j] ^= value[i];
    end
    return {^{value, hamming}, hamming, value};
  endfunction

  // Load a region's epoch and its check bits into the region state block's
  // stored word, as a test shortcut for many initializations. The block
  // registers its corrected copy at the next edge.
  logic    [EpochW+EpochChecks:0] mp_preset_code;
  region_t                        mp_preset_region;
  event                           mp_preset_request;

`ifndef NHN_GATE
  for (genvar r = 0; r < NumRegions; r++) begin : g_mp_preset
    always @(mp_preset_request) begin
      if (mp_preset_region == region_t'(r)) begin
        // Released at once, the flops keep the word until they are next written
        force dut.u_mp_sub.u_mp_state.g_epoch[r].code_q = mp_preset_code;
        release dut.u_mp_sub.u_mp_state.g_epoch[r].code_q;
      end
    end
  end
`endif

  task automatic mp_preset_epoch(input region_t r, input epoch_t value);
    @(negedge clk);
    mp_preset_region = r;
    mp_preset_code   = mp_epoch_code(value);
    ->mp_preset_request;
    @(negedge clk);
  endtask

  task automatic mp_read_epoch(input region_t r, output epoch_t epoch);
    logic [31:0] data;
    u_apb.read(RegEpoch0 + 4 * ApbAddrW'(r), data);
    epoch = data[EpochW-1:0];
  endtask

  // Start a region initialization and wait until START reads 0
  task automatic mp_region_init(input region_t r, input region_mode_e mode,
                                output int unsigned cycles);
    localparam int unsigned PollLimit = 200000;
    logic [31:0] data;
    longint unsigned t0;
    line_addr_t lines[$];
    epoch_t epoch;
    bit refuse = tb_ref_pkg::mp_epoch[r] == EpochMax;
    if (mode != ModePlain) tb_ref_pkg::mp_crypto_expected = 1;
    tb_ref_pkg::mp_initializing[r] = 1;
    t0 = cycle;
    u_apb.write(RegRegionInit, {1'b1, 21'h0, 2'(mode), 2'b00, 6'(r)});
    forever begin
      u_apb.read(RegRegionInit, data);
      if (!data[31]) break;
      if (cycle - t0 > PollLimit) begin
        tb_error($sformatf("region %0d initialization still running after %0d cycles", r, PollLimit
                 ));
        break;
      end
    end
    cycles = int'(cycle - t0);
    tb_debug($sformatf("region %0d initialization took %0d cycles", r, cycles));
    u_apb.read(RegStatus, data);
    tb_check(!data[StatusInitBusy], $sformatf(
             "STATUS.INIT_BUSY set after the initialization of region %0d ended", r));
    u_apb.read((r < 32) ? RegRegionInitLo : RegRegionInitHi, data);
    tb_check(!data[r%32], $sformatf("region %0d still shows initializing after its end", r));

    // Update the model, and read the new epoch back
    if (refuse) begin
      tb_ref_pkg::mp_initializing[r] = 0;
      tb_ref_pkg::expect_record(err_class_e'(ErrInitRefused), {r, 24'h0}, '0, '0);
    end else begin
      // Take the region's lines before the model forgets them, so that plaintext lines read
      // what DRAM holds
      tb_ref_pkg::region_lines(r, lines);
      tb_ref_pkg::mp_region_done(r, mode);
      if (mode == ModePlain) foreach (lines[i]) tb_ref_pkg::rebase(lines[i], u_mem.peek(lines[i]));
    end
    mp_read_epoch(r, epoch);
    tb_check(
        epoch == tb_ref_pkg::mp_epoch[r], $sformatf(
        "EPOCH_%0d reads %0d after initialization, expected %0d", r, epoch, tb_ref_pkg::mp_epoch[r]
        ));
  endtask

  // Wait until STATUS reads a bit as given
  task automatic mp_wait_status(input int unsigned field, input bit value, input string what,
                                input int unsigned limit);
    logic [31:0] data;
    longint unsigned t0 = cycle;
    forever begin
      u_apb.read(RegStatus, data);
      if (data[field] == value) return;
      if (cycle - t0 > limit) begin
        tb_error($sformatf("%s: STATUS bit %0d not %0d within %0d cycles", what, field, value, limit
                 ));
        return;
      end
    end
  endtask

  // Write back and drop every metadata line once the block is idle, and wait for the end
  task automatic mp_md_clean_inv();
    localparam int unsigned PollLimit = 100000;
    logic [31:0] data;
    longint unsigned t0;
    mp_wait_status(StatusIdle, 1'b1, "clean-and-invalidate", 20000);
    t0 = cycle;
    u_apb.write(RegMdCmd, 32'h1);
    forever begin
      u_apb.read(RegMdCmd, data);
      if (!data[0]) break;
      if (cycle - t0 > PollLimit) begin
        tb_error($sformatf("metadata clean-and-invalidate still running after %0d cycles", PollLimit
                 ));
        break;
      end
    end
    u_apb.read(RegStatus, data);
    tb_check(!data[StatusMdCmdBusy], "STATUS.MD_CMD_BUSY set after the clean-and-invalidate ended");
    tb_debug($sformatf("metadata clean-and-invalidate took %0d cycles", cycle - t0));
  endtask

  task automatic mp_read_root(input int unsigned n, output node_ctr_t root);
    logic [31:0] lo;
    logic [31:0] hi;
    u_apb.read(RegRootLo0 + ApbAddrW'(8 * n), lo);
    u_apb.read(RegRootLo0 + ApbAddrW'(8 * n + 4), hi);
    root = {hi[NodeCtrW-33:0], lo};
  endtask

  // After a clean-and-invalidate every metadata line on the path of a written page verifies
  // against its parent counter, and level-7 nodes against the root counters
  task automatic mp_check_tree();
    bit pages[page_addr_t];
    bit seen[md_line_t];
    node_ctr_t roots[NumRoots];
    int unsigned n = 0;
    int unsigned bad = 0;
    cipher_key_t key = tb_ref_pkg::mp_keys[tb_ref_pkg::tree_keyid];
    for (int i = 0; i < NumRoots; i++) mp_read_root(i, roots[i]);
    foreach (tb_ref_pkg::mp_lines[addr]) begin
      if (tb_ref_pkg::mp_locked[line_region(addr)]) continue;
      pages[line_page(addr)] = 1;
    end
    foreach (pages[page]) begin
      region_t r = page[PageAddrW-1-:RegionW];
      epoch_t epoch = tb_ref_pkg::mp_epoch[r];
      line_data_t leaf = u_mem.md_peek(md_leaf_line(page));
      line_data_t kid = u_mem.md_peek(md_kid_line(page));
      line_data_t parent_line;
      node_ctr_t parent;
      logic [MinorSumW-1:0] sum = '0;
      mac_t mac;
      string why;

      // Leaf counter line against its level-1 counter, MAC in the leaf MAC line
      parent = u_mem.dram_node_ctr(1, {page, PageLineW'(0)});
      mac = mac_word(u_mem.md_peek(md_lmac_line(page)), md_word_idx_t'(page[MdWordW-1:0]));
      n++;
      if (parent == '0 || mac != cipher_tag(
              key,
              md_axi_addr(
                  tb_ref_pkg::md_base, md_leaf_line(page)
              ),
              node_ctr_region(
                  epoch, parent
              ),
              leaf
          )) begin
        bad++;
        tb_error($sformatf(
                 "tree: leaf counter line of page %h does not verify (parent %0d)", page, parent));
      end

      // Key ID line against the counters of its leaf
      for (int i = 0; i < LinesPerPage; i++) sum += MinorSumW'(leaf_minor(leaf, page_line_t'(i)));
      n++;
      if (line_mac(
              kid
          ) != cipher_tag(
              key,
              md_axi_addr(
                  tb_ref_pkg::md_base, md_kid_line(page)
              ),
              kid_ctr(
                  epoch, {leaf_major(leaf) [KidMajorW-1:0], sum}
              ),
              {64'h0, kid[LineW-MacW-1:0]}
          )) begin
        bad++;
        tb_error($sformatf("tree: key ID line of page %h does not verify", page));
      end

      // Nodes of levels 1 to 7, each once
      for (int k = 1; k <= TreeLevels; k++) begin
        md_line_t   line = md_node_line(tree_level_t'(k), page);
        line_data_t node = u_mem.md_peek(line);
        cry_ctr_t   ctr;
        if (seen.exists(line)) continue;
        seen[line] = 1;
        if (k < TreeLevels) begin
          parent = u_mem.dram_node_ctr(k + 1, {page, PageLineW'(0)});
          ctr = node_ctr_region(epoch, parent);
        end else begin
          parent = roots[page[PageAddrW-1-:RootIdxW]];
          ctr = node_ctr_root(parent);
        end
        n++;
        if (parent == '0 || line_mac(
                node
            ) != cipher_tag(
                key, md_axi_addr(tb_ref_pkg::md_base, line), ctr, {64'h0, node[LineW-MacW-1:0]}
            )) begin
          bad++;
          tb_error($sformatf(
                   "tree: level-%0d node over page %h does not verify (parent %0d)", k, page, parent
                   ));
        end
      end
    end
    check_count++;
    tb_info($sformatf("tree: %0d metadata lines verified against their parents, %0d fail", n, bad));
  endtask

  // Region and key ID locks against the model
  task automatic mp_check_locks();
    logic [31:0] lo;
    logic [31:0] hi;
    logic [NumRegions-1:0] expected;
    for (int r = 0; r < NumRegions; r++) expected[r] = tb_ref_pkg::mp_locked[r];
    u_apb.read(RegRegionLockLo, lo);
    u_apb.read(RegRegionLockHi, hi);
    tb_check({hi, lo} == expected, $sformatf("REGION_LOCK reads %h, expected %h", {hi, lo}, expected
             ));
  endtask

  // After a metadata clean-and-invalidate: counters, key IDs and MACs of written lines in DRAM
  function automatic void mp_check_md_image();
    int unsigned n = 0;
    int unsigned bad = 0;
    foreach (tb_ref_pkg::mp_lines[addr]) begin
      tb_ref_pkg::mp_line_t m = tb_ref_pkg::mp_lines[addr];
      string why = "";
      if (tb_ref_pkg::mp_locked[line_region(addr)] || tb_ref_pkg::poison_required.exists(addr))
        continue;
      n++;
      if (u_mem.dram_minor(addr) != m.minor)
        why = $sformatf("minor counter %0d, expected %0d", u_mem.dram_minor(addr), m.minor);
      else if (u_mem.dram_major(addr) != tb_ref_pkg::mp_page_major(line_page(addr)))
        why = $sformatf(
            "major counter %0d, expected %0d",
            u_mem.dram_major(
                addr
            ),
            tb_ref_pkg::mp_page_major(
                line_page(addr)
            )
        );
      else if (u_mem.dram_keyid(addr) != m.keyid)
        why = $sformatf("key ID line holds %0d, expected %0d", u_mem.dram_keyid(addr), m.keyid);
      else if (tb_ref_pkg::mp_integrity(addr) && u_mem.dram_dmac(addr) != m.mac)
        why = $sformatf("data MAC %h, expected %h", u_mem.dram_dmac(addr), m.mac);
      if (why != "") begin
        bad++;
        if (bad <= 8) tb_error($sformatf("metadata image: line %h: %s", addr, why));
      end
    end
    check_count++;
    tb_info($sformatf("metadata image: %0d written lines compared, %0d differ", n, bad));
  endfunction

  // Compare the error records with the expected ones
  task automatic check_records();
    bit matched[$];
    logic [31:0] overflow;
    logic [31:0] irq_status;
    logic [15:0] classes = '0;
    foreach (tb_ref_pkg::records[i]) matched.push_back(0);
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] count;
      line_addr_t addr;
      bit found = 0;
      u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0]) continue;
      u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      u_apb.read(RegErrInfo0 + ErrRecordStride * n + 12, count);
      addr = {hi[3:0], lo[31:6]};
      classes[info[7:4]] = 1'b1;
      foreach (tb_ref_pkg::records[i]) begin
        tb_record_t r = tb_ref_pkg::records[i];
        if (!matched[i] && r.cls == err_class_e'(info[7:4]) && r.addr == addr) begin
          matched[i] = 1;
          found = 1;
          tb_check(count[15:0] == r.count || (r.count_at_least && count[15:0] > r.count), $sformatf(
                   "record %0d (class %0d line %h): count %0d, expected %0s%0d",
                   n,
                   info[7:4],
                   addr,
                   count[15:0],
                   r.count_at_least ? "at least " : "",
                   r.count
                   ));
          if (r.check_id) begin
            tb_check(info[10:8] == r.port && info[21:16] == r.keyid, $sformatf(
                     "record %0d (class %0d line %h): port %0d key ID %0d, expected %0d and %0d",
                     n,
                     info[7:4],
                     addr,
                     info[10:8],
                     info[21:16],
                     r.port,
                     r.keyid
                     ));
          end
        end
      end
      tb_check(found, $sformatf(
               "unexpected record %0d: class %0d line %h count %0d", n, info[7:4], addr, count[15:0]
               ));
    end
    foreach (matched[i]) begin
      tb_check(matched[i], $sformatf(
               "missing record: class %0d line %h",
               tb_ref_pkg::records[i].cls,
               tb_ref_pkg::records[i].addr
               ));
    end
    u_apb.read(RegErrOverflow, overflow);
    tb_check(overflow[15:0] == tb_ref_pkg::record_overflow, $sformatf(
             "ERR_OVERFLOW %0d, expected %0d", overflow[15:0], tb_ref_pkg::record_overflow));
    u_apb.read(RegIrqStatus, irq_status);
    tb_check(irq_status[15:0] == classes, $sformatf(
             "IRQ_STATUS %h, records hold classes %h", irq_status[15:0], classes));
  endtask

  // Clear one record by its class and line
  task automatic clear_record(input err_class_e cls, input line_addr_t addr);
    for (int n = 0; n < NumErrRecords; n++) begin
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      u_apb.read(RegErrInfo0 + ErrRecordStride * n, info);
      if (!info[0] || info[7:4] != cls) continue;
      u_apb.read(RegErrInfo0 + ErrRecordStride * n + 4, lo);
      u_apb.read(RegErrInfo0 + ErrRecordStride * n + 8, hi);
      if ({hi[3:0], lo[31:6]} != addr) continue;
      u_apb.write(RegErrInfo0 + ErrRecordStride * n, 32'h1);
      tb_ref_pkg::clear_record(cls, addr);
      return;
    end
    tb_error($sformatf("no record of class %0d for line %h to clear", cls, addr));
  endtask

  // Reset the block and its agents together
  task automatic reset_dut(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    reset_epoch++;
    @(posedge clk);
    started = 1;
    repeat (cycles) @(posedge clk);
    tb_ref_pkg::reset_model();
    foreach (tb_ref_pkg::versions[addr]) tb_ref_pkg::rebase(addr, u_mem.peek(addr));
    first_credit = 0;
    rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  // Wait until every port holds its request credits
  task automatic wait_ready();
    int unsigned limit = SyncCycles + SfClearCycles + 200;
    for (int unsigned i = 0; i < limit; i++) begin
      @(posedge clk);
      if (gen_core[0].u_bfm.u_link.req_cred_total >= ReqCredits &&
          gen_core[1].u_bfm.u_link.req_cred_total >= ReqCredits &&
          gen_core[2].u_bfm.u_link.req_cred_total >= ReqCredits &&
          gen_core[3].u_bfm.u_link.req_cred_total >= ReqCredits &&
          u_dma.u_link.req_cred_total >= ReqCredits && u_dbg.u_link.req_cred_total >= ReqCredits)
        return;
    end
    tb_error($sformatf("request credits did not arrive within %0d cycles of reset", limit));
  endtask

  // Final checks and verdict
  task automatic finish_test();
    tb_info($sformatf(
            "reads checked %0d, stores %0d, memory writes %0d, checks %0d",
            tb_ref_pkg::reads_checked,
            tb_ref_pkg::stores_done,
            tb_ref_pkg::mem_writes_seen,
            check_count
            ));
    if (check_count == 0) tb_error("no check ran");
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", error_count);
      $fatal(1, "test failed");
    end
  endtask

  tb_tests u_tests ();

  // Leave out the tests and cover points that reach inside the design, which
  // a netlist does not have
`ifndef NHN_GATE
  tb_mp_tests u_mp_tests ();
  tb_cex_tests u_cex_tests ();
  tb_err_tests u_err_tests ();
  tb_mdflip_tests u_mdflip_tests ();
  tb_reenc_tests u_reenc_tests ();
  tb_rcv_tests u_rcv_tests ();
  tb_fault_tests u_fault_tests ();
  tb_to_tests u_to_tests ();
  tb_fence_tests u_fence_tests ();
  tb_mpord_tests u_mpord_tests ();
  tb_meet_tests u_meet_tests ();
  tb_edge_tests u_edge_tests ();
  tb_state_tests u_state_tests ();
  tb_poison_tests u_poison_tests ();
  tb_poison_reenc_tests u_poison_reenc_tests ();
  tb_poison_parked_tests u_poison_parked_tests ();
  tb_poison_order_tests u_poison_order_tests ();
  tb_poison_marked_tests u_poison_marked_tests ();
  tb_cover u_cover ();
`endif

  // Start: optional random state, reset, then the test
  initial begin
    int unsigned limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("verbose");
    random_start = $test$plusargs("random_start");
    watchdog_limit = DefaultWatchdog;
    if ($value$plusargs("max_cycles=%d", limit)) watchdog_limit = limit;
    started = 0;
    release_cycle = 0;
    log_enable = 0;
    cycle = 0;
    // Start high so that the first reset has a falling edge whatever the start state
    rst_n = 1'b1;
    #1;
    tb_info($sformatf("test %s", test_name));
    for (int a = 0; a < NumAgents; a++) begin
      tb_ref_pkg::agent_key[a] = agent_keyid(a);
      tb_ref_pkg::agent_key_known[a] = 1;
    end
    if (random_start) u_tests.check_random_start();
    #1 rst_n = 1'b0;
    reset_dut(ResetCycles);
`ifdef NHN_GATE
    u_tests.run(test_name);
`else
    if (u_mp_tests.has(test_name)) begin
      u_mp_tests.run(test_name);
    end else if (u_cex_tests.has(test_name)) begin
      u_cex_tests.run(test_name);
    end else if (u_err_tests.has(test_name)) begin
      u_err_tests.run(test_name);
    end else if (u_mdflip_tests.has(test_name)) begin
      u_mdflip_tests.run(test_name);
    end else if (u_reenc_tests.has(test_name)) begin
      u_reenc_tests.run(test_name);
    end else if (u_rcv_tests.has(test_name)) begin
      u_rcv_tests.run(test_name);
    end else if (u_fault_tests.has(test_name)) begin
      u_fault_tests.run(test_name);
    end else if (u_to_tests.has(test_name)) begin
      u_to_tests.run(test_name);
    end else if (u_fence_tests.has(test_name)) begin
      u_fence_tests.run(test_name);
    end else if (u_mpord_tests.has(test_name)) begin
      u_mpord_tests.run(test_name);
    end else if (u_edge_tests.has(test_name)) begin
      u_edge_tests.run(test_name);
    end else if (u_state_tests.has(test_name)) begin
      u_state_tests.run(test_name);
    end else if (u_poison_tests.has(test_name)) begin
      u_poison_tests.run(test_name);
    end else if (u_poison_reenc_tests.has(test_name)) begin
      u_poison_reenc_tests.run(test_name);
    end else if (u_poison_parked_tests.has(test_name)) begin
      u_poison_parked_tests.run(test_name);
    end else if (u_poison_order_tests.has(test_name)) begin
      u_poison_order_tests.run(test_name);
    end else if (u_poison_marked_tests.has(test_name)) begin
      u_poison_marked_tests.run(test_name);
    end else begin
      u_tests.run(test_name);
    end
`endif
    finish_test();
  end

endmodule
