nhn_cry_if.sv
