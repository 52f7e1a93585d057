// Scope that the netlist lacks

module nhn_gate_absent #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 1
);

  task automatic flip_bit(input int unsigned addr, input int unsigned bit_index);
    $error("%m: the netlist has no RAM model, so flip_bit(%0d, %0d) cannot run", addr, bit_index);
  endtask

endmodule
