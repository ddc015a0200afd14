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
    s_dest_epoch,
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
  localparam LANES = BRU_PORT_COUNT;
  localparam RATE_W = BRU_DEST_INTAKE_RATE_WIDTH;
  localparam THRESHOLD_W = BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH;
  localparam TIME_W = BRU_DEST_RTO_MIN_WIDTH;
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam SENT_W = 3;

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
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] s_dest_epoch;
  input wire [NUM_DESTS*TIME_W-1:0] s_dest_srtt;
  input wire [NUM_DESTS-1:0] s_dest_srtt_valid;
  output wire [NUM_DESTS*RATE_W-1:0] m_dest_intake_rate;
  output wire m_failover_valid;
  output wire [BRU_DEST_W-1:0] m_failover_dest;
  output reg m_replay_valid;
  input wire m_replay_ready;
  output reg [BRU_DEST_W-1:0] m_replay_dest;
  output reg m_replay_restart;
  output reg m_halt_valid;
  input wire m_halt_ready;
  output reg [BRU_DEST_W-1:0] m_halt_dest;
  output reg [BRU_EPOCH_W-1:0] m_halt_epoch;
  output wire m_session_valid;
  output wire [BRU_DEST_W-1:0] m_session_dest;
  output reg m_event_failover;
  output reg m_event_halted;
  output reg m_stat_backoff;
  output reg [BRU_DEST_W-1:0] m_stat_backoff_dest;

  integer i;
  genvar d;

  // INPUT REGISTERS
  reg tick_reg;
  reg row_valid_reg;
  reg [BRU_DEST_W-1:0] row_index_reg;
  reg row_enable_reg;
  reg row_standby_reg;
  reg row_restart_reg;
  reg row_parity_reg;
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
  reg [NUM_DESTS*STATE_W-1:0] state_reg;
  reg [NUM_DESTS*BRU_EPOCH_W-1:0] epoch_reg;
  reg [NUM_DESTS*TIME_W-1:0] srtt_reg;
  reg [NUM_DESTS-1:0] srtt_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_reg         <= 1'b0;
      row_valid_reg    <= 1'b0;
      sent_valid_reg   <= {LANES{1'b0}};
      expiry_valid_reg <= 1'b0;
      dead_valid_reg   <= 1'b0;
      state_reg        <= {NUM_DESTS * STATE_W{1'b0}};
      epoch_reg        <= {NUM_DESTS * BRU_EPOCH_W{1'b0}};
      srtt_valid_reg   <= {NUM_DESTS{1'b0}};
    end else begin
      tick_reg         <= s_tick;
      row_valid_reg    <= cfg_dest_we;
      sent_valid_reg   <= s_sent_valid;
      expiry_valid_reg <= s_expiry_valid;
      dead_valid_reg   <= s_dead_valid;
      state_reg        <= s_dest_state;
      epoch_reg        <= s_dest_epoch;
      srtt_valid_reg   <= s_dest_srtt_valid;
    end
  end

  always @(posedge clk) begin
    row_index_reg   <= cfg_dest_index;
    row_enable_reg  <= cfg_dest_enable;
    row_standby_reg <= cfg_dest_standby_valid;
    row_restart_reg <= cfg_dest_restart;
    row_parity_reg  <= cfg_dest_server_parity;
    row_rate_reg    <= cfg_dest_intake_rate;
    row_backoff_reg <= cfg_dest_loss_backoff;
    row_dead_reg    <= cfg_dest_loss_dead;
    row_rto_min_reg <= cfg_dest_rto_min;
    row_state_reg   <= s_dest_state[cfg_dest_index*STATE_W+:STATE_W];
    sent_dest_reg   <= s_sent_dest;
    expiry_dest_reg <= s_expiry_dest;
    dead_dest_reg   <= s_dead_dest;
    dead_epoch_reg  <= s_dead_epoch;
    srtt_reg        <= s_dest_srtt;
  end

  // DECODE PER DESTINATION
  reg [NUM_DESTS*SENT_W-1:0] sent_count_reg;
  reg [NUM_DESTS-1:0] expiry_hit_reg;
  reg [NUM_DESTS-1:0] dead_hit_reg;
  reg [NUM_DESTS-1:0] row_hit_reg;
  reg [BRU_EPOCH_W-1:0] dead_epoch_hit_reg;
  reg tick_hit_reg;
  reg row_enable_hit_reg;
  reg row_standby_hit_reg;
  reg row_restart_hit_reg;
  reg row_parity_hit_reg;
  reg [RATE_W-1:0] row_rate_hit_reg;
  reg [THRESHOLD_W-1:0] row_backoff_hit_reg;
  reg [THRESHOLD_W-1:0] row_dead_hit_reg;
  reg [TIME_W-1:0] row_rto_min_hit_reg;
  reg [STATE_W-1:0] row_state_hit_reg;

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
          dead_hit_reg[d]                  <= 1'b0;
          row_hit_reg[d]                   <= 1'b0;
        end else begin
          sent_count_reg[d*SENT_W+:SENT_W] <= sent_count;
          expiry_hit_reg[d]                <= expiry_valid_reg && (expiry_dest_reg == INDEX);
          dead_hit_reg[d]                  <= dead_valid_reg && (dead_dest_reg == INDEX);
          row_hit_reg[d]                   <= row_valid_reg && (row_index_reg == INDEX);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      tick_hit_reg <= 1'b0;
    end else begin
      tick_hit_reg <= tick_reg;
    end
  end

  always @(posedge clk) begin
    dead_epoch_hit_reg  <= dead_epoch_reg;
    row_enable_hit_reg  <= row_enable_reg;
    row_standby_hit_reg <= row_standby_reg;
    row_restart_hit_reg <= row_restart_reg;
    row_parity_hit_reg  <= row_parity_reg;
    row_rate_hit_reg    <= row_rate_reg;
    row_backoff_hit_reg <= row_backoff_reg;
    row_dead_hit_reg    <= row_dead_reg;
    row_rto_min_hit_reg <= row_rto_min_reg;
    row_state_hit_reg   <= row_state_reg;
  end

  // DESTINATIONS
  // A replay counts as offered from the cycle it is loaded until the cycle before its take.
  wire [NUM_DESTS-1:0] replay_offered;
  wire [NUM_DESTS-1:0] replay_request;
  wire [NUM_DESTS-1:0] restart_request;
  wire [NUM_DESTS-1:0] halt_request;
  wire [NUM_DESTS*BRU_EPOCH_W-1:0] halt_epoch;
  wire [NUM_DESTS-1:0] event_request;
  wire [NUM_DESTS-1:0] backoff_request;
  wire [NUM_DESTS-1:0] replay_grant;
  wire [NUM_DESTS-1:0] halt_grant;
  wire [NUM_DESTS-1:0] event_grant;
  wire [NUM_DESTS-1:0] backoff_grant;
  wire replay_load;
  wire halt_load;
  wire replay_handshake = m_replay_valid && m_replay_ready;
  wire halt_handshake = m_halt_valid && m_halt_ready;

  generate
    for (d = 0; d < NUM_DESTS; d = d + 1) begin : dest
      localparam [BRU_DEST_W-1:0] INDEX = d;

      assign replay_offered[d] = (m_replay_valid && !m_replay_ready && (m_replay_dest == INDEX)) ||
          (replay_load && replay_grant[d]);

      bru_loss_monitor_dest monitor (
          .clk              (clk),
          .rst              (rst),
          .s_tick           (tick_hit_reg),
          .row_write        (row_hit_reg[d]),
          .row_enable       (row_enable_hit_reg),
          .row_standby_valid(row_standby_hit_reg),
          .row_restart      (row_restart_hit_reg),
          .row_parity       (row_parity_hit_reg),
          .row_intake_rate  (row_rate_hit_reg),
          .row_loss_backoff (row_backoff_hit_reg),
          .row_loss_dead    (row_dead_hit_reg),
          .row_rto_min      (row_rto_min_hit_reg),
          .row_state        (row_state_hit_reg),
          .sent_count       (sent_count_reg[d*SENT_W+:SENT_W]),
          .expiry           (expiry_hit_reg[d]),
          .dead_hit         (dead_hit_reg[d]),
          .dead_epoch       (dead_epoch_hit_reg),
          .dest_state       (state_reg[d*STATE_W+:STATE_W]),
          .dest_epoch       (epoch_reg[d*BRU_EPOCH_W+:BRU_EPOCH_W]),
          .dest_srtt        (srtt_reg[d*TIME_W+:TIME_W]),
          .dest_srtt_valid  (srtt_valid_reg[d]),
          .replay_offered   (replay_offered[d]),
          .replay_taken     (replay_load && replay_grant[d]),
          .replay_done      (replay_handshake && (m_replay_dest == INDEX)),
          .halt_taken       (halt_load && halt_grant[d]),
          .event_taken      (event_grant[d]),
          .backoff_taken    (backoff_grant[d]),
          .replay_request   (replay_request[d]),
          .restart_request  (restart_request[d]),
          .halt_request     (halt_request[d]),
          .halt_epoch       (halt_epoch[d*BRU_EPOCH_W+:BRU_EPOCH_W]),
          .event_request    (event_request[d]),
          .backoff_request  (backoff_request[d]),
          .intake_rate      (m_dest_intake_rate[d*RATE_W+:RATE_W])
      );
    end
  endgenerate

  // REPLAY REQUESTS
  wire [BRU_DEST_W-1:0] replay_index;
  wire replay_any;

  assign replay_load = replay_any && (!m_replay_valid || m_replay_ready);

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) replay_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (replay_request),
      .advance    (replay_load),
      .grant      (replay_grant),
      .grant_index(replay_index),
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
      m_replay_restart <= |(replay_grant & restart_request);
    end
  end

  // TAKE PULSES
  // Every take clears the estimator and fills the intake bucket, and only a failover's take
  // swaps the address in control.
  assign m_session_valid  = replay_handshake;
  assign m_session_dest   = m_replay_dest;
  assign m_failover_valid = replay_handshake && !m_replay_restart;
  assign m_failover_dest  = m_replay_dest;

  // HALT REQUESTS
  wire [BRU_DEST_W-1:0] halt_index;
  wire halt_any;
  reg [BRU_EPOCH_W-1:0] halt_epoch_select;

  assign halt_load = halt_any && (!m_halt_valid || m_halt_ready);

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) halt_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (halt_request),
      .advance    (halt_load),
      .grant      (halt_grant),
      .grant_index(halt_index),
      .grant_valid(halt_any)
  );

  always @* begin
    halt_epoch_select = {BRU_EPOCH_W{1'b0}};
    for (i = 0; i < NUM_DESTS; i = i + 1) begin
      halt_epoch_select = halt_epoch_select |
          ({BRU_EPOCH_W{halt_grant[i]}} & halt_epoch[i*BRU_EPOCH_W+:BRU_EPOCH_W]);
    end
  end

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
      m_halt_epoch <= halt_epoch_select;
    end
  end

  // EVENT PULSES
  // The failover event carries no destination.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BRU_DEST_W-1:0] event_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire event_any;
  wire [BRU_DEST_W-1:0] backoff_index;
  wire backoff_any;

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) event_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (event_request),
      .advance    (event_any),
      .grant      (event_grant),
      .grant_index(event_index),
      .grant_valid(event_any)
  );

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) backoff_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (backoff_request),
      .advance    (backoff_any),
      .grant      (backoff_grant),
      .grant_index(backoff_index),
      .grant_valid(backoff_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      m_event_failover <= 1'b0;
      m_event_halted   <= 1'b0;
      m_stat_backoff   <= 1'b0;
    end else begin
      m_event_failover <= event_any;
      m_event_halted   <= halt_handshake;
      m_stat_backoff   <= backoff_any;
    end
  end

  always @(posedge clk) begin
    m_stat_backoff_dest <= backoff_index;
  end

endmodule
