// Register file macro model with one read and one write port

`include "nhn_assert.svh"

module nhn_macro_rf_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read in the cycle of a write to the same word returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Unknown enables fail here instead of being written as x
  `NHN_ASSERT(write_enable_known, !$isunknown(wen_in), wclk, 1'b1)
  `NHN_ASSERT(read_enable_known, !$isunknown(ren_in), rclk, 1'b1)

  task automatic flip_bit(input logic [$clog2(Depth)-1:0] addr,
                          input logic [$clog2(Width)-1:0] bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
  endtask

endmodule
