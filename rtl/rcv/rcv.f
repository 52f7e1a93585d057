nhn_recovery.sv
