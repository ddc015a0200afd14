+incdir+dv/unit/sched
dv/unit/sched/sched_rule_model.sv
dv/unit/sched_rule/tb_sched_rule.sv
