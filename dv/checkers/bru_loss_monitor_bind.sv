// Binds the loss monitor checkers into bru_loss_monitor, its step scan and each loss average.
bind bru_loss_monitor bru_loss_monitor_chk #(
    .NUM_DESTS(NUM_DESTS)
) loss_monitor_chk (
    .clk                    (clk),
    .rst                    (rst),
    .cfg_dest_we            (cfg_dest_we),
    .cfg_dest_index         (cfg_dest_index),
    .cfg_dest_enable        (cfg_dest_enable),
    .cfg_dest_restart       (cfg_dest_restart),
    .s_dest_state           (s_dest_state),
    .s_dead_valid           (s_dead_valid),
    .s_dead_dest            (s_dead_dest),
    .s_dead_epoch           (s_dead_epoch),
    .epoch_reg              (epoch_reg),
    .enable_reg             (enable_reg),
    .replay_pending_reg     (replay_pending_reg),
    .restart_pending_reg    (restart_pending_reg),
    .halt_pending_reg       (halt_pending_reg),
    .m_replay_valid         (m_replay_valid),
    .m_replay_ready         (m_replay_ready),
    .m_replay_dest          (m_replay_dest),
    .m_replay_restart       (m_replay_restart),
    .m_halt_valid           (m_halt_valid),
    .m_halt_ready           (m_halt_ready),
    .m_halt_dest            (m_halt_dest),
    .m_halt_epoch           (m_halt_epoch),
    .m_failover_valid       (m_failover_valid),
    .m_failover_dest        (m_failover_dest),
    .m_session_valid        (m_session_valid),
    .m_session_dest         (m_session_dest),
    .m_restart_taken_valid  (m_restart_taken_valid),
    .m_restart_taken_dest   (m_restart_taken_dest),
    .m_restart_refused_valid(m_restart_refused_valid),
    .m_restart_refused_dest (m_restart_refused_dest),
    .m_event_failover       (m_event_failover),
    .m_event_halted         (m_event_halted),
    .m_stat_backoff         (m_stat_backoff)
);

bind bru_loss_monitor_step bru_loss_monitor_step_chk #(
    .NUM_DESTS(NUM_DESTS)
) loss_monitor_step_chk (
    .clk         (clk),
    .rst         (rst),
    .s_tick            (s_tick),
    .visit_valid_reg   (visit_valid_reg),
    .visit_stale_reg   (visit_stale_reg),
    .visit_backed_reg  (visit_backed_reg),
    .visit_rate_reg    (visit_rate_reg),
    .visit_row_rate_reg(visit_row_rate_reg)
);

bind bru_loss_monitor_average bru_loss_monitor_average_chk loss_monitor_average_chk (
    .clk             (clk),
    .rst             (rst),
    .zero_pending_reg(zero_pending_reg)
);
