// Sliding-window deficit decision: a pipelined sweep for the eligible destination of least excess.
module bru_egress_sched_sweep #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter WIRE_W = 14,
    parameter SUM_W = 20,
    parameter RUN_W = 32,
    parameter WEIGHT_W = 8,
    parameter LANES = 8
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire [   NUM_DESTS*SUM_W-1:0] s_bytes,
    input  wire [             SUM_W-1:0] s_total,
    input  wire [             SUM_W-1:0] s_pending,
    input  wire [             RUN_W-1:0] s_run,
    input  wire [   NUM_DESTS*RUN_W-1:0] s_last,
    input  wire [  NUM_DESTS*WIRE_W-1:0] s_next,
    input  wire [NUM_DESTS*WEIGHT_W-1:0] s_weight,
    input  wire [         NUM_DESTS-1:0] s_backlogged,
    input  wire [         NUM_DESTS-1:0] s_eligible,
    input  wire                          s_abort,
    input  wire                          s_take,
    output wire                          m_valid,
    output wire [      DEST_INDEX_W-1:0] m_dest
);

  // PARAMETERS
  // Destination lane + LANES * round goes through lane in the given round. The window of a
  // destination is the history and the cuts in flight, or all the port's bytes since the
  // destination's last frame when that is longer, saturated at WAIT_W bits, which covers a
  // maximum frame times the largest weight sum. The products drop their two low bits, and
  // the share product saturates at 31 bits, so the excess and its compares are 32 bits wide.
  // Only a destination that has waited for a very long time reaches that saturation.
  localparam ROUNDS = NUM_DESTS / LANES;
  localparam ROUND_W = (ROUNDS > 1) ? $clog2(ROUNDS) : 1;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam LEVELS = $clog2(LANES);
  localparam WEIGHT_SUM_W = WEIGHT_W + DEST_INDEX_W;
  localparam WAIT_W = 27;
  localparam BASE_W = WAIT_W;
  localparam WINDOW_W = BASE_W + 1;
  localparam PRODUCT_W = SUM_W + WEIGHT_SUM_W;
  localparam SHARE_PRODUCT_W = WINDOW_W + WEIGHT_W;
  localparam SUM_SPLIT = WEIGHT_SUM_W / 2;
  localparam WEIGHT_SPLIT = WEIGHT_W / 2;
  localparam OWN_LOW_W = SUM_W + SUM_SPLIT;
  localparam OWN_HIGH_W = SUM_W + WEIGHT_SUM_W - SUM_SPLIT;
  localparam SHARE_LOW_W = WINDOW_W + WEIGHT_SPLIT;
  localparam SHARE_HIGH_W = WINDOW_W + WEIGHT_W - WEIGHT_SPLIT;
  localparam DROP = 2;
  localparam EXCESS_W = 32;
  localparam LAST_ROUND = ROUNDS - 1;
  localparam [ROUND_W-1:0] ROUND_ONE = 1;
  localparam [ROUND_W-1:0] ROUND_LAST = LAST_ROUND[ROUND_W-1:0];

  // BACKLOGGED WEIGHT SUM
  wire [WEIGHT_SUM_W-1:0] weight_sum;

  bru_egress_sched_weight_sum #(
      .NUM_DESTS(NUM_DESTS),
      .WEIGHT_W (WEIGHT_W),
      .SUM_W    (WEIGHT_SUM_W)
  ) backlogged_sum (
      .clk     (clk),
      .rst     (rst),
      .s_mask  (s_backlogged),
      .s_weight(s_weight),
      .m_sum   (weight_sum)
  );

  // ROUNDS
  // Sweeps follow each other without a gap. An abort flushes the lanes and starts a new
  // sweep in the next cycle, so no sweep mixes sums from both sides of a history update.
  reg [ROUND_W-1:0] round_reg;

  wire first = round_reg == {ROUND_W{1'b0}};
  wire last = round_reg == ROUND_LAST;

  always @(posedge clk) begin
    if (rst || s_abort) begin
      round_reg <= {ROUND_W{1'b0}};
    end else begin
      round_reg <= last ? {ROUND_W{1'b0}} : round_reg + ROUND_ONE;
    end
  end

  // STAGE FLAGS AND SWEEP TOTALS
  // Every lane holds a destination of the same round, so the stages share their flags and
  // the sweep's totals. A sweep takes its totals in its first round and carries them along.
  reg [5:0] valid_reg;  // read, sums, base, window, products, excess
  reg [5:0] first_reg;
  reg [5:0] last_reg;
  reg lanes_done_reg;
  reg [SUM_W-1:0] read_total_reg;
  reg [RUN_W-1:0] read_run_reg;
  reg [WEIGHT_SUM_W-1:0] read_sum_reg;
  reg [SUM_W-1:0] sums_total_reg;
  reg [WEIGHT_SUM_W-1:0] sums_sum_reg;
  reg [WEIGHT_SUM_W-1:0] base_sum_reg;

  always @(posedge clk) begin
    if (rst || s_abort) begin
      valid_reg      <= 6'b000000;
      lanes_done_reg <= 1'b0;
    end else begin
      valid_reg      <= {valid_reg[4:0], 1'b1};
      lanes_done_reg <= valid_reg[5] && last_reg[5];
    end
  end

  always @(posedge clk) begin
    first_reg <= {first_reg[4:0], first};
    last_reg  <= {last_reg[4:0], last};
    if (first) begin
      read_total_reg <= s_total + s_pending;
      read_run_reg   <= s_run + {{(RUN_W - SUM_W) {1'b0}}, s_pending};
      read_sum_reg   <= weight_sum;
    end
    sums_total_reg <= read_total_reg;
    sums_sum_reg   <= read_sum_reg;
    base_sum_reg   <= sums_sum_reg;
  end

  // LANES
  wire [LANES-1:0] lane_valid;
  wire [LANES*EXCESS_W-1:0] lane_excess;
  wire [LANES*DEST_INDEX_W-1:0] lane_dest;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : lanes
      localparam [LANE_W-1:0] LANE = lane;

      wire [DEST_INDEX_W-1:0] dest;

      if (ROUNDS > 1) begin : wide
        assign dest = {round_reg, LANE};
      end else begin : narrow
        assign dest = LANE[DEST_INDEX_W-1:0];
      end

      // read
      reg read_eligible_reg;
      reg [DEST_INDEX_W-1:0] read_dest_reg;
      reg [SUM_W-1:0] read_bytes_reg;
      reg [WIRE_W-1:0] read_next_reg;
      reg [RUN_W-1:0] read_last_reg;
      reg [WEIGHT_W-1:0] read_weight_reg;

      always @(posedge clk) begin
        read_eligible_reg <= s_eligible[dest];
        read_dest_reg     <= dest;
        read_bytes_reg    <= s_bytes[dest*SUM_W+:SUM_W];
        read_next_reg     <= s_next[dest*WIRE_W+:WIRE_W];
        read_last_reg     <= s_last[dest*RUN_W+:RUN_W];
        read_weight_reg   <= s_weight[dest*WEIGHT_W+:WEIGHT_W];
      end

      // own bytes and the wait since the last frame
      reg sums_eligible_reg;
      reg [DEST_INDEX_W-1:0] sums_dest_reg;
      reg [SUM_W-1:0] sums_own_reg;
      reg [RUN_W-1:0] sums_wait_reg;
      reg [WIRE_W-1:0] sums_next_reg;
      reg [WEIGHT_W-1:0] sums_weight_reg;

      always @(posedge clk) begin
        sums_eligible_reg <= read_eligible_reg;
        sums_dest_reg     <= read_dest_reg;
        sums_own_reg      <= read_bytes_reg + {{(SUM_W - WIRE_W) {1'b0}}, read_next_reg};
        sums_wait_reg     <= read_run_reg - read_last_reg;
        sums_next_reg     <= read_next_reg;
        sums_weight_reg   <= read_weight_reg;
      end

      // window: the longer of the history and the wait, with the next frame
      // Both sums are formed beside the compare and chosen in the next stage, so that each
      // product has two stages.
      reg base_eligible_reg;
      reg [DEST_INDEX_W-1:0] base_dest_reg;
      reg [SUM_W-1:0] base_own_reg;
      reg base_wait_longer_reg;
      reg [WINDOW_W-1:0] base_wait_window_reg;
      reg [WINDOW_W-1:0] base_history_window_reg;
      reg [WEIGHT_W-1:0] base_weight_reg;

      wire wait_saturated = |sums_wait_reg[RUN_W-1:WAIT_W];
      wire [BASE_W-1:0] wait_bytes = wait_saturated ? {WAIT_W{1'b1}} : sums_wait_reg[WAIT_W-1:0];
      wire [BASE_W-1:0] history_bytes = {{(BASE_W - SUM_W) {1'b0}}, sums_total_reg};
      wire [WINDOW_W-1:0] next_bytes = {{(WINDOW_W - WIRE_W) {1'b0}}, sums_next_reg};

      always @(posedge clk) begin
        base_eligible_reg       <= sums_eligible_reg;
        base_dest_reg           <= sums_dest_reg;
        base_own_reg            <= sums_own_reg;
        base_wait_longer_reg    <= wait_bytes > history_bytes;
        base_wait_window_reg    <= {1'b0, wait_bytes} + next_bytes;
        base_history_window_reg <= {1'b0, history_bytes} + next_bytes;
        base_weight_reg         <= sums_weight_reg;
      end

      // partial products
      // Each product is split at the middle of its narrow operand, and the halves are added
      // in the next stage.
      reg window_eligible_reg;
      reg [DEST_INDEX_W-1:0] window_dest_reg;
      reg [OWN_LOW_W-1:0] own_low_reg;
      reg [OWN_HIGH_W-1:0] own_high_reg;
      reg [SHARE_LOW_W-1:0] share_low_reg;
      reg [SHARE_HIGH_W-1:0] share_high_reg;

      wire [WINDOW_W-1:0] window = base_wait_longer_reg ? base_wait_window_reg :
          base_history_window_reg;

      always @(posedge clk) begin
        window_eligible_reg <= base_eligible_reg;
        window_dest_reg     <= base_dest_reg;
        own_low_reg         <= base_own_reg * base_sum_reg[SUM_SPLIT-1:0];
        own_high_reg        <= base_own_reg * base_sum_reg[WEIGHT_SUM_W-1:SUM_SPLIT];
        share_low_reg       <= window * base_weight_reg[WEIGHT_SPLIT-1:0];
        share_high_reg      <= window * base_weight_reg[WEIGHT_W-1:WEIGHT_SPLIT];
      end

      // products
      reg product_eligible_reg;
      reg [DEST_INDEX_W-1:0] product_dest_reg;
      // The two low bits of each product are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [PRODUCT_W-1:0] own_product_reg;
      reg [SHARE_PRODUCT_W-1:0] share_product_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        product_eligible_reg <= window_eligible_reg;
        product_dest_reg     <= window_dest_reg;
        own_product_reg      <= {{(PRODUCT_W - OWN_LOW_W) {1'b0}}, own_low_reg} +
            {own_high_reg, {SUM_SPLIT{1'b0}}};
        share_product_reg    <= {{(SHARE_PRODUCT_W - SHARE_LOW_W) {1'b0}}, share_low_reg} +
            {share_high_reg, {WEIGHT_SPLIT{1'b0}}};
      end

      // excess
      reg excess_eligible_reg;
      reg [DEST_INDEX_W-1:0] excess_dest_reg;
      reg [EXCESS_W-1:0] excess_reg;

      wire [EXCESS_W-1:0] own_part = {
        {(EXCESS_W - PRODUCT_W + DROP) {1'b0}}, own_product_reg[PRODUCT_W-1:DROP]
      };
      wire share_saturated = |share_product_reg[SHARE_PRODUCT_W-1:EXCESS_W-1+DROP];
      wire [EXCESS_W-1:0] share_part = share_saturated ? {1'b0, {(EXCESS_W - 1) {1'b1}}} :
          {1'b0, share_product_reg[EXCESS_W-2+DROP:DROP]};

      always @(posedge clk) begin
        excess_eligible_reg <= product_eligible_reg;
        excess_dest_reg     <= product_dest_reg;
        excess_reg          <= own_part - share_part;
      end

      // least excess of the lane
      // The first destination of a sweep replaces the lane's best, and a later one replaces it
      // only if strictly less, so ties keep the lower number.
      reg best_valid_reg;
      reg [EXCESS_W-1:0] best_excess_reg;
      reg [DEST_INDEX_W-1:0] best_dest_reg;
      reg out_found_reg;
      reg [EXCESS_W-1:0] out_excess_reg;
      reg [DEST_INDEX_W-1:0] out_dest_reg;

      wire sweep_first = first_reg[5];
      wire better = excess_eligible_reg &&
          (sweep_first || !best_valid_reg || $signed(excess_reg) < $signed(best_excess_reg));
      wire best_valid = better || (!sweep_first && best_valid_reg);
      wire [EXCESS_W-1:0] best_excess = better ? excess_reg : best_excess_reg;
      wire [DEST_INDEX_W-1:0] best_dest = better ? excess_dest_reg : best_dest_reg;

      always @(posedge clk) begin
        if (rst || s_abort) begin
          best_valid_reg <= 1'b0;
        end else if (valid_reg[5]) begin
          best_valid_reg <= best_valid;
        end
      end

      always @(posedge clk) begin
        if (valid_reg[5]) begin
          best_excess_reg <= best_excess;
          best_dest_reg   <= best_dest;
        end
        out_found_reg  <= best_valid;
        out_excess_reg <= best_excess;
        out_dest_reg   <= best_dest;
      end

      assign lane_valid[lane] = out_found_reg;
      assign lane_excess[lane*EXCESS_W+:EXCESS_W] = out_excess_reg;
      assign lane_dest[lane*DEST_INDEX_W+:DEST_INDEX_W] = out_dest_reg;
    end
  endgenerate

  // LANE TREE
  // One compare level per stage. A tie goes to the lower destination number.
  wire [LEVELS:0] level_done;
  wire [(2*LANES-1)-1:0] node_found;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(2*LANES-1)*EXCESS_W-1:0] node_excess;  // the root's excess is not needed
  /* verilator lint_on UNUSEDSIGNAL */
  wire [(2*LANES-1)*DEST_INDEX_W-1:0] node_dest;

  assign level_done[0] = lanes_done_reg;
  assign node_found[LANES-1:0] = lane_valid;
  assign node_excess[LANES*EXCESS_W-1:0] = lane_excess;
  assign node_dest[LANES*DEST_INDEX_W-1:0] = lane_dest;

  genvar level;
  genvar node;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : tree
      // Level l reads nodes from IN_BASE and writes those from OUT_BASE.
      localparam IN_COUNT = LANES >> level;
      localparam OUT_COUNT = IN_COUNT / 2;
      localparam IN_BASE = 2 * LANES - 2 * IN_COUNT;
      localparam OUT_BASE = IN_BASE + IN_COUNT;

      reg done_reg;

      always @(posedge clk) begin
        if (rst || s_abort) begin
          done_reg <= 1'b0;
        end else begin
          done_reg <= level_done[level];
        end
      end

      assign level_done[level+1] = done_reg;

      for (node = 0; node < OUT_COUNT; node = node + 1) begin : pair
        localparam LEFT = IN_BASE + 2 * node;
        localparam RIGHT = LEFT + 1;
        localparam OUT = OUT_BASE + node;

        reg found_reg;
        reg [EXCESS_W-1:0] excess_reg;
        reg [DEST_INDEX_W-1:0] dest_reg;

        wire [EXCESS_W-1:0] left_excess = node_excess[LEFT*EXCESS_W+:EXCESS_W];
        wire [EXCESS_W-1:0] right_excess = node_excess[RIGHT*EXCESS_W+:EXCESS_W];
        wire [DEST_INDEX_W-1:0] left_dest = node_dest[LEFT*DEST_INDEX_W+:DEST_INDEX_W];
        wire [DEST_INDEX_W-1:0] right_dest = node_dest[RIGHT*DEST_INDEX_W+:DEST_INDEX_W];
        wire take_left = node_found[LEFT] && (!node_found[RIGHT] ||
            $signed(left_excess) < $signed(right_excess) ||
            (left_excess == right_excess && left_dest < right_dest));

        always @(posedge clk) begin
          found_reg  <= node_found[LEFT] || node_found[RIGHT];
          excess_reg <= take_left ? left_excess : right_excess;
          dest_reg   <= take_left ? left_dest : right_dest;
        end

        assign node_found[OUT] = found_reg;
        assign node_excess[OUT*EXCESS_W+:EXCESS_W] = excess_reg;
        assign node_dest[OUT*DEST_INDEX_W+:DEST_INDEX_W] = dest_reg;
      end
    end
  endgenerate

  // HELD RESULT
  // Each finished sweep replaces the result. A grant uses it up and an abort drops it.
  localparam ROOT = 2 * LANES - 2;

  reg result_valid_reg;
  reg [DEST_INDEX_W-1:0] result_dest_reg;

  always @(posedge clk) begin
    if (rst || s_abort || s_take) begin
      result_valid_reg <= 1'b0;
    end else if (level_done[LEVELS]) begin
      result_valid_reg <= node_found[ROOT];
    end
  end

  always @(posedge clk) begin
    if (level_done[LEVELS]) begin
      result_dest_reg <= node_dest[ROOT*DEST_INDEX_W+:DEST_INDEX_W];
    end
  end

  assign m_valid = result_valid_reg;
  assign m_dest  = result_dest_reg;

endmodule
