+incdir+dv/unit/sched
-f dv/unit/sched/sched_design.f
dv/unit/sched_rule/tb_sched_rule.sv
