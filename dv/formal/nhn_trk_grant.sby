# Grant bound of the retry queue from any reachable state (bound), and its
# worst case reached (reach). The pool's room for a grant is cut to a free
# input, so the bound counts cycles with room.

[tasks]
bound
reach

[options]
bound: mode prove
bound: depth 3
reach: mode cover
reach: depth 16

[engines]
bound: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_trk_grant_formal.sv --top nhn_trk_grant_formal -G MaxRetried=1
prep -top nhn_trk_grant_formal
flatten
cutpoint w:u_dut.grant_room
opt_clean

[files]
rtl ../../rtl
nhn_trk_grant_formal.sv
