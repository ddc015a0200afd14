rtl/lib/bru_rotator.v
dv/unit/lib_rotator/tb_lib_rotator.sv
