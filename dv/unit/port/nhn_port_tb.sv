// Core port testbench

module nhn_port_tb;
  nhn_port_bench #(
      .PortIdx(3'd2),
      .IsCore (1'b1)
  ) u_bench ();
endmodule
