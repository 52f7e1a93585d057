+incdir+.
# Metadata subsystem, listed here until rtl/units.f names rtl/md/md.f
../../../rtl/md/nhn_md_pkg.sv
../../../rtl/md/nhn_md_issue.sv
../../../rtl/md/nhn_md_pipe.sv
../../../rtl/md/nhn_md_park.sv
../../../rtl/md/nhn_md_mshr.sv
../../../rtl/md/nhn_md_seq.sv
../../../rtl/md/nhn_md.sv
nhn_md_tb_pkg.sv
nhn_md_tb.sv
