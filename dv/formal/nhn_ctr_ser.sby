# Counter serializer: increments of one line answered in arrival order
# through the page lock, the park queue and the deferred queue (order), and
# the cases reached (reach). The sequencer is cut, so its finish is free.

[tasks]
order
reach

[options]
order: mode bmc
order: depth 12
reach: mode cover
reach: depth 20

[engines]
order: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_ctr_ser_formal.sv --top nhn_ctr_ser_formal --blackboxed-module nhn_reenc_seq
cutpoint -blackbox
prep -top nhn_ctr_ser_formal
flatten
opt_clean
order: memory_map
order: techmap
order: opt -fast
order: setundef -anyseq

[files]
rtl ../../rtl
nhn_ctr_ser_formal.sv
