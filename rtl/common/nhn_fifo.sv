// Synchronous FIFO

`include "nhn_assert.svh"

module nhn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    input  logic [          Width-1:0] push_data_i,
    output logic                       push_ready_o,
    output logic                       pop_valid_o,
    output logic [          Width-1:0] pop_data_o,
    input  logic                       pop_ready_i,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  localparam ptr_t LastSlot = ptr_t'(Depth - 1);
  localparam count_t Full = count_t'(Depth);

  logic   [Width-1:0] storage_q[Depth];
  ptr_t               wr_ptr_q;
  ptr_t               rd_ptr_q;
  count_t             count_q;
  logic               push;
  logic               pop;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == LastSlot) ? '0 : ptr + ptr_t'(1);
  endfunction

  // Derive flow control from the occupancy
  assign push_ready_o = count_q != Full;
  assign pop_valid_o  = count_q != '0;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign count_o      = count_q;

  // Read through a mux over the existing slots only. An indexed read would
  // reach past the array when Depth is not a power of two, where simulation
  // and netlist could differ.
  always_comb begin
    pop_data_o = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (rd_ptr_q == ptr_t'(slot)) begin
        pop_data_o = storage_q[slot];
      end
    end
  end

  // Advance the pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + count_t'(1);
      end else if (pop && !push) begin
        count_q <= count_q - count_t'(1);
      end
    end
  end

  // Write the pushed entry
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[wr_ptr_q] <= push_data_i;
    end
  end

  `NHN_ASSERT_INIT(depth_nonzero, Depth > 0)
  `NHN_ASSERT(no_overflow, push |-> count_q < Full, clk_i, rst_ni)
  `NHN_ASSERT(no_underflow, pop |-> count_q != '0, clk_i, rst_ni)
  `NHN_ASSERT(count_tracks_pointers, (wr_ptr_q == rd_ptr_q) == (count_q == '0 || count_q == Full),
              clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(push_valid_known, push_valid_i, clk_i, rst_ni)
  `NHN_ASSERT_KNOWN(pop_ready_known, pop_ready_i, clk_i, rst_ni)
  `NHN_ASSERT_HANDSHAKE(pop_stable, pop_valid_o, pop_ready_i, pop_data_o, clk_i, rst_ni)

endmodule
