nhn_recovery_tb.sv
nhn_sf_keep_tb.sv
