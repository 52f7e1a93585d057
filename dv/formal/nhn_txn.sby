# Transaction unit: one active tracker per line (lines), reachability (reach)

[tasks]
lines
reach

[options]
lines: mode bmc
lines: depth 6
reach: mode cover
reach: depth 8

[engines]
# Yices did not finish the last step of the lines check within 15 minutes
lines: smtbmc bitwuzla
reach: smtbmc yices

[script]
# Cut the data buffer, the snoop engine and the CompData outputs, whose
# outputs become free. Stage D uses four lines.
read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_txn_props.sv nhn_txn_formal.sv --top nhn_txn_formal -G LineBits=2 --blackboxed-module nhn_data_buf --blackboxed-module nhn_snoop_eng --blackboxed-module nhn_txn_out
cutpoint -blackbox
prep -top nhn_txn_formal
flatten
# Cut the finish of each flow and the wake-up pick, then free the flow state
# other than the run flag, the request fields other than the line, and the
# output picks, which feed nothing left in the proof
cutpoint w:u_dut.fin w:u_dut.u_wait.wake_take
cutpoint c:$driver$u_dut.u_table.trk_q* c:$driver$u_dut.u_table.trk_q*.run %d
cutpoint c:$driver$u_dut.u_table.req_q* c:$driver$u_dut.u_table.req_q*.addr %d
cutpoint c:$driver$u_dut.u_table.issued_q* c:$driver$u_dut.u_table.ev_q*
cutpoint c:$driver$u_dut.*_pick.* c:$driver$u_dut.u_wait.wvalid*
opt_clean
# The harness states re-entry from the tracker phase instead of the wake-up
# handshake, which allows more
chformal -assume -remove c:u_props.env_alloc_free c:u_props.env_reentry_line

[files]
rtl ../../rtl
nhn_txn_props.sv
nhn_txn_formal.sv
