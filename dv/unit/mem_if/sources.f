+incdir+dv/unit/mem_if
rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_fifo.v
rtl/memif/bru_mem_if_write_buffer.v
rtl/memif/bru_mem_if_write_issue.v
rtl/memif/bru_mem_if_write_response.v
rtl/memif/bru_mem_if_arbiter.v
rtl/memif/bru_mem_if_lost_slots.v
rtl/memif/bru_mem_if_read_issue.v
rtl/memif/bru_mem_if_read_return.v
rtl/memif/bru_mem_if_retx_queue.v
rtl/memif/bru_mem_if.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_mem_if_chk.sv
dv/checkers/bru_mem_if_bind.sv
dv/unit/mem_if/tb_mem_if.sv
