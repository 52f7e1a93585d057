// Error unit testbench

module nhn_err_unit_tb;
  import nhn_pkg::*;

  localparam int unsigned SourceDepth = 4;
  localparam int unsigned CountMax = (1 << ErrCountW) - 1;
  localparam int unsigned WatchdogCycles = 600000;

  logic                            clk;
  logic                            rst_n;
  logic        [NumErrSources-1:0] err_valid;
  err_report_t [NumErrSources-1:0] err;
  err_record_t [NumErrRecords-1:0] records;
  logic        [    ErrCountW-1:0] overflow_count;
  logic        [    ErrCountW-1:0] correctable_count;
  logic        [NumErrRecords-1:0] record_clear;
  logic                            overflow_clear;
  logic                            correctable_clear;
  logic        [         SfWayW:0] correctable_extra;
  logic        [NumErrClasses-1:0] irq_enable;
  logic                            irq;
  logic        [    NumKeyIds-1:0] keyid_policy;
  logic        [    NumKeyIds-1:0] keyid_unlock;
  logic        [    NumKeyIds-1:0] keyid_locked;
  logic        [   NumRegions-1:0] region_lock;
  logic        [   NumRegions-1:0] region_unlock;
  logic        [   NumRegions-1:0] region_locked;

  nhn_err_unit u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .err_valid_i        (err_valid),
      .err_i              (err),
      .records_o          (records),
      .overflow_count_o   (overflow_count),
      .correctable_count_o(correctable_count),
      .record_clear_i     (record_clear),
      .overflow_clear_i   (overflow_clear),
      .correctable_clear_i(correctable_clear),
      .correctable_extra_i(correctable_extra),
      .irq_enable_i       (irq_enable),
      .irq_o              (irq),
      .keyid_policy_i     (keyid_policy),
      .keyid_unlock_i     (keyid_unlock),
      .keyid_locked_o     (keyid_locked),
      .region_lock_i      (region_lock),
      .region_unlock_i    (region_unlock),
      .region_locked_o    (region_locked)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model
  err_report_t                     model_queue            [NumErrSources] [$];
  int                              model_pointer;
  bit                              model_stage_valid;
  err_report_t                     model_stage;
  err_record_t                     model_records          [NumErrRecords];
  int                              model_overflow;
  int                              model_lost_prev;
  int                              model_correctable;
  bit                              model_irq;
  logic        [    NumKeyIds-1:0] model_keyid_locked;
  logic        [   NumRegions-1:0] model_region_locked;

  // Stimulus for the next cycle
  logic        [NumErrSources-1:0] next_valid;
  err_report_t [NumErrSources-1:0] next_report;
  logic        [NumErrRecords-1:0] next_clear;
  logic                            next_overflow_clear;
  logic                            next_correctable_clear;
  logic        [         SfWayW:0] next_correctable_extra;
  logic        [    NumKeyIds-1:0] next_keyid_unlock;
  logic        [   NumRegions-1:0] next_region_unlock;
  logic        [   NumRegions-1:0] next_region_lock;
  logic        [NumErrClasses-1:0] cfg_irq_enable;
  logic        [    NumKeyIds-1:0] cfg_keyid_policy;

  longint                          cycle;
  int                              errors;
  string                           test_name;
  longint                          n_reports;
  longint                          n_drops;
  longint                          n_correctable;
  longint                          n_lost;
  longint                          n_merges;
  longint                          n_clear_races;
  line_addr_t                      address_pool           [            8];

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
    if (errors > 20) $finish;
  endtask

  function automatic int sat_add(int value, int amount);
    return (value + amount > CountMax) ? CountMax : value + amount;
  endfunction

  function automatic string show(err_record_t record);
    return $sformatf(
        "valid %b class %0d addr %h keyid %0d port %0d count %0d",
        record.valid,
        record.cls,
        record.addr,
        record.keyid,
        record.port,
        record.count
    );
  endfunction

  // Compare every output with the model at the start of a cycle
  task automatic check_outputs();
    for (int n = 0; n < NumErrRecords; n++) begin
      if (records[n] !== model_records[n]) begin
        fail($sformatf("record %0d: %s, expected %s", n, show(records[n]), show(model_records[n])));
      end
    end
    if (overflow_count !== ErrCountW'(model_overflow)) begin
      fail($sformatf("overflow %0d, expected %0d", overflow_count, model_overflow));
    end
    if (correctable_count !== ErrCountW'(model_correctable)) begin
      fail($sformatf("correctable %0d, expected %0d", correctable_count, model_correctable));
    end
    if (irq !== model_irq) fail($sformatf("irq %b, expected %b", irq, model_irq));
    if (keyid_locked !== model_keyid_locked) begin
      fail($sformatf("keyid_locked %h, expected %h", keyid_locked, model_keyid_locked));
    end
    if (region_locked !== model_region_locked) begin
      fail($sformatf("region_locked %h, expected %h", region_locked, model_region_locked));
    end
  endtask

  // Advance the model by the cycle whose inputs are now driven
  task automatic update_model(int occupancy[NumErrSources]);
    bit          pick_valid;
    err_report_t pick;
    bit          live       [NumErrRecords];
    bit          took       [NumErrRecords];
    int          matched;
    int          free_slot;
    int          lost;
    int          ce_now;
    bit          irq_next;

    // Interrupt from the records at the start of the cycle
    irq_next = 1'b0;
    for (int n = 0; n < NumErrRecords; n++) begin
      if (model_records[n].valid && irq_enable[model_records[n].cls]) irq_next = 1'b1;
    end

    // Drain one queued report in round robin
    pick_valid = 1'b0;
    for (int k = 0; k < NumErrSources; k++) begin
      int s;
      s = (model_pointer + k) % NumErrSources;
      if (!pick_valid && model_queue[s].size() > 0) begin
        pick_valid = 1'b1;
        pick = model_queue[s].pop_front();
        model_pointer = (s + 1) % NumErrSources;
      end
    end

    // Record the report drained in the previous cycle. A clear pulse of this
    // cycle acts on the records of the next one.
    lost = 0;
    for (int n = 0; n < NumErrRecords; n++) begin
      live[n] = model_records[n].valid;
      took[n] = 1'b0;
    end
    if (model_stage_valid) begin
      matched   = -1;
      free_slot = -1;
      for (int n = 0; n < NumErrRecords; n++) begin
        if (live[n] && model_records[n].cls == model_stage.cls &&
            model_records[n].addr == model_stage.addr) begin
          matched = n;
        end
        if (!live[n] && free_slot < 0) free_slot = n;
      end
      if (matched >= 0) begin
        model_records[matched].count = ErrCountW'(sat_add(model_records[matched].count, 1));
        took[matched] = 1'b1;
        n_merges++;
      end else if (free_slot >= 0) begin
        model_records[free_slot].valid = 1'b1;
        model_records[free_slot].cls = model_stage.cls;
        model_records[free_slot].addr = model_stage.addr;
        model_records[free_slot].keyid = model_stage.keyid;
        model_records[free_slot].port = model_stage.port;
        model_records[free_slot].count = ErrCountW'(1);
        took[free_slot] = 1'b1;
      end else begin
        lost++;
        n_lost++;
      end
    end
    // Correctable errors count as they arrive and make no record
    ce_now = int'(correctable_extra);
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_valid[s] && err[s].cls == ErrCorrectable) ce_now++;
    end
    model_correctable = sat_add(correctable_clear ? 0 : model_correctable, ce_now);
    // Clear a record, keeping the report it took in this cycle as a fresh one
    for (int n = 0; n < NumErrRecords; n++) begin
      if (record_clear[n] && took[n]) begin
        model_records[n].keyid = model_stage.keyid;
        model_records[n].port  = model_stage.port;
        model_records[n].count = ErrCountW'(1);
        n_clear_races++;
      end else if (record_clear[n]) begin
        model_records[n] = '0;
      end
    end

    // Queue the new reports. A queue that held four at the start of the
    // cycle refuses the push even when it is drained in the same cycle.
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_valid[s] && err[s].cls == ErrCorrectable) begin
        n_correctable++;
      end else if (err_valid[s]) begin
        n_reports++;
        if (occupancy[s] >= SourceDepth) begin
          lost++;
          n_drops++;
        end else begin
          model_queue[s].push_back(err[s]);
        end
      end
    end
    model_overflow = sat_add(overflow_clear ? 0 : model_overflow, model_lost_prev);
    model_lost_prev = lost;

    // Locks from the reports as they arrive
    model_keyid_locked = model_keyid_locked & ~keyid_unlock;
    model_region_locked = (model_region_locked & ~region_unlock) | region_lock;
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_valid[s] && err[s].cls == ErrDataMac && keyid_policy[err[s].keyid]) begin
        model_keyid_locked[err[s].keyid] = 1'b1;
      end
      if (err_valid[s] && err[s].cls == ErrTreeMac) begin
        model_region_locked[line_region(err[s].addr)] = 1'b1;
      end
    end

    model_stage_valid = pick_valid;
    model_stage = pick;
    model_irq = irq_next;
  endtask

  task automatic step();
    int occupancy[NumErrSources];
    @(posedge clk);
    #1;
    cycle++;
    err_valid              = next_valid;
    err                    = next_report;
    record_clear           = next_clear;
    overflow_clear         = next_overflow_clear;
    correctable_clear      = next_correctable_clear;
    correctable_extra      = next_correctable_extra;
    keyid_unlock           = next_keyid_unlock;
    irq_enable             = cfg_irq_enable;
    keyid_policy           = cfg_keyid_policy;
    region_unlock          = next_region_unlock;
    region_lock            = next_region_lock;
    next_valid             = '0;
    next_clear             = '0;
    next_overflow_clear    = 1'b0;
    next_correctable_clear = 1'b0;
    next_correctable_extra = '0;
    next_keyid_unlock      = '0;
    next_region_unlock     = '0;
    next_region_lock       = '0;
    #1;
    check_outputs();

    for (int s = 0; s < NumErrSources; s++) occupancy[s] = model_queue[s].size();
    update_model(occupancy);
  endtask

  task automatic idle(int count);
    repeat (count) step();
  endtask

  function automatic err_report_t make_report(err_class_e cls, line_addr_t addr, int keyid,
                                              int port);
    err_report_t report;
    report.cls   = cls;
    report.addr  = addr;
    report.keyid = keyid_t'(keyid);
    report.port  = port_idx_t'(port);
    return report;
  endfunction

  // Queue one report for the next cycle
  task automatic report(int source, err_class_e cls, line_addr_t addr, int keyid = 0, int port = 0);
    next_valid[source]  = 1'b1;
    next_report[source] = make_report(cls, addr, keyid, port);
  endtask

  task automatic expect_true(bit condition, string msg);
    if (!condition) fail(msg);
  endtask

  function automatic bit records_full();
    for (int n = 0; n < NumErrRecords; n++) if (!records[n].valid) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int find_record(err_class_e cls, line_addr_t addr);
    for (int n = 0; n < NumErrRecords; n++) begin
      if (records[n].valid && records[n].cls == cls && records[n].addr == addr) return n;
    end
    return -1;
  endfunction

  task automatic reset_all();
    rst_n                  = 1'b0;
    err_valid              = '0;
    err                    = '0;
    record_clear           = '0;
    overflow_clear         = 1'b0;
    correctable_clear      = 1'b0;
    correctable_extra      = '0;
    irq_enable             = '0;
    keyid_policy           = '0;
    keyid_unlock           = '0;
    region_unlock          = '0;
    region_lock            = '0;
    next_valid             = '0;
    next_report            = '0;
    next_clear             = '0;
    next_overflow_clear    = 1'b0;
    next_correctable_clear = 1'b0;
    next_correctable_extra = '0;
    next_keyid_unlock      = '0;
    next_region_unlock     = '0;
    next_region_lock       = '0;
    cfg_irq_enable         = '0;
    cfg_keyid_policy       = '0;
    for (int s = 0; s < NumErrSources; s++) model_queue[s].delete();
    for (int n = 0; n < NumErrRecords; n++) model_records[n] = '0;
    model_pointer       = 0;
    model_stage_valid   = 1'b0;
    model_stage         = '0;
    model_overflow      = 0;
    model_lost_prev     = 0;
    model_correctable   = 0;
    model_irq           = 1'b0;
    model_keyid_locked  = '0;
    model_region_locked = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Two reports of one line and class give one record with a count of 2
  task automatic test_merge();
    int n;
    $display("merge: one record per class and line");
    report(0, ErrDataMac, 30'h123_4567, 5, 1);
    report(1, ErrDataMac, 30'h123_4567, 9, 3);
    step();
    idle(5);
    n = find_record(ErrDataMac, 30'h123_4567);
    expect_true(n == 0 && records[0].count == 2 && records[1].valid == 1'b0,
                "two reports of one line merge into record 0 with count 2");
    expect_true(records[0].keyid == 5 && records[0].port == 1, "record keeps the first report");
    report(2, ErrMemRead, 30'h123_4567);
    step();
    report(2, ErrDataMac, 30'h123_4568);
    step();
    idle(5);
    expect_true(
        records[1].valid && records[1].cls == ErrMemRead && records[2].valid &&
                records[2].addr == 30'h123_4568,
        "other class or line opens a new record");
    for (int k = 0; k < 5; k++) begin
      report(k % 3, ErrMemRead, 30'h123_4567);
      step();
    end
    idle(5);
    expect_true(records[1].count == 6 && !records[3].valid, "repeated merges count up");
    next_clear[1] = 1'b1;
    step();
    step();
    expect_true(records[1] == '0, "cleared record reads zero in the cycle after the clear");
    idle(2);
    expect_true(!records[1].valid && records[1] == '0, "cleared record reads zero");
    report(0, ErrMemRead, 30'h123_4567);
    step();
    idle(4);
    expect_true(records[1].valid && records[1].count == 1, "cleared slot reused from count 1");
  endtask

  // A report that meets a clear of its record stays as a fresh record, both
  // in the cycle of the clear pulse and in the next one
  task automatic test_clear_race();
    $display("clear: clear and merge in one cycle");
    reset_all();
    report(0, ErrSnpTimeout, 30'h77);
    step();
    idle(4);
    report(1, ErrSnpTimeout, 30'h77, 3, 2);
    step();
    step();
    next_clear[0] = 1'b1;
    step();
    step();
    expect_true(
        records[0].valid && records[0].count == 1 && records[0].keyid == 3 && records[0].port == 2,
        "report in the cycle of the clear reads as a fresh record");
    idle(3);
    expect_true(records[0].valid && records[0].count == 1, "report after the clear counts 1");
    report(2, ErrSnpTimeout, 30'h77, 4, 1);
    step();
    next_clear[0] = 1'b1;
    step();
    idle(3);
    expect_true(
        records[0].valid && records[0].count == 1 && records[0].keyid == 4 && !records[1].valid,
        "report in the cycle after the clear opens a fresh record");
  endtask

  // Sixteen records, then overflow; a full queue also overflows
  task automatic test_overflow();
    $display("overflow: records full, queue full, clear");
    reset_all();
    for (int k = 0; k < NumErrRecords; k++) begin
      report(0, ErrProtocol, line_addr_t'(k + 100), k, 4);
      step();
    end
    idle(4);
    expect_true(records[15].valid && overflow_count == 0, "sixteen records in use");
    report(1, ErrProtocol, 30'h999);
    step();
    report(1, ErrProtocol, 30'd104);
    step();
    idle(4);
    expect_true(overflow_count == 1, "seventeenth distinct error overflows");
    expect_true(records[4].count == 2, "merge still works with every record in use");
    next_overflow_clear = 1'b1;
    step();
    idle(1);
    expect_true(overflow_count == 0, "overflow clear");

    // Every source in every cycle fills the one-per-cycle drain
    begin
      int merged_before;
      int merged;
      merged_before = 0;
      for (int s = 0; s < NumErrSources; s++) merged_before += int'(records[s].count);
      for (int c = 0; c < 20; c++) begin
        for (int s = 0; s < NumErrSources; s++) report(s, ErrProtocol, line_addr_t'(100 + s));
        step();
      end
      // Drain every queue, four reports deep
      idle(4 * NumErrSources + 4);
      $display("  %0d reports dropped at full queues", n_drops);
      expect_true(n_drops >= 30 && overflow_count == n_drops, "full queues count overflow");
      merged = 0;
      for (int s = 0; s < NumErrSources; s++) merged += int'(records[s].count);
      expect_true(merged == merged_before + 20 * NumErrSources - int'(n_drops),
                  "every accepted report merged");
    end
    report(0, ErrProtocol, 30'h5555);
    step();
    step();
    step();
    next_overflow_clear = 1'b1;
    step();
    idle(4);
    expect_true(overflow_count == 1, "an overflow in the cycle of the clear still counts");

    // Count corrected ways left out of reports, then clear the count
    begin
      int ce_start;
      ce_start = int'(correctable_count);
      next_correctable_extra = 5;
      step();
      report(0, ErrCorrectable, 30'h77);
      next_correctable_extra = 2;
      step();
      idle(4);
      expect_true(int'(correctable_count) == ce_start + 8,
                  "corrected ways counted with and without reports");
      next_correctable_clear = 1'b1;
      step();
      idle(1);
      expect_true(correctable_count == 0, "correctable clear");
    end
  endtask

  // Correctable errors only count: no record, no merge and no overflow, even
  // with every record in use and every queue full, while the other errors of
  // the same cycles are recorded or counted as overflow
  task automatic test_correctable();
    int ce_start;
    int ce_sent;
    int other_sent;
    int n;

    $display("correctable: counted without a record");
    reset_all();
    report(0, ErrCorrectable, 30'h55);
    report(1, ErrCorrectable, 30'h55);
    report(2, ErrDataMac, 30'h55, 7, 3);
    report(3, ErrCorrectable, 30'h66);
    step();
    idle(6);
    n = find_record(ErrDataMac, 30'h55);
    expect_true(n == 0 && records[0].count == 1 && !records[1].valid,
                "the data MAC error of the cycle takes the only record");
    expect_true(correctable_count == 3 && overflow_count == 0, "three correctable errors counted");

    $display("correctable: records full and queues full");
    for (int k = 1; k < NumErrRecords; k++) begin
      report(k % NumErrSources, ErrProtocol, line_addr_t'(k + 200));
      step();
    end
    idle(6);
    expect_true(records[15].valid && overflow_count == 0, "sixteen records in use");
    ce_start = int'(correctable_count);
    ce_sent = 0;
    other_sent = 0;
    for (int c = 0; c < 12; c++) begin
      for (int s = 0; s < NumErrSources; s++) begin
        if ((s + c) % 2 == 0) begin
          report(s, ErrCorrectable, line_addr_t'(c));
          ce_sent++;
        end else begin
          report(s, ErrSnpTimeout, line_addr_t'(300 + c * NumErrSources + s));
          other_sent++;
        end
      end
      next_correctable_extra = 3;
      step();
    end
    idle(4 * NumErrSources + 6);
    expect_true(int'(correctable_count) == ce_start + ce_sent + 12 * 3,
                "every correctable error counted");
    expect_true(int'(overflow_count) == other_sent, "every other error of those cycles overflowed");
    for (int k = 0; k < NumErrRecords; k++) begin
      expect_true(records[k].cls != ErrCorrectable, "no correctable record");
    end
  endtask

  // The interrupt follows each enabled class
  task automatic test_irq();
    $display("irq: one class at a time");
    reset_all();
    // A correctable error makes no record, so its class never interrupts
    cfg_irq_enable = '0;
    cfg_irq_enable[ErrCorrectable] = 1'b1;
    report(0, ErrCorrectable, 30'h1);
    step();
    idle(5);
    expect_true(!irq && correctable_count == 1, "no interrupt for a correctable error");
    for (int c = 2; c <= int'(ErrProtocol); c++) begin
      cfg_irq_enable = '0;
      cfg_irq_enable[c] = 1'b1;
      report(c % 3, err_class_e'(c), line_addr_t'(c));
      step();
      idle(5);
      expect_true(irq, $sformatf("interrupt for class %0d", c));
      cfg_irq_enable = ~cfg_irq_enable;
      idle(3);
      expect_true(!irq, $sformatf("no interrupt with class %0d disabled", c));
      cfg_irq_enable = '0;
      cfg_irq_enable[c] = 1'b1;
      idle(3);
      expect_true(irq, $sformatf("interrupt for class %0d enabled again", c));
      next_clear = '1;
      step();
      idle(3);
      expect_true(!irq, $sformatf("interrupt falls after clear (%0d)", c));
    end
    cfg_irq_enable = '0;
  endtask

  // Key ID and region lockdown, and unlock
  task automatic test_lockdown();
    $display("lockdown: key IDs and regions");
    reset_all();
    cfg_keyid_policy = '0;
    cfg_keyid_policy[7] = 1'b1;
    report(0, ErrDataMac, 30'h10, 7);
    report(1, ErrDataMac, 30'h11, 8);
    report(2, ErrOwnership, 30'h12, 9);
    step();
    idle(2);
    expect_true(keyid_locked == (64'd1 << 7), "only the key ID with policy set is locked");
    report(0, ErrTreeMac, {6'd3, 24'h5});
    report(1, ErrMdUncorrectable, {6'd40, 24'h5});
    report(2, ErrMemRead, {6'd41, 24'h5});
    step();
    idle(2);
    expect_true(region_locked == (64'd1 << 3),
                "tree MAC errors lock, metadata uncorrectable records do not by themselves");
    next_keyid_unlock[7]  = 1'b1;
    next_region_unlock[3] = 1'b1;
    step();
    idle(2);
    expect_true(keyid_locked == '0 && region_locked == '0, "unlock");
    report(0, ErrDataMac, 30'h13, 7);
    next_keyid_unlock[7] = 1'b1;
    step();
    idle(2);
    expect_true(keyid_locked == (64'd1 << 7), "a lock in the cycle of the unlock stays");

    // Lock even when the report is lost to a full queue
    for (int c = 0; c < 8; c++) begin
      for (int s = 0; s < NumErrSources; s++) report(s, ErrProtocol, 30'h1);
      step();
    end
    report(2, ErrTreeMac, {6'd60, 24'h1});
    step();
    idle(2);
    expect_true(region_locked[60], "lock from a report lost to a full queue");
    idle(20);

    // Regions locked by the lock input, and a lock meeting an unlock
    next_region_lock = 64'hFF00;
    step();
    idle(1);
    expect_true(region_locked[15:8] == 8'hFF, "eight regions locked by the input");
    next_region_lock   = 64'h100;
    next_region_unlock = 64'h300;
    step();
    idle(1);
    expect_true(region_locked[8] && !region_locked[9], "a lock in the cycle of the unlock stays");
  endtask

  // Reports of one cycle from every source: each is recorded, merged or
  // counted as overflow, none lost to another source's report
  task automatic test_concurrent();
    int     total;
    int     recorded;
    longint drops_before;
    $display("concurrent: every source reports in the same cycles");
    reset_all();
    total = 0;
    for (int c = 0; c < 3; c++) begin
      for (int s = 0; s < NumErrSources; s++) begin
        report(s, ErrMemRead, line_addr_t'(1000 + 10 * c + s), s, s);
        total++;
      end
      step();
    end
    idle(30);
    recorded = 0;
    for (int n = 0; n < NumErrRecords; n++)
      recorded += records[n].valid ? int'(records[n].count) : 0;
    expect_true(
        recorded == NumErrRecords && int'(overflow_count) == total - NumErrRecords, $sformatf(
        "%0d recorded and %0d overflowed of %0d distinct reports", recorded, overflow_count, total
        ));
    for (int s = 0; s < NumErrSources; s++) begin
      expect_true(find_record(ErrMemRead, line_addr_t'(1000 + s)) >= 0, $sformatf(
                  "first report of source %0d recorded", s));
    end

    // Merges across sources in one cycle, then a burst past the queues
    reset_all();
    drops_before = n_drops;
    total = 0;
    for (int c = 0; c < 12; c++) begin
      for (int s = 0; s < NumErrSources; s++) begin
        report(s, ErrDataMac, line_addr_t'(2000 + (c + s) % 5));
        total++;
      end
      step();
    end
    idle(100);
    recorded = 0;
    for (int n = 0; n < NumErrRecords; n++)
      recorded += records[n].valid ? int'(records[n].count) : 0;
    expect_true(recorded + int'(overflow_count) == total, $sformatf(
                "%0d merged and %0d overflowed of %0d reports", recorded, overflow_count, total));
    expect_true(overflow_count == n_drops - drops_before,
                "only reports that found their queue full overflow");
    $display("  %0d reports: %0d in records, %0d overflow", total, recorded, overflow_count);
  endtask

  // Both pipeline ports report in one cycle: the set's error and the operation's own
  task automatic test_pipe_pair();
    int ue_record;
    int own_record;
    $display("pipe pair: uncorrectable entry and ownership error in one cycle");
    reset_all();
    report(ErrSrcPipeSet, ErrSfUncorrectable, line_addr_t'(12'h0a5), 3, 1);
    report(ErrSrcPipe, ErrOwnership, line_addr_t'(32'h1234_50a5), 3, 1);
    step();
    idle(10);
    ue_record  = find_record(ErrSfUncorrectable, line_addr_t'(12'h0a5));
    own_record = find_record(ErrOwnership, line_addr_t'(32'h1234_50a5));
    expect_true(ue_record >= 0, "uncorrectable entry recorded");
    expect_true(own_record >= 0, "ownership error of the same cycle recorded");
    if (ue_record >= 0 && own_record >= 0) begin
      expect_true(records[own_record].keyid == keyid_t'(3) && records[own_record].port == 1,
                  "ownership record keeps key ID and port");
      expect_true(records[ue_record].count == 1 && records[own_record].count == 1,
                  "one count each");
    end

    // A corrected way and a protocol error in one cycle, the protocol error merging
    report(ErrSrcPipeSet, ErrCorrectable, line_addr_t'(12'h033));
    report(ErrSrcPipe, ErrProtocol, line_addr_t'(32'h1234_50a5), 0, 4);
    step();
    report(ErrSrcPipe, ErrProtocol, line_addr_t'(32'h1234_50a5), 0, 4);
    step();
    idle(10);
    expect_true(correctable_count == 1, $sformatf(
                "CE_COUNT %0d after one corrected way", correctable_count));
    own_record = find_record(ErrProtocol, line_addr_t'(32'h1234_50a5));
    expect_true(own_record >= 0 && records[own_record].count == 2,
                "two protocol errors merge into one record");

    // Fill the records, then both ports in one cycle raise the overflow twice
    for (int n = 0; n < NumErrRecords - 3; n++) begin
      report(ErrSrcTxn, ErrMemRead, line_addr_t'(3000 + n));
      step();
    end
    idle(10);
    expect_true(records_full(), "records full before the pair");
    report(ErrSrcPipeSet, ErrSfUncorrectable, line_addr_t'(12'h0b6));
    report(ErrSrcPipe, ErrOwnership, line_addr_t'(32'h0000_40b6));
    step();
    idle(10);
    expect_true(overflow_count == 2, $sformatf(
                "ERR_OVERFLOW %0d after two reports with full records", overflow_count));
  endtask

  // Counters saturate at their maximum
  task automatic test_saturate();
    $display("saturate: record count, correctable count and overflow");
    reset_all();
    for (int c = 0; c < CountMax + 100; c++) begin
      report(c % 3, ErrMemRead, 30'h42);
      report(3 + c % 3, ErrCorrectable, 30'h42);
      step();
      if (c % 20000 == 19999) $display("  %0d reports of each", c + 1);
    end
    idle(10);
    expect_true(
        records[0].count == CountMax && records[0].cls == ErrMemRead &&
                    !records[1].valid && correctable_count == CountMax,
        "count and correctable count saturate, correctable errors take no record");
    for (int k = 1; k < NumErrRecords; k++) begin
      report(0, ErrProtocol, line_addr_t'(k));
      step();
    end
    idle(6);
    for (int c = 0; c < CountMax / 3 + 100; c++) begin
      for (int s = 0; s < NumErrSources; s++) report(s, ErrProtocol, line_addr_t'(1000 + c));
      step();
    end
    idle(20);
    expect_true(overflow_count == CountMax, "overflow saturates");
  endtask

  // Random reports, clears and controls against the model
  task automatic test_random(int count);
    $display("random: %0d cycles", count);
    for (int k = 0; k < 8; k++) address_pool[k] = line_addr_t'({$urandom, $urandom});
    for (int c = 0; c < count; c++) begin
      int intensity;
      intensity = (c / 2000) % 4;
      for (int s = 0; s < NumErrSources; s++) begin
        if ($urandom_range(99) < 10 + intensity * 25) begin
          report(s, err_class_e'($urandom_range(10, 1)), address_pool[$urandom_range(7)],
                 $urandom_range(63), $urandom_range(5));
        end
      end
      if ($urandom_range(99) < 8) next_clear[$urandom_range(15)] = 1'b1;
      if ($urandom_range(999) < 3) next_clear = '1;
      next_overflow_clear = $urandom_range(299) == 0;
      next_correctable_clear = $urandom_range(199) == 0;
      if ($urandom_range(99) < 5) next_correctable_extra = (SfWayW + 1)'($urandom_range(SfWays));
      if ($urandom_range(99) < 3) next_keyid_unlock[$urandom_range(63)] = 1'b1;
      if ($urandom_range(99) < 3) next_region_unlock = {$urandom, $urandom};
      if ($urandom_range(99) < 3) next_region_lock = {$urandom, $urandom} & {$urandom, $urandom};
      if ($urandom_range(99) < 2) cfg_irq_enable = NumErrClasses'($urandom);
      if ($urandom_range(99) < 2) cfg_keyid_policy = {$urandom, $urandom};
      step();
      if (c % 10000 == 9999) begin
        $display("  cycle %0d: reports %0d, merges %0d, lost %0d, dropped %0d", c + 1, n_reports,
                 n_merges, n_lost, n_drops);
      end
    end
    idle(30);
    $display("  %0d clears met the report of their record", n_clear_races);
    if (count >= 8000 && (n_merges == 0 || n_lost == 0 || n_drops == 0 || n_clear_races == 0)) begin
      fail("random run missed merges, overflow or a clear that met a report");
    end
  endtask

  // Reset under traffic, then a report in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      $display("reset: round %0d", round);
      test_random(1500);
      @(posedge clk);
      #1 rst_n = 1'b0;
      #2;
      if (records != '0 || overflow_count != 0 || correctable_count != 0 || irq ||
          keyid_locked != '0 || region_locked != '0) begin
        fail("state not cleared by reset");
      end
      reset_all();
      report(round % 3, ErrTreeMac, 30'h3fff_0000, 1, 1);
      step();
      idle(4);
      expect_true(records[0].valid && records[0].cls == ErrTreeMac && region_locked[63],
                  "report in the first cycle after reset");
    end
  endtask

  initial begin
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    reset_all();
    case (test_name)
      "directed": begin
        test_merge();
        test_clear_race();
        test_overflow();
        test_correctable();
        test_irq();
        test_lockdown();
        test_concurrent();
      end
      "pipe_pair": test_pipe_pair();
      "saturate": test_saturate();
      "random": test_random(40000);
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("reports %0d, merges %0d, lost %0d, dropped %0d, correctable %0d", n_reports,
             n_merges, n_lost, n_drops, n_correctable);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $error("watchdog");
    $finish;
  end

endmodule
