+incdir+dv/unit/window
rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
rtl/lib/bru_rr_arbiter.v
rtl/window/bru_window_modify.v
rtl/window/bru_window_pipe.v
rtl/window/bru_window_ack.v
rtl/window/bru_window_intake.v
rtl/window/bru_window_sweep.v
rtl/window/bru_window_pump.v
rtl/window/bru_window.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_window_chk.sv
dv/checkers/bru_window_bind.sv
dv/unit/window/tb_window.sv
dv/checkers/bru_cover.sv
dv/checkers/bru_cover_bind.sv
