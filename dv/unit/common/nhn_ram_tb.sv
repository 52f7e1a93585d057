// RAM wrapper testbench

module nhn_ram_sp_lane #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned RandomCycles = 4000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  nhn_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic        [Width-1:0] model        [Depth];
  bit                      written      [Depth];
  logic        [Width-1:0] expected;
  bit                      expect_known;
  int unsigned             reads;
  int unsigned             writes;

  task automatic fail(string msg);
    errors_o++;
    $display("TEST FAILED: sp %0dx%0d: %s at %0t", Depth, Width, msg, $time);
    $error("sp %0dx%0d: %s", Depth, Width, msg);
  endtask

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom);
    return value;
  endfunction

  // Reads hit a small window half the time, so many follow a write
  function automatic logic [AddrW-1:0] random_addr();
    if ($urandom_range(1)) return AddrW'($urandom_range(Depth - 1));
    return AddrW'($urandom_range(7) % Depth);
  endfunction

  // One access, then check the held read data
  task automatic access (input logic enable, input logic write, input logic [AddrW-1:0] where,
                         input logic [Width-1:0] word);
    en    = enable;
    we    = write;
    addr  = where;
    wdata = word;
    @(posedge clk_i);
    if (enable && write) begin
      model[where]   = word;
      written[where] = 1'b1;
      writes++;
    end else if (enable) begin
      expected     = model[where];
      expect_known = written[where];
      reads++;
    end
    @(negedge clk_i);
    if (expect_known && rdata !== expected) begin
      fail($sformatf("read data %h, expected %h", rdata, expected));
    end
  endtask

  task automatic flip_and_check(input int unsigned where, input int unsigned bit_index);
    access (1'b1, 1'b0, AddrW'(where), '0);

    // The held output must not change with the stored word
    u_dut.flip_bit(where, bit_index);
    model[where][bit_index] = ~model[where][bit_index];
    access (1'b0, 1'b0, '0, '0);
    access (1'b1, 1'b0, AddrW'(where), '0);
  endtask

  initial begin
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    done_o       = 1'b0;
    errors_o     = 0;
    expect_known = 1'b0;
    reads        = 0;
    writes       = 0;
    foreach (written[i]) written[i] = 1'b0;
    wait (start_i);
    @(negedge clk_i);

    // Write every word, then read it back
    for (int unsigned i = 0; i < Depth; i++) access (1'b1, 1'b1, AddrW'(i), random_word());
    for (int unsigned i = 0; i < Depth; i++) access (1'b1, 1'b0, AddrW'(i), '0);

    // Read after write of the same word, and hold through idle and write
    access (1'b1, 1'b1, AddrW'(Depth - 1), random_word());
    access (1'b1, 1'b0, AddrW'(Depth - 1), '0);
    access (1'b0, 1'b0, '0, '0);
    access (1'b1, 1'b1, AddrW'(Depth - 1), random_word());
    access (1'b1, 1'b1, '0, random_word());

    // Flip the first, last and random bits
    flip_and_check(0, 0);
    flip_and_check(Depth - 1, Width - 1);
    for (int unsigned i = 0; i < 32; i++) begin
      flip_and_check($urandom_range(Depth - 1), $urandom_range(Width - 1));
    end
    $display("sp %0dx%0d: directed fill, read back and flip_bit done", Depth, Width);

    // Random reads, writes and idle cycles
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      access ($urandom_range(3) != 0, $urandom_range(1), random_addr(), random_word());
    end
    $display("sp %0dx%0d: %0d reads, %0d writes", Depth, Width, reads, writes);
    done_o = 1'b1;
  end

endmodule

module nhn_ram_1r1w_lane #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned RandomCycles = 4000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;

  nhn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  logic        [Width-1:0] model        [Depth];
  bit                      written      [Depth];
  logic        [Width-1:0] expected;
  bit                      expect_known;
  int unsigned             reads;
  int unsigned             writes;
  int unsigned             collisions;

  task automatic fail(string msg);
    errors_o++;
    $display("TEST FAILED: 1r1w %0dx%0d: %s at %0t", Depth, Width, msg, $time);
    $error("1r1w %0dx%0d: %s", Depth, Width, msg);
  endtask

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom);
    return value;
  endfunction

  function automatic logic [AddrW-1:0] random_addr();
    if ($urandom_range(1)) return AddrW'($urandom_range(Depth - 1));
    return AddrW'($urandom_range(3) % Depth);
  endfunction

  // One cycle with an optional write and read, then check the held read data
  task automatic access (input logic write, input logic [AddrW-1:0] write_addr,
                         input logic [Width-1:0] word, input logic read,
                         input logic [AddrW-1:0] read_addr);
    wr_en   = write;
    wr_addr = write_addr;
    wr_data = word;
    rd_en   = read;
    rd_addr = read_addr;
    @(posedge clk_i);

    // A read of the word written in the same cycle returns the old word
    if (read) begin
      expected     = model[read_addr];
      expect_known = written[read_addr];
      reads++;
      if (write && write_addr == read_addr) collisions++;
    end
    if (write) begin
      model[write_addr]   = word;
      written[write_addr] = 1'b1;
      writes++;
    end
    @(negedge clk_i);
    if (expect_known && rd_data !== expected) begin
      fail($sformatf("read data %h, expected %h", rd_data, expected));
    end
  endtask

  task automatic flip_and_check(input int unsigned where, input int unsigned bit_index);
    access (1'b0, '0, '0, 1'b1, AddrW'(where));
    u_dut.flip_bit(where, bit_index);
    model[where][bit_index] = ~model[where][bit_index];
    access (1'b0, '0, '0, 1'b0, '0);
    access (1'b0, '0, '0, 1'b1, AddrW'(where));
  endtask

  initial begin
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;
    rd_en        = 1'b0;
    rd_addr      = '0;
    done_o       = 1'b0;
    errors_o     = 0;
    expect_known = 1'b0;
    reads        = 0;
    writes       = 0;
    collisions   = 0;
    foreach (written[i]) written[i] = 1'b0;
    wait (start_i);
    @(negedge clk_i);

    // Write every word while reading the one written the cycle before
    for (int unsigned i = 0; i <= Depth; i++) begin
      access (i < Depth, AddrW'(i), random_word(), i > 0, AddrW'(i - 1));
    end

    // Same-cycle read and write of one word, then the new word
    access (1'b1, AddrW'(1), random_word(), 1'b1, AddrW'(1));
    access (1'b0, '0, '0, 1'b1, AddrW'(1));
    access (1'b1, AddrW'(1), random_word(), 1'b0, '0);

    // Flip the first, last and random bits
    flip_and_check(0, 0);
    flip_and_check(Depth - 1, Width - 1);
    for (int unsigned i = 0; i < 32; i++) begin
      flip_and_check($urandom_range(Depth - 1), $urandom_range(Width - 1));
    end
    $display("1r1w %0dx%0d: directed fill, collision and flip_bit done", Depth, Width);

    // Random reads and writes
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      access ($urandom_range(1), random_addr(), random_word(), $urandom_range(2) != 0,
              random_addr());
    end
    $display("1r1w %0dx%0d: %0d reads, %0d writes, %0d same-word collisions", Depth, Width, reads,
             writes, collisions);
    if (collisions == 0) fail("no same-cycle read and write of one word");
    done_o = 1'b1;
  end

endmodule

module nhn_ram_tb;

  localparam int unsigned NumLanes = 8;
  localparam int unsigned WatchdogCycles = 100000;

  logic                       clk;
  logic                       start;
  logic        [NumLanes-1:0] done;
  int                         errors       [NumLanes];
  int                         macro_errors;
  int unsigned                cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Snoop filter bank at full size and at the layout size
  nhn_ram_sp_lane #(
      .Depth(512),
      .Width(624)
  ) u_sf_full (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  nhn_ram_sp_lane #(
      .Depth(64),
      .Width(672)
  ) u_sf_layout (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // Deep and narrow, square and flop-sized arrays
  nhn_ram_sp_lane #(
      .Depth(4096),
      .Width(72)
  ) u_sp_deep (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  nhn_ram_sp_lane #(
      .Depth(128),
      .Width(64)
  ) u_sp_square (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  nhn_ram_sp_lane #(
      .Depth(24),
      .Width(13)
  ) u_sp_small (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // Data buffer bank
  nhn_ram_1r1w_lane #(
      .Depth(64),
      .Width(256)
  ) u_buffer (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  nhn_ram_1r1w_lane #(
      .Depth(256),
      .Width(100)
  ) u_rf_deep (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  nhn_ram_1r1w_lane #(
      .Depth(6),
      .Width(9)
  ) u_rf_small (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  // Stop a hung test
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

`ifdef NHN_ASAP7_MACROS
  // Check the macro counts that the floorplan assumes
  task automatic check_macros(string name, int unsigned count, int unsigned expected);
    $display("%s: %0d macros", name, count);
    if (count != expected) begin
      macro_errors++;
      $display("TEST FAILED: %s maps to %0d macros, expected %0d", name, count, expected);
      $error("%s macro count", name);
    end
  endtask
`endif

  initial begin
    int total;
    cycles       = 0;
    macro_errors = 0;
    start        = 1'b0;
    repeat (2) @(posedge clk);
`ifdef NHN_ASAP7_MACROS
    check_macros("filter bank", u_sf_full.u_dut.g_macro.Rows * u_sf_full.u_dut.g_macro.Cols, 6);
    check_macros("layout filter bank",
                 u_sf_layout.u_dut.g_macro.Rows * u_sf_layout.u_dut.g_macro.Cols, 3);
    check_macros("buffer bank", u_buffer.u_dut.g_macro.Rows * u_buffer.u_dut.g_macro.Cols, 4);
    check_macros("deep array", u_sp_deep.u_dut.g_macro.Rows * u_sp_deep.u_dut.g_macro.Cols, 4);
    check_macros("square array", u_sp_square.u_dut.g_macro.Rows * u_sp_square.u_dut.g_macro.Cols,
                 1);
    check_macros("deep register file", u_rf_deep.u_dut.g_macro.Rows * u_rf_deep.u_dut.g_macro.Cols,
                 4);
`endif
    start = 1'b1;
    wait (&done);
    total = macro_errors;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
