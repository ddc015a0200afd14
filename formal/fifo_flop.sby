[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . bru_fifo.v bru_fifo_formal.sv --top bru_fifo_formal -G WIDTH=4 -G DEPTH=4
prep -top bru_fifo_formal

[files]
../rtl/lib/bru_fifo.v
bru_fifo_formal.sv
