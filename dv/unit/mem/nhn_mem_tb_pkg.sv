// Memory port testbench types

package nhn_mem_tb_pkg;

  import nhn_pkg::*;

  // Line-aligned AXI address, the key of every memory model
  typedef logic [AxiAddrW-LineOffsetW-1:0] tb_line_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Contents of a line never written, the same in the model and the checker
  function automatic line_data_t default_line(tb_line_t line);
    line_data_t data;
    for (int i = 0; i < LineW / 32; i++) begin
      data[32*i+:32] = (line[31:0] * 32'h9E37_79B1) ^ (32'(i) * 32'h85EB_CA77) ^ 32'(line[33:32]);
    end
    return data;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int i = 0; i < LineW / 32; i++) begin
      data[32*i+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic beat_t random_beat();
    beat_t data;
    for (int i = 0; i < BeatW / 32; i++) begin
      data[32*i+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic logic [1:0] random_err_resp();
    return ($urandom_range(1) == 0) ? RespSlvErr : RespDecErr;
  endfunction

endpackage
