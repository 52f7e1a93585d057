nhn_md_pkg.sv
nhn_md_issue.sv
nhn_md_pipe.sv
nhn_md_lookup.sv
nhn_md_decide.sv
nhn_md_apply.sv
nhn_md_finish.sv
nhn_md_hint.sv
nhn_md_park.sv
nhn_md_pin.sv
nhn_md_mshr_req.sv
nhn_md_mshr_arb.sv
nhn_md_mshr.sv
nhn_md_seq.sv
nhn_md.sv
