nhn_mem_tb_pkg.sv
nhn_axi_mem_model.sv
nhn_mem_port_tb.sv
