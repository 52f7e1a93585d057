+incdir+.
txn_tb_pkg.sv
nhn_txn_tb.sv
