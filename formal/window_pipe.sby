[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I . bru_ram_1r1w.v bru_fifo.v bru_window_modify.v bru_window_pipe.v bru_window_pipe_formal.sv --top bru_window_pipe
prep -top bru_window_pipe

[files]
../rtl/include/bru_defs.vh
../rtl/lib/bru_ram_1r1w.v
../rtl/lib/bru_fifo.v
../rtl/window/bru_window_modify.v
../rtl/window/bru_window_pipe.v
bru_window_pipe_formal.sv
