// AXI4 rules of the memory port

module tb_axi_check
  import nhn_pkg::*;
  import tb_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     awvalid_i,
    input logic                     awready_i,
    input axi_id_t                  awid_i,
    input axi_addr_t                awaddr_i,
    input logic      [         7:0] awlen_i,
    input logic      [         2:0] awsize_i,
    input logic      [         1:0] awburst_i,
    input logic                     wvalid_i,
    input logic                     wready_i,
    input logic      [AxiDataW-1:0] wdata_i,
    input logic      [AxiStrbW-1:0] wstrb_i,
    input logic                     wlast_i,
    input logic                     bvalid_i,
    input logic                     bready_i,
    input axi_id_t                  bid_i,
    input logic                     arvalid_i,
    input logic                     arready_i,
    input axi_id_t                  arid_i,
    input axi_addr_t                araddr_i,
    input logic      [         7:0] arlen_i,
    input logic      [         2:0] arsize_i,
    input logic      [         1:0] arburst_i,
    input logic                     rvalid_i,
    input logic                     rready_i,
    input axi_id_t                  rid_i,
    input logic                     rlast_i
);

  localparam logic [7:0] LineLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BeatSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned NumIds = 1 << AxiIdW;

  // Line index of any AXI address, data or metadata
  typedef logic [AxiAddrW-LineOffsetW-1:0] axi_line_t;

  // Outstanding transfers by ID, and lines with a write in flight
  bit rd_busy[NumIds];
  bit wr_busy[NumIds];
  axi_line_t wr_line[NumIds];
  int unsigned w_beat;
  int unsigned reads_out;
  int unsigned writes_out;

  function automatic axi_line_t addr_line(axi_addr_t a);
    return a[AxiAddrW-1:LineOffsetW];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumIds; i++) begin
        rd_busy[i] = 0;
        wr_busy[i] = 0;
      end
      w_beat = 0;
      reads_out = 0;
      writes_out = 0;
    end else begin
      if (rvalid_i && rready_i && rlast_i) begin
        tb_check(rd_busy[rid_i], $sformatf("axi: read data for idle ID %0d", rid_i));
        rd_busy[rid_i] = 0;
        reads_out--;
      end
      if (bvalid_i && bready_i) begin
        tb_check(wr_busy[bid_i], $sformatf("axi: write response for idle ID %0d", bid_i));
        wr_busy[bid_i] = 0;
        writes_out--;
      end
      if (arvalid_i && arready_i) begin
        axi_line_t line;
        line = addr_line(araddr_i);
        tb_check(!rd_busy[arid_i], $sformatf("axi: read ID %0d reused before completion", arid_i));
        for (int i = 0; i < NumIds; i++) begin
          if (wr_busy[i] && wr_line[i] == line)
            tb_error($sformatf("axi: read of line %h issued before its write response", line));
        end
        rd_busy[arid_i] = 1;
        reads_out++;
      end
      if (awvalid_i && awready_i) begin
        axi_line_t line;
        line = addr_line(awaddr_i);
        tb_check(!wr_busy[awid_i], $sformatf("axi: write ID %0d reused before completion", awid_i));
        for (int i = 0; i < NumIds; i++) begin
          if (wr_busy[i] && wr_line[i] == line)
            tb_error($sformatf("axi: two writes of line %h in flight", line));
        end
        wr_busy[awid_i] = 1;
        wr_line[awid_i] = line;
        writes_out++;
      end
      if (wvalid_i && wready_i) begin
        tb_check(wlast_i == (w_beat == BeatsPerLine - 1), $sformatf(
                 "axi: WLAST %0d on beat %0d", wlast_i, w_beat));
        w_beat = (w_beat + 1) % BeatsPerLine;
      end
    end
  end

  // Every transfer is one line
  ar_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_i |-> arlen_i == LineLen && arsize_i == BeatSize && arburst_i == BurstIncr &&
        araddr_i[LineOffsetW-1:0] == '0)
  else tb_error($sformatf("axi: read %h is not one line", araddr_i));

  aw_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid_i |-> awlen_i == LineLen && awsize_i == BeatSize && awburst_i == BurstIncr &&
        awaddr_i[LineOffsetW-1:0] == '0)
  else tb_error($sformatf("axi: write %h is not one line", awaddr_i));

  w_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> wstrb_i == '1)
  else tb_error("axi: partial write strobe");

  // Payload holds until accepted
  ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_i && !arready_i |=> arvalid_i && $stable(
      araddr_i
  ) && $stable(
      arid_i
  ))
  else tb_error("axi: read address dropped or changed before ARREADY");

  aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid_i && !awready_i |=> awvalid_i && $stable(
      awaddr_i
  ) && $stable(
      awid_i
  ))
  else tb_error("axi: write address dropped or changed before AWREADY");

  w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid_i && !wready_i |=> wvalid_i && $stable(
      wdata_i
  ) && $stable(
      wlast_i
  ))
  else tb_error("axi: write data dropped or changed before WREADY");

  // Known control outputs
  ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}
  ))
  else tb_error("axi: control output unknown");

endmodule
