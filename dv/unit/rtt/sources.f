rtl/timer/bru_rtt.v
dv/checkers/bru_rtt_chk.sv
dv/checkers/bru_rtt_bind.sv
dv/unit/rtt/tb_rtt.sv
