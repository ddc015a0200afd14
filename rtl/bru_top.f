rtl/lib/bru_axis_fork.v
rtl/lib/bru_axis_slice.v
rtl/lib/bru_csum_add.v
rtl/lib/bru_fifo.v
rtl/lib/bru_ram_1r1w.v
rtl/lib/bru_rotator.v
rtl/lib/bru_rr_arbiter.v
rtl/lib/bru_dest_count.v
rtl/alloc/bru_slot_alloc.v
rtl/alloc/bru_slot_alloc_free_list.v
rtl/alloc/bru_slot_alloc_refs.v
rtl/arp/bru_arp.v
rtl/arp/bru_arp_sender.v
rtl/arp/bru_arp_table.v
rtl/builder/bru_pkt_builder.v
rtl/builder/bru_pkt_builder_engine.v
rtl/builder/bru_pkt_builder_header.v
rtl/builder/bru_pkt_builder_inlet.v
rtl/builder/bru_pkt_builder_share.v
rtl/ctrl/bru_ctrl.v
rtl/ctrl/bru_ctrl_commit.v
rtl/ctrl/bru_ctrl_regs.v
rtl/ctrl/bru_ctrl_rows.v
rtl/ctrl/bru_stats.v
rtl/ingress/bru_ingress.v
rtl/ingress/bru_ingress_cut.v
rtl/ingress/bru_ingress_queue.v
rtl/ingress/bru_ingress_read.v
rtl/ingress/bru_ingress_write.v
rtl/ingress/bru_ingress_xoff.v
rtl/loss/bru_loss_monitor.v
rtl/loss/bru_loss_monitor_average.v
rtl/loss/bru_loss_monitor_step.v
rtl/memif/bru_mem_if.v
rtl/memif/bru_mem_if_arbiter.v
rtl/memif/bru_mem_if_lost_slots.v
rtl/memif/bru_mem_if_read_issue.v
rtl/memif/bru_mem_if_read_return.v
rtl/memif/bru_mem_if_retx_queue.v
rtl/memif/bru_mem_if_write_buffer.v
rtl/memif/bru_mem_if_write_issue.v
rtl/memif/bru_mem_if_write_response.v
rtl/rxparse/bru_rx_parser.v
rtl/sched/bru_egress_sched.v
rtl/sched/bru_egress_sched_history.v
rtl/sched/bru_egress_sched_intake.v
rtl/sched/bru_egress_sched_pace.v
rtl/sched/bru_egress_sched_share.v
rtl/sched/bru_egress_sched_sweep.v
rtl/sched/bru_egress_sched_weight_sum.v
rtl/splicer/bru_splicer.v
rtl/splicer/bru_splicer_choice.v
rtl/splicer/bru_splicer_output.v
rtl/splicer/bru_splicer_realign.v
rtl/splicer/bru_splicer_reserve.v
rtl/splicer/bru_splicer_tag.v
rtl/timer/bru_rtt.v
rtl/timer/bru_timer_wheel.v
rtl/timer/bru_timer_wheel_lists.v
rtl/timer/bru_timer_wheel_buckets.v
rtl/timer/bru_timer_wheel_node_ram.v
rtl/window/bru_window.v
rtl/window/bru_window_ack.v
rtl/window/bru_window_intake.v
rtl/window/bru_window_modify.v
rtl/window/bru_window_pipe.v
rtl/window/bru_window_pump.v
rtl/window/bru_window_sweep.v
rtl/top/bru_top.v
