rtl/lib/bru_fifo.v
rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_rr_arbiter.v
rtl/lib/bru_axis_slice.v
rtl/lib/bru_rotator.v
rtl/lib/bru_csum_add.v
rtl/splicer/bru_splicer_choice.v
rtl/splicer/bru_splicer_reserve.v
rtl/splicer/bru_splicer_tag.v
rtl/splicer/bru_splicer_realign.v
rtl/splicer/bru_splicer_output.v
rtl/splicer/bru_splicer.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_splicer_chk.sv
dv/checkers/bru_splicer_bind.sv
dv/unit/splicer/splicer_models.sv
dv/unit/splicer/tb_splicer.sv
dv/checkers/bru_cover.sv
dv/checkers/bru_cover_bind.sv
