// Destination weights and the virtual-time rate of the backlogged destinations.
module bru_egress_sched_vtime #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter INV_W = 16,
    parameter SYSTEM_INV_W = 30,
    parameter INV_RESET = 256
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_write_valid,
    input  wire [   DEST_INDEX_W-1:0] s_write_dest,
    input  wire [NUM_DESTS*INV_W-1:0] s_inv,
    input  wire [      NUM_DESTS-1:0] s_linger,
    output wire                       m_period_end,
    output wire [   SYSTEM_INV_W-1:0] m_system_inv,
    output wire [   SYSTEM_INV_W+1:0] m_system_inv_triple
);

  // PARAMETERS
  // A weight is ceil(2^WEIGHT_SHIFT / INV_WEIGHT), at least 257. The virtual time advances
  // by wire bytes times 2^WEIGHT_SHIFT over the sum of the backlogged weights, which is the
  // system inverse weight with SYSTEM_FRACTION fraction bits. Weights round up and the
  // quotient rounds down, so with a steady backlogged set the virtual time lags the fluid
  // system slightly rather than running ahead. The sum is taken over one sweep of all
  // destinations, so after the set grows the rate is too high for up to two sweeps, and the
  // scheduler then pulls the virtual time back to the smallest finish tag.
  localparam WEIGHT_SHIFT = 24;
  localparam WEIGHT_W = WEIGHT_SHIFT + 1;
  localparam SUM_W = WEIGHT_W + DEST_INDEX_W;
  localparam SYSTEM_FRACTION = 14;
  localparam WEIGHT_STEPS_W = $clog2(WEIGHT_W + 1);
  localparam SYSTEM_STEPS_W = $clog2(SYSTEM_INV_W + 1);
  localparam [WEIGHT_W-1:0] WEIGHT_UNIT = 1 << WEIGHT_SHIFT;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = (WEIGHT_UNIT + INV_RESET - 1) / INV_RESET;
  localparam [WEIGHT_STEPS_W-1:0] WEIGHT_STEPS = WEIGHT_W;
  localparam [WEIGHT_STEPS_W-1:0] WEIGHT_STEP_ONE = 1;
  localparam [SYSTEM_STEPS_W-1:0] SYSTEM_STEPS = SYSTEM_INV_W;
  localparam [SYSTEM_STEPS_W-1:0] SYSTEM_STEP_ONE = 1;
  localparam [DEST_INDEX_W-1:0] INDEX_ONE = 1;
  localparam [DEST_INDEX_W-1:0] INDEX_LAST = {DEST_INDEX_W{1'b1}};
  localparam [SUM_W-1:0] SUM_ZERO = 0;
  // The dividend 2^(WEIGHT_SHIFT + SYSTEM_FRACTION) has no quotient bit above SYSTEM_INV_W
  // for a sum above 2^8, so the division starts with this remainder.
  localparam [SUM_W:0] PRELOAD = 1 << (WEIGHT_SHIFT + SYSTEM_FRACTION - SYSTEM_INV_W);

  // WEIGHT REQUESTS
  // A row write marks its destination, and one shared divider converts marked rows in turn.
  reg  [         NUM_DESTS-1:0] pending_reg;
  reg  [         NUM_DESTS-1:0] pending_next;
  reg                           pick_valid_reg;
  reg  [      DEST_INDEX_W-1:0] pick_dest_reg;
  reg                           convert_busy_reg;
  reg  [      DEST_INDEX_W-1:0] convert_dest_reg;
  reg  [             INV_W-1:0] divisor_reg;
  reg  [          WEIGHT_W-1:0] dividend_reg;  // quotient bits shift in from the bottom
  // A remainder stays below its divisor, so the top bit of either remainder is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [               INV_W:0] remainder_reg;
  reg  [               SUM_W:0] system_remainder_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    WEIGHT_STEPS_W-1:0] convert_steps_reg;
  reg  [NUM_DESTS*WEIGHT_W-1:0] weight_reg;

  wire                          pick_available;
  wire [      DEST_INDEX_W-1:0] pick_index;
  wire                          pick = pick_available && !pick_valid_reg && !convert_busy_reg;

  // Only the index of a grant is used.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) weight_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (pending_reg),
      .advance    (pick),
      .grant      (),
      .grant_index(pick_index),
      .grant_valid(pick_available)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @* begin
    pending_next = pending_reg;
    if (pick) begin
      pending_next[pick_index] = 1'b0;
    end
    if (s_write_valid) begin
      pending_next[s_write_dest] = 1'b1;
    end
  end

  // WEIGHT DIVIDER
  wire [INV_W-1:0] pick_inv = s_inv[pick_dest_reg*INV_W+:INV_W];
  wire [INV_W:0] shifted = {remainder_reg[INV_W-1:0], dividend_reg[WEIGHT_W-1]};
  wire weight_fits = shifted >= {1'b0, divisor_reg};
  wire convert_done = convert_busy_reg && convert_steps_reg == WEIGHT_STEP_ONE;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg       <= {NUM_DESTS{1'b0}};
      pick_valid_reg    <= 1'b0;
      convert_busy_reg  <= 1'b0;
      convert_steps_reg <= {WEIGHT_STEPS_W{1'b0}};
      weight_reg        <= {NUM_DESTS{WEIGHT_RESET}};
    end else begin
      pending_reg    <= pending_next;
      pick_valid_reg <= pick;
      if (pick_valid_reg) begin
        convert_busy_reg  <= 1'b1;
        convert_steps_reg <= WEIGHT_STEPS;
      end else if (convert_busy_reg) begin
        convert_busy_reg  <= !convert_done;
        convert_steps_reg <= convert_steps_reg - WEIGHT_STEP_ONE;
      end
      if (convert_done) begin
        weight_reg[convert_dest_reg*WEIGHT_W+:WEIGHT_W] <= {
          dividend_reg[WEIGHT_W-2:0], weight_fits
        };
      end
    end
  end

  // The dividend 2^WEIGHT_SHIFT + INV_WEIGHT - 1 gives the rounded-up quotient.
  always @(posedge clk) begin
    if (pick) begin
      pick_dest_reg <= pick_index;
    end
    if (pick_valid_reg) begin
      convert_dest_reg <= pick_dest_reg;
      divisor_reg      <= pick_inv;
      dividend_reg     <= WEIGHT_UNIT + {{(WEIGHT_W - INV_W) {1'b0}}, pick_inv} - WEIGHT_ONE;
      remainder_reg    <= {(INV_W + 1) {1'b0}};
    end else if (convert_busy_reg) begin
      dividend_reg  <= {dividend_reg[WEIGHT_W-2:0], weight_fits};
      remainder_reg <= weight_fits ? shifted - {1'b0, divisor_reg} : shifted;
    end
  end

  // BACKLOGGED WEIGHT SUM
  reg [DEST_INDEX_W-1:0] sweep_index_reg;
  reg [WEIGHT_W-1:0] sweep_weight_reg;
  reg sweep_first_reg;
  reg sweep_last_reg;
  reg [SUM_W-1:0] total_reg;
  reg total_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_index_reg <= {DEST_INDEX_W{1'b0}};
      sweep_first_reg <= 1'b0;
      sweep_last_reg  <= 1'b0;
      total_done_reg  <= 1'b0;
    end else begin
      sweep_index_reg <= sweep_index_reg + INDEX_ONE;
      sweep_first_reg <= sweep_index_reg == {DEST_INDEX_W{1'b0}};
      sweep_last_reg  <= sweep_index_reg == INDEX_LAST;
      total_done_reg  <= sweep_last_reg;
    end
  end

  always @(posedge clk) begin
    sweep_weight_reg <= s_linger[sweep_index_reg] ?
        weight_reg[sweep_index_reg*WEIGHT_W+:WEIGHT_W] : {WEIGHT_W{1'b0}};
    total_reg <= (sweep_first_reg ? SUM_ZERO : total_reg) +
        {{(SUM_W - WEIGHT_W) {1'b0}}, sweep_weight_reg};
  end

  // SYSTEM INVERSE WEIGHT DIVIDER
  // A sweep with nothing backlogged keeps the previous rate.
  reg system_busy_reg;
  reg system_finish_reg;
  reg [SYSTEM_STEPS_W-1:0] system_steps_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [SYSTEM_INV_W-1:0] quotient_reg;
  reg [SYSTEM_INV_W-1:0] system_inv_reg;
  reg [SYSTEM_INV_W+1:0] system_triple_reg;

  wire system_load = total_done_reg && total_reg != SUM_ZERO && !system_busy_reg;
  wire [SUM_W:0] doubled = {system_remainder_reg[SUM_W-1:0], 1'b0};
  wire system_fits = doubled >= {1'b0, sum_reg};
  wire system_done = system_busy_reg && system_steps_reg == SYSTEM_STEP_ONE;

  always @(posedge clk) begin
    if (rst) begin
      system_busy_reg   <= 1'b0;
      system_finish_reg <= 1'b0;
      system_steps_reg  <= {SYSTEM_STEPS_W{1'b0}};
      system_inv_reg    <= {SYSTEM_INV_W{1'b0}};
      system_triple_reg <= {(SYSTEM_INV_W + 2) {1'b0}};
    end else begin
      if (system_load) begin
        system_busy_reg  <= 1'b1;
        system_steps_reg <= SYSTEM_STEPS;
      end else if (system_busy_reg) begin
        system_busy_reg  <= !system_done;
        system_steps_reg <= system_steps_reg - SYSTEM_STEP_ONE;
      end
      system_finish_reg <= system_done;
      if (system_finish_reg) begin
        system_inv_reg    <= quotient_reg;
        system_triple_reg <= {2'b00, quotient_reg} + {1'b0, quotient_reg, 1'b0};
      end
    end
  end

  always @(posedge clk) begin
    if (system_load) begin
      sum_reg              <= total_reg;
      system_remainder_reg <= PRELOAD;
      quotient_reg         <= {SYSTEM_INV_W{1'b0}};
    end else if (system_busy_reg) begin
      system_remainder_reg <= system_fits ? doubled - {1'b0, sum_reg} : doubled;
      quotient_reg         <= {quotient_reg[SYSTEM_INV_W-2:0], system_fits};
    end
  end

  assign m_period_end        = total_done_reg;
  assign m_system_inv        = system_inv_reg;
  assign m_system_inv_triple = system_triple_reg;

endmodule
