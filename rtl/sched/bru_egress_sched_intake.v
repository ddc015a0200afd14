// Per-destination intake token buckets in wire bytes, filled on the microsecond tick.
module bru_egress_sched_intake #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter RATE_W = 16,
    parameter BURST_W = 16,
    parameter WIRE_W = 14
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         s_tick,
    input  wire [ NUM_DESTS*RATE_W-1:0] s_rate,
    input  wire [NUM_DESTS*BURST_W-1:0] s_burst,
    input  wire                         s_start_valid,
    input  wire [     DEST_INDEX_W-1:0] s_start_dest,
    input  wire                         s_apply_valid,
    input  wire [     DEST_INDEX_W-1:0] s_apply_dest,
    input  wire [           WIRE_W-1:0] s_apply_wire,
    output wire                         m_apply_ready,
    output wire [        NUM_DESTS-1:0] m_credit
);

  // PARAMETERS
  // A level holds a full bucket plus one fill, and retransmission charges that never
  // wait saturate at the most negative level.
  localparam LEVEL_W = BURST_W + 2;
  localparam [LEVEL_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_W - 1) {1'b0}}};

  // FILL
  // The tick adds every rate in one cycle, so a charge waits for that cycle.
  reg tick_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_reg <= 1'b0;
    end else begin
      tick_reg <= s_tick;
    end
  end

  assign m_apply_ready = !tick_reg;

  // LEVELS
  // A session start fills the bucket, a tick adds the rate, a charge takes the wire
  // bytes, and a level above the burst is cut back in the next cycle without a charge.
  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : slot
      localparam [DEST_INDEX_W-1:0] INDEX = dest;

      reg [LEVEL_W-1:0] level_reg;

      wire [LEVEL_W-1:0] burst = {2'b00, s_burst[dest*BURST_W+:BURST_W]};
      wire [LEVEL_W-1:0] rate = {{(LEVEL_W - RATE_W) {1'b0}}, s_rate[dest*RATE_W+:RATE_W]};
      wire [  LEVEL_W:0] charged = {level_reg[LEVEL_W-1], level_reg} -
          {{(LEVEL_W + 1 - WIRE_W) {1'b0}}, s_apply_wire};
      wire underflow = charged[LEVEL_W] != charged[LEVEL_W-1];
      wire over = $signed(level_reg) > $signed(burst);

      always @(posedge clk) begin
        if (rst) begin
          level_reg <= {LEVEL_W{1'b0}};
        end else if (s_start_valid && s_start_dest == INDEX) begin
          level_reg <= burst;
        end else if (tick_reg) begin
          level_reg <= over ? burst : level_reg + rate;
        end else if (s_apply_valid && s_apply_dest == INDEX) begin
          level_reg <= underflow ? LEVEL_MIN : charged[LEVEL_W-1:0];
        end else if (over) begin
          level_reg <= burst;
        end
      end

      assign m_credit[dest] = !level_reg[LEVEL_W-1];
    end
  endgenerate

endmodule
