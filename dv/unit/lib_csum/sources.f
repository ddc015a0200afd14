rtl/lib/bru_csum_add.v
dv/unit/lib_csum/tb_lib_csum.sv
