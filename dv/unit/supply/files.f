nhn_trk_supply_tb.sv
