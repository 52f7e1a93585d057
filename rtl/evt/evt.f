nhn_evt_pkg.sv
nhn_evt_ctr.sv
