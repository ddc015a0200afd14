+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top/env
+incdir+dv/top/tests
dv/tb/bru_regs_pkg.sv
dv/top/env/bru_tb_ifs.sv
dv/top/env/bru_tb_pkg.sv
dv/top/tests/bru_top_tests_pkg.sv
dv/checkers/bru_top_chk.sv
dv/checkers/bru_top_bind.sv
dv/checkers/bru_arp_chk.sv
dv/checkers/bru_arp_table_chk.sv
dv/checkers/bru_axis_slice_chk.sv
dv/checkers/bru_ctrl_chk.sv
dv/checkers/bru_dest_count_chk.sv
dv/checkers/bru_egress_sched_chk.sv
dv/checkers/bru_fifo_chk.sv
dv/checkers/bru_ingress_chk.sv
dv/checkers/bru_loss_monitor_chk.sv
dv/checkers/bru_loss_monitor_step_chk.sv
dv/checkers/bru_mem_if_chk.sv
dv/checkers/bru_pkt_builder_chk.sv
dv/checkers/bru_rr_arbiter_chk.sv
dv/checkers/bru_rtt_chk.sv
dv/checkers/bru_rx_parser_chk.sv
dv/checkers/bru_slot_alloc_chk.sv
dv/checkers/bru_splicer_chk.sv
dv/checkers/bru_timer_wheel_chk.sv
dv/checkers/bru_window_chk.sv
dv/checkers/bru_cover.sv
dv/checkers/bru_arp_bind.sv
dv/checkers/bru_arp_table_bind.sv
dv/checkers/bru_axis_slice_bind.sv
dv/checkers/bru_cover_bind.sv
dv/checkers/bru_ctrl_bind.sv
dv/checkers/bru_dest_count_bind.sv
dv/checkers/bru_egress_sched_bind.sv
dv/checkers/bru_fifo_bind.sv
dv/checkers/bru_ingress_bind.sv
dv/checkers/bru_loss_monitor_bind.sv
dv/checkers/bru_mem_if_bind.sv
dv/checkers/bru_pkt_builder_bind.sv
dv/checkers/bru_rr_arbiter_bind.sv
dv/checkers/bru_rtt_bind.sv
dv/checkers/bru_rx_parser_bind.sv
dv/checkers/bru_slot_alloc_bind.sv
dv/checkers/bru_splicer_bind.sv
dv/checkers/bru_timer_wheel_bind.sv
dv/checkers/bru_window_bind.sv
dv/top/tb_top.sv
-f rtl/bru_top.f
