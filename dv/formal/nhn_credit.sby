# Link credits: every buffer slot of an input link and every agent slot of an
# output link is accounted for as a free slot, a credit or a message (slots),
# and the cases reached (reach)

[tasks]
slots
reach

[options]
slots: mode prove
slots: depth 4
reach: mode cover
reach: depth 16

[engines]
slots: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_credit_formal.sv --top nhn_credit_formal
prep -top nhn_credit_formal
flatten

[files]
rtl ../../rtl
nhn_credit_formal.sv
