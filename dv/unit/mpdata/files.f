# Memory protection RTL, listed here until the unit list carries it
../../../rtl/mp/nhn_mp_data_pkg.sv
../../../rtl/mp/nhn_mp_pick.sv
../../../rtl/mp/nhn_mp_lbuf.sv
../../../rtl/mp/nhn_mp_data.sv
../../../rtl/mp/nhn_ctr_ser.sv
# Tests
nhn_mp_tb_pkg.sv
nhn_md_model.sv
nhn_mp_data_tb.sv
nhn_ctr_ser_tb.sv
