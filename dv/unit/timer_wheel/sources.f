rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_rr_arbiter.v
rtl/timer/bru_timer_wheel_lists.v
rtl/timer/bru_timer_wheel_buckets.v
rtl/timer/bru_timer_wheel_node_ram.v
rtl/timer/bru_timer_wheel.v
dv/checkers/bru_timer_wheel_chk.sv
dv/checkers/bru_timer_wheel_bind.sv
dv/unit/timer_wheel/tb_timer_wheel.sv
