nhn_evt_ctr_tb.sv
