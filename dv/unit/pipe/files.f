nhn_pipe_ref_pkg.sv
nhn_pipe_tb.sv
