// Loss rate, intake rate and dead-report state of one destination.
module bru_loss_monitor_dest (
    clk,
    rst,
    s_tick,
    row_write,
    row_enable,
    row_standby_valid,
    row_restart,
    row_parity,
    row_intake_rate,
    row_loss_backoff,
    row_loss_dead,
    row_rto_min,
    row_state,
    sent_count,
    expiry,
    dead_hit,
    dead_epoch,
    dest_state,
    dest_epoch,
    dest_srtt,
    dest_srtt_valid,
    replay_offered,
    replay_taken,
    replay_done,
    halt_taken,
    event_taken,
    backoff_taken,
    replay_request,
    restart_request,
    halt_request,
    halt_epoch,
    event_request,
    backoff_request,
    intake_rate
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam RATE_W = BRU_DEST_INTAKE_RATE_WIDTH;
  localparam LOSS_W = 16;
  localparam THRESHOLD_W = BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH;
  localparam TIME_W = BRU_DEST_RTO_MIN_WIDTH;
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam SENT_W = 3;
  localparam ZERO_W = 12;  // pending transmissions
  localparam ONE_W = 4;  // pending expiries
  localparam STEP_W = LOSS_W + 2;
  localparam LOSS_SHIFT = 6;
  localparam RECOVER_SHIFT = 4;
  localparam FLOOR_SHIFT = 6;
  localparam [ZERO_W-1:0] ZERO_FULL = {ZERO_W{1'b1}};
  localparam [ONE_W-1:0] ONE_FULL = {ONE_W{1'b1}};
  localparam [TIME_W-1:0] TIME_FULL = {TIME_W{1'b1}};
  localparam [TIME_W-1:0] TIME_ONE = {{(TIME_W - 1) {1'b0}}, 1'b1};

  // PORTS
  input wire clk;
  input wire rst;
  input wire s_tick;
  input wire row_write;
  input wire row_enable;
  input wire row_standby_valid;
  input wire row_restart;
  input wire row_parity;
  input wire [RATE_W-1:0] row_intake_rate;
  input wire [THRESHOLD_W-1:0] row_loss_backoff;
  input wire [THRESHOLD_W-1:0] row_loss_dead;
  input wire [TIME_W-1:0] row_rto_min;
  input wire [STATE_W-1:0] row_state;
  input wire [SENT_W-1:0] sent_count;
  input wire expiry;
  input wire dead_hit;
  input wire [BRU_EPOCH_W-1:0] dead_epoch;
  input wire [STATE_W-1:0] dest_state;
  input wire [BRU_EPOCH_W-1:0] dest_epoch;
  input wire [TIME_W-1:0] dest_srtt;
  input wire dest_srtt_valid;
  input wire replay_offered;
  input wire replay_taken;
  input wire replay_done;
  input wire halt_taken;
  input wire event_taken;
  input wire backoff_taken;
  output wire replay_request;
  output wire restart_request;
  output wire halt_request;
  output wire [BRU_EPOCH_W-1:0] halt_epoch;
  output wire event_request;
  output wire backoff_request;
  output wire [RATE_W-1:0] intake_rate;

  // ROW FIELDS
  reg enable_reg;
  reg standby_reg;
  reg [RATE_W-1:0] row_rate_reg;
  reg [THRESHOLD_W-1:0] backoff_threshold_reg;
  reg [THRESHOLD_W-1:0] dead_threshold_reg;
  reg [TIME_W-1:0] rto_min_reg;

  // A row write that enables a DISABLED destination starts a session with a clear loss rate
  // and the full intake rate. The state is the one seen when the row write reached the
  // monitor, before the window applied it.
  wire state_disabled = row_state == BRU_DEST_STATE_DISABLED;
  wire state_halted = row_state == BRU_DEST_STATE_HALTED;
  wire state_live = (dest_state == BRU_DEST_STATE_ACTIVE) || (dest_state == BRU_DEST_STATE_STANDBY);
  wire session_start = row_write && row_enable && state_disabled;
  wire session_stop = row_write && !row_enable;
  wire clear = replay_done || session_start;

  // RESTART REQUESTS
  // The epoch seen here lags the window by the takes of this cycle and the one before. A
  // flagged row names the parity of the epoch its restart will run under, so a row whose
  // parity no longer fits is dropped: it was judged before a replay that is now taken or
  // offered, and control writes the row again after such a failover.
  reg replay_done_reg;
  wire epoch_parity = dest_epoch[0] ^ replay_done ^ replay_done_reg ^ replay_offered;
  wire restart = row_write && row_enable && row_restart && state_halted &&
      (row_parity != epoch_parity);

  // DEAD REPORTS
  reg lock_valid_reg;
  reg [BRU_EPOCH_W-1:0] lock_epoch_reg;
  reg loss_dead_reg;
  reg replay_pending_reg;
  reg restart_pending_reg;
  reg halt_pending_reg;
  reg event_pending_reg;

  // A report counts only for the current epoch of a live destination, and only once per epoch,
  // which drops a second report that arrives before the window has seen the first.
  wire locked = lock_valid_reg && (lock_epoch_reg == dest_epoch);
  wire report = (dead_hit && (dead_epoch == dest_epoch)) || loss_dead_reg;
  wire enable_now = row_write ? row_enable : enable_reg;
  wire standby_now = row_write ? row_standby_valid : standby_reg;
  wire accept = report && state_live && enable_now && !locked;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg            <= 1'b0;
      standby_reg           <= 1'b0;
      row_rate_reg          <= BRU_DEST_INTAKE_RATE_RESET;
      backoff_threshold_reg <= BRU_DEST_WEIGHT_LOSS_BACKOFF_RESET;
      dead_threshold_reg    <= BRU_DEST_WEIGHT_LOSS_DEAD_RESET;
      rto_min_reg           <= BRU_DEST_RTO_MIN_RESET;
      lock_valid_reg        <= 1'b0;
      lock_epoch_reg        <= {BRU_EPOCH_W{1'b0}};
      replay_pending_reg    <= 1'b0;
      restart_pending_reg   <= 1'b0;
      halt_pending_reg      <= 1'b0;
      event_pending_reg     <= 1'b0;
      replay_done_reg       <= 1'b0;
    end else begin
      replay_done_reg <= replay_done;

      // row fields
      if (row_write) begin
        enable_reg            <= row_enable;
        standby_reg           <= row_standby_valid;
        row_rate_reg          <= row_intake_rate;
        backoff_threshold_reg <= row_loss_backoff;
        dead_threshold_reg    <= row_loss_dead;
        rto_min_reg           <= row_rto_min;
      end

      // accepted report
      if (accept) begin
        lock_valid_reg    <= 1'b1;
        lock_epoch_reg    <= dest_epoch;
        event_pending_reg <= 1'b1;
        if (standby_now) begin
          replay_pending_reg <= 1'b1;
          standby_reg        <= 1'b0;
        end else begin
          halt_pending_reg <= 1'b1;
        end
      end else if (event_taken) begin
        event_pending_reg <= 1'b0;
      end

      // handed on
      if (replay_taken) begin
        replay_pending_reg  <= 1'b0;
        restart_pending_reg <= 1'b0;
      end
      if (halt_taken) begin
        halt_pending_reg <= 1'b0;
      end

      // restart in place of a waiting failover
      if (restart) begin
        replay_pending_reg  <= 1'b0;
        restart_pending_reg <= 1'b1;
      end

      // session boundaries
      // A new session may reuse an epoch that an earlier session failed under.
      if (session_start) begin
        lock_valid_reg <= 1'b0;
      end
      if (session_start || session_stop) begin
        replay_pending_reg  <= 1'b0;
        restart_pending_reg <= 1'b0;
        halt_pending_reg    <= 1'b0;
      end
    end
  end

  // PENDING SAMPLES
  // Samples are applied one per cycle, a pending expiry ahead of a pending transmission, so
  // samples that arrive together are never lost. Expiries come at most one per cycle, and a
  // destination's transmissions are frames of at least 18 cycles each on its port.
  reg [ZERO_W-1:0] zero_pending_reg;
  reg [ONE_W-1:0] one_pending_reg;
  reg [LOSS_W-1:0] loss_reg;

  wire take_one = one_pending_reg != {ONE_W{1'b0}};
  wire take_zero = !take_one && (zero_pending_reg != {ZERO_W{1'b0}});
  wire [ZERO_W:0] zero_sum = {1'b0, zero_pending_reg} + {{(ZERO_W - SENT_W + 1) {1'b0}}, sent_count} -
      {{ZERO_W{1'b0}}, take_zero};
  wire [ONE_W:0] one_sum = {1'b0, one_pending_reg} + {{ONE_W{1'b0}}, expiry} -
      {{ONE_W{1'b0}}, take_one};

  // L += ((sample << 16) - L) >> 6, with an arithmetic shift
  wire signed [STEP_W-1:0] loss_error = $signed(
      {1'b0, take_one, {LOSS_W{1'b0}}}
  ) - $signed(
      {2'b00, loss_reg}
  );
  // The step is within 16 bits of signed range, so its top bits are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_W-1:0] loss_step = loss_error >>> LOSS_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOSS_W-1:0] loss_next = loss_reg + loss_step[LOSS_W-1:0];

  always @(posedge clk) begin
    if (rst || clear) begin
      zero_pending_reg <= {ZERO_W{1'b0}};
      one_pending_reg  <= {ONE_W{1'b0}};
      loss_reg         <= {LOSS_W{1'b0}};
    end else begin
      zero_pending_reg <= zero_sum[ZERO_W] ? ZERO_FULL : zero_sum[ZERO_W-1:0];
      one_pending_reg  <= one_sum[ONE_W] ? ONE_FULL : one_sum[ONE_W-1:0];
      if (take_one || take_zero) begin
        loss_reg <= loss_next;
      end
    end
  end

  // THRESHOLDS
  reg loss_high_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      loss_high_reg <= 1'b0;
      loss_dead_reg <= 1'b0;
    end else begin
      loss_high_reg <= (backoff_threshold_reg != {THRESHOLD_W{1'b0}}) &&
          (loss_reg[LOSS_W-1-:THRESHOLD_W] >= backoff_threshold_reg);
      loss_dead_reg <= (dead_threshold_reg != {THRESHOLD_W{1'b0}}) &&
          (loss_reg[LOSS_W-1-:THRESHOLD_W] >= dead_threshold_reg);
    end
  end

  // STEP PERIOD
  // A step is due at the tick on which a full period has passed since the last step. The
  // period is SRTT, or RTO.MIN before the first sample, and at least one tick.
  reg [TIME_W-1:0] period_less_reg;
  reg [TIME_W-1:0] elapsed_reg;
  reg reach_reg;

  wire [TIME_W-1:0] period = dest_srtt_valid ? dest_srtt : rto_min_reg;

  always @(posedge clk) begin
    if (rst) begin
      period_less_reg <= {TIME_W{1'b0}};
      reach_reg       <= 1'b0;
    end else begin
      period_less_reg <= (period == {TIME_W{1'b0}}) ? {TIME_W{1'b0}} : period - TIME_ONE;
      reach_reg       <= elapsed_reg >= period_less_reg;
    end
  end

  // INTAKE RATE
  // The halved and raised rates are prepared a cycle ahead of the tick that applies them.
  reg [RATE_W-1:0] rate_reg;
  reg [RATE_W-1:0] rate_down_reg;
  reg [RATE_W-1:0] rate_up_reg;
  reg backoff_pending_reg;

  wire [RATE_W-1:0] rate_floor = row_rate_reg >> FLOOR_SHIFT;
  wire [RATE_W-1:0] rate_half = rate_reg >> 1;
  wire [RATE_W:0] rate_sum = {1'b0, rate_reg} + {1'b0, row_rate_reg >> RECOVER_SHIFT};
  wire step_due = s_tick && reach_reg;
  wire backoff = step_due && loss_high_reg;
  wire recover = step_due && !loss_high_reg && (rate_reg != row_rate_reg);

  always @(posedge clk) begin
    if (rst) begin
      rate_down_reg <= BRU_DEST_INTAKE_RATE_RESET;
      rate_up_reg   <= BRU_DEST_INTAKE_RATE_RESET;
    end else begin
      rate_down_reg <= (rate_half > rate_floor) ? rate_half : rate_floor;
      rate_up_reg   <= (rate_sum >= {1'b0, row_rate_reg}) ? row_rate_reg : rate_sum[RATE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rate_reg            <= BRU_DEST_INTAKE_RATE_RESET;
      elapsed_reg         <= {TIME_W{1'b0}};
      backoff_pending_reg <= 1'b0;
    end else begin
      if (clear) begin
        rate_reg    <= row_write ? row_intake_rate : row_rate_reg;
        elapsed_reg <= {TIME_W{1'b0}};
      end else if (row_write) begin
        // A new INTAKE.RATE takes effect at once unless the rate is backed off below it.
        if (rate_reg == row_rate_reg || rate_reg > row_intake_rate) begin
          rate_reg <= row_intake_rate;
        end
      end else if (backoff) begin
        rate_reg    <= rate_down_reg;
        elapsed_reg <= {TIME_W{1'b0}};
      end else if (recover) begin
        rate_reg    <= rate_up_reg;
        elapsed_reg <= {TIME_W{1'b0}};
      end else if (s_tick && elapsed_reg != TIME_FULL) begin
        elapsed_reg <= elapsed_reg + TIME_ONE;
      end

      if (backoff && !clear && !row_write) begin
        backoff_pending_reg <= 1'b1;
      end else if (backoff_taken) begin
        backoff_pending_reg <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign replay_request  = replay_pending_reg || restart_pending_reg;
  assign restart_request = restart_pending_reg;
  assign halt_request    = halt_pending_reg;
  assign halt_epoch      = lock_epoch_reg;
  assign event_request   = event_pending_reg;
  assign backoff_request = backoff_pending_reg;
  assign intake_rate     = rate_reg;

endmodule
