rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
rtl/ingress/bru_ingress_write.v
rtl/ingress/bru_ingress_queue.v
rtl/ingress/bru_ingress_xoff.v
rtl/ingress/bru_ingress_cut.v
rtl/ingress/bru_ingress_read.v
rtl/ingress/bru_ingress.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_ingress_chk.sv
dv/checkers/bru_ingress_bind.sv
dv/unit/ingress/tb_ingress.sv
dv/checkers/bru_cover.sv
dv/checkers/bru_cover_bind.sv
