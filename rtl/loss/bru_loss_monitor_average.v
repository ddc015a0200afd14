// Moving loss average of one destination, one sample per cycle.
module bru_loss_monitor_average (
    clk,
    rst,
    clear,
    sent_count,
    expiry,
    loss
);

  // PARAMETERS
  localparam LOSS_W = 16;
  localparam SENT_W = 3;
  localparam ZERO_W = 12;  // waiting transmissions
  localparam CEIL_W = LOSS_W - 6;
  localparam [ZERO_W-1:0] ZERO_FULL = {ZERO_W{1'b1}};
  localparam [LOSS_W-1:0] ONE_STEP = 16'd1024;

  // PORTS
  input wire clk;
  input wire rst;
  input wire clear;
  input wire [SENT_W-1:0] sent_count;
  input wire expiry;
  output wire [LOSS_W-1:0] loss;

  // WAITING SAMPLES
  // Expiries come at most one per cycle and one is applied per cycle ahead of any
  // transmission, so a single bit holds the waiting expiry.
  reg [ZERO_W-1:0] zero_pending_reg;
  reg one_pending_reg;
  reg [LOSS_W-1:0] loss_reg;

  wire take_one = one_pending_reg;
  wire take_zero = !take_one && (zero_pending_reg != {ZERO_W{1'b0}});
  wire [ZERO_W:0] zero_sum = {1'b0, zero_pending_reg} + {{(ZERO_W - SENT_W + 1) {1'b0}}, sent_count} -
      {{ZERO_W{1'b0}}, take_zero};

  // L += ((sample << 16) - L) >> 6 with an arithmetic shift: a sample takes ceil(L / 64) off
  // and a sample of 1 adds 1024.
  wire [CEIL_W:0] loss_ceil = {1'b0, loss_reg[LOSS_W-1:6]} +
      {{CEIL_W{1'b0}}, loss_reg[5:0] != 6'd0};
  wire [LOSS_W-1:0] loss_less = loss_reg - {{(LOSS_W - CEIL_W - 1) {1'b0}}, loss_ceil};
  wire [LOSS_W-1:0] loss_next = take_one ? loss_less + ONE_STEP : loss_less;

  always @(posedge clk) begin
    if (rst || clear) begin
      zero_pending_reg <= {ZERO_W{1'b0}};
      one_pending_reg  <= 1'b0;
      loss_reg         <= {LOSS_W{1'b0}};
    end else begin
      zero_pending_reg <= zero_sum[ZERO_W] ? ZERO_FULL : zero_sum[ZERO_W-1:0];
      one_pending_reg  <= expiry;
      if (take_one || take_zero) begin
        loss_reg <= loss_next;
      end
    end
  end

  assign loss = loss_reg;

endmodule
