// Tick spacing, rate and pending-sample assertions for the loss monitor's step scan and averages.
module bru_loss_monitor_step_chk #(
    parameter NUM_DESTS = 32
) (
    input logic        clk,
    input logic        rst,
    input logic        s_tick,
    input logic        visit_valid_reg,
    input logic        visit_stale_reg,
    input logic        visit_backed_reg,
    input logic [15:0] visit_rate_reg,
    input logic [15:0] visit_row_rate_reg
);

  // TICK SPACING
  // The scan holds one pending tick per destination and visits each destination once per
  // NUM_DESTS cycles, so a second tick within NUM_DESTS + 1 cycles would be lost.
  ticks_apart :
  assert property (@(posedge clk) disable iff (rst) s_tick |=> !s_tick [* NUM_DESTS + 1]);

  // RATE BOUNDS
  // A visit that is not stale reads a consistent entry: the rate at most the row's rate, and
  // the backed-off bit set exactly when it is below.
  rate_at_most_row :
  assert property (@(posedge clk) disable iff (rst)
      visit_valid_reg && !visit_stale_reg |-> visit_rate_reg <= visit_row_rate_reg);

  backed_below_row :
  assert property (@(posedge clk) disable iff (rst)
      visit_valid_reg && !visit_stale_reg |->
      visit_backed_reg == (visit_rate_reg != visit_row_rate_reg));

endmodule

// Pending-sample assertion for one destination's loss average.
module bru_loss_monitor_average_chk (
    input logic        clk,
    input logic        rst,
    input logic [11:0] zero_pending_reg
);

  // NO SAMPLE IS LOST
  zero_pending_room :
  assert property (@(posedge clk) disable iff (rst) zero_pending_reg != 12'hfff);

endmodule
