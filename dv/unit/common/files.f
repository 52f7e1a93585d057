-F ../../../rtl/macros/macros.f
nhn_fifo_tb.sv
nhn_prio_enc_tb.sv
nhn_rr_arb_tb.sv
nhn_secded_tb.sv
nhn_ram_tb.sv
nhn_rst_sync_tb.sv
