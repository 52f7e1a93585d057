// APB4 register block

`include "nhn_assert.svh"

module nhn_regs
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_evt_pkg::*;
#(
    parameter int unsigned FlushTimeoutW = 24
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // APB4 slave
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic         [      ApbAddrW-1:0] paddr_i,
    input  logic         [      ApbDataW-1:0] pwdata_i,
    input  logic         [    ApbDataW/8-1:0] pstrb_i,
    input  logic         [               2:0] pprot_i,
    output logic         [      ApbDataW-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    // Status
    input  logic                              init_done_i,
    input  logic                              idle_i,
    // Configuration
    output logic         [   SnpTimeoutW-1:0] snp_timeout_o,
    output logic         [ FlushTimeoutW-1:0] flush_timeout_o,
    input  core_mask_t                        fenced_i,
    output logic         [ScrubIntervalW-1:0] scrub_interval_o,
    output axi_addr_t                         md_base_o,
    output keyid_t                            tree_keyid_o,
    output logic         [     NumKeyIds-1:0] keyid_policy_o,
    // Region initialization and metadata commands
    output logic                              init_cmd_o,
    output region_t                           init_cmd_region_o,
    output region_mode_e                      init_cmd_mode_o,
    input  logic                              init_busy_i,
    output logic                              clean_cmd_o,
    input  logic                              clean_busy_i,
    // Region state
    input  region_mode_e [    NumRegions-1:0] region_mode_i,
    input  region_mask_t                      region_init_i,
    input  epoch_t       [    NumRegions-1:0] epoch_i,
    input  node_ctr_t    [      NumRoots-1:0] root_i,
    // Error unit
    input  err_record_t  [ NumErrRecords-1:0] records_i,
    input  logic         [     ErrCountW-1:0] overflow_count_i,
    input  logic         [     ErrCountW-1:0] correctable_count_i,
    output logic         [ NumErrRecords-1:0] record_clear_o,
    output logic                              overflow_clear_o,
    output logic                              correctable_clear_o,
    output logic         [ NumErrClasses-1:0] irq_enable_o,
    input  logic                              irq_i,
    input  logic         [     NumKeyIds-1:0] keyid_locked_i,
    output logic         [     NumKeyIds-1:0] keyid_unlock_o,
    input  logic         [    NumRegions-1:0] region_locked_i,
    output logic         [    NumRegions-1:0] region_unlock_o,
    // Event counters
    output evt_idx_t                          evt_rd_idx_o,
    input  evt_ctr_t                          evt_rd_data_i,
    output logic                              evt_clear_valid_o,
    output evt_idx_t                          evt_clear_idx_o,
    output logic                              evt_clear_all_o
);

  typedef logic [ApbAddrW-1:0] apb_addr_t;
  typedef logic [ApbDataW-1:0] apb_data_t;
  typedef logic [ApbDataW/8-1:0] apb_strb_t;

  // Register offsets
  localparam apb_addr_t OffId = 12'h000;
  localparam apb_addr_t OffVersion = 12'h004;
  localparam apb_addr_t OffStatus = 12'h008;
  localparam apb_addr_t OffCtrl = 12'h00C;
  localparam apb_addr_t OffSnpTimeout = 12'h010;
  localparam apb_addr_t OffScrubInterval = 12'h014;
  localparam apb_addr_t OffMdBaseLo = 12'h018;
  localparam apb_addr_t OffMdBaseHi = 12'h01C;
  localparam apb_addr_t OffTreeKeyid = 12'h020;
  localparam apb_addr_t OffErrOverflow = 12'h028;
  localparam apb_addr_t OffCeCount = 12'h02C;
  localparam apb_addr_t OffIrqEnable = 12'h030;
  localparam apb_addr_t OffIrqStatus = 12'h034;
  localparam apb_addr_t OffFlushTimeout = 12'h038;
  localparam apb_addr_t OffFenced = 12'h03C;
  localparam apb_addr_t OffKeyidLockLo = 12'h040;
  localparam apb_addr_t OffKeyidLockHi = 12'h044;
  localparam apb_addr_t OffRegionLockLo = 12'h048;
  localparam apb_addr_t OffRegionLockHi = 12'h04C;
  localparam apb_addr_t OffKeyidPolicyLo = 12'h050;
  localparam apb_addr_t OffKeyidPolicyHi = 12'h054;
  localparam apb_addr_t OffRegionInit = 12'h058;
  localparam apb_addr_t OffMdCmd = 12'h05C;
  localparam apb_addr_t OffRegionInitLo = 12'h110;
  localparam apb_addr_t OffRegionInitHi = 12'h114;
  localparam apb_addr_t OffEvtClear = 12'h5FC;

  // Region mode window, four words of 16 two-bit fields
  localparam apb_addr_t RegionModeBase = 12'h100;
  localparam int unsigned RegionModeWords = 4;
  localparam int unsigned ModesPerWord = NumRegions / RegionModeWords;
  localparam int unsigned ModeFieldW = $bits(region_mode_e);

  // Epoch window, one word per region, and root window, two words per root
  localparam apb_addr_t EpochBase = 12'h200;
  localparam apb_addr_t RootBase = 12'h300;
  localparam int unsigned RootStride = 8;

  // Error record window, four words per record
  localparam apb_addr_t ErrWindowBase = 12'h400;
  localparam int unsigned ErrRecordStride = 16;
  localparam int unsigned ErrWordInfo = 0;
  localparam int unsigned ErrWordAddrLo = 1;
  localparam int unsigned ErrWordAddrHi = 2;
  localparam int unsigned ErrWordCount = 3;

  // Event counter window, one word per event
  localparam apb_addr_t EvtBase = 12'h500;

  // Address bits of the windows. The first page holds the fixed registers
  // up to 0x07C, and the mode window holds the two initializing words after
  // the four mode words.
  localparam int unsigned WordLsb = $clog2(ApbDataW / 8);
  localparam int unsigned PageWindowLsb = 7;
  localparam int unsigned PageWordW = PageWindowLsb - WordLsb;
  localparam int unsigned ModeWindowLsb = 5;
  localparam int unsigned ModeIndexW = ModeWindowLsb - WordLsb;
  localparam int unsigned ModeWordW = $clog2(RegionModeWords);
  localparam int unsigned InitLoIndex = 32'(OffRegionInitLo - RegionModeBase) >> WordLsb;
  localparam int unsigned InitHiIndex = 32'(OffRegionInitHi - RegionModeBase) >> WordLsb;
  localparam int unsigned RecordLsb = $clog2(ErrRecordStride);
  localparam int unsigned ErrWindowLsb = RecordLsb + $clog2(NumErrRecords);
  localparam int unsigned EpochWindowLsb = WordLsb + RegionW;
  localparam int unsigned RootLsb = $clog2(RootStride);
  localparam int unsigned RootWindowLsb = RootLsb + RootIdxW;
  localparam int unsigned EvtWindowLsb = WordLsb + EvtIdxW;

  // Constant and reset values
  localparam apb_data_t IdValue = 32'h4E48_4E01;
  localparam apb_data_t VersionValue = 32'h0001_0000;
  localparam logic [SnpTimeoutW-1:0] SnpTimeoutReset = SnpTimeoutW'('h1000);
  localparam logic [ScrubIntervalW-1:0] ScrubIntervalReset = ScrubIntervalW'('h400);
  localparam logic [FlushTimeoutW-1:0] FlushTimeoutReset = FlushTimeoutW'('h10_0000);

  // Field positions
  localparam int unsigned MdBaseLoW = ApbDataW - LineOffsetW;
  localparam int unsigned MdBaseHiW = AxiAddrW - ApbDataW;
  localparam int unsigned InfoClassLsb = 4;
  localparam int unsigned InfoPortLsb = 8;
  localparam int unsigned InfoKeyidLsb = 16;
  localparam int unsigned AddrLoLineW = ApbDataW - LineOffsetW;
  localparam int unsigned AddrHiLineW = LineAddrW - AddrLoLineW;
  localparam int unsigned LockWordW = ApbDataW;
  localparam int unsigned InitModeLsb = 8;
  localparam int unsigned InitStartBit = 31;
  localparam int unsigned StatusInitBusy = 3;
  localparam int unsigned StatusCleanBusy = 4;

  // Register storage
  logic                                     ready_q;
  logic                                     scrub_en_q;
  logic         [          SnpTimeoutW-1:0] snp_timeout_q;
  logic         [        FlushTimeoutW-1:0] flush_timeout_q;
  logic         [       ScrubIntervalW-1:0] scrub_interval_q;
  logic         [   AxiAddrW-1:LineOffsetW] md_base_q;
  keyid_t                                   tree_keyid_q;
  logic         [        NumErrClasses-1:0] irq_enable_q;
  logic         [            NumKeyIds-1:0] keyid_policy_q;
  region_t                                  init_region_q;
  region_mode_e                             init_mode_q;

  // Access decode
  logic                                     access;
  logic                                     capture;
  logic                                     write;
  apb_data_t                                byte_mask;
  apb_data_t                                read_data;
  logic                                     mapped;
  logic                                     page_window;
  logic         [            PageWordW-1:0] page_word;
  apb_data_t                                page_data;
  logic                                     page_hit;
  logic                                     mode_window;
  logic         [           ModeIndexW-1:0] mode_index;
  apb_data_t                                mode_data;
  logic                                     mode_hit;
  apb_data_t                                epoch_data;
  apb_data_t                                root_data;
  apb_data_t                                err_data;
  logic                                     evt_clear_window;
  logic                                     err_window;
  logic                                     epoch_window;
  logic                                     root_window;
  logic                                     evt_window;
  evt_idx_t                                 evt_index;
  region_t                                  epoch_index;
  root_idx_t                                root_index;
  logic                                     root_high;
  apb_data_t                                status;
  apb_data_t                                init_read;
  logic         [$clog2(NumErrRecords)-1:0] err_index;
  logic         [    RecordLsb-WordLsb-1:0] err_word;
  logic         [        NumErrClasses-1:0] irq_status;
  apb_data_t                                prdata_q;
  logic                                     pslverr_q;
  logic                                     unused_pprot;

  // Clear and unlock pulses
  logic         [        NumErrRecords-1:0] record_clear_d;
  logic         [        NumErrRecords-1:0] record_clear_q;
  logic                                     overflow_clear_d;
  logic                                     overflow_clear_q;
  logic                                     correctable_clear_d;
  logic                                     correctable_clear_q;
  logic         [            NumKeyIds-1:0] keyid_unlock_d;
  logic         [            NumKeyIds-1:0] keyid_unlock_q;
  logic                                     init_cmd_d;
  logic                                     init_cmd_q;
  logic                                     clean_cmd_d;
  logic                                     clean_cmd_q;
  logic                                     evt_clear_d;
  logic                                     evt_clear_q;
  logic                                     evt_clear_all_d;
  logic                                     evt_clear_all_q;
  evt_idx_t                                 evt_clear_idx_q;
  region_t                                  init_region_next;
  region_mode_e                             init_mode_next;
  logic                                     init_accept;

  // Protection attributes are not checked
  assign unused_pprot = ^pprot_i;

  // Hold PREADY low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o = ready_q;
  assign access   = psel_i && penable_i && ready_q;
  assign write    = access && pwrite_i;
  // Read data and the error flag are taken in every cycle of a transfer
  // before its last, so they come from flops in the access phase.
  assign capture  = psel_i && !access;

  for (genvar i = 0; i < ApbDataW / 8; i++) begin : g_byte_mask
    assign byte_mask[8*i+:8] = {8{pstrb_i[i]}};
  end

  // Decode the windows
  assign page_window = (paddr_i[ApbAddrW-1:PageWindowLsb] == '0) && (paddr_i[WordLsb-1:0] == '0);
  assign page_word = paddr_i[PageWindowLsb-1:WordLsb];
  assign mode_window = (paddr_i[ApbAddrW-1:ModeWindowLsb] ==
                        RegionModeBase[ApbAddrW-1:ModeWindowLsb]) &&
                       (paddr_i[WordLsb-1:0] == '0);
  assign mode_index = paddr_i[ModeWindowLsb-1:WordLsb];
  assign err_window = (paddr_i[ApbAddrW-1:ErrWindowLsb] ==
                       ErrWindowBase[ApbAddrW-1:ErrWindowLsb]) &&
                      (paddr_i[WordLsb-1:0] == '0);
  assign err_index = paddr_i[ErrWindowLsb-1:RecordLsb];
  assign err_word = paddr_i[RecordLsb-1:WordLsb];
  assign epoch_window = (paddr_i[ApbAddrW-1:EpochWindowLsb] ==
                         EpochBase[ApbAddrW-1:EpochWindowLsb]) &&
                        (paddr_i[WordLsb-1:0] == '0);
  assign epoch_index = paddr_i[EpochWindowLsb-1:WordLsb];
  assign root_window = (paddr_i[ApbAddrW-1:RootWindowLsb] ==
                        RootBase[ApbAddrW-1:RootWindowLsb]) &&
                       (paddr_i[WordLsb-1:0] == '0);
  assign root_index = paddr_i[RootWindowLsb-1:RootLsb];
  assign root_high = paddr_i[WordLsb];
  assign evt_index = paddr_i[EvtWindowLsb-1:WordLsb];
  assign evt_window = (paddr_i[ApbAddrW-1:EvtWindowLsb] == EvtBase[ApbAddrW-1:EvtWindowLsb]) &&
                      (paddr_i[WordLsb-1:0] == '0) && (32'(evt_index) < NumEvents);
  assign evt_clear_window = paddr_i == OffEvtClear;

  // Status and the initialization command word
  always_comb begin
    status = '0;
    status[0] = init_done_i;
    status[1] = idle_i;
    status[2] = irq_i;
    status[StatusInitBusy] = init_busy_i;
    status[StatusCleanBusy] = clean_busy_i;
    init_read = '0;
    init_read[RegionW-1:0] = init_region_q;
    init_read[InitModeLsb+:ModeFieldW] = init_mode_q;
    init_read[InitStartBit] = init_busy_i;
  end

  // Summarize valid records by class
  always_comb begin
    irq_status = '0;
    for (int n = 0; n < NumErrRecords; n++) begin
      if (records_i[n].valid) begin
        irq_status[records_i[n].cls] = 1'b1;
      end
    end
  end

  // Read the fixed registers of the first page by word index
  always_comb begin
    page_data = '0;
    page_hit  = 1'b1;
    unique case (page_word)
      PageWordW'(OffId >> WordLsb): page_data = IdValue;
      PageWordW'(OffVersion >> WordLsb): page_data = VersionValue;
      PageWordW'(OffStatus >> WordLsb): page_data = status;
      PageWordW'(OffCtrl >> WordLsb): page_data = apb_data_t'(scrub_en_q);
      PageWordW'(OffSnpTimeout >> WordLsb): page_data = apb_data_t'(snp_timeout_q);
      PageWordW'(OffScrubInterval >> WordLsb): page_data = apb_data_t'(scrub_interval_q);
      PageWordW'(OffMdBaseLo >> WordLsb):
      page_data = {md_base_q[ApbDataW-1:LineOffsetW], LineOffsetW'(0)};
      PageWordW'(OffMdBaseHi >> WordLsb): page_data = apb_data_t'(md_base_q[AxiAddrW-1:ApbDataW]);
      PageWordW'(OffTreeKeyid >> WordLsb): page_data = apb_data_t'(tree_keyid_q);
      PageWordW'(OffErrOverflow >> WordLsb): page_data = apb_data_t'(overflow_count_i);
      PageWordW'(OffCeCount >> WordLsb): page_data = apb_data_t'(correctable_count_i);
      PageWordW'(OffIrqEnable >> WordLsb): page_data = apb_data_t'(irq_enable_q);
      PageWordW'(OffIrqStatus >> WordLsb): page_data = apb_data_t'(irq_status);
      PageWordW'(OffFlushTimeout >> WordLsb): page_data = apb_data_t'(flush_timeout_q);
      PageWordW'(OffFenced >> WordLsb): page_data = apb_data_t'(fenced_i);
      PageWordW'(OffKeyidLockLo >> WordLsb): page_data = keyid_locked_i[0+:LockWordW];
      PageWordW'(OffKeyidLockHi >> WordLsb): page_data = keyid_locked_i[LockWordW+:LockWordW];
      PageWordW'(OffRegionLockLo >> WordLsb): page_data = region_locked_i[0+:LockWordW];
      PageWordW'(OffRegionLockHi >> WordLsb): page_data = region_locked_i[LockWordW+:LockWordW];
      PageWordW'(OffKeyidPolicyLo >> WordLsb): page_data = keyid_policy_q[0+:LockWordW];
      PageWordW'(OffKeyidPolicyHi >> WordLsb): page_data = keyid_policy_q[LockWordW+:LockWordW];
      PageWordW'(OffRegionInit >> WordLsb): page_data = init_read;
      PageWordW'(OffMdCmd >> WordLsb): page_data = apb_data_t'(clean_busy_i);
      default: page_hit = 1'b0;
    endcase
  end

  // Read the mode window and the initializing flags beside it
  always_comb begin
    mode_data = '0;
    mode_hit  = 1'b1;
    if (32'(mode_index) < RegionModeWords) begin
      mode_data = region_mode_i[mode_index[ModeWordW-1:0]*ModesPerWord+:ModesPerWord];
    end else if (32'(mode_index) == InitLoIndex) begin
      mode_data = region_init_i[0+:LockWordW];
    end else if (32'(mode_index) == InitHiIndex) begin
      mode_data = region_init_i[LockWordW+:LockWordW];
    end else begin
      mode_hit = 1'b0;
    end
  end

  // Read a record's word
  always_comb begin
    err_data = '0;
    unique case (err_word)
      2'(ErrWordInfo): begin
        err_data[0] = records_i[err_index].valid;
        err_data[InfoClassLsb+:$bits(err_class_e)] = records_i[err_index].cls;
        err_data[InfoPortLsb+:PortIdxW] = records_i[err_index].port;
        err_data[InfoKeyidLsb+:KeyIdW] = records_i[err_index].keyid;
      end
      2'(ErrWordAddrLo): begin
        err_data = {records_i[err_index].addr[AddrLoLineW-1:0], LineOffsetW'(0)};
      end
      2'(ErrWordAddrHi): begin
        err_data = apb_data_t'(records_i[err_index].addr[AddrLoLineW+:AddrHiLineW]);
      end
      2'(ErrWordCount): begin
        err_data = apb_data_t'(records_i[err_index].count);
      end
    endcase
  end

  assign epoch_data = apb_data_t'(epoch_i[epoch_index]);
  assign root_data  = root_high ? apb_data_t'(root_i[root_index][NodeCtrW-1:ApbDataW]) :
      root_i[root_index][ApbDataW-1:0];

  // Read mux. Each window is read on its own index bits, and the windows
  // are merged by AND-OR on their address decode, so that the event
  // counter's data, which comes back from its own mux, passes one gate.
  assign read_data = (page_window ? page_data : '0) | (mode_window ? mode_data : '0) |
      (epoch_window ? epoch_data : '0) | (root_window ? root_data : '0) |
      (err_window ? err_data : '0) | (evt_window ? evt_rd_data_i : '0);
  assign mapped = (page_window && page_hit) || (mode_window && mode_hit) || epoch_window ||
      root_window || err_window || evt_window || evt_clear_window;

  // Take read data and the error flag ahead of the access phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (capture) begin
      prdata_q  <= pwrite_i ? '0 : read_data;
      pslverr_q <= !mapped;
    end else if (access) begin
      pslverr_q <= 1'b0;
    end
  end

  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // Read-write registers, byte strobes honoured
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q       <= 1'b1;
      snp_timeout_q    <= SnpTimeoutReset;
      flush_timeout_q  <= FlushTimeoutReset;
      scrub_interval_q <= ScrubIntervalReset;
      md_base_q        <= MdBaseReset[AxiAddrW-1:LineOffsetW];
      tree_keyid_q     <= '0;
      irq_enable_q     <= '0;
      keyid_policy_q   <= '0;
    end else if (write) begin
      unique case (paddr_i)
        OffCtrl: begin
          if (pstrb_i[0]) scrub_en_q <= pwdata_i[0];
        end
        OffSnpTimeout: begin
          snp_timeout_q <= SnpTimeoutW'(merge(apb_data_t'(snp_timeout_q)));
        end
        OffFlushTimeout: begin
          flush_timeout_q <= FlushTimeoutW'(merge(apb_data_t'(flush_timeout_q)));
        end
        OffScrubInterval: begin
          scrub_interval_q <= ScrubIntervalW'(merge(apb_data_t'(scrub_interval_q)));
        end
        OffMdBaseLo: begin
          md_base_q[ApbDataW-1:LineOffsetW] <= MdBaseLoW
              '(merge({md_base_q[ApbDataW-1:LineOffsetW], LineOffsetW'(0)}) >> LineOffsetW);
        end
        OffMdBaseHi: begin
          md_base_q[AxiAddrW-1:ApbDataW] <=
              MdBaseHiW'(merge(apb_data_t'(md_base_q[AxiAddrW-1:ApbDataW])));
        end
        OffTreeKeyid: begin
          tree_keyid_q <= KeyIdW'(merge(apb_data_t'(tree_keyid_q)));
        end
        OffIrqEnable: begin
          irq_enable_q <= NumErrClasses'(merge(apb_data_t'(irq_enable_q)));
        end
        OffKeyidPolicyLo: begin
          keyid_policy_q[0+:LockWordW] <= merge(keyid_policy_q[0+:LockWordW]);
        end
        OffKeyidPolicyHi: begin
          keyid_policy_q[LockWordW+:LockWordW] <= merge(keyid_policy_q[LockWordW+:LockWordW]);
        end
        default: ;
      endcase
    end
  end

  // Region and mode of the initialization command, kept for reading back
  assign init_region_next = pstrb_i[0] ? pwdata_i[RegionW-1:0] : init_region_q;
  assign init_mode_next = pstrb_i[InitModeLsb/8] ?
      region_mode_e'(pwdata_i[InitModeLsb+:ModeFieldW]) : init_mode_q;

  // Keep them only from a write that starts an initialization, under the
  // same condition as the sequencer, so that an ignored write leaves the
  // last started command readable
  assign init_accept = init_cmd_o && !init_busy_i && (init_mode_next != ModeReserved);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_region_q <= '0;
      init_mode_q   <= ModePlain;
    end else if (init_accept) begin
      init_region_q <= init_region_next;
      init_mode_q   <= init_mode_next;
    end
  end

  // Decode clear and unlock pulses in the setup phase, so that the access
  // phase only gates flops with the handshake
  always_comb begin
    record_clear_d = '0;
    overflow_clear_d = paddr_i == OffErrOverflow;
    correctable_clear_d = paddr_i == OffCeCount;
    keyid_unlock_d = '0;
    init_cmd_d = (paddr_i == OffRegionInit) && pstrb_i[InitStartBit/8] && pwdata_i[InitStartBit];
    clean_cmd_d = (paddr_i == OffMdCmd) && pstrb_i[0] && pwdata_i[0];
    evt_clear_d = evt_window;
    evt_clear_all_d = (paddr_i == OffEvtClear) && pstrb_i[0] && pwdata_i[0];
    if (err_window && (err_word == 2'(ErrWordInfo)) && pstrb_i[0] && pwdata_i[0]) begin
      record_clear_d[err_index] = 1'b1;
    end
    if (paddr_i == OffKeyidLockLo) begin
      keyid_unlock_d[0+:LockWordW] = pwdata_i & byte_mask;
    end
    if (paddr_i == OffKeyidLockHi) begin
      keyid_unlock_d[LockWordW+:LockWordW] = pwdata_i & byte_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_clear_q      <= '0;
      overflow_clear_q    <= 1'b0;
      correctable_clear_q <= 1'b0;
      keyid_unlock_q      <= '0;
      init_cmd_q          <= 1'b0;
      clean_cmd_q         <= 1'b0;
      evt_clear_q         <= 1'b0;
      evt_clear_all_q     <= 1'b0;
      evt_clear_idx_q     <= '0;
    end else if (capture) begin
      record_clear_q      <= record_clear_d;
      overflow_clear_q    <= overflow_clear_d;
      correctable_clear_q <= correctable_clear_d;
      keyid_unlock_q      <= keyid_unlock_d;
      init_cmd_q          <= init_cmd_d;
      clean_cmd_q         <= clean_cmd_d;
      evt_clear_q         <= evt_clear_d;
      evt_clear_all_q     <= evt_clear_all_d;
      evt_clear_idx_q     <= evt_index;
    end
  end

  // Pulse in the access cycle
  assign record_clear_o      = write ? record_clear_q : '0;
  assign overflow_clear_o    = write && overflow_clear_q;
  assign correctable_clear_o = write && correctable_clear_q;
  assign keyid_unlock_o      = write ? keyid_unlock_q : '0;

  // Any write to an event counter clears it
  assign evt_clear_valid_o   = write && evt_clear_q;
  assign evt_clear_idx_o     = evt_clear_idx_q;
  assign evt_clear_all_o     = write && evt_clear_all_q;

  // Start commands, which the sequencer ignores while it is busy. The
  // command carries the fields being written, so the sequencer is busy in
  // the setup phase of the next transfer.
  assign init_cmd_o          = write && init_cmd_q;
  assign init_cmd_region_o   = init_region_next;
  assign init_cmd_mode_o     = init_mode_next;
  assign clean_cmd_o         = write && clean_cmd_q;

  // Counter read index, taken with the read data in the setup phase
  assign evt_rd_idx_o        = evt_index;

  // Configuration outputs
  assign snp_timeout_o       = snp_timeout_q;
  assign flush_timeout_o     = flush_timeout_q;
  assign scrub_interval_o    = scrub_en_q ? scrub_interval_q : '0;
  assign md_base_o           = {md_base_q, LineOffsetW'(0)};
  assign tree_keyid_o        = tree_keyid_q;
  assign keyid_policy_o      = keyid_policy_q;
  assign irq_enable_o        = irq_enable_q;

  // Region initialization releases region locks itself
  assign region_unlock_o     = '0;

  // Merge written bytes over a register's old value
  function automatic apb_data_t merge(apb_data_t old);
    return (old & ~byte_mask) | (pwdata_i & byte_mask);
  endfunction

  `NHN_ASSERT_KNOWN(apb_control_known, {psel_i, penable_i}, clk_i, rst_ni)
  `NHN_ASSERT(access_follows_setup, psel_i && penable_i && ready_q |-> $past(psel_i), clk_i, rst_ni)
  `NHN_ASSERT(request_stable, psel_i && penable_i |-> $stable
                              ({paddr_i, pwrite_i, pwdata_i, pstrb_i}), clk_i, rst_ni)
  `NHN_ASSERT(read_strobes_low, psel_i && !pwrite_i |-> pstrb_i == '0, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_record_clear, record_clear_o, clk_i, rst_ni)
  `NHN_ASSERT_ONEHOT0(one_window, {page_window, mode_window, epoch_window, root_window, err_window,
                                   evt_window, evt_clear_window}, clk_i, rst_ni)
  `NHN_ASSERT(evt_clear_in_range, evt_clear_valid_o |-> 32'(evt_clear_idx_o) < NumEvents, clk_i,
              rst_ni)
  `NHN_ASSERT_INIT(evt_window_fits, EvtBase + apb_addr_t'(4 * NumEvents) <= OffEvtClear)

  `NHN_ASSERT_KNOWN(busy_known, {init_busy_i, clean_busy_i}, clk_i, rst_ni)

endmodule
