rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
rtl/lib/bru_rr_arbiter.v
rtl/alloc/bru_slot_alloc_refs.v
rtl/alloc/bru_slot_alloc_free_list.v
rtl/alloc/bru_slot_alloc.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_slot_alloc_chk.sv
dv/checkers/bru_slot_alloc_bind.sv
-Idv/unit/slot_alloc
dv/unit/slot_alloc/tb_slot_alloc.sv
dv/checkers/bru_cover.sv
dv/checkers/bru_cover_bind.sv
