+incdir+dv/unit/sched
-f dv/unit/sched/sched_design.f
dv/unit/sched/tb_sched.sv
