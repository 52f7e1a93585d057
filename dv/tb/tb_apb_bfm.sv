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

  typedef enum int unsigned {
    PhaseIdle,
    PhaseSetup,
    PhaseAccess
  } phase_e;

  // Request posted by a task, completed by the bus process
  bit busy;
  bit pending;
  bit done;
  bit req_write;
  logic [ApbAddrW-1:0] req_addr;
  logic [ApbDataW-1:0] req_wdata;
  logic [ApbDataW/8-1:0] req_strb;
  logic [ApbDataW-1:0] rsp_rdata;
  bit rsp_slverr;
  int unsigned waits;
  phase_e phase;

  int unsigned last_wait_states;
  bit last_slverr;
  longint unsigned last_done;

  // Drive the bus from one process; PREADY and PRDATA are sampled at the clock edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_o <= 1'b0;
      penable_o <= 1'b0;
      pwrite_o <= 1'b0;
      paddr_o <= '0;
      pwdata_o <= '0;
      pstrb_o <= '0;
      pprot_o <= '0;
      phase = PhaseIdle;
    end else begin
      if (phase == PhaseAccess) begin
        if (pready_i === 1'b1) begin
          rsp_rdata = prdata_i;
          rsp_slverr = (pslverr_i === 1'b1);
          last_wait_states = waits;
          last_slverr = rsp_slverr;
          last_done = cycle;
          done = 1;
          phase = PhaseIdle;
        end else begin
          waits++;
          if (waits > MaxWait) begin
            tb_error($sformatf(
                     "apb: no PREADY for %0s of %h", req_write ? "write" : "read", req_addr));
            rsp_rdata = 'x;
            rsp_slverr = 1;
            done = 1;
            phase = PhaseIdle;
          end
        end
      end else if (phase == PhaseSetup) begin
        penable_o <= 1'b1;
        phase = PhaseAccess;
      end
      if (phase == PhaseIdle) begin
        if (pending) begin
          pending = 0;
          waits   = 0;
          psel_o <= 1'b1;
          penable_o <= 1'b0;
          pwrite_o <= req_write;
          paddr_o <= req_addr;
          pwdata_o <= req_write ? req_wdata : ApbDataW'($urandom());
          pstrb_o <= req_write ? req_strb : '0;
          pprot_o <= 3'b010;
          phase = PhaseSetup;
        end else begin
          psel_o <= 1'b0;
          penable_o <= 1'b0;
        end
      end
    end
  end

  // One transfer: post it between clock edges and wait until the bus process completes it
  task automatic access (input bit write, input logic [ApbAddrW-1:0] addr,
                         input logic [ApbDataW-1:0] wdata, input logic [ApbDataW/8-1:0] strb,
                         output logic [ApbDataW-1:0] rdata, output bit slverr);
    while (busy) @(negedge clk_i);
    busy = 1;
    @(negedge clk_i);
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    req_strb = strb;
    done = 0;
    pending = 1;
    while (!done) @(negedge clk_i);
    rdata  = rsp_rdata;
    slverr = rsp_slverr;
    busy   = 0;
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
