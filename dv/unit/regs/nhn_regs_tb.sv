// Register block unit testbench

module nhn_regs_tb;
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_evt_pkg::*;

  import "DPI-C" function longint nhn_header_constant(input string name);
  import "DPI-C" function int unsigned nhn_header_indexed(
    input string name,
    input int index
  );

  localparam longint unsigned WatchdogCycles = 400000;
  localparam int unsigned NumModeWords = 4;
  localparam int unsigned ModesPerWord = 16;
  localparam int unsigned NumEpochs = 64;
  localparam int unsigned NumRootWords = 8;
  localparam int unsigned NumCounters = 29;

  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] data_t;
  typedef logic [ApbDataW/8-1:0] strb_t;

  // Access kinds of the register map
  typedef enum int {
    AccRo,
    AccRw,
    AccW1c,
    AccClear
  } access_e;

  typedef struct {
    string name;
    addr_t offset;
    access_e access;
    data_t reset;
    data_t rw_mask;
  } reg_desc_t;

  logic                                 clk;
  logic                                 rst_n;
  longint unsigned                      cycle;

  // APB
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  addr_t                                paddr;
  data_t                                pwdata;
  strb_t                                pstrb;
  logic            [               2:0] pprot;
  data_t                                prdata;
  logic                                 pready;
  logic                                 pslverr;

  // Unit inputs and outputs
  logic                                 init_done;
  logic                                 idle;
  logic            [   SnpTimeoutW-1:0] snp_timeout;
  logic            [              23:0] flush_timeout;
  core_mask_t                           fenced;
  logic            [ScrubIntervalW-1:0] scrub_interval;
  axi_addr_t                            md_base;
  keyid_t                               tree_keyid;
  region_mode_e    [    NumRegions-1:0] region_mode;
  region_mask_t                         region_init;
  epoch_t          [    NumRegions-1:0] epoch;
  node_ctr_t       [      NumRoots-1:0] root;
  logic                                 init_cmd;
  region_t                              init_cmd_region;
  region_mode_e                         init_cmd_mode;
  logic                                 init_busy;
  logic                                 clean_cmd;
  logic                                 clean_busy;
  logic            [     NumKeyIds-1:0] keyid_policy;
  err_record_t     [ NumErrRecords-1:0] records;
  logic            [     ErrCountW-1:0] overflow_count;
  logic            [     ErrCountW-1:0] correctable_count;
  logic            [ NumErrRecords-1:0] record_clear;
  logic                                 overflow_clear;
  logic                                 correctable_clear;
  logic            [ NumErrClasses-1:0] irq_enable;
  logic                                 irq;
  logic            [     NumKeyIds-1:0] keyid_locked;
  logic            [     NumKeyIds-1:0] keyid_unlock;
  logic            [    NumRegions-1:0] region_locked;
  logic            [    NumRegions-1:0] region_unlock;
  evt_idx_t                             evt_rd_idx;
  evt_ctr_t                             evt_rd_data;
  logic                                 evt_clear_valid;
  evt_idx_t                             evt_clear_idx;
  logic                                 evt_clear_all;

  nhn_regs u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .init_done_i        (init_done),
      .idle_i             (idle),
      .snp_timeout_o      (snp_timeout),
      .flush_timeout_o    (flush_timeout),
      .fenced_i           (fenced),
      .scrub_interval_o   (scrub_interval),
      .md_base_o          (md_base),
      .tree_keyid_o       (tree_keyid),
      .keyid_policy_o     (keyid_policy),
      .init_cmd_o         (init_cmd),
      .init_cmd_region_o  (init_cmd_region),
      .init_cmd_mode_o    (init_cmd_mode),
      .init_busy_i        (init_busy),
      .clean_cmd_o        (clean_cmd),
      .clean_busy_i       (clean_busy),
      .region_mode_i      (region_mode),
      .region_init_i      (region_init),
      .epoch_i            (epoch),
      .root_i             (root),
      .records_i          (records),
      .overflow_count_i   (overflow_count),
      .correctable_count_i(correctable_count),
      .record_clear_o     (record_clear),
      .overflow_clear_o   (overflow_clear),
      .correctable_clear_o(correctable_clear),
      .irq_enable_o       (irq_enable),
      .irq_i              (irq),
      .keyid_locked_i     (keyid_locked),
      .keyid_unlock_o     (keyid_unlock),
      .region_locked_i    (region_locked),
      .region_unlock_o    (region_unlock),
      .evt_rd_idx_o       (evt_rd_idx),
      .evt_rd_data_i      (evt_rd_data),
      .evt_clear_valid_o  (evt_clear_valid),
      .evt_clear_idx_o    (evt_clear_idx),
      .evt_clear_all_o    (evt_clear_all)
  );

  // Event counter values, read through the counter index
  data_t counter_value[NumCounters];

  always_comb begin
    if (32'(evt_rd_idx) < NumCounters) begin
      evt_rd_data = counter_value[evt_rd_idx];
    end else begin
      evt_rd_data = 32'hDEAD_BEEF;
    end
  end

  // Register map as written in the interface specification
  reg_desc_t         regs              [            $];

  // Model state
  data_t             rw_value          [       addr_t];
  // Initialization commands expected, as {region, mode}, and clean commands
  logic        [7:0] init_want         [            $];
  int unsigned       init_seen;
  int unsigned       clean_seen;
  int unsigned       clean_want;

  // Pulses seen and expected, per bit
  int unsigned       clear_seen        [NumErrRecords];
  int unsigned       clear_want        [NumErrRecords];
  int unsigned       unlock_seen       [    NumKeyIds];
  int unsigned       unlock_want       [    NumKeyIds];
  int unsigned       overflow_seen;
  int unsigned       correctable_seen;
  int unsigned       correctable_want;
  int unsigned       overflow_want;
  int unsigned       counter_clear_seen[  NumCounters];
  int unsigned       counter_clear_want[  NumCounters];
  int unsigned       clear_all_seen;
  int unsigned       clear_all_want;

  int unsigned       errors;
  int unsigned       transfers;
  int unsigned       slverrs;
  string             test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung test
  initial begin
    cycle = 0;
    wait (cycle == WatchdogCycles);
    fail($sformatf("watchdog expired after %0d cycles", WatchdogCycles));
  end

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", msg, cycle);
    $error("%s", msg);
    $finish;
  endfunction

  function automatic void add_reg(string name, addr_t offset, access_e access, data_t reset,
                                  data_t rw_mask);
    regs.push_back('{name: name, offset: offset, access : access, reset: reset, rw_mask: rw_mask
                   });
  endfunction

  function automatic void build_map();
    add_reg("ID", 12'h000, AccRo, 32'h4E48_4E01, 0);
    add_reg("VERSION", 12'h004, AccRo, 32'h0001_0000, 0);
    add_reg("STATUS", 12'h008, AccRo, 0, 0);
    add_reg("CTRL", 12'h00C, AccRw, 32'h1, 32'h1);
    add_reg("SNP_TIMEOUT", 12'h010, AccRw, 32'h1000, 32'hFFFF);
    add_reg("SCRUB_INTERVAL", 12'h014, AccRw, 32'h400, 32'hFF_FFFF);
    add_reg("MD_BASE_LO", 12'h018, AccRw, 0, 32'hFFFF_FFC0);
    add_reg("MD_BASE_HI", 12'h01C, AccRw, 32'h10, 32'hFF);
    add_reg("TREE_KEYID", 12'h020, AccRw, 0, 32'h3F);
    add_reg("ERR_OVERFLOW", 12'h028, AccClear, 0, 0);
    add_reg("CE_COUNT", 12'h02C, AccClear, 0, 0);
    add_reg("IRQ_ENABLE", 12'h030, AccRw, 0, 32'hFFFF);
    add_reg("IRQ_STATUS", 12'h034, AccRo, 0, 0);
    add_reg("FLUSH_TIMEOUT", 12'h038, AccRw, 32'h10_0000, 32'hFF_FFFF);
    add_reg("FENCED", 12'h03C, AccRo, 0, 0);
    add_reg("KEYID_LOCK_LO", 12'h040, AccW1c, 0, 0);
    add_reg("KEYID_LOCK_HI", 12'h044, AccW1c, 0, 0);
    add_reg("REGION_LOCK_LO", 12'h048, AccRo, 0, 0);
    add_reg("REGION_LOCK_HI", 12'h04C, AccRo, 0, 0);
    add_reg("KEYID_POLICY_LO", 12'h050, AccRw, 0, 32'hFFFF_FFFF);
    add_reg("KEYID_POLICY_HI", 12'h054, AccRw, 0, 32'hFFFF_FFFF);
    add_reg("REGION_INIT", 12'h058, AccRw, 0, 32'h0000_033F);
    add_reg("MD_CMD", 12'h05C, AccRw, 0, 32'h0);
    for (int w = 0; w < NumModeWords; w++) begin
      add_reg($sformatf("REGION_MODE_%0d", w), addr_t'(12'h100 + 4 * w), AccRo, 0, 0);
    end
    add_reg("REGION_INIT_LO", 12'h110, AccRo, 0, 0);
    add_reg("REGION_INIT_HI", 12'h114, AccRo, 0, 0);
    for (int r = 0; r < NumEpochs; r++) begin
      add_reg($sformatf("EPOCH_%0d", r), addr_t'(12'h200 + 4 * r), AccRo, 0, 0);
    end
    for (int n = 0; n < NumRootWords; n++) begin
      add_reg($sformatf("ROOT_LO_%0d", n), addr_t'(12'h300 + 8 * n), AccRo, 0, 0);
      add_reg($sformatf("ROOT_HI_%0d", n), addr_t'(12'h304 + 8 * n), AccRo, 0, 0);
    end
    for (int n = 0; n < NumErrRecords; n++) begin
      add_reg($sformatf("ERR_INFO_%0d", n), addr_t'(12'h400 + 16 * n), AccW1c, 0, 0);
      add_reg($sformatf("ERR_ADDR_LO_%0d", n), addr_t'(12'h404 + 16 * n), AccRo, 0, 0);
      add_reg($sformatf("ERR_ADDR_HI_%0d", n), addr_t'(12'h408 + 16 * n), AccRo, 0, 0);
      add_reg($sformatf("ERR_COUNT_%0d", n), addr_t'(12'h40C + 16 * n), AccRo, 0, 0);
    end
    for (int e = 0; e < NumCounters; e++) begin
      add_reg($sformatf("EVT_%0d", e), addr_t'(12'h500 + 4 * e), AccClear, 0, 0);
    end
    add_reg("EVT_CLEAR", 12'h5FC, AccRw, 0, 0);
  endfunction

  function automatic int find_reg(addr_t addr);
    foreach (regs[i]) if (regs[i].offset == addr) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    foreach (regs[i]) if (regs[i].access == AccRw) rw_value[regs[i].offset] = regs[i].reset;
  endfunction

  function automatic data_t strobe_mask(strb_t strb);
    data_t mask;
    for (int i = 0; i < ApbDataW / 8; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  // Expected read data of a mapped address from the model and the inputs
  function automatic data_t model_read(addr_t addr);
    int    i;
    data_t value;
    i = find_reg(addr);
    value = 0;
    if (addr >= 12'h100 && addr < 12'h110) begin
      for (int f = 0; f < ModesPerWord; f++) value[2*f+:2] = region_mode[(addr-12'h100)/4*16+f];
      return value;
    end
    if (addr >= 12'h200 && addr < 12'h300) return {16'd0, epoch[(addr-12'h200)/4]};
    if (addr >= 12'h300 && addr < 12'h340) begin
      node_ctr_t counter;
      counter = root[(addr-12'h300)/8];
      return (addr % 8 == 0) ? counter[31:0] : {8'd0, counter[55:32]};
    end
    if (addr >= 12'h500 && addr < 12'h500 + 4 * NumCounters) begin
      return counter_value[(addr-12'h500)/4];
    end
    if (addr >= 12'h400 && addr < 12'h500) begin
      err_record_t rec;
      rec = records[(addr-12'h400)/16];
      case ((addr - 12'h400) % 16)
        0: value = {10'd0, rec.keyid, 5'd0, rec.port, rec.cls, 3'd0, rec.valid};
        4: value = {rec.addr[25:0], 6'd0};
        8: value = {28'd0, rec.addr[29:26]};
        default: value = {16'd0, rec.count};
      endcase
      return value;
    end
    case (addr)
      12'h000: value = 32'h4E48_4E01;
      12'h004: value = 32'h0001_0000;
      12'h008: value = {27'd0, clean_busy, init_busy, irq, idle, init_done};
      12'h058: value = rw_value[addr] | {init_busy, 31'd0};
      12'h05C: value = {31'd0, clean_busy};
      12'h110: value = region_init[31:0];
      12'h114: value = region_init[63:32];
      12'h028: value = {16'd0, overflow_count};
      12'h02C: value = {16'd0, correctable_count};
      12'h034: begin
        for (int n = 0; n < NumErrRecords; n++) if (records[n].valid) value[records[n].cls] = 1'b1;
      end
      12'h040: value = keyid_locked[31:0];
      12'h044: value = keyid_locked[63:32];
      12'h03C: value = {28'd0, fenced};
      12'h048: value = region_locked[31:0];
      12'h04C: value = region_locked[63:32];
      default: value = rw_value[addr];
    endcase
    return value;
  endfunction

  // Apply a write to the model and note the pulses it must cause
  function automatic void model_write(addr_t addr, data_t data, strb_t strb);
    int    i;
    data_t mask;
    i = find_reg(addr);
    if (i < 0) return;
    mask = strobe_mask(strb);
    // Keep REGION_INIT fields only from a write that starts an initialization
    if (addr == 12'h058) begin
      data_t merged;
      merged = ((rw_value[addr] & ~mask) | (data & mask)) & regs[i].rw_mask;
      if (strb[3] && data[31]) begin
        init_want.push_back({merged[9:8], merged[5:0]});
        if (!init_busy && merged[9:8] != 2'd3) rw_value[addr] = merged;
      end
      return;
    end
    if (addr == 12'h05C && strb[0] && data[0]) clean_want++;
    if (addr == 12'h5FC && strb[0] && data[0]) clear_all_want++;
    case (regs[i].access)
      AccRw: begin
        rw_value[addr] = ((rw_value[addr] & ~mask) | (data & mask)) & regs[i].rw_mask;
      end
      AccClear: begin
        if (addr == 12'h028) overflow_want++;
        if (addr == 12'h02C) correctable_want++;
        if (addr >= 12'h500) counter_clear_want[(addr-12'h500)/4]++;
      end
      AccW1c: begin
        if (addr == 12'h040 || addr == 12'h044) begin
          int unsigned first;
          first = (addr == 12'h044) ? 32 : 0;
          for (int b = 0; b < 32; b++) begin
            if (data[b] && mask[b]) unlock_want[first+b]++;
          end
        end else if (strb[0] && data[0]) begin
          clear_want[(addr-12'h400)/16]++;
        end
      end
      default: ;
    endcase
  endfunction

  // Count pulses at every clock
  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NumErrRecords; n++) if (record_clear[n]) clear_seen[n]++;
      for (int k = 0; k < NumKeyIds; k++) if (keyid_unlock[k]) unlock_seen[k]++;
      if (overflow_clear) overflow_seen++;
      if (correctable_clear) correctable_seen++;
      if (evt_clear_valid) begin
        if (32'(evt_clear_idx) < NumCounters) counter_clear_seen[evt_clear_idx]++;
        else fail($sformatf("clear of event counter %0d", evt_clear_idx));
      end
      if (evt_clear_all) clear_all_seen++;
      if (region_unlock != '0) fail("region unlock pulsed");
      if (clean_cmd) clean_seen++;
      if (init_cmd) begin
        init_seen++;
        if (init_want.size() == 0) begin
          fail("initialization command without a START write");
        end else if ({init_cmd_mode, init_cmd_region} !== init_want[0]) begin
          fail($sformatf(
               "initialization of region %0d mode %0d, expected region %0d mode %0d",
               init_cmd_region,
               init_cmd_mode,
               init_want[0][5:0],
               init_want[0][7:6]
               ));
          void'(init_want.pop_front());
        end else begin
          void'(init_want.pop_front());
        end
      end
    end
  end

  task automatic check_pulses(string where);
    @(negedge clk);
    @(negedge clk);
    if (init_want.size() != 0) begin
      fail($sformatf("%s: %0d initialization commands missing", where, init_want.size()));
    end
    if (clean_seen != clean_want) begin
      fail($sformatf("%s: %0d clean commands, expected %0d", where, clean_seen, clean_want));
    end
    if (overflow_seen != overflow_want) begin
      fail($sformatf("%s: %0d overflow clears, expected %0d", where, overflow_seen, overflow_want));
    end
    if (correctable_seen != correctable_want) begin
      fail($sformatf(
           "%s: %0d correctable clears, expected %0d", where, correctable_seen, correctable_want));
    end
    foreach (clear_seen[n]) begin
      if (clear_seen[n] != clear_want[n]) begin
        fail(
            $sformatf(
            "%s: record %0d cleared %0d times, expected %0d", where, n, clear_seen[n], clear_want[n]
            ));
      end
    end
    foreach (counter_clear_seen[e]) begin
      if (counter_clear_seen[e] != counter_clear_want[e]) begin
        fail($sformatf(
             "%s: event counter %0d cleared %0d times, expected %0d",
             where,
             e,
             counter_clear_seen[e],
             counter_clear_want[e]
             ));
      end
    end
    if (clear_all_seen != clear_all_want) begin
      fail($sformatf(
           "%s: %0d clears of all counters, expected %0d", where, clear_all_seen, clear_all_want));
    end
    foreach (unlock_seen[k]) begin
      if (unlock_seen[k] != unlock_want[k]) begin
        fail($sformatf(
             "%s: key ID %0d unlocked %0d times, expected %0d",
             where,
             k,
             unlock_seen[k],
             unlock_want[k]
             ));
      end
    end
  endtask

  function automatic void check_outputs(string where);
    data_t md_lo;
    data_t md_hi;
    md_lo = rw_value[12'h018];
    md_hi = rw_value[12'h01C];
    if (snp_timeout !== rw_value[12'h010][15:0]) fail({where, ": snp_timeout_o"});
    if (flush_timeout !== rw_value[12'h038][23:0]) fail({where, ": flush_timeout_o"});
    if (scrub_interval !== (rw_value[12'h00C][0] ? rw_value[12'h014][23:0] : 24'd0)) begin
      fail({where, ": scrub_interval_o"});
    end
    if (md_base !== {md_hi[7:0], md_lo[31:6], 6'd0}) fail({where, ": md_base_o"});
    if (tree_keyid !== rw_value[12'h020][5:0]) fail({where, ": tree_keyid_o"});
    if (irq_enable !== rw_value[12'h030][15:0]) fail({where, ": irq_enable_o"});
    if (keyid_policy !== {rw_value[12'h054], rw_value[12'h050]}) fail({where, ": keyid_policy_o"});
  endfunction

  // One APB transfer. The setup phase starts at a falling edge and the
  // access phase lasts until PREADY; zero wait states are required out of
  // reset unless the caller allows more.
  task automatic apb(input bit write, input addr_t addr, input data_t wdata, input strb_t strb,
                     input int unsigned allowed_waits, output data_t rdata, output bit err);
    int unsigned waits;
    data_t       expected;
    bit          mapped;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : data_t'($urandom);
    pstrb   = write ? strb : '0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      if (++waits > allowed_waits) fail($sformatf("PREADY low for %0d cycles", waits));
    end
    rdata = prdata;
    err   = pslverr;
    transfers++;

    // Check against the model before it takes the write
    mapped = find_reg(addr) >= 0;
    if (err !== !mapped) begin
      fail($sformatf("PSLVERR %b for address %h, mapped %b", err, addr, mapped));
    end
    if (err) slverrs++;
    if (!write && mapped) begin
      expected = model_read(addr);
      if (rdata !== expected) begin
        fail($sformatf("read %h returned %h, expected %h", addr, rdata, expected));
      end
    end
    if (write) model_write(addr, wdata, strb);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(addr_t addr, data_t data, strb_t strb = '1);
    data_t rdata;
    bit    err;
    apb(1'b1, addr, data, strb, 0, rdata, err);
  endtask

  task automatic read_reg(addr_t addr, output data_t data);
    bit err;
    apb(1'b0, addr, '0, '0, 0, data, err);
  endtask

  function automatic void random_inputs();
    init_done = 1'($urandom);
    idle      = 1'($urandom);
    irq       = 1'($urandom);
    for (int n = 0; n < NumErrRecords; n++) begin
      records[n].valid = 1'($urandom);
      records[n].cls =
          err_class_e'($urandom_range(3) == 0 ? $urandom_range(15) : $urandom_range(10, 1));
      records[n].addr = line_addr_t'($urandom);
      records[n].keyid = keyid_t'($urandom);
      records[n].port = port_idx_t'($urandom_range(NumPorts - 1));
      records[n].count = ErrCountW'($urandom);
    end
    overflow_count    = ErrCountW'($urandom);
    correctable_count = ErrCountW'($urandom);
    keyid_locked      = {$urandom, $urandom};
    region_locked     = {$urandom, $urandom};
    fenced            = core_mask_t'($urandom);
    init_busy         = 1'($urandom);
    clean_busy        = 1'($urandom);
    region_init       = {$urandom, $urandom};
    for (int r = 0; r < NumRegions; r++) begin
      region_mode[r] = region_mode_e'($urandom_range(2));
      epoch[r] = epoch_t'($urandom);
    end
    for (int n = 0; n < NumRoots; n++) root[n] = {$urandom, $urandom};
    foreach (counter_value[e]) counter_value[e] = $urandom;
  endfunction

  function automatic void zero_inputs();
    init_done         = 1'b0;
    idle              = 1'b0;
    irq               = 1'b0;
    records           = '0;
    overflow_count    = '0;
    correctable_count = '0;
    keyid_locked      = '0;
    region_locked     = '0;
    fenced            = '0;
    init_busy         = 1'b0;
    clean_busy        = 1'b0;
    region_init       = '0;
    region_mode       = '0;
    epoch             = '0;
    root              = '0;
    foreach (counter_value[e]) counter_value[e] = '0;
  endfunction

  // Every register reads its reset value with the inputs at their reset state
  task automatic check_reset_values(string where);
    data_t data;
    zero_inputs();
    foreach (regs[i]) begin
      read_reg(regs[i].offset, data);
      if (data !== regs[i].reset) begin
        fail($sformatf("%s: %s reads %h, reset value %h", where, regs[i].name, data, regs[i].reset
             ));
      end
    end
    check_outputs(where);
    $display("[%0d] %s: %0d registers at their reset values", cycle, where, regs.size());
  endtask

  // Reset, with a read waiting across its end
  task automatic test_reset();
    data_t data;
    bit    err;
    check_reset_values("after power-on reset");
    foreach (regs[i]) write_reg(regs[i].offset, $urandom);
    check_outputs("after writes");

    // PREADY stays low through reset while a transfer waits
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    zero_inputs();
    fork
      apb(1'b0, 12'h010, '0, '0, 20, data, err);
      begin
        for (int k = 0; k < 6; k++) begin
          @(posedge clk);
          if (pready !== 1'b0) fail("PREADY high in reset");
        end
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (data !== 32'h1000) fail($sformatf("read across reset returned %h", data));
    check_pulses("reset");
    check_reset_values("after reset in use");
  endtask

  // Read-write registers keep exactly their fields and honour byte strobes
  task automatic test_access();
    data_t data;
    foreach (regs[i]) begin
      for (int k = 0; k < 6; k++) begin
        write_reg(regs[i].offset, (k == 0) ? '1 : (k == 1) ? '0 : $urandom,
                  (k < 3) ? strb_t'('1) : strb_t'($urandom));
        read_reg(regs[i].offset, data);
        check_outputs(regs[i].name);
      end
    end
    check_pulses("access");

    // Walk each byte strobe over every read-write register
    foreach (regs[i]) begin
      if (regs[i].access != AccRw) continue;
      for (int lane = 0; lane < ApbDataW / 8; lane++) begin
        write_reg(regs[i].offset, '1);
        write_reg(regs[i].offset, '0, ~(strb_t'(1) << lane));
        read_reg(regs[i].offset, data);
        check_outputs(regs[i].name);
        write_reg(regs[i].offset, '0);
        write_reg(regs[i].offset, '1, strb_t'(1) << lane);
        read_reg(regs[i].offset, data);
        check_outputs(regs[i].name);
      end
    end

    // Scrub interval is forced to zero while scrubbing is off
    write_reg(12'h014, 32'h00AB_CDEF);
    write_reg(12'h00C, 32'h0);
    check_outputs("scrub off");
    write_reg(12'h00C, 32'h1);
    check_outputs("scrub on");

    // Region modes show the mode in force and ignore writes
    random_inputs();
    for (int w = 0; w < NumModeWords; w++) begin
      write_reg(addr_t'(12'h100 + 4 * w), 32'h9999_9999);
      write_reg(addr_t'(12'h100 + 4 * w), 32'hFFFF_FFFF);
      write_reg(addr_t'(12'h100 + 4 * w), 32'h7B7B_7B7B);
      read_reg(addr_t'(12'h100 + 4 * w), data);
      check_outputs("region modes");
    end
    zero_inputs();
    $display("[%0d] read-write registers, strobes and region modes checked", cycle);
  endtask

  // PSLVERR on every word address that is not listed, without side effects
  task automatic test_unmapped();
    data_t data;
    bit    err;
    int unsigned unmapped;
    foreach (regs[i]) write_reg(regs[i].offset, $urandom);
    unmapped = 0;
    for (int a = 0; a < (1 << ApbAddrW); a += 4) begin
      if (find_reg(addr_t'(a)) < 0) begin
        apb(1'b1, addr_t'(a), $urandom, '1, 0, data, err);
        apb(1'b0, addr_t'(a), '0, '0, 0, data, err);
        unmapped++;
      end
    end

    // Addresses off a word boundary are not listed either
    for (int k = 0; k < 64; k++) begin
      addr_t a;
      a = addr_t'($urandom) | addr_t'($urandom_range(3, 1));
      apb(1'b0, a, '0, '0, 0, data, err);
      apb(1'b1, a, $urandom, '1, 0, data, err);
    end
    check_outputs("unmapped");
    check_pulses("unmapped");
    foreach (regs[i]) read_reg(regs[i].offset, data);
    $display("[%0d] %0d unmapped words and unaligned addresses answer PSLVERR", cycle, unmapped);
  endtask

  // Write-one-to-clear and the pulses of clear-on-write registers
  task automatic test_pulses();
    data_t data;
    random_inputs();
    for (int n = 0; n < NumErrRecords; n++) begin
      write_reg(addr_t'(12'h400 + 16 * n), 32'h1);
      write_reg(addr_t'(12'h400 + 16 * n), 32'hFFFF_FFFE);
      write_reg(addr_t'(12'h400 + 16 * n), 32'h1, 4'b1110);
      write_reg(addr_t'(12'h404 + 16 * n), '1);
      write_reg(addr_t'(12'h40C + 16 * n), '1);
    end
    check_pulses("record clears");
    write_reg(12'h040, 32'hA5A5_0F0F);
    write_reg(12'h044, 32'hFFFF_FFFF, 4'b0101);
    write_reg(12'h044, 32'h0);
    write_reg(12'h048, '1);
    check_pulses("key ID unlocks");
    write_reg(12'h028, 32'h0);
    write_reg(12'h028, 32'h1234, 4'b0000);
    write_reg(12'h02C, 32'hFFFF);
    read_reg(12'h02C, data);
    check_pulses("counter clears");

    // Event counters clear on any write, all of them on EVT_CLEAR bit 0
    random_inputs();
    for (int e = 0; e < NumCounters; e++) begin
      read_reg(addr_t'(12'h500 + 4 * e), data);
      write_reg(addr_t'(12'h500 + 4 * e), $urandom, strb_t'($urandom));
      if (e % 3 == 0) write_reg(addr_t'(12'h500 + 4 * e), 32'h0, 4'b0000);
    end
    write_reg(12'h5FC, 32'h1);
    write_reg(12'h5FC, 32'hFFFF_FFFE);
    write_reg(12'h5FC, 32'h1, 4'b1110);
    write_reg(12'h5FC, 32'h8000_0001, 4'b0001);
    read_reg(12'h5FC, data);
    check_pulses("event counter clears");

    // Initialization and clean commands, with the fields they carry
    for (int k = 0; k < 60; k++) begin
      init_busy  = 1'($urandom);
      clean_busy = 1'($urandom);
      write_reg(12'h058, $urandom, strb_t'($urandom));
      read_reg(12'h058, data);
      write_reg(12'h058, {1'b1, 21'($urandom), 2'($urandom), 2'($urandom), 6'($urandom)});
      write_reg(12'h058, 32'h0000_0215);
      write_reg(12'h05C, $urandom, strb_t'($urandom));
      read_reg(12'h05C, data);
      read_reg(12'h008, data);
    end
    zero_inputs();
    check_pulses("commands");

    // Back to back, every pulse one cycle wide
    for (int k = 0; k < 40; k++) begin
      addr_t a;
      int unsigned pick;
      pick = $urandom_range(6);
      case (pick)
        5: a = addr_t'(12'h500 + 4 * $urandom_range(NumCounters - 1));
        6: a = 12'h5FC;
        0: a = addr_t'(12'h400 + 16 * $urandom_range(15));
        1: a = addr_t'(12'h040 + 4 * $urandom_range(1));
        2: a = 12'h058;
        3: a = 12'h05C;
        default: a = 12'h028;
      endcase
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = a;
      pwdata  = $urandom;
      pstrb   = strb_t'($urandom);
      @(negedge clk);
      penable = 1'b1;
      if (!pready || pslverr) fail("back-to-back write not ready or failed");
      model_write(a, pwdata, pstrb);
      @(negedge clk);
    end
    psel    = 1'b0;
    penable = 1'b0;
    check_pulses("back-to-back writes");
    $display("[%0d] clear and unlock pulses checked", cycle);
  endtask

  // Random transfers against the model with changing inputs
  task automatic test_random(int unsigned count);
    data_t data;
    bit    err;
    for (int k = 0; k < count; k++) begin
      addr_t a;
      if ($urandom_range(9) == 0) random_inputs();
      if ($urandom_range(4) == 0) a = addr_t'($urandom);
      else a = regs[$urandom_range(regs.size()-1)].offset;
      apb(1'($urandom), a, $urandom, strb_t'($urandom), 0, data, err);
      check_outputs("random");
      if ($urandom_range(1)) @(negedge clk);
      if (k % 1000 == 999) $display("[%0d] %0d random transfers", cycle, k + 1);
    end
    check_pulses("random");
  endtask

  // The register header agrees with the register map
  function automatic void expect_header(string name, longint value);
    longint got;
    got = nhn_header_constant(name);
    if (got != value) fail($sformatf("header %s is %0h, expected %0h", name, got, value));
  endfunction

  function automatic void expect_indexed(string name, int index, int unsigned value);
    int unsigned got;
    got = nhn_header_indexed(name, index);
    if (got != value)
      fail($sformatf("header %s(%0d) is %0h, expected %0h", name, index, got, value));
  endfunction

  task automatic test_header();
    foreach (regs[i]) begin
      string name;
      string reset_name;
      string suffix;
      int    last;
      name = regs[i].name;
      last = name.len() - 1;

      // Indexed registers are checked through the header's macros below
      if (name[last] >= "0" && name[last] <= "9") continue;
      expect_header({"NHN_", name, "_OFFSET"}, regs[i].offset);

      // A pair of words shares one reset value, except the metadata base
      reset_name = name;
      suffix = name.substr(last - 2, last);
      if ((suffix == "_LO" || suffix == "_HI") && name.substr(0, 6) != "MD_BASE") begin
        reset_name = name.substr(0, last - 3);
      end
      expect_header({"NHN_", reset_name, "_RESET"}, regs[i].reset);
    end
    for (int w = 0; w < NumModeWords; w++) expect_indexed("REGION_MODE_OFFSET", w, 32'h100 + 4 * w);
    for (int r = 0; r < NumRegions; r++) begin
      int unsigned field;
      field = nhn_header_indexed("REGION_MODE_FIELD", r);
      expect_indexed("REGION_MODE_WORD", r, r / 16);
      expect_indexed("REGION_MODE_FIELD", r, r % 16);
      expect_indexed("REGION_MODE_SHIFT", field, 2 * field);
      expect_indexed("REGION_MODE_MASK", field, 32'h3 << (2 * field));
    end
    for (int n = 0; n < NumErrRecords; n++) begin
      expect_indexed("ERR_INFO_OFFSET", n, 32'h400 + 16 * n);
      expect_indexed("ERR_ADDR_LO_OFFSET", n, 32'h404 + 16 * n);
      expect_indexed("ERR_ADDR_HI_OFFSET", n, 32'h408 + 16 * n);
      expect_indexed("ERR_COUNT_OFFSET", n, 32'h40C + 16 * n);
    end
    for (int k = 0; k < NumKeyIds; k++) begin
      expect_indexed("LOCK_WORD", k, k / 32);
      expect_indexed("LOCK_BIT", k, 32'h1 << (k % 32));
    end
    for (int c = 0; c < NumErrClasses; c++) expect_indexed("IRQ_CLASS_BIT", c, 32'h1 << c);
    expect_header("NHN_REGION_MODE_COUNT", NumModeWords);
    expect_header("NHN_ERR_RECORD_COUNT", NumErrRecords);
    expect_header("NHN_KEYID_LOCK_RESET", 0);
    expect_header("NHN_REGION_LOCK_RESET", 0);
    expect_header("NHN_KEYID_POLICY_RESET", 0);
    expect_header("NHN_REGION_MODE_RESET", 0);
    expect_header("NHN_ERR_INFO_RESET", 0);
    expect_header("NHN_ERR_ADDR_LO_RESET", 0);
    expect_header("NHN_ERR_ADDR_HI_RESET", 0);
    expect_header("NHN_ERR_COUNT_RESET", 0);

    // Field masks match the writable bits and the read fields
    expect_header("NHN_CTRL_SCRUB_EN_MASK", regs[find_reg(12'h00C)].rw_mask);
    expect_header("NHN_SNP_TIMEOUT_MASK", regs[find_reg(12'h010)].rw_mask);
    expect_header("NHN_FLUSH_TIMEOUT_MASK", regs[find_reg(12'h038)].rw_mask);
    expect_header("NHN_FLUSH_TIMEOUT_SHIFT", 0);
    expect_header("NHN_FENCED_MASK", 32'hF);
    for (int c = 0; c < NumCores; c++) expect_indexed("FENCED_BIT", c, 1 << c);
    expect_header("NHN_SCRUB_INTERVAL_MASK", regs[find_reg(12'h014)].rw_mask);
    expect_header("NHN_MD_BASE_LO_MASK", regs[find_reg(12'h018)].rw_mask);
    expect_header("NHN_MD_BASE_HI_MASK", regs[find_reg(12'h01C)].rw_mask);
    expect_header("NHN_TREE_KEYID_MASK", regs[find_reg(12'h020)].rw_mask);
    expect_header("NHN_IRQ_CLASS_MASK", regs[find_reg(12'h030)].rw_mask);
    expect_header("NHN_MD_BASE_LO_SHIFT", 6);
    expect_header("NHN_VERSION_MAJOR_SHIFT", 16);
    expect_header("NHN_VERSION_MAJOR_MASK", 32'hFFFF_0000);
    expect_header("NHN_VERSION_MINOR_SHIFT", 0);
    expect_header("NHN_VERSION_MINOR_MASK", 32'h0000_FFFF);
    expect_header("NHN_STATUS_INIT_DONE_SHIFT", 0);
    expect_header("NHN_STATUS_INIT_DONE_MASK", 32'h1);
    expect_header("NHN_STATUS_IDLE_SHIFT", 1);
    expect_header("NHN_STATUS_IDLE_MASK", 32'h2);
    expect_header("NHN_STATUS_IRQ_SHIFT", 2);
    expect_header("NHN_STATUS_IRQ_MASK", 32'h4);
    expect_header("NHN_ERR_OVERFLOW_MASK", 32'hFFFF);
    expect_header("NHN_CE_COUNT_MASK", 32'hFFFF);
    expect_header("NHN_ERR_INFO_VALID_SHIFT", 0);
    expect_header("NHN_ERR_INFO_VALID_MASK", 32'h1);
    expect_header("NHN_ERR_INFO_CLASS_SHIFT", 4);
    expect_header("NHN_ERR_INFO_CLASS_MASK", 32'hF0);
    expect_header("NHN_ERR_INFO_PORT_SHIFT", 8);
    expect_header("NHN_ERR_INFO_PORT_MASK", 32'h700);
    expect_header("NHN_ERR_INFO_KEYID_SHIFT", 16);
    expect_header("NHN_ERR_INFO_KEYID_MASK", 32'h3F_0000);
    expect_header("NHN_ERR_ADDR_LO_SHIFT", 6);
    expect_header("NHN_ERR_ADDR_LO_MASK", 32'hFFFF_FFC0);
    expect_header("NHN_ERR_ADDR_HI_SHIFT", 0);
    expect_header("NHN_ERR_ADDR_HI_MASK", 32'hF);
    expect_header("NHN_ERR_COUNT_SHIFT", 0);
    expect_header("NHN_ERR_COUNT_MASK", 32'hFFFF);

    // Mode and class values from the specification
    expect_header("NHN_MODE_PLAINTEXT", 0);
    expect_header("NHN_MODE_ENCRYPT", 1);
    expect_header("NHN_MODE_INTEGRITY", 2);
    expect_header("NHN_ERR_CORRECTABLE", 1);
    expect_header("NHN_ERR_SF_UNCORRECTABLE", 2);
    expect_header("NHN_ERR_MD_UNCORRECTABLE", 3);
    expect_header("NHN_ERR_DATA_MAC", 4);
    expect_header("NHN_ERR_TREE_MAC", 5);
    expect_header("NHN_ERR_OWNERSHIP", 6);
    expect_header("NHN_ERR_MEM_READ", 7);
    expect_header("NHN_ERR_MEM_WRITE", 8);
    expect_header("NHN_ERR_SNP_TIMEOUT", 9);
    expect_header("NHN_ERR_PROTOCOL", 10);
    expect_header("NHN_ERR_INIT_REFUSED", 11);

    // Region initialization, metadata command and region state
    expect_header("NHN_STATUS_INIT_BUSY_SHIFT", 3);
    expect_header("NHN_STATUS_INIT_BUSY_MASK", 32'h8);
    expect_header("NHN_STATUS_MD_CMD_BUSY_SHIFT", 4);
    expect_header("NHN_STATUS_MD_CMD_BUSY_MASK", 32'h10);
    expect_header("NHN_REGION_INIT_REGION_SHIFT", 0);
    expect_header("NHN_REGION_INIT_REGION_MASK", 32'h3F);
    expect_header("NHN_REGION_INIT_MODE_SHIFT", 8);
    expect_header("NHN_REGION_INIT_MODE_MASK", 32'h300);
    expect_header("NHN_REGION_INIT_START_SHIFT", 31);
    expect_header("NHN_REGION_INIT_START_MASK", 32'h8000_0000);
    expect_header("NHN_MD_CMD_CLEAN_INV_SHIFT", 0);
    expect_header("NHN_MD_CMD_CLEAN_INV_MASK", 32'h1);
    expect_header("NHN_EPOCH_COUNT", NumEpochs);
    expect_header("NHN_EPOCH_MASK", 32'hFFFF);
    expect_header("NHN_EPOCH_RESET", 0);
    expect_header("NHN_ROOT_COUNT", NumRootWords);
    expect_header("NHN_ROOT_LO_MASK", 32'hFFFF_FFFF);
    expect_header("NHN_ROOT_HI_MASK", 32'h00FF_FFFF);
    expect_header("NHN_ROOT_RESET", 0);
    for (int r = 0; r < NumEpochs; r++) expect_indexed("EPOCH_OFFSET", r, 32'h200 + 4 * r);
    for (int n = 0; n < NumRootWords; n++) begin
      expect_indexed("ROOT_LO_OFFSET", n, 32'h300 + 8 * n);
      expect_indexed("ROOT_HI_OFFSET", n, 32'h304 + 8 * n);
    end

    // Event counters and the event numbers of the specification
    expect_header("NHN_EVT_COUNT", NumCounters);
    expect_header("NHN_EVT_RESET", 0);
    expect_header("NHN_EVT_CLEAR_ALL_SHIFT", 0);
    expect_header("NHN_EVT_CLEAR_ALL_MASK", 32'h1);
    for (int e = 0; e < NumCounters; e++) expect_indexed("EVT_OFFSET", e, 32'h500 + 4 * e);
    for (int p = 0; p < NumPorts; p++) begin
      expect_indexed("EVT_REQ_ACCEPTED", p, p);
      expect_indexed("EVT_RETRY", p, 6 + p);
    end
    expect_header("NHN_EVT_CREDIT_GRANT", 12);
    expect_header("NHN_EVT_SNOOP", 13);
    expect_header("NHN_EVT_FORWARD", 14);
    expect_header("NHN_EVT_MEM_READ", 15);
    expect_header("NHN_EVT_MEM_WRITE", 16);
    expect_header("NHN_EVT_MD_READ", 17);
    expect_header("NHN_EVT_MD_WRITE", 18);
    expect_header("NHN_EVT_MD_HIT", 19);
    expect_header("NHN_EVT_MD_MISS", 20);
    expect_header("NHN_EVT_MD_WRITEBACK", 21);
    expect_header("NHN_EVT_WALK", 22);
    expect_header("NHN_EVT_CTR_INCR", 23);
    expect_header("NHN_EVT_REENCRYPT", 24);
    expect_header("NHN_EVT_DATA_MAC_FAIL", 25);
    expect_header("NHN_EVT_TREE_MAC_FAIL", 26);
    expect_header("NHN_EVT_POISON", 27);
    expect_header("NHN_EVT_RECOVERY", 28);
    $display("[%0d] register header matches the register map", cycle);
  endtask

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    rst_n   = 1'b0;
    errors  = 0;
    transfers = 0;
    slverrs = 0;
    overflow_seen = 0;
    overflow_want = 0;
    correctable_seen = 0;
    correctable_want = 0;
    foreach (clear_seen[n]) begin
      clear_seen[n] = 0;
      clear_want[n] = 0;
    end
    foreach (unlock_seen[k]) begin
      unlock_seen[k] = 0;
      unlock_want[k] = 0;
    end
    foreach (counter_clear_seen[e]) begin
      counter_clear_seen[e] = 0;
      counter_clear_want[e] = 0;
    end
    clear_all_seen = 0;
    clear_all_want = 0;
    zero_inputs();
    build_map();
    model_reset();

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("[%0d] register test %s", cycle, test_name);

    // PREADY low in reset
    repeat (4) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    rst_n = 1'b1;

    // The first cycle after reset may still show PREADY low
    @(negedge clk);

    case (test_name)
      "reset": test_reset();
      "access": test_access();
      "unmapped": test_unmapped();
      "pulses": test_pulses();
      "header": test_header();
      "random": begin
        test_access();
        test_random(6000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    check_pulses("end");
    $display("[%0d] %0d transfers, %0d answered PSLVERR", cycle, transfers, slverrs);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
