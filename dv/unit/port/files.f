nhn_port_bench.sv
nhn_port_tb.sv
nhn_port_io_tb.sv
