[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . bru_ram_1r1w.v bru_fifo.v bru_fifo_formal.sv --top bru_fifo_formal -G WIDTH=2 -G DEPTH=17
prep -top bru_fifo_formal

[files]
../rtl/lib/bru_fifo.v
../rtl/lib/bru_ram_1r1w.v
bru_fifo_formal.sv
