// RAM with one read and one write port

`include "nhn_assert.svh"

module nhn_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(Depth)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1;

`ifdef NHN_ASAP7_MACROS
  localparam int unsigned FlopBitLimit = 4096;

  // Register file macros of the ASAP7 platform with depth and area in um2, all
  // 64 bits wide
  localparam int unsigned ShapeWidth = 64;
  localparam int unsigned NumShapes = 2;
  localparam int unsigned Shape64x64 = 0;
  localparam int unsigned Shape128x64 = 1;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      Shape64x64:  return 64;
      Shape128x64: return 128;
      default:     return 0;
    endcase
  endfunction

  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      Shape64x64:  return 234;
      Shape128x64: return 281;
      default:     return 0;
    endcase
  endfunction

  // Take the fewest macros, then the least area, to keep placement simple
  function automatic int unsigned pick_shape();
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    best       = 0;
    best_count = 0;
    best_area  = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned count;
      int unsigned area;
      count = ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((Width + ShapeWidth - 1) / ShapeWidth);
      area = count * shape_area(shape);
      if (shape == 0 || count < best_count || (count == best_count && area < best_area)) begin
        best       = shape;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

  localparam bit UseMacros = Depth * Width > FlopBitLimit;
`else
  localparam bit UseMacros = 1'b0;
`endif

`ifndef SYNTHESIS
  logic [ AddrW-1:0] flip_addr;
  logic [IndexW-1:0] flip_index;
  event              flip_request;

  // Invert one stored bit, for fault injection by hierarchical call
  task automatic flip_bit(input int unsigned addr, input int unsigned bit_index);
    if (addr >= Depth || bit_index >= Width) begin
      $error("%m: flip_bit(%0d, %0d) outside %0d x %0d", addr, bit_index, Depth, Width);
    end else begin
      flip_addr  = AddrW'(addr);
      flip_index = IndexW'(bit_index);
      ->flip_request;
    end
  endtask
`endif

  if (UseMacros) begin : g_macro
`ifdef NHN_ASAP7_MACROS
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = ShapeWidth;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned MacroIndexW = $clog2(MacroWidth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Cols * MacroWidth;

    logic [MacroAddrW-1:0]              wr_macro_addr;
    logic [MacroAddrW-1:0]              rd_macro_addr;
    logic [      RowW-1:0]              wr_row;
    logic [      RowW-1:0]              rd_row;
    logic [   PaddedW-1:0]              wr_data_padded;
    logic [      Rows-1:0][PaddedW-1:0] row_rdata;

    // Split the addresses into macro row and macro address
    if (AddrW > MacroAddrW) begin : g_rows
      assign wr_macro_addr = wr_addr_i[MacroAddrW-1:0];
      assign rd_macro_addr = rd_addr_i[MacroAddrW-1:0];
      assign wr_row        = RowW'(wr_addr_i[AddrW-1:MacroAddrW]);
      assign rd_row        = RowW'(rd_addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign wr_macro_addr = MacroAddrW'(wr_addr_i);
      assign rd_macro_addr = MacroAddrW'(rd_addr_i);
      assign wr_row        = '0;
      assign rd_row        = '0;
    end

    assign wr_data_padded = PaddedW'(wr_data_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en_i && wr_row == RowW'(r);
      assign row_rd_en = rd_en_i && rd_row == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wr_data;
        logic [MacroWidth-1:0] rd_data;

        assign wr_data = wr_data_padded[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd_data;

        if (Shape == Shape64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data)
          );
`ifndef SYNTHESIS
          always @(flip_request) begin
            if (32'(flip_addr) / MacroDepth == r && 32'(flip_index) / MacroWidth == c) begin
              u_macro.flip_bit(MacroAddrW'(32'(flip_addr) % MacroDepth),
                               MacroIndexW'(32'(flip_index) % MacroWidth));
            end
          end
`endif
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data)
          );
`ifndef SYNTHESIS
          always @(flip_request) begin
            if (32'(flip_addr) / MacroDepth == r && 32'(flip_index) / MacroWidth == c) begin
              u_macro.flip_bit(MacroAddrW'(32'(flip_addr) % MacroDepth),
                               MacroIndexW'(32'(flip_index) % MacroWidth));
            end
          end
`endif
        end
      end
    end

    // Select the row of the last read
    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = row_rdata[rd_row_q][Width-1:0];
    end else begin : g_row_direct
      assign rd_data_o = row_rdata[0][Width-1:0];
    end
`endif
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    // Plain always, because flip_bit writes the array too
    always @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

`ifndef SYNTHESIS
    always @(flip_request) begin
      mem_q[flip_addr][flip_index] = ~mem_q[flip_addr][flip_index];
    end
`endif

    assign rd_data_o = rd_data_q;
  end

  `NHN_ASSERT_INIT(depth_at_least_two, Depth >= 2)
  `NHN_ASSERT(write_known, wr_en_i |-> !$isunknown(wr_addr_i), clk_i, 1'b1)
  `NHN_ASSERT(read_known, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, 1'b1)
  `NHN_ASSERT(write_in_range, wr_en_i |-> 32'(wr_addr_i) < Depth, clk_i, 1'b1)
  `NHN_ASSERT(read_in_range, rd_en_i |-> 32'(rd_addr_i) < Depth, clk_i, 1'b1)

endmodule
