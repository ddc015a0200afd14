rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/unit/lib_fifo/tb_lib_fifo.sv
