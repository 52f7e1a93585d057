+incdir+../unit/txn
../unit/supply/nhn_trk_supply_tb.sv
../unit/err/nhn_err_unit_tb.sv
../unit/txn/txn_tb_pkg.sv
../unit/txn/nhn_txn_tb.sv
-F ../tb/files.f
nhn_trk_supply_props.sv
nhn_txn_props.sv
nhn_err_unit_props.sv
nhn_ctr_ser_props.sv
nhn_props_bind.sv
