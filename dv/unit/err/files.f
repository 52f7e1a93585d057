nhn_err_unit_tb.sv
