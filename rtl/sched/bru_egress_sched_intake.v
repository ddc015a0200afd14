// Per-destination token buckets and the pop gate, filled on the microsecond tick.
module bru_egress_sched_intake #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter RATE_W = 16,
    parameter BURST_W = 16,
    parameter WIRE_W = 14,
    parameter PORT_FILL_W = 20,
    parameter FILL_W = 20,
    parameter DEPTH_W = 22,
    parameter CHARGE_W = 27,
    parameter PART_W = 32,
    parameter [WIRE_W-1:0] FRAME_MAX = 9038
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         s_tick,
    input  wire [ NUM_DESTS*RATE_W-1:0] s_rate,
    input  wire [NUM_DESTS*BURST_W-1:0] s_burst,
    input  wire [ NUM_DESTS*RATE_W-1:0] s_retx_rate,
    input  wire [ NUM_DESTS*FILL_W-1:0] s_part_fill,
    input  wire [NUM_DESTS*DEPTH_W-1:0] s_part_depth,
    input  wire [      PORT_FILL_W-1:0] s_port_fill,
    input  wire                         s_part_hold,
    input  wire                         s_start_valid,
    input  wire [     DEST_INDEX_W-1:0] s_start_dest,
    input  wire [          DEPTH_W-1:0] s_start_depth,
    input  wire                         s_refill_valid,
    input  wire [     DEST_INDEX_W-1:0] s_refill_dest,
    input  wire                         s_apply_valid,
    input  wire [     DEST_INDEX_W-1:0] s_apply_dest,
    input  wire [           WIRE_W-1:0] s_apply_wire,
    output wire                         m_apply_ready,
    input  wire                         s_pop_valid,
    input  wire [     DEST_INDEX_W-1:0] s_pop_dest,
    input  wire [           WIRE_W-1:0] s_pop_wire,
    input  wire                         s_pop_replay,
    input  wire                         s_expiry_valid,
    input  wire [     DEST_INDEX_W-1:0] s_expiry_dest,
    input  wire                         s_part_charge_valid,
    input  wire [     DEST_INDEX_W-1:0] s_part_charge_dest,
    input  wire [         CHARGE_W-1:0] s_part_charge,
    output wire [        NUM_DESTS-1:0] m_credit,
    output wire [        NUM_DESTS-1:0] m_pop_credit
);

  // PARAMETERS
  // An intake or rate level holds a full bucket plus one fill, and charges that never wait
  // saturate at the most negative level. A part level is in units of 1/V byte and stays far
  // from its range, since it ends at most a few charges below minus its depth. The port's
  // spare is counted in 1/256 byte.
  localparam LEVEL_W = BURST_W + 2;
  localparam [LEVEL_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_W - 1) {1'b0}}};
  localparam [LEVEL_W-1:0] FRAME_LEVEL = {{(LEVEL_W - WIRE_W) {1'b0}}, FRAME_MAX};
  localparam [LEVEL_W-1:0] OVERDRAFT_FLOOR = -FRAME_LEVEL;
  localparam SPARE_SHIFT = 8;
  localparam SPARE_W = WIRE_W + SPARE_SHIFT + 4;
  localparam [SPARE_W-1:0] SPARE_DEPTH = {{(SPARE_W - WIRE_W) {1'b0}}, FRAME_MAX} << SPARE_SHIFT;
  localparam [SPARE_W-1:0] SPARE_FLOOR = -(SPARE_DEPTH << 2);

  // CHARGE AND FILL ORDER
  // The byte buckets take one change per cycle. A pop is a pulse and always goes first,
  // the tick waits behind it, and a cut charge waits behind both. The part buckets take a
  // pop's charge one cycle later, and their tick waits behind that and while a row write
  // is still on its way to the fills. Pops of one port are far apart, so a tick waits a few
  // cycles at most.
  reg  tick_wait_reg;
  reg  part_tick_wait_reg;

  wire tick_go = tick_wait_reg && !s_pop_valid;
  wire part_tick_go = part_tick_wait_reg && !s_part_charge_valid && !s_part_hold;

  always @(posedge clk) begin
    if (rst) begin
      tick_wait_reg <= 1'b0;
    end else if (s_tick) begin
      tick_wait_reg <= 1'b1;
    end else if (tick_go) begin
      tick_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      part_tick_wait_reg <= 1'b0;
    end else if (s_tick) begin
      part_tick_wait_reg <= 1'b1;
    end else if (part_tick_go) begin
      part_tick_wait_reg <= 1'b0;
    end
  end

  // A refill takes the cycle too, so no cut charge is lost under it.
  assign m_apply_ready = !tick_go && !s_pop_valid && !s_refill_valid;

  wire charge_valid = s_pop_valid || (s_apply_valid && m_apply_ready);
  wire [DEST_INDEX_W-1:0] charge_dest = s_pop_valid ? s_pop_dest : s_apply_dest;
  wire [WIRE_W-1:0] charge_wire = s_pop_valid ? s_pop_wire : s_apply_wire;
  wire [LEVEL_W-1:0] charge = {{(LEVEL_W - WIRE_W) {1'b0}}, charge_wire};
  wire [LEVEL_W-1:0] pop_charge = {{(LEVEL_W - WIRE_W) {1'b0}}, s_pop_wire};
  wire [PART_W-1:0] part_charge = {{(PART_W - CHARGE_W) {1'b0}}, s_part_charge};

  // PORT SPARE
  // The port's share less every pop of the port, up to one maximum frame. While it is full
  // the share is going unused, and an expired frame whose part is spent may take it.
  reg [SPARE_W-1:0] spare_reg;

  wire [SPARE_W-1:0] spare_charge = {{(SPARE_W - WIRE_W) {1'b0}}, s_pop_wire} << SPARE_SHIFT;
  wire [SPARE_W-1:0] spare_fill = {{(SPARE_W - PORT_FILL_W) {1'b0}}, s_port_fill};
  wire [SPARE_W-1:0] spare_charged = spare_reg - spare_charge;
  wire spare_full = $signed(spare_reg) >= $signed(SPARE_DEPTH);
  wire spare_low = $signed(spare_charged) < $signed(SPARE_FLOOR);

  always @(posedge clk) begin
    if (rst) begin
      spare_reg <= {SPARE_W{1'b0}};
    end else if (s_pop_valid) begin
      spare_reg <= spare_low ? SPARE_FLOOR : spare_charged;
    end else if (tick_go) begin
      spare_reg <= spare_full ? SPARE_DEPTH : spare_reg + spare_fill;
    end else if (spare_full) begin
      spare_reg <= SPARE_DEPTH;
    end
  end

  // PART CHARGE
  // A pop is charged to its destination's part unless the part was spent and the spare let
  // it go, and a replay is never charged to it. A pop that slips through behind another is
  // charged like any other.
  reg part_owned_reg;
  wire [NUM_DESTS-1:0] part_open;

  always @(posedge clk) begin
    if (rst) begin
      part_owned_reg <= 1'b0;
    end else if (s_pop_valid) begin
      part_owned_reg <= !s_pop_replay && (part_open[s_pop_dest] || !spare_full);
    end
  end

  // LEVELS
  // A session start fills every bucket, a refill the intake bucket alone, a tick adds the
  // fills, and a charge takes the wire bytes. An intake or rate level above its depth is cut
  // back in the next cycle without a charge. A part level above its depth is cut back only
  // at a tick, because the depth of a new weight arrives up to 40 cycles after the session
  // start that fills the bucket to it. A pop of the destination in the cycle of its refill
  // was popped before the new session and is not charged to the intake bucket.
  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : slot
      localparam [DEST_INDEX_W-1:0] INDEX = dest;

      reg [LEVEL_W-1:0] level_reg;
      reg [LEVEL_W-1:0] rate_level_reg;
      reg [PART_W-1:0] part_level_reg;
      reg replay_reg;  // the last pop or refill was of a replay
      reg expired_reg;  // an expiry waits for its pop

      wire [LEVEL_W-1:0] burst = {2'b00, s_burst[dest*BURST_W+:BURST_W]};
      wire [LEVEL_W-1:0] rate = {{(LEVEL_W - RATE_W) {1'b0}}, s_rate[dest*RATE_W+:RATE_W]};
      wire [LEVEL_W-1:0] retx_rate = {
        {(LEVEL_W - RATE_W) {1'b0}}, s_retx_rate[dest*RATE_W+:RATE_W]
      };
      wire [PART_W-1:0] part_fill = {{(PART_W - FILL_W) {1'b0}}, s_part_fill[dest*FILL_W+:FILL_W]};
      wire [PART_W-1:0] part_depth = {
        {(PART_W - DEPTH_W) {1'b0}}, s_part_depth[dest*DEPTH_W+:DEPTH_W]
      };
      wire start_here = s_start_valid && s_start_dest == INDEX;
      wire refill_here = s_refill_valid && s_refill_dest == INDEX;
      wire charge_here = charge_valid && charge_dest == INDEX;
      wire pop_here = s_pop_valid && s_pop_dest == INDEX;
      wire expiry_here = s_expiry_valid && s_expiry_dest == INDEX;
      wire part_charge_here = s_part_charge_valid && s_part_charge_dest == INDEX && part_owned_reg;

      wire [LEVEL_W:0] charged = {level_reg[LEVEL_W-1], level_reg} - {1'b0, charge};
      wire underflow = charged[LEVEL_W] != charged[LEVEL_W-1];
      wire over = $signed(level_reg) > $signed(burst);
      wire [LEVEL_W:0] rate_charged = {rate_level_reg[LEVEL_W-1], rate_level_reg} -
          {1'b0, pop_charge};
      wire rate_underflow = rate_charged[LEVEL_W] != rate_charged[LEVEL_W-1];
      wire rate_over = $signed(rate_level_reg) > $signed(FRAME_LEVEL);
      wire part_over = $signed(part_level_reg) > $signed(part_depth);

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

      always @(posedge clk) begin
        if (rst) begin
          rate_level_reg <= {LEVEL_W{1'b0}};
        end else if (start_here) begin
          rate_level_reg <= FRAME_LEVEL;
        end else if (pop_here) begin
          rate_level_reg <= rate_underflow ? LEVEL_MIN : rate_charged[LEVEL_W-1:0];
        end else if (tick_go) begin
          rate_level_reg <= rate_over ? FRAME_LEVEL : rate_level_reg + retx_rate;
        end else if (rate_over) begin
          rate_level_reg <= FRAME_LEVEL;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          part_level_reg <= {PART_W{1'b0}};
        end else if (start_here) begin
          part_level_reg <= {{(PART_W - DEPTH_W) {1'b0}}, s_start_depth};
        end else if (part_charge_here) begin
          part_level_reg <= part_level_reg - part_charge;
        end else if (part_tick_go) begin
          part_level_reg <= part_over ? part_depth : part_level_reg + part_fill;
        end
      end

      // REPLAY AND EXPIRY FLAGS
      always @(posedge clk) begin
        if (rst || start_here) begin
          replay_reg <= 1'b0;
        end else if (refill_here) begin
          replay_reg <= 1'b1;
        end else if (pop_here) begin
          replay_reg <= s_pop_replay;
        end
      end

      // The tracker reports an expiry before it can pop the frame, so the frame that expired
      // is popped under the expired rule even while the last pop was a replay.
      always @(posedge clk) begin
        if (rst || start_here || refill_here) begin
          expired_reg <= 1'b0;
        end else if (expiry_here) begin
          expired_reg <= 1'b1;
        end else if (pop_here && !s_pop_replay) begin
          expired_reg <= 1'b0;
        end
      end

      // GATE
      // An expired frame may take the intake and rate buckets down to one maximum frame
      // below zero, and its part down to its depth below zero or, once that is spent, the
      // port's spare while it is full. A replay needs the intake and rate buckets at zero
      // unless an expired frame of the destination waits.
      wire [PART_W-1:0] part_margin = part_level_reg + part_depth;
      wire intake_above_floor = $signed(level_reg) > $signed(OVERDRAFT_FLOOR);
      wire rate_above_floor = $signed(rate_level_reg) > $signed(OVERDRAFT_FLOOR);
      wire replay_open = !level_reg[LEVEL_W-1] && !rate_level_reg[LEVEL_W-1];
      wire expired_open = intake_above_floor && rate_above_floor &&
          (part_open[dest] || spare_full);

      assign part_open[dest] = !part_margin[PART_W-1] && part_margin != {PART_W{1'b0}};
      assign m_credit[dest] = !level_reg[LEVEL_W-1];
      assign m_pop_credit[dest] = (replay_reg && !expired_reg) ? replay_open : expired_open;
    end
  endgenerate

endmodule
