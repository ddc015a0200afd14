rtl/lib/bru_fifo.v
rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_rr_arbiter.v
rtl/lib/bru_dest_count.v
rtl/sched/bru_egress_sched_history.v
rtl/sched/bru_egress_sched_sweep.v
rtl/sched/bru_egress_sched_weight_sum.v
rtl/sched/bru_egress_sched_share.v
rtl/sched/bru_egress_sched_intake.v
rtl/sched/bru_egress_sched_pace.v
rtl/sched/bru_egress_sched.v
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_dest_count_chk.sv
dv/checkers/bru_dest_count_bind.sv
dv/checkers/bru_egress_sched_chk.sv
dv/checkers/bru_egress_sched_bind.sv
