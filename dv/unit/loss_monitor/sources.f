+incdir+dv/unit/loss_monitor
rtl/lib/bru_rr_arbiter.v
rtl/lib/bru_ram_1r1w.v
rtl/loss/bru_loss_monitor_average.v
rtl/loss/bru_loss_monitor_step.v
rtl/loss/bru_loss_monitor.v
dv/checkers/bru_loss_monitor_chk.sv
dv/checkers/bru_loss_monitor_step_chk.sv
dv/checkers/bru_loss_monitor_bind.sv
dv/unit/loss_monitor/tb_loss_monitor.sv
