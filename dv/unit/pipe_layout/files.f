+define+NHN_LAYOUT
../pipe/nhn_pipe_ref_pkg.sv
../pipe/nhn_pipe_tb.sv
