+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top/env
dv/tb/bru_regs_pkg.sv
dv/top/env/bru_tb_ifs.sv
dv/top/env/bru_tb_pkg.sv
dv/top/tb_selftest.sv
