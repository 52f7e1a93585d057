// Single-port RAM

`include "nhn_assert.svh"

module nhn_ram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1;

`ifdef NHN_ASAP7_MACROS
  localparam int unsigned FlopBitLimit = 4096;

  // Macro shapes of the ASAP7 platform with depth, width and area in um2
  localparam int unsigned NumShapes = 4;
  localparam int unsigned Shape256x256 = 0;
  localparam int unsigned Shape64x256 = 1;
  localparam int unsigned Shape2048x39 = 2;
  localparam int unsigned Shape128x64 = 3;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      Shape256x256: return 256;
      Shape64x256:  return 64;
      Shape2048x39: return 2048;
      Shape128x64:  return 128;
      default:      return 0;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      Shape256x256: return 256;
      Shape64x256:  return 256;
      Shape2048x39: return 39;
      Shape128x64:  return 64;
      default:      return 0;
    endcase
  endfunction

  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      Shape256x256: return 2793;
      Shape64x256:  return 1556;
      Shape2048x39: return 3387;
      Shape128x64:  return 361;
      default:      return 0;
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
          ((Width + shape_width(shape) - 1) / shape_width(shape));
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
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned MacroIndexW = $clog2(MacroWidth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Cols * MacroWidth;

    logic [MacroAddrW-1:0]              macro_addr;
    logic [      RowW-1:0]              row;
    logic [   PaddedW-1:0]              wdata_padded;
    logic [      Rows-1:0][PaddedW-1:0] row_rdata;

    // Split the address into macro row and macro address
    if (AddrW > MacroAddrW) begin : g_rows
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row        = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row        = '0;
    end

    assign wdata_padded = PaddedW'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;

      assign row_en = en_i && row == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wdata;
        logic [MacroWidth-1:0] rdata;

        assign wdata = wdata_padded[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rdata;

        case (Shape)
          Shape256x256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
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
          Shape64x256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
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
          Shape2048x39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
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
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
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
        endcase
      end
    end

    // Select the row of the last read
    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = row_rdata[row_q][Width-1:0];
    end else begin : g_row_direct
      assign rdata_o = row_rdata[0][Width-1:0];
    end
`endif
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Plain always, because flip_bit writes the array too
    always @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

`ifndef SYNTHESIS
    always @(flip_request) begin
      mem_q[flip_addr][flip_index] = ~mem_q[flip_addr][flip_index];
    end
`endif

    assign rdata_o = rdata_q;
  end

  `NHN_ASSERT_INIT(depth_at_least_two, Depth >= 2)
  `NHN_ASSERT(control_known, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `NHN_ASSERT(address_in_range, en_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
