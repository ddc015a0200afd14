rtl/lib/bru_rr_arbiter.v
dv/checkers/bru_rr_arbiter_chk.sv
dv/checkers/bru_rr_arbiter_bind.sv
dv/unit/lib_arbiter/tb_lib_arbiter.sv
