nhn_mp_data_pkg.sv
nhn_mp_pick.sv
nhn_mp_lbuf.sv
nhn_mp_optab.sv
nhn_mp_mreq.sv
nhn_mp_data.sv
nhn_reenc_seq.sv
nhn_ser_pkg.sv
nhn_ser_hot.sv
nhn_ser_lock.sv
nhn_ctr_ser.sv
