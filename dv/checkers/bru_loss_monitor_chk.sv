// Handshake, pulse, epoch and reset assertions for bru_loss_monitor.
module bru_loss_monitor_chk #(
    parameter NUM_DESTS = 32
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   cfg_dest_we,
    input logic [            4:0] cfg_dest_index,
    input logic                   cfg_dest_enable,
    input logic                   cfg_dest_restart,
    input logic [NUM_DESTS*3-1:0] s_dest_state,
    input logic                   s_dead_valid,
    input logic [            4:0] s_dead_dest,
    input logic [            7:0] s_dead_epoch,
    input logic [NUM_DESTS*8-1:0] epoch_reg,
    input logic [  NUM_DESTS-1:0] enable_reg,
    input logic [  NUM_DESTS-1:0] replay_pending_reg,
    input logic [  NUM_DESTS-1:0] restart_pending_reg,
    input logic [  NUM_DESTS-1:0] halt_pending_reg,
    input logic                   m_replay_valid,
    input logic                   m_replay_ready,
    input logic [            4:0] m_replay_dest,
    input logic                   m_replay_restart,
    input logic                   m_halt_valid,
    input logic                   m_halt_ready,
    input logic [            4:0] m_halt_dest,
    input logic [            7:0] m_halt_epoch,
    input logic                   m_failover_valid,
    input logic [            4:0] m_failover_dest,
    input logic                   m_session_valid,
    input logic [            4:0] m_session_dest,
    input logic                   m_restart_taken_valid,
    input logic [            4:0] m_restart_taken_dest,
    input logic                   m_restart_refused_valid,
    input logic [            4:0] m_restart_refused_dest,
    input logic                   m_event_failover,
    input logic                   m_event_halted,
    input logic                   m_stat_backoff
);

  wire take = m_replay_valid && m_replay_ready;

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
  // Every take gives a session pulse in the next cycle, a failover's take a failover pulse
  // and a restart's take a restart pulse, each naming the destination of the take.
  session_after_take :
  assert property (@(posedge clk) disable iff (rst)
      take |=> m_session_valid && (m_session_dest == $past(
      m_replay_dest
  )));

  session_only_after_take :
  assert property (@(posedge clk) disable iff (rst) m_session_valid |-> $past(take));

  failover_after_take :
  assert property (@(posedge clk) disable iff (rst)
      take && !m_replay_restart |=> m_failover_valid && !m_restart_taken_valid &&
          (m_failover_dest == $past(
      m_replay_dest
  )));

  restart_after_take :
  assert property (@(posedge clk) disable iff (rst)
      take && m_replay_restart |=> m_restart_taken_valid && !m_failover_valid &&
          (m_restart_taken_dest == $past(
      m_replay_dest
  )));

  failover_only_after_take :
  assert property (@(posedge clk) disable iff (rst)
      m_failover_valid || m_restart_taken_valid |-> $past(take));

  halted_after_halt :
  assert property (@(posedge clk) disable iff (rst) m_event_halted |-> $past(
      m_halt_valid && m_halt_ready
  ));

  // RESTART ANSWERS
  // A restart row that finds its destination out of HALTED is refused three cycles after
  // its write, and nothing else is refused. Control ends its restart on the refusal.
  wire row_refused = cfg_dest_we && cfg_dest_restart &&
      !(cfg_dest_enable && s_dest_state[cfg_dest_index*3+:3] == 3'd4);

  refused_after_row :
  assert property (@(posedge clk) disable iff (rst)
      row_refused |-> ##3 m_restart_refused_valid && (m_restart_refused_dest == $past(
      cfg_dest_index, 3
  )));

  refused_only_after_row :
  assert property (@(posedge clk) disable iff (rst)
      m_restart_refused_valid |-> $past(row_refused, 3));

  // EPOCHS
  // The monitor counts the epoch itself, so a dead report of an enabled destination carries
  // its epoch or, in flight across a take, the one before it. Any other epoch means the
  // window's epoch and this count have parted.
  for (genvar d = 0; d < NUM_DESTS; d++) begin : dest
    dead_epoch_known :
    assert property (@(posedge clk) disable iff (rst)
        s_dead_valid && (s_dead_dest == d) && enable_reg[d] |->
        (s_dead_epoch == epoch_reg[d*8+:8]) || (s_dead_epoch == epoch_reg[d*8+:8] - 8'd1));

    // one outcome per report
    replay_or_halt :
    assert property (@(posedge clk) disable iff (rst)
        !(replay_pending_reg[d] && halt_pending_reg[d]));

    restart_replaces_failover :
    assert property (@(posedge clk) disable iff (rst)
        !(replay_pending_reg[d] && restart_pending_reg[d]));
  end

  // RESET
  quiet_after_reset :
  assert property (@(posedge clk)
      rst |=> !m_replay_valid && !m_halt_valid && !m_failover_valid && !m_session_valid &&
          !m_restart_taken_valid && !m_restart_refused_valid && !m_event_failover &&
          !m_event_halted && !m_stat_backoff);

endmodule
