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
