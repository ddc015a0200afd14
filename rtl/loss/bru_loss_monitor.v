// Loss monitor: per-destination loss rate, intake backoff, dead reports and failover sequencing.
module bru_loss_monitor #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    s_tick,
    s_time_us,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_standby_valid,
    cfg_dest_restart,
    cfg_dest_server_parity,
    cfg_dest_epoch,
    cfg_dest_intake_rate,
    cfg_dest_loss_backoff,
    cfg_dest_loss_dead,
    cfg_dest_rto_min,
    s_sent_valid,
    s_sent_dest,
    s_expiry_valid,
    s_expiry_dest,
    s_dead_valid,
    s_dead_dest,
    s_dead_epoch,
    s_dest_state,
    s_dest_srtt,
    s_dest_srtt_valid,
    m_dest_intake_rate,
    m_failover_valid,
    m_failover_dest,
    m_replay_valid,
    m_replay_ready,
    m_replay_dest,
    m_replay_restart,
    m_halt_valid,
    m_halt_ready,
    m_halt_dest,
    m_halt_epoch,
    m_session_valid,
    m_session_dest,
    m_restart_taken_valid,
    m_restart_taken_dest,
    m_restart_refused_valid,
    m_restart_refused_dest,
    m_event_failover,
    m_event_halted,
    m_stat_backoff,
    m_stat_backoff_dest
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam LANES = BRU_PORT_COUNT;
  localparam RATE_W = BRU_DEST_INTAKE_RATE_WIDTH;
  localparam THRESHOLD_W = BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH;
  localparam TIME_W = BRU_DEST_RTO_MIN_WIDTH;
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam LOSS_W = 16;
  localparam SENT_W = 3;
  localparam [BRU_EPOCH_W-1:0] EPOCH_ONE = 1;

  // PORTS
  input wire clk;
  input wire rst;
  input wire s_tick;
  // Steps are counted in ticks, so the time itself is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_TIME_W-1:0] s_time_us;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire cfg_dest_enable;
  input wire cfg_dest_standby_valid;
  input wire cfg_dest_restart;
  input wire cfg_dest_server_parity;
  input wire [BRU_EPOCH_W-1:0] cfg_dest_epoch;
  input wire [RATE_W-1:0] cfg_dest_intake_rate;
  input wire [THRESHOLD_W-1:0] cfg_dest_loss_backoff;
  input wire [THRESHOLD_W-1:0] cfg_dest_loss_dead;
  input wire [TIME_W-1:0] cfg_dest_rto_min;
  input wire [LANES-1:0] s_sent_valid;
  input wire [LANES*BRU_DEST_W-1:0] s_sent_dest;
  input wire s_expiry_valid;
  input wire [BRU_DEST_W-1:0] s_expiry_dest;
  input wire s_dead_valid;
  input wire [BRU_DEST_W-1:0] s_dead_dest;
  input wire [BRU_EPOCH_W-1:0] s_dead_epoch;
  input wire [NUM_DESTS*STATE_W-1:0] s_dest_state;
  input wire [NUM_DESTS*TIME_W-1:0] s_dest_srtt;
  input wire [NUM_DESTS-1:0] s_dest_srtt_valid;
  output wire [NUM_DESTS*RATE_W-1:0] m_dest_intake_rate;
  output reg m_failover_valid;
  output reg [BRU_DEST_W-1:0] m_failover_dest;
  output reg m_replay_valid;
  input wire m_replay_ready;
  output reg [BRU_DEST_W-1:0] m_replay_dest;
  output reg m_replay_restart;
  output reg m_halt_valid;
  input wire m_halt_ready;
  output reg [BRU_DEST_W-1:0] m_halt_dest;
  output reg [BRU_EPOCH_W-1:0] m_halt_epoch;
  output reg m_session_valid;
  output reg [BRU_DEST_W-1:0] m_session_dest;
  output reg m_restart_taken_valid;
  output reg [BRU_DEST_W-1:0] m_restart_taken_dest;
  output reg m_restart_refused_valid;
  output reg [BRU_DEST_W-1:0] m_restart_refused_dest;
  output reg m_event_failover;
  output reg m_event_halted;
  output wire m_stat_backoff;
  output wire [BRU_DEST_W-1:0] m_stat_backoff_dest;

  integer i;
  genvar d;

  // INPUT REGISTERS
  reg [NUM_DESTS-1:0] dest_live;

  always @* begin
    for (i = 0; i < NUM_DESTS; i = i + 1) begin
      dest_live[i] = (s_dest_state[i*STATE_W+:STATE_W] == BRU_DEST_STATE_ACTIVE) ||
          (s_dest_state[i*STATE_W+:STATE_W] == BRU_DEST_STATE_STANDBY);
    end
  end

  reg tick_reg;
  reg row_valid_reg;
  reg [BRU_DEST_W-1:0] row_index_reg;
  reg row_enable_reg;
  reg row_standby_reg;
  reg row_restart_reg;
  reg row_parity_reg;
  reg [BRU_EPOCH_W-1:0] row_epoch_reg;
  reg [RATE_W-1:0] row_rate_reg;
  reg [THRESHOLD_W-1:0] row_backoff_reg;
  reg [THRESHOLD_W-1:0] row_dead_reg;
  reg [TIME_W-1:0] row_rto_min_reg;
  reg [STATE_W-1:0] row_state_reg;
  reg [LANES-1:0] sent_valid_reg;
  reg [LANES*BRU_DEST_W-1:0] sent_dest_reg;
  reg expiry_valid_reg;
  reg [BRU_DEST_W-1:0] expiry_dest_reg;
  reg dead_valid_reg;
  reg [BRU_DEST_W-1:0] dead_dest_reg;
  reg [BRU_EPOCH_W-1:0] dead_epoch_reg;
  reg [NUM_DESTS-1:0] live_reg;  // ACTIVE or STANDBY

  always @(posedge clk) begin
    if (rst) begin
      tick_reg         <= 1'b0;
      row_valid_reg    <= 1'b0;
      sent_valid_reg   <= {LANES{1'b0}};
      expiry_valid_reg <= 1'b0;
      dead_valid_reg   <= 1'b0;
      live_reg         <= {NUM_DESTS{1'b0}};
    end else begin
      tick_reg         <= s_tick;
      row_valid_reg    <= cfg_dest_we;
      sent_valid_reg   <= s_sent_valid;
      expiry_valid_reg <= s_expiry_valid;
      dead_valid_reg   <= s_dead_valid;
      live_reg         <= dest_live;
    end
  end

  always @(posedge clk) begin
    row_index_reg   <= cfg_dest_index;
    row_enable_reg  <= cfg_dest_enable;
    row_standby_reg <= cfg_dest_standby_valid;
    row_restart_reg <= cfg_dest_restart;
    row_parity_reg  <= cfg_dest_server_parity;
    row_epoch_reg   <= cfg_dest_epoch;
    row_rate_reg    <= cfg_dest_intake_rate;
    row_backoff_reg <= cfg_dest_loss_backoff;
    row_dead_reg    <= cfg_dest_loss_dead;
    row_rto_min_reg <= cfg_dest_rto_min;
    row_state_reg   <= s_dest_state[cfg_dest_index*STATE_W+:STATE_W];
    sent_dest_reg   <= s_sent_dest;
    expiry_dest_reg <= s_expiry_dest;
    dead_dest_reg   <= s_dead_dest;
    dead_epoch_reg  <= s_dead_epoch;
  end

  // SECOND STAGE
  reg tick_hit_reg;
  reg row_hit_reg;
  reg dead_hit_reg;
  reg [BRU_DEST_W-1:0] row_index_hit_reg;
  reg row_enable_hit_reg;
  reg row_standby_hit_reg;
  reg row_restart_hit_reg;
  reg row_parity_hit_reg;
  reg [BRU_EPOCH_W-1:0] row_epoch_hit_reg;
  reg [RATE_W-1:0] row_rate_hit_reg;
  reg [THRESHOLD_W-1:0] row_backoff_hit_reg;
  reg [THRESHOLD_W-1:0] row_dead_hit_reg;
  reg [TIME_W-1:0] row_rto_min_hit_reg;
  reg [STATE_W-1:0] row_state_hit_reg;
  reg [BRU_DEST_W-1:0] dead_dest_hit_reg;
  reg [BRU_EPOCH_W-1:0] dead_epoch_hit_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_hit_reg <= 1'b0;
      row_hit_reg  <= 1'b0;
      dead_hit_reg <= 1'b0;
    end else begin
      tick_hit_reg <= tick_reg;
      row_hit_reg  <= row_valid_reg;
      dead_hit_reg <= dead_valid_reg;
    end
  end

  always @(posedge clk) begin
    row_index_hit_reg   <= row_index_reg;
    row_enable_hit_reg  <= row_enable_reg;
    row_standby_hit_reg <= row_standby_reg;
    row_restart_hit_reg <= row_restart_reg;
    row_parity_hit_reg  <= row_parity_reg;
    row_epoch_hit_reg   <= row_epoch_reg;
    row_rate_hit_reg    <= row_rate_reg;
    row_backoff_hit_reg <= row_backoff_reg;
    row_dead_hit_reg    <= row_dead_reg;
    row_rto_min_hit_reg <= row_rto_min_reg;
    row_state_hit_reg   <= row_state_reg;
    dead_dest_hit_reg   <= dead_dest_reg;
    dead_epoch_hit_reg  <= dead_epoch_reg;
  end

  // SAMPLE DECODE
  reg [NUM_DESTS*SENT_W-1:0] sent_count_reg;
  reg [NUM_DESTS-1:0] expiry_hit_reg;

  generate
    for (d = 0; d < NUM_DESTS; d = d + 1) begin : decode
      localparam [BRU_DEST_W-1:0] INDEX = d;
      integer lane;
      reg [SENT_W-1:0] sent_count;

      always @* begin
        sent_count = {SENT_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (sent_valid_reg[lane] && (sent_dest_reg[lane*BRU_DEST_W+:BRU_DEST_W] == INDEX)) begin
            sent_count = sent_count + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          sent_count_reg[d*SENT_W+:SENT_W] <= {SENT_W{1'b0}};
          expiry_hit_reg[d]                <= 1'b0;
        end else begin
          sent_count_reg[d*SENT_W+:SENT_W] <= sent_count;
          expiry_hit_reg[d]                <= expiry_valid_reg && (expiry_dest_reg == INDEX);
        end
      end
    end
  endgenerate

  // ROW WRITE
  // The state is the one seen when the row write reached the monitor, before the window
  // applied it, so a session start and a restart from HALTED are recognized.
  wire row_write = row_hit_reg;
  wire row_session_start = row_write && row_enable_hit_reg &&
      (row_state_hit_reg == BRU_DEST_STATE_DISABLED);
  wire row_session_stop = row_write && !row_enable_hit_reg;
  wire row_halted = row_state_hit_reg == BRU_DEST_STATE_HALTED;

  // TAKES
  wire replay_handshake = m_replay_valid && m_replay_ready;
  wire halt_handshake = m_halt_valid && m_halt_ready;
  wire replay_load;
  wire halt_load;
  wire [NUM_DESTS-1:0] replay_grant;
  wire [DEST_INDEX_W-1:0] replay_grant_index;
  wire [BRU_DEST_W-1:0] replay_index = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, replay_grant_index};
  wire [NUM_DESTS-1:0] halt_grant;
  wire [DEST_INDEX_W-1:0] halt_grant_index;
  wire [BRU_DEST_W-1:0] halt_index = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, halt_grant_index};

  // EPOCHS
  // The monitor counts each destination's epoch itself: the row's epoch at a session start
  // and one more at every take. The window changes its epoch at exactly these two events, so
  // no check here depends on how late the window's epoch would arrive.
  reg [NUM_DESTS*BRU_EPOCH_W-1:0] epoch_reg;

  wire [BRU_EPOCH_W-1:0] take_epoch = epoch_reg[m_replay_dest*BRU_EPOCH_W+:BRU_EPOCH_W];
  wire [BRU_EPOCH_W-1:0] report_epoch = epoch_reg[dead_dest_hit_reg*BRU_EPOCH_W+:BRU_EPOCH_W];
  wire row_epoch_low = epoch_reg[row_index_hit_reg*BRU_EPOCH_W];

  // RESTART REQUESTS
  // A flagged row names the parity of the epoch its restart will run under. It fits when it
  // differs from the parity after every replay of the destination already taken or offered,
  // and a row that no longer fits was judged before a failover that moves the epoch first.
  // Control writes the row again after that failover's pulse. A flagged row that finds the
  // destination out of HALTED is refused, so control ends its restart.
  wire row_taken_now = replay_handshake && (m_replay_dest == row_index_hit_reg);
  wire row_offered = (m_replay_valid && !m_replay_ready && (m_replay_dest == row_index_hit_reg)) ||
      (replay_load && (replay_index == row_index_hit_reg));
  wire row_epoch_parity = row_epoch_low ^ row_taken_now ^ row_offered;
  wire row_restart = row_write && row_enable_hit_reg && row_restart_hit_reg && row_halted &&
      (row_parity_hit_reg != row_epoch_parity);
  wire row_refused = row_write && row_restart_hit_reg && !(row_enable_hit_reg && row_halted);

  // DEAD REPORTS
  wire report_epoch_current = dead_epoch_hit_reg == report_epoch;

  // DESTINATION CONTROL
  reg [NUM_DESTS-1:0] enable_reg;
  reg [NUM_DESTS-1:0] standby_reg;
  reg [NUM_DESTS-1:0] lock_reg;  // a report of the current epoch was accepted
  reg [NUM_DESTS-1:0] replay_pending_reg;
  reg [NUM_DESTS-1:0] restart_pending_reg;
  reg [NUM_DESTS-1:0] halt_pending_reg;
  reg [NUM_DESTS*THRESHOLD_W-1:0] dead_threshold_reg;
  reg [NUM_DESTS-1:0] loss_dead_reg;
  wire [NUM_DESTS-1:0] accept;
  wire [NUM_DESTS-1:0] clear;
  wire [NUM_DESTS*THRESHOLD_W-1:0] dest_loss_level;

  generate
    for (d = 0; d < NUM_DESTS; d = d + 1) begin : dest
      localparam [BRU_DEST_W-1:0] INDEX = d;
      wire live = live_reg[d];
      wire written = row_write && (row_index_hit_reg == INDEX);
      wire taken = replay_handshake && (m_replay_dest == INDEX);
      wire session_start = written && row_session_start;
      wire session_stop = written && row_session_stop;
      wire restart = written && row_restart;
      wire enable_now = written ? row_enable_hit_reg : enable_reg[d];
      wire standby_now = written ? row_standby_hit_reg : standby_reg[d];

      // A report counts only for the current epoch of a live destination and once per epoch.
      // One that meets the take of its destination belongs to the epoch before it.
      wire report = (dead_hit_reg && (dead_dest_hit_reg == INDEX) && report_epoch_current) ||
          loss_dead_reg[d];

      assign accept[d] = report && live && enable_now && !lock_reg[d] && !taken;
      assign clear[d]  = taken || session_start;

      always @(posedge clk) begin
        if (rst) begin
          enable_reg[d]          <= 1'b0;
          standby_reg[d]         <= 1'b0;
          lock_reg[d]            <= 1'b0;
          replay_pending_reg[d]  <= 1'b0;
          restart_pending_reg[d] <= 1'b0;
          halt_pending_reg[d]    <= 1'b0;
          epoch_reg[d*BRU_EPOCH_W+:BRU_EPOCH_W] <= {BRU_EPOCH_W{1'b0}};
        end else begin
          // row fields
          if (written) begin
            enable_reg[d]  <= row_enable_hit_reg;
            standby_reg[d] <= row_standby_hit_reg;
          end

          // accepted report
          if (accept[d]) begin
            lock_reg[d] <= 1'b1;
            if (standby_now) begin
              replay_pending_reg[d] <= 1'b1;
              standby_reg[d]        <= 1'b0;
            end else begin
              halt_pending_reg[d] <= 1'b1;
            end
          end

          // handed on
          if (replay_load && replay_grant[d]) begin
            replay_pending_reg[d]  <= 1'b0;
            restart_pending_reg[d] <= 1'b0;
          end
          if (halt_load && halt_grant[d]) begin
            halt_pending_reg[d] <= 1'b0;
          end

          // restart in place of a waiting failover
          if (restart) begin
            replay_pending_reg[d]  <= 1'b0;
            restart_pending_reg[d] <= 1'b1;
          end

          // take
          // A halt still waiting belongs to the epoch before the take and is dropped.
          if (taken) begin
            epoch_reg[d*BRU_EPOCH_W+:BRU_EPOCH_W] <= take_epoch + EPOCH_ONE;
            lock_reg[d]                           <= 1'b0;
            halt_pending_reg[d]                   <= 1'b0;
          end

          // session boundaries
          // A new session may reuse an epoch that an earlier session failed under.
          if (session_start) begin
            epoch_reg[d*BRU_EPOCH_W+:BRU_EPOCH_W] <= row_epoch_hit_reg;
            lock_reg[d]                           <= 1'b0;
          end
          if (session_start || session_stop) begin
            replay_pending_reg[d]  <= 1'b0;
            restart_pending_reg[d] <= 1'b0;
            halt_pending_reg[d]    <= 1'b0;
          end
        end
      end

      // LOSS AVERAGE
      // Only the high byte of the rate meets a threshold.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LOSS_W-1:0] loss;
      /* verilator lint_on UNUSEDSIGNAL */

      bru_loss_monitor_average average (
          .clk       (clk),
          .rst       (rst),
          .clear     (clear[d]),
          .sent_count(sent_count_reg[d*SENT_W+:SENT_W]),
          .expiry    (expiry_hit_reg[d]),
          .loss      (loss)
      );

      assign dest_loss_level[d*THRESHOLD_W+:THRESHOLD_W] = loss[LOSS_W-1-:THRESHOLD_W];

      // DEAD THRESHOLD
      // The rate can touch the threshold for a few cycles only, so every destination compares
      // it in every cycle rather than at the visits of the step scan.
      wire [THRESHOLD_W-1:0] dead_threshold = dead_threshold_reg[d*THRESHOLD_W+:THRESHOLD_W];

      always @(posedge clk) begin
        if (rst) begin
          dead_threshold_reg[d*THRESHOLD_W+:THRESHOLD_W] <= BRU_DEST_WEIGHT_LOSS_DEAD_RESET;
        end else if (written) begin
          dead_threshold_reg[d*THRESHOLD_W+:THRESHOLD_W] <= row_dead_hit_reg;
        end
      end

      always @(posedge clk) begin
        if (rst || clear[d]) begin
          loss_dead_reg[d] <= 1'b0;
        end else begin
          loss_dead_reg[d] <= (dead_threshold != {THRESHOLD_W{1'b0}}) &&
              (loss[LOSS_W-1-:THRESHOLD_W] >= dead_threshold);
        end
      end
    end
  endgenerate

  // RATE STEPS AND THRESHOLDS
  bru_loss_monitor_step #(
      .NUM_DESTS(NUM_DESTS)
  ) step (
      .clk               (clk),
      .rst               (rst),
      .s_tick            (tick_hit_reg),
      .row_write         (row_write),
      .row_start         (row_session_start),
      .row_index         (row_index_hit_reg),
      .row_intake_rate   (row_rate_hit_reg),
      .row_loss_backoff  (row_backoff_hit_reg),
      .row_rto_min       (row_rto_min_hit_reg),
      .clear_valid       (replay_handshake),
      .clear_index       (m_replay_dest),
      .s_dest_loss_level (dest_loss_level),
      .s_dest_srtt       (s_dest_srtt),
      .s_dest_srtt_valid (s_dest_srtt_valid),
      .m_dest_intake_rate(m_dest_intake_rate),
      .m_backoff_valid   (m_stat_backoff),
      .m_backoff_dest    (m_stat_backoff_dest)
  );

  // REPLAY REQUESTS
  wire replay_any;

  assign replay_load = replay_any && (!m_replay_valid || m_replay_ready);

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) replay_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (replay_pending_reg | restart_pending_reg),
      .advance    (replay_load),
      .grant      (replay_grant),
      .grant_index(replay_grant_index),
      .grant_valid(replay_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      m_replay_valid <= 1'b0;
    end else if (!m_replay_valid || m_replay_ready) begin
      m_replay_valid <= replay_any;
    end
  end

  always @(posedge clk) begin
    if (replay_load) begin
      m_replay_dest    <= replay_index;
      m_replay_restart <= |(replay_grant & restart_pending_reg);
    end
  end

  // TAKE PULSES
  // The pulses follow the take by one cycle. Every take clears the estimator and fills the
  // intake bucket, only a failover's take swaps the address in control, and a restart's take
  // ends the restart there.
  always @(posedge clk) begin
    if (rst) begin
      m_session_valid       <= 1'b0;
      m_failover_valid      <= 1'b0;
      m_restart_taken_valid <= 1'b0;
    end else begin
      m_session_valid       <= replay_handshake;
      m_failover_valid      <= replay_handshake && !m_replay_restart;
      m_restart_taken_valid <= replay_handshake && m_replay_restart;
    end
  end

  always @(posedge clk) begin
    m_session_dest       <= m_replay_dest;
    m_failover_dest      <= m_replay_dest;
    m_restart_taken_dest <= m_replay_dest;
  end

  // RESTART REFUSALS
  always @(posedge clk) begin
    if (rst) begin
      m_restart_refused_valid <= 1'b0;
    end else begin
      m_restart_refused_valid <= row_refused;
    end
  end

  always @(posedge clk) begin
    m_restart_refused_dest <= row_index_hit_reg;
  end

  // HALT REQUESTS
  wire halt_any;

  assign halt_load = halt_any && (!m_halt_valid || m_halt_ready);

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) halt_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (halt_pending_reg),
      .advance    (halt_load),
      .grant      (halt_grant),
      .grant_index(halt_grant_index),
      .grant_valid(halt_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      m_halt_valid <= 1'b0;
    end else if (!m_halt_valid || m_halt_ready) begin
      m_halt_valid <= halt_any;
    end
  end

  always @(posedge clk) begin
    if (halt_load) begin
      m_halt_dest  <= halt_index;
      m_halt_epoch <= epoch_reg[halt_index*BRU_EPOCH_W+:BRU_EPOCH_W];
    end
  end

  // EVENT PULSES
  // The failover event carries no destination, so the lowest waiting bit goes out in each
  // cycle and no arbiter is needed.
  reg [NUM_DESTS-1:0] event_pending_reg;

  wire event_any = event_pending_reg != {NUM_DESTS{1'b0}};
  wire [NUM_DESTS-1:0] event_rest = event_pending_reg & (event_pending_reg - 1'b1);

  always @(posedge clk) begin
    if (rst) begin
      event_pending_reg <= {NUM_DESTS{1'b0}};
      m_event_failover  <= 1'b0;
      m_event_halted    <= 1'b0;
    end else begin
      event_pending_reg <= event_rest | accept;
      m_event_failover  <= event_any;
      m_event_halted    <= halt_handshake;
    end
  end

endmodule
