nhn_recovery_tb.sv
