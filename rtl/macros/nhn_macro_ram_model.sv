// Single-port SRAM macro model

`include "nhn_assert.svh"

module nhn_macro_ram_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  // The output holds through write and idle cycles. The RAM wrappers rely on
  // this, so a compiled macro must behave the same. Unknown control fails
  // the assertions below instead of being written as x, so that synthesis
  // lint sees no x coming out of the model.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end
    end
  end

  `NHN_ASSERT(enable_known, !$isunknown(ce_in), clk, 1'b1)
  `NHN_ASSERT(write_enable_known, ce_in |-> !$isunknown(we_in), clk, 1'b1)

  task automatic flip_bit(input logic [$clog2(Depth)-1:0] addr,
                          input logic [$clog2(Width)-1:0] bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
  endtask

endmodule
