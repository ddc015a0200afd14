// Binds the timer wheel checker into every bru_timer_wheel.
bind bru_timer_wheel bru_timer_wheel_chk #(
    .NUM_SLOTS(NUM_SLOTS),
    .ARM_LANES(ARM_LANES),
    .BUCKETS  (704)
) timer_wheel_chk (
    .clk           (clk),
    .rst           (rst),
    .s_time_us     (s_time_us),
    .s_arm_ready   (s_arm_ready),
    .s_cancel_ready(s_cancel_ready),
    .m_expire_valid(m_expire_valid),
    .m_expire_ready(m_expire_ready),
    .m_expire_slot (m_expire_slot),
    .m_expire_dest (m_expire_dest),
    .m_expire_pos  (m_expire_pos),
    .m_expire_epoch(m_expire_epoch),
    .clearing      (lists.clear_reg),
    .wheel_time    (lists.wheel_time_reg),
    .stage1_op     (lists.s1_op_reg),
    .stage1_node   (lists.s1_node_reg),
    .stage1_bucket (lists.s1_bucket_reg),
    .due_bucket    (lists.due_bucket),
    .remove_is_head(lists.remove_is_head),
    .unlink        (lists.s1_unlink),
    .add_bucket    (lists.add_bucket),
    .add_active    (lists.add_active),
    .occupied      (lists.occupied_reg),
    .queue_count   (queue_count_reg),
    .queue_push    (pop_valid)
);
