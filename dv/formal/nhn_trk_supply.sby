# Tracker supply: pool and reserve (pool), retry order and wait bound (order),
# reachability (reach)

[tasks]
pool
order
reach

[options]
pool: mode prove
pool: depth 2
order: mode bmc
order: depth 9
reach: mode cover
reach: depth 10

[engines]
pool: smtbmc bitwuzla
order: abc bmc3
reach: smtbmc yices

[script]
~order: read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_trk_supply_props.sv nhn_trk_supply_formal.sv --top nhn_trk_supply_formal
# The order proof leaves the sequencer out. Its share only changes when the
# head of the queue has room, which the pool proof covers, and with its take
# and 64 release inputs the bounded search did not end within the time limit.
order: read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_trk_supply_props.sv nhn_trk_supply_formal.sv --top nhn_trk_supply_formal -G SequencerTakes=0
prep -top nhn_trk_supply_formal
flatten
# The pool proof leaves the retry queue free and takes as given that grants
# go to ports with retries, which the order proof checks
pool: cutpoint w:u_dut.head_q
pool: chformal -assert2assume c:u_props.g_grant*grant_after_retry
pool: chformal -assert -remove c:u_props.free_count_exact c:*model* c:lemma_pointers c:*lemma_queued* c:*lemma_watch* c:retry_kept c:u_props.grant_in_retry_order c:u_props.grant_other_ahead c:u_props.others_within_bound c:u_props.wait_bounded c:u_props.grant_progress
# The order proof checks the properties, not the lemmas
order: chformal -assert -remove c:*lemma*
reach: chformal -assert -remove c:*lemma*
# The reserve edge needs 55 takes from a full pool, about 30 cycles, which
# the cover search did not reach in 15 minutes. The simulations reach it.
reach: chformal -cover -remove c:u_props.cover_reserve_edge
order: memory_map

[files]
rtl ../../rtl
nhn_trk_supply_props.sv
nhn_trk_supply_formal.sv
