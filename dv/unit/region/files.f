# Region RTL, listed here until the unit list carries it
../../../rtl/region/nhn_mp_state.sv
../../../rtl/region/nhn_region_init.sv
# Tests
nhn_mp_state_tb.sv
nhn_region_init_tb.sv
