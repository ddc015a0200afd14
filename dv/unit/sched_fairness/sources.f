+incdir+dv/unit/sched
-f dv/unit/sched/sched_design.f
dv/unit/sched_fairness/tb_sched_fairness.sv
