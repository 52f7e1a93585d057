+define+NHN_MEET_TESTS
-F ../tb/files.f
../tb/tb_meet_tests.sv
