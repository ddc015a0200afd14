[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -i -e "s/^localparam BRU_SLOT_W = 14;/localparam BRU_SLOT_W = 5;/" bru_defs.vh
read_slang -I . bru_ram_1r1w.v bru_fifo.v bru_slot_alloc_free_list.v bru_slot_alloc_free_list_formal.sv --top bru_slot_alloc_free_list_formal
prep -top bru_slot_alloc_free_list_formal

[files]
../rtl/include/bru_defs.vh
../rtl/lib/bru_ram_1r1w.v
../rtl/lib/bru_fifo.v
../rtl/alloc/bru_slot_alloc_free_list.v
bru_slot_alloc_free_list_formal.sv
