[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
exec -expect-return 0 -- sed -i -e "s/^localparam BRU_SLOT_W = 14;/localparam BRU_SLOT_W = 5;/" bru_defs.vh
read_slang -I . bru_ram_1r1w.v bru_fifo.v bru_rr_arbiter.v bru_slot_alloc_refs.v bru_slot_alloc_free_list.v bru_slot_alloc.v bru_slot_alloc_formal.sv --top bru_slot_alloc_formal
prep -top bru_slot_alloc_formal

[files]
../rtl/include/bru_defs.vh
../rtl/lib/bru_ram_1r1w.v
../rtl/lib/bru_fifo.v
../rtl/lib/bru_rr_arbiter.v
../rtl/alloc/bru_slot_alloc_refs.v
../rtl/alloc/bru_slot_alloc_free_list.v
../rtl/alloc/bru_slot_alloc.v
bru_slot_alloc_formal.sv
