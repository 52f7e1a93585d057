tb_pkg.sv
tb_ref_pkg.sv
tb_link_bfm.sv
tb_core_bfm.sv
tb_io_bfm.sv
tb_axi_mem.sv
tb_axi_check.sv
tb_link_check.sv
tb_crypto_model.sv
tb_apb_bfm.sv
tb_tests.sv
tb_mp_tests.sv
tb_cex_tests.sv
tb_err_tests.sv
tb_mdflip_tests.sv
tb_reenc_tests.sv
tb_rcv_tests.sv
tb_fault_tests.sv
tb_to_tests.sv
tb_fence_tests.sv
tb_mpord_tests.sv
tb_meet_tests.sv
tb_edge_tests.sv
tb_state_tests.sv
tb_poison_tests.sv
tb_poison_reenc_tests.sv
tb_poison_parked_tests.sv
tb_poison_order_tests.sv
tb_poison_marked_tests.sv
tb_cover.sv
tb_top.sv
