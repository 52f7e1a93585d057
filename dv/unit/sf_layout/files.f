+define+NHN_LAYOUT
../sf/nhn_sf_tb.sv
../sf/nhn_sf_victim_tb.sv
