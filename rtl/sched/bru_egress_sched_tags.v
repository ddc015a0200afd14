// Virtual start tags of the destinations and the virtual time of the port.
module bru_egress_sched_tags #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter TAG_W = 32,
    parameter INC_W = 30,
    parameter GENERATION_W = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_apply_valid,
    input  wire [   DEST_INDEX_W-1:0] s_apply_dest,
    input  wire                       s_apply_new,
    input  wire [          INC_W-1:0] s_apply_increment,
    input  wire [          TAG_W-1:0] s_apply_advance,
    input  wire                       s_jump_valid,
    input  wire [          TAG_W-1:0] s_jump_advance,
    input  wire                       s_grant_valid,
    input  wire                       s_start_valid,
    input  wire [   DEST_INDEX_W-1:0] s_start_dest,
    input  wire [          INC_W-1:0] s_start_estimate,
    input  wire [      NUM_DESTS-1:0] s_active,
    input  wire                       s_period_end,
    output wire [NUM_DESTS*TAG_W-1:0] m_lead,
    output wire [NUM_DESTS*INC_W-1:0] m_estimate,
    output wire [   GENERATION_W-1:0] m_lead_generation,
    output wire [   GENERATION_W-1:0] m_generation,
    output wire [      NUM_DESTS-1:0] m_linger
);

  // PARAMETERS
  // Tags and the virtual time wrap modulo 2^TAG_W and are compared through their
  // difference. A tag is kept within a quarter of the range of the virtual time, so the
  // difference never wraps while a frame increment stays below 2^(TAG_W-2).
  localparam [TAG_W-1:0] TAG_ZERO = 0;
  localparam [INC_W-1:0] INC_ZERO = 0;
  localparam [GENERATION_W-1:0] GENERATION_ONE = 1;
  localparam [1:0] QUARTER_ONE = 2'd1;
  localparam [1:0] FAR_AHEAD = 2'b01;
  localparam [1:0] FAR_BEHIND = 2'b10;

  // VIRTUAL TIME
  reg [TAG_W-1:0] time_reg;
  reg [GENERATION_W-1:0] generation_reg;
  reg [GENERATION_W-1:0] lead_generation_reg;

  wire [TAG_W-1:0] time_floor = {time_reg[TAG_W-1:TAG_W-2] - QUARTER_ONE, time_reg[TAG_W-3:0]};
  wire [TAG_W-1:0] time_ceiling = {time_reg[TAG_W-1:TAG_W-2] + QUARTER_ONE, time_reg[TAG_W-3:0]};

  // Every change that can move a search result bumps the generation: charges, jumps,
  // grants and session starts. Snaps and range clamps do not, because a snap touches only
  // an idle destination and a clamp only a tag a quarter of the range away.
  wire bump = s_apply_valid || s_jump_valid || s_grant_valid || s_start_valid;

  always @(posedge clk) begin
    if (rst) begin
      time_reg <= TAG_ZERO;
      generation_reg <= {GENERATION_W{1'b0}};
      lead_generation_reg <= {GENERATION_W{1'b0}};
    end else begin
      if (s_apply_valid) begin
        time_reg <= time_reg + s_apply_advance;
      end else if (s_jump_valid) begin
        time_reg <= time_reg + s_jump_advance;
      end
      if (bump) begin
        generation_reg <= generation_reg + GENERATION_ONE;
      end
      lead_generation_reg <= generation_reg;
    end
  end

  // PER-DESTINATION TAGS
  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : slot
      localparam [DEST_INDEX_W-1:0] INDEX = dest;

      reg  [TAG_W-1:0] start_reg;
      reg  [INC_W-1:0] estimate_reg;  // increment of the last new frame
      reg  [TAG_W-1:0] lead_reg;
      reg              recent_reg;
      reg              previous_reg;

      wire [TAG_W-1:0] lead = start_reg - time_reg;
      wire             behind = lead[TAG_W-1];
      wire [      1:0] range = lead[TAG_W-1:TAG_W-2];
      wire             apply_here = s_apply_valid && s_apply_dest == INDEX;
      wire             start_here = s_start_valid && s_start_dest == INDEX;
      wire             linger = s_active[dest] || recent_reg || previous_reg;

      // An idle destination behind the virtual time is brought up to it, so it returns
      // with no saved credit. A backlogged one keeps its place.
      always @(posedge clk) begin
        if (rst) begin
          start_reg <= TAG_ZERO;
          estimate_reg <= INC_ZERO;
        end else begin
          if (apply_here) begin
            start_reg <= start_reg + {{(TAG_W - INC_W) {1'b0}}, s_apply_increment};
          end else if (start_here || (behind && !linger)) begin
            start_reg <= time_reg;
          end else if (range == FAR_BEHIND) begin
            start_reg <= time_floor;
          end else if (range == FAR_AHEAD) begin
            start_reg <= time_ceiling;
          end
          if (apply_here && s_apply_new) begin
            estimate_reg <= s_apply_increment;
          end else if (start_here) begin
            estimate_reg <= s_start_estimate;
          end
        end
      end

      // Activity is remembered for one to two sweep periods.
      always @(posedge clk) begin
        if (rst) begin
          recent_reg   <= 1'b0;
          previous_reg <= 1'b0;
        end else if (s_period_end) begin
          recent_reg   <= s_active[dest];
          previous_reg <= recent_reg;
        end else begin
          recent_reg <= recent_reg || s_active[dest];
        end
      end

      always @(posedge clk) begin
        lead_reg <= lead;
      end

      assign m_lead[dest*TAG_W+:TAG_W] = lead_reg;
      assign m_estimate[dest*INC_W+:INC_W] = estimate_reg;
      assign m_linger[dest] = linger;
    end
  endgenerate

  assign m_lead_generation = lead_generation_reg;
  assign m_generation = generation_reg;

endmodule
