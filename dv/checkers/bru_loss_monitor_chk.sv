// Handshake, pulse and reset assertions for bru_loss_monitor.
module bru_loss_monitor_chk (
    input logic       clk,
    input logic       rst,
    input logic       m_replay_valid,
    input logic       m_replay_ready,
    input logic [4:0] m_replay_dest,
    input logic       m_replay_restart,
    input logic       m_halt_valid,
    input logic       m_halt_ready,
    input logic [4:0] m_halt_dest,
    input logic [7:0] m_halt_epoch,
    input logic       m_failover_valid,
    input logic [4:0] m_failover_dest,
    input logic       m_session_valid,
    input logic [4:0] m_session_dest,
    input logic       m_event_failover,
    input logic       m_event_halted,
    input logic       m_stat_backoff
);

  // HANDSHAKES
  replay_held :
  assert property (@(posedge clk) disable iff (rst)
      m_replay_valid && !m_replay_ready |=> m_replay_valid && $stable(
      m_replay_dest
  ) && $stable(
      m_replay_restart
  ));

  halt_held :
  assert property (@(posedge clk) disable iff (rst)
      m_halt_valid && !m_halt_ready |=> m_halt_valid && $stable(
      m_halt_dest
  ) && $stable(
      m_halt_epoch
  ));

  // TAKE PULSES
  failover_at_take :
  assert property (@(posedge clk) disable iff (rst)
      m_replay_valid && m_replay_ready && !m_replay_restart |->
      m_failover_valid && (m_failover_dest == m_replay_dest));

  failover_only_at_take :
  assert property (@(posedge clk) disable iff (rst)
      m_failover_valid |-> m_replay_valid && m_replay_ready && !m_replay_restart);

  session_at_every_take :
  assert property (@(posedge clk) disable iff (rst)
      (m_session_valid == (m_replay_valid && m_replay_ready)) &&
      (!m_session_valid || (m_session_dest == m_replay_dest)));

  halted_after_halt :
  assert property (@(posedge clk) disable iff (rst) m_event_halted |-> $past(
      m_halt_valid && m_halt_ready
  ));

  // RESET
  quiet_after_reset :
  assert property (@(posedge clk)
      rst |=> !m_replay_valid && !m_halt_valid && !m_failover_valid && !m_session_valid &&
          !m_event_failover && !m_event_halted && !m_stat_backoff);

endmodule
