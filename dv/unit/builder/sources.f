rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
rtl/lib/bru_axis_slice.v
rtl/lib/bru_csum_add.v
rtl/lib/bru_dest_count.v
rtl/builder/bru_pkt_builder_inlet.v
rtl/builder/bru_pkt_builder_share.v
rtl/builder/bru_pkt_builder_header.v
rtl/builder/bru_pkt_builder_engine.v
rtl/builder/bru_pkt_builder.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_axis_slice_chk.sv
dv/checkers/bru_axis_slice_bind.sv
dv/checkers/bru_dest_count_chk.sv
dv/checkers/bru_dest_count_bind.sv
dv/checkers/bru_pkt_builder_chk.sv
dv/checkers/bru_pkt_builder_bind.sv
dv/unit/builder/builder_model_pkg.sv
dv/unit/builder/tb_builder.sv
