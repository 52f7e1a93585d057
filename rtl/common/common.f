+incdir+.
../pkg/nhn_pkg.sv
nhn_rst_sync.sv
