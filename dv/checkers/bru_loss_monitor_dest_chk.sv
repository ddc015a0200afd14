// Pending-sample, rate and request assertions for one destination of bru_loss_monitor.
module bru_loss_monitor_dest_chk (
    input logic        clk,
    input logic        rst,
    input logic [11:0] zero_pending_reg,
    input logic [ 3:0] one_pending_reg,
    input logic [15:0] rate_reg,
    input logic [15:0] row_rate_reg,
    input logic        replay_pending_reg,
    input logic        halt_pending_reg,
    input logic        restart_pending_reg,
    input logic        lock_valid_reg,
    input logic        accept
);

  // NO SAMPLE IS LOST
  zero_pending_room :
  assert property (@(posedge clk) disable iff (rst) zero_pending_reg != 12'hfff);

  one_pending_room :
  assert property (@(posedge clk) disable iff (rst) one_pending_reg != 4'hf);

  // RATE BOUNDS
  rate_at_most_row :
  assert property (@(posedge clk) disable iff (rst) rate_reg <= row_rate_reg);

  // ONE OUTCOME PER REPORT
  replay_or_halt :
  assert property (@(posedge clk) disable iff (rst) !(replay_pending_reg && halt_pending_reg));

  restart_replaces_failover :
  assert property (@(posedge clk) disable iff (rst) !(replay_pending_reg && restart_pending_reg));

  accept_sets_lock :
  assert property (@(posedge clk) disable iff (rst) accept |=> lock_valid_reg);

endmodule
