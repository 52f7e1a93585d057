../mpdata/nhn_mp_tb_pkg.sv
../mpdata/nhn_md_model.sv
nhn_reenc_tb.sv
