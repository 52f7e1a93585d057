+incdir+.
../pkg/nhn_pkg.sv
nhn_rst_sync.sv
nhn_fifo.sv
nhn_prio_enc.sv
nhn_rr_arb.sv
nhn_secded_enc.sv
nhn_secded_dec.sv
nhn_ram_sp.sv
nhn_ram_1r1w.sv
