// Port token bucket in wire bytes with a fixed-point fill every clock cycle.
module bru_egress_sched_pace #(
    parameter CLK_MHZ = 533,
    parameter WIRE_W  = 14
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_rate_25g,
    input  wire              s_reserve_valid,
    input  wire [WIRE_W-1:0] s_reserve_bytes,
    input  wire              s_result_valid,
    input  wire              s_result_ok,
    input  wire [WIRE_W-1:0] s_result_bytes,
    input  wire [WIRE_W-1:0] s_result_reserved,
    input  wire              s_retx_valid,
    input  wire [WIRE_W-1:0] s_retx_bytes,
    output wire              m_credit
);

  `include "bru_defs.vh"

  // PARAMETERS
  // The fill per cycle is the port rate in bytes per microsecond over CLK_MHZ, with
  // FRACTION fraction bits, rounded to the nearest step (an error below 10^-5).
  localparam FRACTION = 14;
  localparam BUCKET_W = 32;
  localparam CHARGE_W = WIRE_W + 3;  // signed sum of three charges
  localparam RATE_25G_BYTES = 3125;  // per microsecond
  localparam RATE_10G_BYTES = 1250;
  localparam FRAME_BYTES = BRU_MAX_PAYLOAD + BRU_WIRE_OVERHEAD;
  localparam [BUCKET_W-1:0] FILL_25G = ((RATE_25G_BYTES << FRACTION) + CLK_MHZ / 2) / CLK_MHZ;
  localparam [BUCKET_W-1:0] FILL_10G = ((RATE_10G_BYTES << FRACTION) + CLK_MHZ / 2) / CLK_MHZ;
  localparam [BUCKET_W-1:0] BUCKET_ZERO = 0;
  localparam [CHARGE_W-1:0] CHARGE_ZERO = 0;
  // The bucket holds one maximum frame of credit. The floor only bounds retransmission debt.
  localparam [BUCKET_W-1:0] DEPTH = FRAME_BYTES << FRACTION;
  localparam [BUCKET_W-1:0] FLOOR = -((4 * FRAME_BYTES) << FRACTION);

  // CHARGES
  // A grant takes the last wire length of its destination at once, so a second grant
  // cannot spend the same credit while the cut is in flight. The cut result then charges
  // the difference to the real length, or gives the whole amount back for a refusal.
  reg  [CHARGE_W-1:0] reserve_part_reg;
  reg  [CHARGE_W-1:0] result_part_reg;
  reg  [CHARGE_W-1:0] retx_part_reg;
  reg  [CHARGE_W-1:0] charge_reg;

  wire [CHARGE_W-1:0] reserved = {{(CHARGE_W - WIRE_W) {1'b0}}, s_result_reserved};

  always @(posedge clk) begin
    if (rst) begin
      reserve_part_reg <= CHARGE_ZERO;
      result_part_reg  <= CHARGE_ZERO;
      retx_part_reg    <= CHARGE_ZERO;
      charge_reg       <= CHARGE_ZERO;
    end else begin
      reserve_part_reg <= s_reserve_valid ?
          {{(CHARGE_W - WIRE_W) {1'b0}}, s_reserve_bytes} : CHARGE_ZERO;
      if (s_result_valid && s_result_ok) begin
        result_part_reg <= {{(CHARGE_W - WIRE_W) {1'b0}}, s_result_bytes} - reserved;
      end else if (s_result_valid) begin
        result_part_reg <= CHARGE_ZERO - reserved;
      end else begin
        result_part_reg <= CHARGE_ZERO;
      end
      retx_part_reg <= s_retx_valid ? {{(CHARGE_W - WIRE_W) {1'b0}}, s_retx_bytes} : CHARGE_ZERO;
      charge_reg <= reserve_part_reg + result_part_reg + retx_part_reg;
    end
  end

  // FILL
  reg [BUCKET_W-1:0] bucket_reg;
  reg [BUCKET_W-1:0] delta_reg;
  reg rate_25g_reg;

  wire [BUCKET_W-1:0] fill = rate_25g_reg ? FILL_25G : FILL_10G;
  wire [BUCKET_W-1:0] charge = {
    {(BUCKET_W - CHARGE_W - FRACTION) {charge_reg[CHARGE_W-1]}}, charge_reg, {FRACTION{1'b0}}
  };
  wire full = $signed(bucket_reg) >= $signed(DEPTH);
  wire drained = $signed(bucket_reg) < $signed(FLOOR);

  always @(posedge clk) begin
    if (rst) begin
      rate_25g_reg <= 1'b0;
      delta_reg    <= BUCKET_ZERO;
      bucket_reg   <= BUCKET_ZERO;
    end else begin
      rate_25g_reg <= s_rate_25g;
      delta_reg    <= fill - charge;
      if (full) begin
        bucket_reg <= DEPTH + delta_reg;
      end else if (drained) begin
        bucket_reg <= FLOOR + delta_reg;
      end else begin
        bucket_reg <= bucket_reg + delta_reg;
      end
    end
  end

  assign m_credit = !bucket_reg[BUCKET_W-1];

endmodule
