rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
rtl/rxparse/bru_rx_parser.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_rx_parser_chk.sv
dv/checkers/bru_rx_parser_bind.sv
dv/unit/rx_parser/tb_rx_parser.sv
