rtl/lib/bru_rr_arbiter.v
rtl/lib/bru_ram_1r1w.v
rtl/arp/bru_arp_sender.v
rtl/arp/bru_arp_table.v
rtl/arp/bru_arp.v
dv/checkers/bru_arp_chk.sv
dv/checkers/bru_arp_bind.sv
dv/checkers/bru_arp_table_chk.sv
dv/checkers/bru_arp_table_bind.sv
dv/unit/arp/tb_arp.sv
