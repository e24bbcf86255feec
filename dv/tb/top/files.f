-F ../../../rtl/ita_esw.f
-F ../../env/env.f
+incdir+.
ita_top_tests_pkg.sv
ita_tb_probe.sv
ita_tb_top.sv
