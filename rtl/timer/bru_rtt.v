// Smoothed RTT, RTT variance and retransmission timeout per destination.
module bru_rtt (
    clk,
    rst,
    s_time_us,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_rto_min,
    cfg_dest_rto_max,
    s_sample_valid,
    s_sample_dest,
    s_sample_echo,
    s_session_valid,
    s_session_dest,
    m_dest_rto,
    m_dest_srtt,
    m_dest_srtt_valid
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter NUM_DESTS = 32;

  // SIZES
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam RTO_W = BRU_DEST_RTO_MAX_WIDTH;
  localparam SRTT_W = RTO_W + 3;  // 1/8 us
  localparam RTTVAR_W = RTO_W + 2;  // 1/4 us
  localparam SPREAD_W = RTTVAR_W + 1;  // 4 RTTVAR + lead
  localparam TIMEOUT_W = SPREAD_W + 1;  // rounded-up SRTT + spread
  localparam SUM_W = RTO_W + 1;  // timeout saturated above RTO_W bits

  // TIMEOUT MARGIN
  localparam [SPREAD_W-1:0] LEAD = BRU_READ_AHEAD_US;
  localparam [SPREAD_W-1:0] MARGIN = BRU_READ_AHEAD_US + 2;

  input wire clk;
  input wire rst;
  input wire [BRU_TIME_W-1:0] s_time_us;
  // DESTINATION ROWS
  // Destination codes from NUM_DESTS up are never configured, so the bits of the indices
  // above DEST_INDEX_W are zero and not read.
  input wire cfg_dest_we;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_dest_enable;
  input wire [RTO_W-1:0] cfg_dest_rto_min;
  input wire [RTO_W-1:0] cfg_dest_rto_max;
  // SAMPLES AND SESSION STARTS
  input wire s_sample_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] s_sample_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BRU_TIME_W-1:0] s_sample_echo;
  input wire s_session_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] s_session_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  // ESTIMATES
  output wire [NUM_DESTS*RTO_W-1:0] m_dest_rto;
  output wire [NUM_DESTS*RTO_W-1:0] m_dest_srtt;
  output wire [NUM_DESTS-1:0] m_dest_srtt_valid;

  // DESTINATION ROWS
  reg [NUM_DESTS-1:0] enable_reg;
  reg [RTO_W-1:0] rto_min_reg[0:NUM_DESTS-1];
  reg [RTO_W-1:0] rto_max_reg[0:NUM_DESTS-1];
  wire [DEST_INDEX_W-1:0] row_index = cfg_dest_index[DEST_INDEX_W-1:0];
  wire [DEST_INDEX_W-1:0] sample_index = s_sample_dest[DEST_INDEX_W-1:0];
  wire [DEST_INDEX_W-1:0] session_index = s_session_dest[DEST_INDEX_W-1:0];
  integer dest;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= {NUM_DESTS{1'b0}};
      for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
        rto_min_reg[dest] <= BRU_DEST_RTO_MIN_RESET;
        rto_max_reg[dest] <= BRU_DEST_RTO_MAX_RESET;
      end
    end else if (cfg_dest_we) begin
      enable_reg[row_index]  <= cfg_dest_enable;
      rto_min_reg[row_index] <= cfg_dest_rto_min;
      rto_max_reg[row_index] <= cfg_dest_rto_max;
    end
  end

  // ESTIMATOR CLEAR
  // A session start and a row write that enables a disabled destination both clear it. A clear
  // also drops the destination's samples still in the pipeline.
  reg [NUM_DESTS-1:0] clear;

  always @* begin
    clear = {NUM_DESTS{1'b0}};
    if (s_session_valid) begin
      clear[session_index] = 1'b1;
    end
    if (cfg_dest_we && cfg_dest_enable && !enable_reg[row_index]) begin
      clear[row_index] = 1'b1;
    end
  end

  // R1: SAMPLE AGE
  reg r1_valid_reg;
  reg [DEST_INDEX_W-1:0] r1_dest_reg;
  reg [BRU_TIME_W-1:0] r1_age_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= s_sample_valid && !clear[sample_index];
    end
  end

  always @(posedge clk) begin
    r1_dest_reg <= sample_index;
    r1_age_reg  <= s_time_us - s_sample_echo;
  end

  // R2: SATURATION
  reg r2_valid_reg;
  reg [DEST_INDEX_W-1:0] r2_dest_reg;
  reg [RTO_W-1:0] r2_sample_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg && !clear[r1_dest_reg];
    end
  end

  always @(posedge clk) begin
    r2_dest_reg   <= r1_dest_reg;
    r2_sample_reg <= (|r1_age_reg[BRU_TIME_W-1:RTO_W]) ? {RTO_W{1'b1}} : r1_age_reg[RTO_W-1:0];
  end

  // R3: UPDATE
  // The state is read and written in this one stage, so back-to-back samples of one
  // destination need no forwarding. Both sums stay inside their widths:
  // SRTT8 + s - (SRTT8 >> 3) < 2^19 and RTTVAR4 + |d| - (RTTVAR4 >> 2) < 2^18 for any state
  // and sample, so they are formed modulo those widths.
  reg [SRTT_W-1:0] srtt_reg[0:NUM_DESTS-1];
  reg [RTTVAR_W-1:0] rttvar_reg[0:NUM_DESTS-1];
  reg [NUM_DESTS-1:0] srtt_valid_reg;

  wire update = r2_valid_reg && !clear[r2_dest_reg];
  wire [SRTT_W-1:0] old_srtt = srtt_reg[r2_dest_reg];
  wire [RTTVAR_W-1:0] old_rttvar = rttvar_reg[r2_dest_reg];
  wire first_sample = !srtt_valid_reg[r2_dest_reg];
  wire [RTO_W-1:0] old_srtt_us = old_srtt[SRTT_W-1:3];

  wire [SRTT_W-1:0] smooth_sum = old_srtt + {3'd0, r2_sample_reg} - {3'd0, old_srtt_us};
  wire [RTTVAR_W-1:0] kept_rttvar = old_rttvar - {2'd0, old_rttvar[RTTVAR_W-1:2]};
  wire sample_above = (r2_sample_reg >= old_srtt_us);
  wire [RTTVAR_W-1:0] var_sum_above = kept_rttvar + {2'd0, r2_sample_reg} - {2'd0, old_srtt_us};
  wire [RTTVAR_W-1:0] var_sum_below = kept_rttvar + {2'd0, old_srtt_us} - {2'd0, r2_sample_reg};
  wire [RTTVAR_W-1:0] var_sum = sample_above ? var_sum_above : var_sum_below;

  // first sample: SRTT8 = 8 s, RTTVAR4 = 2 s
  wire [SRTT_W-1:0] new_srtt = first_sample ? {r2_sample_reg, 3'd0} : smooth_sum;
  wire [RTTVAR_W-1:0] new_rttvar = first_sample ? {1'b0, r2_sample_reg, 1'b0} : var_sum;

  always @(posedge clk) begin
    if (rst) begin
      srtt_valid_reg <= {NUM_DESTS{1'b0}};
    end else begin
      srtt_valid_reg <= srtt_valid_reg & ~clear;
      if (update) begin
        srtt_valid_reg[r2_dest_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (update) begin
      srtt_reg[r2_dest_reg]   <= new_srtt;
      rttvar_reg[r2_dest_reg] <= new_rttvar;
    end
  end

  // R4: TIMEOUT SUM
  reg r3_valid_reg;
  reg [DEST_INDEX_W-1:0] r3_dest_reg;
  reg [SRTT_W-1:0] r3_srtt_reg;
  reg [RTTVAR_W-1:0] r3_rttvar_reg;

  always @(posedge clk) begin
    if (rst) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= update;
    end
  end

  always @(posedge clk) begin
    r3_dest_reg   <= r2_dest_reg;
    r3_srtt_reg   <= new_srtt;
    r3_rttvar_reg <= new_rttvar;
  end

  // ceil(SRTT8 / 8) + max(G, RTTVAR4 + READ_AHEAD_US)
  wire srtt_fraction = |r3_srtt_reg[2:0];
  wire [SPREAD_W-1:0] spread_lead = {1'b0, r3_rttvar_reg} + LEAD;
  wire [SPREAD_W-1:0] spread = (spread_lead < MARGIN) ? MARGIN : spread_lead;
  wire [TIMEOUT_W-1:0] timeout = {4'd0, r3_srtt_reg[SRTT_W-1:3]} + {1'b0, spread} +
      {{(TIMEOUT_W - 1) {1'b0}}, srtt_fraction};
  wire timeout_over = |timeout[TIMEOUT_W-1:RTO_W];

  reg [SUM_W-1:0] sum_reg[0:NUM_DESTS-1];
  reg [NUM_DESTS-1:0] sum_valid_reg;
  wire sum_write = r3_valid_reg && !clear[r3_dest_reg];

  always @(posedge clk) begin
    if (rst) begin
      sum_valid_reg <= {NUM_DESTS{1'b0}};
    end else begin
      sum_valid_reg <= sum_valid_reg & ~clear;
      if (sum_write) begin
        sum_valid_reg[r3_dest_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sum_write) begin
      sum_reg[r3_dest_reg] <= {timeout_over, timeout[RTO_W-1:0]};
    end
  end

  // R5: CLAMP
  // Every destination is clamped every cycle, so a row write takes effect on the next cycle.
  reg [RTO_W-1:0] rto_reg[0:NUM_DESTS-1];
  integer clamp_dest;

  always @(posedge clk) begin
    if (rst) begin
      for (clamp_dest = 0; clamp_dest < NUM_DESTS; clamp_dest = clamp_dest + 1) begin
        rto_reg[clamp_dest] <= BRU_DEST_RTO_MAX_RESET;
      end
    end else begin
      for (clamp_dest = 0; clamp_dest < NUM_DESTS; clamp_dest = clamp_dest + 1) begin
        if (!sum_valid_reg[clamp_dest]) begin
          rto_reg[clamp_dest] <= rto_max_reg[clamp_dest];
        end else if (sum_reg[clamp_dest] > {1'b0, rto_max_reg[clamp_dest]}) begin
          rto_reg[clamp_dest] <= rto_max_reg[clamp_dest];
        end else if (sum_reg[clamp_dest] < {1'b0, rto_min_reg[clamp_dest]}) begin
          rto_reg[clamp_dest] <= rto_min_reg[clamp_dest];
        end else begin
          rto_reg[clamp_dest] <= sum_reg[clamp_dest][RTO_W-1:0];
        end
      end
    end
  end

  // OUTPUTS
  // The flat row bounds are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_DESTS*RTO_W-1:0] rto_min_flat;
  wire [NUM_DESTS*RTO_W-1:0] rto_max_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  genvar output_dest;
  generate
    for (output_dest = 0; output_dest < NUM_DESTS; output_dest = output_dest + 1) begin : g_output
      assign m_dest_rto[output_dest*RTO_W+:RTO_W]   = rto_reg[output_dest];
      assign m_dest_srtt[output_dest*RTO_W+:RTO_W]  = srtt_reg[output_dest][SRTT_W-1:3];
      assign rto_min_flat[output_dest*RTO_W+:RTO_W] = rto_min_reg[output_dest];
      assign rto_max_flat[output_dest*RTO_W+:RTO_W] = rto_max_reg[output_dest];
    end
  endgenerate

  assign m_dest_srtt_valid = srtt_valid_reg;

endmodule
