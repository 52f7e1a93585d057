nhn_mp_state.sv
nhn_region_init.sv
