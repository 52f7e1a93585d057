# Tests
nhn_mp_tb_pkg.sv
nhn_md_model.sv
nhn_mp_data_tb.sv
nhn_ctr_ser_tb.sv
nhn_mp_pick_tb.sv
