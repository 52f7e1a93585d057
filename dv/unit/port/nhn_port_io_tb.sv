// I/O port testbench

module nhn_port_io_tb;
  nhn_port_bench #(
      .PortIdx(3'd5),
      .IsCore (1'b0)
  ) u_bench ();
endmodule
