# Crypto interface RTL, listed here until the unit list carries it
../../../rtl/cry/nhn_cry_if.sv
# Test
../../tb/tb_pkg.sv
cry_engine_model.sv
nhn_cry_if_tb.sv
