nhn_regs_header.c
nhn_regs_tb.sv
