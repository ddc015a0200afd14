// Binds the loss monitor checkers into bru_loss_monitor and each of its destinations.
bind bru_loss_monitor bru_loss_monitor_chk loss_monitor_chk (
    .clk             (clk),
    .rst             (rst),
    .m_replay_valid  (m_replay_valid),
    .m_replay_ready  (m_replay_ready),
    .m_replay_dest   (m_replay_dest),
    .m_replay_restart(m_replay_restart),
    .m_halt_valid    (m_halt_valid),
    .m_halt_ready    (m_halt_ready),
    .m_halt_dest     (m_halt_dest),
    .m_halt_epoch    (m_halt_epoch),
    .m_failover_valid(m_failover_valid),
    .m_failover_dest (m_failover_dest),
    .m_session_valid (m_session_valid),
    .m_session_dest  (m_session_dest),
    .m_event_failover(m_event_failover),
    .m_event_halted  (m_event_halted),
    .m_stat_backoff  (m_stat_backoff)
);

bind bru_loss_monitor_dest bru_loss_monitor_dest_chk loss_monitor_dest_chk (
    .clk               (clk),
    .rst               (rst),
    .zero_pending_reg  (zero_pending_reg),
    .one_pending_reg   (one_pending_reg),
    .rate_reg          (rate_reg),
    .row_rate_reg      (row_rate_reg),
    .replay_pending_reg(replay_pending_reg),
    .halt_pending_reg  (halt_pending_reg),
    .restart_pending_reg(restart_pending_reg),
    .lock_valid_reg    (lock_valid_reg),
    .accept            (accept)
);
