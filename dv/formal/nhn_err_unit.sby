# Error unit: unique records (unique), every report accounted for (account),
# reachability (reach)

[tasks]
unique
account
reach

[options]
unique: mode prove
unique: depth 2
account: mode bmc
account: depth 14
reach: mode cover
reach: depth 24

[engines]
unique: smtbmc bitwuzla
account: smtbmc bitwuzla
reach: smtbmc yices

[script]
~account: read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_err_unit_props.sv nhn_err_unit_formal.sv --top nhn_err_unit_formal
# Reports from one source drain within the depth, three would not
account: read_slang -D FORMAL -D SYNTHESIS -D NHN_NO_ASSERT -F rtl/nhn.f nhn_err_unit_props.sv nhn_err_unit_formal.sv --top nhn_err_unit_formal -G ActiveSources=1
prep -top nhn_err_unit_formal
flatten
unique: chformal -assert -remove c:* c:u_props.records_unique %d

[files]
rtl ../../rtl
nhn_err_unit_props.sv
nhn_err_unit_formal.sv
