rtl/lib/bru_axis_slice.v
dv/checkers/bru_axis_slice_chk.sv
dv/checkers/bru_axis_slice_bind.sv
dv/unit/lib_slice/tb_lib_slice.sv
