nhn_sf_tb.sv
nhn_sf_victim_tb.sv
