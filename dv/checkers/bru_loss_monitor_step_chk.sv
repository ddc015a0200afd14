// Tick spacing, rate and pending-sample assertions for the loss monitor's step scan and averages.
module bru_loss_monitor_step_chk #(
    parameter NUM_DESTS = 32
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_tick,
    input logic [NUM_DESTS*16-1:0] rate_reg,
    input logic [NUM_DESTS*16-1:0] row_rate_reg,
    input logic [   NUM_DESTS-1:0] backed_reg
);

  // TICK SPACING
  // The scan holds one pending tick per destination and visits each destination once per
  // NUM_DESTS cycles, so a second tick within NUM_DESTS + 1 cycles would be lost.
  ticks_apart :
  assert property (@(posedge clk) disable iff (rst) s_tick |=> !s_tick [* NUM_DESTS + 1]);

  // RATE BOUNDS
  for (genvar d = 0; d < NUM_DESTS; d++) begin : dest
    rate_at_most_row :
    assert property (@(posedge clk) disable iff (rst)
        rate_reg[d*16+:16] <= row_rate_reg[d*16+:16]);

    backed_below_row :
    assert property (@(posedge clk) disable iff (rst)
        backed_reg[d] == (rate_reg[d*16+:16] != row_rate_reg[d*16+:16]));
  end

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
