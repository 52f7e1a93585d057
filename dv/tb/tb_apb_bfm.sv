// APB4 master

module tb_apb_bfm
  import nhn_pkg::*;
  import tb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [  ApbAddrW-1:0] paddr_o,
    output logic [  ApbDataW-1:0] pwdata_o,
    output logic [ApbDataW/8-1:0] pstrb_o,
    output logic [           2:0] pprot_o,
    input  logic [  ApbDataW-1:0] prdata_i,
    input  logic                  pready_i,
    input  logic                  pslverr_i
);

  localparam int unsigned MaxWait = 2000;

  bit busy;
  int unsigned last_wait_states;
  bit last_slverr;
  longint unsigned last_done;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic access (input bit write, input logic [ApbAddrW-1:0] addr,
                         input logic [ApbDataW-1:0] wdata, input logic [ApbDataW/8-1:0] strb,
                         output logic [ApbDataW-1:0] rdata, output bit slverr);
    int unsigned waits = 0;
    while (busy) @(posedge clk_i);
    busy = 1;
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : ApbDataW'($urandom());
    pstrb_o <= write ? strb : '0;
    pprot_o <= 3'b010;
    @(posedge clk_i);
    penable_o <= 1'b1;

    // Sample in mid-cycle, where every simulator sees the access phase values
    forever begin
      @(negedge clk_i);
      if (pready_i === 1'b1) break;
      waits++;
      if (waits > MaxWait) begin
        tb_error($sformatf("apb: no PREADY for %0s of %h", write ? "write" : "read", addr));
        break;
      end
    end
    rdata  = prdata_i;
    slverr = (pslverr_i === 1'b1);
    @(posedge clk_i);
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    last_wait_states = waits;
    last_slverr = slverr;
    last_done = cycle;
    busy = 0;
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] unused;
    bit slverr;
    access (1'b1, addr, data, '1, unused, slverr);
    tb_check(!slverr, $sformatf("apb: write of %h answered PSLVERR", addr));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    bit slverr;
    access (1'b0, addr, '0, '0, data, slverr);
    tb_check(!slverr, $sformatf("apb: read of %h answered PSLVERR", addr));
  endtask

  // Read and compare the bits under a mask
  task automatic expect_reg(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] value,
                            input logic [ApbDataW-1:0] mask, input string name);
    logic [ApbDataW-1:0] data;
    read(addr, data);
    tb_check((data & mask) === (value & mask), $sformatf(
             "apb: %s (%h) reads %h, expected %h under mask %h", name, addr, data, value, mask));
  endtask

endmodule
