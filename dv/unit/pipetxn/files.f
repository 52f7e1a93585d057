nhn_pipetxn_tb.sv
