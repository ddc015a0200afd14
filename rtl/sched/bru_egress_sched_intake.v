// Per-destination intake and retransmit token buckets in wire bytes, filled on the microsecond tick.
module bru_egress_sched_intake #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter RATE_W = 16,
    parameter BURST_W = 16,
    parameter WIRE_W = 14,
    parameter [WIRE_W-1:0] RETX_DEPTH = 9038
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         s_tick,
    input  wire [ NUM_DESTS*RATE_W-1:0] s_rate,
    input  wire [NUM_DESTS*BURST_W-1:0] s_burst,
    input  wire [ NUM_DESTS*RATE_W-1:0] s_retx_rate,
    input  wire                         s_start_valid,
    input  wire [     DEST_INDEX_W-1:0] s_start_dest,
    input  wire                         s_refill_valid,
    input  wire [     DEST_INDEX_W-1:0] s_refill_dest,
    input  wire                         s_apply_valid,
    input  wire                         s_apply_new,
    input  wire [     DEST_INDEX_W-1:0] s_apply_dest,
    input  wire [           WIRE_W-1:0] s_apply_wire,
    output wire                         m_apply_ready,
    input  wire                         s_pop_valid,
    input  wire [     DEST_INDEX_W-1:0] s_pop_dest,
    input  wire [           WIRE_W-1:0] s_pop_wire,
    input  wire [        NUM_DESTS-1:0] s_want,
    input  wire                         s_grant_valid,
    input  wire [     DEST_INDEX_W-1:0] s_grant_dest,
    output wire [        NUM_DESTS-1:0] m_credit,
    output wire [        NUM_DESTS-1:0] m_pop_credit
);

  // PARAMETERS
  // A level holds a full bucket plus one fill, and charges that never wait saturate at
  // the most negative level.
  localparam LEVEL_W = BURST_W + 2;
  localparam [LEVEL_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_W - 1) {1'b0}}};
  localparam [LEVEL_W-1:0] RETX_FULL = {{(LEVEL_W - WIRE_W) {1'b0}}, RETX_DEPTH};
  localparam [RATE_W-1:0] RATE_ZERO = 0;
  localparam TURN_W = 3;
  localparam [TURN_W-1:0] TURN_ZERO = 0;
  localparam [TURN_W-1:0] TURN_ONE = 1;
  localparam [TURN_W-1:0] TURN_MAX = {TURN_W{1'b1}};

  // CHARGE AND FILL ORDER
  // The buckets take one change per cycle. A pop is a pulse and always goes first, the
  // tick waits behind it, and a cut charge waits behind both. Pops of one port are far
  // apart, so a tick waits a few cycles at most.
  reg  tick_wait_reg;

  wire tick_go = tick_wait_reg && !s_pop_valid;

  always @(posedge clk) begin
    if (rst) begin
      tick_wait_reg <= 1'b0;
    end else if (s_tick) begin
      tick_wait_reg <= 1'b1;
    end else if (tick_go) begin
      tick_wait_reg <= 1'b0;
    end
  end

  // A refill takes the cycle too, so no cut charge is lost under it.
  assign m_apply_ready = !tick_go && !s_pop_valid && !s_refill_valid;

  wire charge_valid = s_pop_valid || (s_apply_valid && s_apply_new && m_apply_ready);
  wire [DEST_INDEX_W-1:0] charge_dest = s_pop_valid ? s_pop_dest : s_apply_dest;
  wire [WIRE_W-1:0] charge_wire = s_pop_valid ? s_pop_wire : s_apply_wire;
  wire [LEVEL_W-1:0] charge = {{(LEVEL_W - WIRE_W) {1'b0}}, charge_wire};

  // LEVELS
  // A session start fills both buckets, a refill the intake bucket alone, a tick adds the
  // rates, a charge takes the wire bytes, and a level above its depth is cut back in the
  // next cycle without a charge. A pop charges both buckets, a cut only the intake bucket.
  // A pop of the destination in the cycle of its refill was popped before the new session
  // and is not charged to the intake bucket.
  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : slot
      localparam [DEST_INDEX_W-1:0] INDEX = dest;

      reg [LEVEL_W-1:0] level_reg;
      reg [LEVEL_W-1:0] retx_level_reg;
      reg [TURN_W-1:0] owed_reg;  // cuts owed before the next pop

      wire [RATE_W-1:0] retx_rate = s_retx_rate[dest*RATE_W+:RATE_W];
      wire [LEVEL_W-1:0] burst = {2'b00, s_burst[dest*BURST_W+:BURST_W]};
      wire [LEVEL_W-1:0] rate = {{(LEVEL_W - RATE_W) {1'b0}}, s_rate[dest*RATE_W+:RATE_W]};
      wire [LEVEL_W-1:0] retx_fill = {{(LEVEL_W - RATE_W) {1'b0}}, retx_rate};
      wire unlimited = retx_rate == RATE_ZERO;
      wire start_here = s_start_valid && s_start_dest == INDEX;
      wire refill_here = s_refill_valid && s_refill_dest == INDEX;
      wire charge_here = charge_valid && charge_dest == INDEX;
      wire pop_here = s_pop_valid && s_pop_dest == INDEX;
      wire grant_here = s_grant_valid && s_grant_dest == INDEX;

      wire [LEVEL_W:0] charged = {level_reg[LEVEL_W-1], level_reg} - {1'b0, charge};
      wire underflow = charged[LEVEL_W] != charged[LEVEL_W-1];
      wire over = $signed(level_reg) > $signed(burst);
      wire [LEVEL_W:0] retx_charged = {retx_level_reg[LEVEL_W-1], retx_level_reg} - {1'b0, charge};
      wire retx_underflow = retx_charged[LEVEL_W] != retx_charged[LEVEL_W-1];
      wire retx_over = $signed(retx_level_reg) > $signed(RETX_FULL);

      always @(posedge clk) begin
        if (rst) begin
          level_reg <= {LEVEL_W{1'b0}};
        end else if (start_here || refill_here) begin
          level_reg <= burst;
        end else if (charge_here) begin
          level_reg <= underflow ? LEVEL_MIN : charged[LEVEL_W-1:0];
        end else if (tick_go) begin
          level_reg <= over ? burst : level_reg + rate;
        end else if (over) begin
          level_reg <= burst;
        end
      end

      // A zero rate sets no retransmit limit, so the bucket is kept full.
      always @(posedge clk) begin
        if (rst) begin
          retx_level_reg <= {LEVEL_W{1'b0}};
        end else if (start_here) begin
          retx_level_reg <= RETX_FULL;
        end else if (pop_here && !unlimited) begin
          retx_level_reg <= retx_underflow ? LEVEL_MIN : retx_charged[LEVEL_W-1:0];
        end else if (tick_go) begin
          retx_level_reg <= (retx_over || unlimited) ? RETX_FULL : retx_level_reg + retx_fill;
        end else if (retx_over) begin
          retx_level_reg <= RETX_FULL;
        end
      end

      // TURNS
      // Each pop charged while the destination wants a cut is owed one cut, and pops wait
      // until the cuts are paid or the destination no longer wants one. A count rather
      // than a flag pays back the pops that slip through while the gate closes.
      always @(posedge clk) begin
        if (rst) begin
          owed_reg <= TURN_ZERO;
        end else if (start_here || !s_want[dest]) begin
          owed_reg <= TURN_ZERO;
        end else if (pop_here && !grant_here && owed_reg != TURN_MAX) begin
          owed_reg <= owed_reg + TURN_ONE;
        end else if (grant_here && !pop_here && owed_reg != TURN_ZERO) begin
          owed_reg <= owed_reg - TURN_ONE;
        end
      end

      assign m_credit[dest] = !level_reg[LEVEL_W-1];
      assign m_pop_credit[dest] = !level_reg[LEVEL_W-1] &&
          (!retx_level_reg[LEVEL_W-1] || unlimited) && owed_reg == TURN_ZERO;
    end
  endgenerate

endmodule
