rtl/lib/bru_rr_arbiter.v
dv/unit/lib_arbiter/tb_lib_arbiter.sv
