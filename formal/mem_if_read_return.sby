[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I . bru_fifo.v bru_mem_if_read_return.v bru_mem_if_read_return_formal.sv --top bru_mem_if_read_return_formal
prep -top bru_mem_if_read_return_formal

[files]
../rtl/include/bru_defs.vh
../rtl/lib/bru_fifo.v
../rtl/lib/bru_ram_1r1w.v
../rtl/memif/bru_mem_if_read_return.v
bru_mem_if_read_return_formal.sv
