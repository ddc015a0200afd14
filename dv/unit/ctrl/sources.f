rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_rr_arbiter.v
rtl/ctrl/bru_ctrl_regs.v
rtl/ctrl/bru_ctrl_rows.v
rtl/ctrl/bru_ctrl_commit.v
rtl/ctrl/bru_stats.v
rtl/ctrl/bru_ctrl.v
dv/tb/bru_regs_pkg.sv
dv/checkers/bru_ctrl_chk.sv
dv/checkers/bru_ctrl_bind.sv
dv/unit/ctrl/ctrl_if.sv
dv/unit/ctrl/ctrl_env_pkg.sv
dv/unit/ctrl/ctrl_tests_pkg.sv
dv/unit/ctrl/tb_ctrl.sv
