pkg/nhn_mp_pkg.sv
pipe/nhn_pipe_pkg.sv
mem/nhn_mem_pkg.sv
txn/nhn_txn_pkg.sv
port/nhn_link_in.sv
port/nhn_link_out.sv
port/nhn_port.sv
port/nhn_trk_supply.sv
sf/nhn_sf_victim.sv
sf/nhn_sf.sv
pipe/nhn_pipe_pick.sv
pipe/nhn_pipe_poison.sv
pipe/nhn_pipe_own.sv
pipe/nhn_pipe_purge.sv
pipe/nhn_pipe_decide.sv
pipe/nhn_pipe_select.sv
pipe/nhn_pipe_lookup.sv
pipe/nhn_pipe_commit.sv
pipe/nhn_req_pipe.sv
txn/nhn_txn_arb.sv
txn/nhn_txn_pick.sv
txn/nhn_trk_hold.sv
txn/nhn_trk_wait.sv
txn/nhn_trk_issue.sv
txn/nhn_trk_table.sv
txn/nhn_snoop_late.sv
txn/nhn_snoop_eng.sv
txn/nhn_data_buf.sv
txn/nhn_txn_out.sv
txn/nhn_txn.sv
mem/nhn_mem_rd.sv
mem/nhn_mem_wr.sv
mem/nhn_mem_port.sv
-F cry/cry.f
-F region/region.f
-F md/md.f
-F mp/mp.f
err/nhn_err_unit.sv
-F evt/evt.f
regs/nhn_regs.sv
-F rcv/rcv.f
top/nhn_mp_sub.sv
top/nhn_coh_sub.sv
top/nhn_top.sv
