# Test
../../tb/tb_pkg.sv
cry_engine_model.sv
nhn_cry_if_tb.sv
