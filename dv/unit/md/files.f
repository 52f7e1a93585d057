+incdir+.
nhn_md_tb_pkg.sv
nhn_md_tb.sv
