+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top/env
+incdir+dv/top/tests
dv/tb/bru_regs_pkg.sv
dv/top/env/bru_tb_ifs.sv
dv/top/env/bru_tb_pkg.sv
dv/top/tests/bru_top_tests_pkg.sv
dv/checkers/bru_top_chk.sv
dv/checkers/bru_top_bind.sv
dv/checkers/bru_cover.sv
dv/checkers/bru_cover_bind.sv
dv/top/tb_top.sv
-f rtl/bru_top.f
