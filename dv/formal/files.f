+incdir+../unit/txn
../unit/supply/nhn_trk_supply_tb.sv
../unit/err/nhn_err_unit_tb.sv
../unit/txn/txn_tb_pkg.sv
../unit/txn/nhn_txn_tb.sv
../tb/tb_pkg.sv
../tb/tb_ref_pkg.sv
../tb/tb_link_bfm.sv
../tb/tb_core_bfm.sv
../tb/tb_io_bfm.sv
../tb/tb_axi_mem.sv
../tb/tb_axi_check.sv
../tb/tb_link_check.sv
../tb/tb_crypto_model.sv
../tb/tb_apb_bfm.sv
../tb/tb_tests.sv
../tb/tb_mp_tests.sv
../tb/tb_cex_tests.sv
../tb/tb_err_tests.sv
../tb/tb_mdflip_tests.sv
../tb/tb_reenc_tests.sv
../tb/tb_rcv_tests.sv
../tb/tb_top.sv
nhn_trk_supply_props.sv
nhn_txn_props.sv
nhn_err_unit_props.sv
nhn_ctr_ser_props.sv
nhn_props_bind.sv
