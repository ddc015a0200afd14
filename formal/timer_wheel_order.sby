[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D TIMER_WHEEL_ORDER -I . bru_ram_1r1w.v bru_rr_arbiter.v bru_timer_wheel_buckets.v bru_timer_wheel_node_ram.v bru_timer_wheel_lists.v bru_timer_wheel.v bru_timer_wheel_formal.sv --top bru_timer_wheel_formal
prep -top bru_timer_wheel_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../rtl/include/bru_defs.vh
../rtl/include/bru_regs.vh
../rtl/lib/bru_ram_1r1w.v
../rtl/lib/bru_rr_arbiter.v
../rtl/timer/bru_timer_wheel_buckets.v
../rtl/timer/bru_timer_wheel_node_ram.v
../rtl/timer/bru_timer_wheel_lists.v
../rtl/timer/bru_timer_wheel.v
bru_timer_wheel_formal.sv
