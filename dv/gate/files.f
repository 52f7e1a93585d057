+incdir+../../rtl/common
../../rtl/pkg/nhn_pkg.sv
../../rtl/pkg/nhn_mp_pkg.sv
../../rtl/evt/nhn_evt_pkg.sv
-F ../../rtl/macros/macros.f
nhn_gate_absent.sv
nhn_top.sv
+define+NHN_GATE
-F ../tb/files.f
