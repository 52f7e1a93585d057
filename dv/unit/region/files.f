# Tests
nhn_mp_state_tb.sv
nhn_region_init_tb.sv
