// Row commit engine: checks a shadow row, writes it to the units and keeps the active copy.
module bru_ctrl_commit #(
    parameter NUM_DESTS = 32,
    parameter FRAME_STATE_ENTRIES = 16384,
    parameter STAGING_PAGES = 256
) (
    clk,
    rst,
    commit_valid,
    commit_kind,
    commit_index,
    outcome_valid,
    outcome_refused,
    outcome_reason,
    outcome_deferred,
    idle,
    port_rows,
    stream_read_valid,
    stream_read_index,
    stream_read_data,
    dest_read_valid,
    dest_read_index,
    dest_read_quad,
    dest_read_data,
    swap_valid,
    swap_index,
    swap_data,
    active_dest_read_valid,
    active_dest_read_index,
    active_dest_read_data,
    active_dest_write_valid,
    active_dest_write_index,
    active_dest_write_data,
    s_dest_state,
    s_dest_epoch,
    s_dest_busy,
    s_stream_held,
    s_failover_valid,
    s_failover_dest,
    s_restart_taken_valid,
    s_restart_taken_dest,
    s_restart_refused_valid,
    s_restart_refused_dest,
    s_payload_size,
    s_skid_bytes,
    s_xoff_hysteresis,
    cfg_port_enable,
    cfg_port_rate_25g,
    cfg_port_retx_share,
    cfg_port_mac,
    cfg_port_ip,
    cfg_stream_we,
    cfg_stream_index,
    cfg_stream_enable,
    cfg_stream_dest,
    cfg_stream_quota,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_port,
    cfg_dest_server_ip,
    cfg_dest_server_mac,
    cfg_dest_server_udp,
    cfg_dest_standby_ip,
    cfg_dest_standby_mac,
    cfg_dest_standby_valid,
    cfg_dest_weight,
    cfg_dest_quota,
    cfg_dest_region_base,
    cfg_dest_region_log2,
    cfg_dest_window_limit,
    cfg_dest_start_seq,
    cfg_dest_rto_min,
    cfg_dest_rto_max,
    cfg_dest_retry_limit,
    cfg_dest_backoff_cap,
    cfg_dest_intake_rate,
    cfg_dest_intake_burst,
    cfg_dest_loss_backoff,
    cfg_dest_loss_dead,
    cfg_dest_epoch,
    cfg_dest_retx_rate,
    cfg_dest_restart,
    cfg_dest_server_parity,
    m_dest_port_pending
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam WORD_W = 32;
  localparam KIND_W = BRU_COMMIT_KIND_W;
  localparam INDEX_W = 6;
  localparam REASON_W = BRU_REFUSE_W;
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam PORTS = BRU_PORT_COUNT;
  localparam PORT_WORDS = (BRU_PORT_IP_OFFSET >> 2) + 1;
  localparam PORT_INDEX_W = 2;
  localparam STREAM_INDEX_W = 6;
  localparam STREAM_WORDS = (BRU_STREAM_QUOTA_OFFSET >> 2) + 1;
  localparam LINK_W = 2;
  localparam DEST_WORDS = (BRU_DEST_INTAKE_OFFSET >> 2) + 1;
  localparam DEST_ROW_W = DEST_WORDS * WORD_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam BANKS = 4;
  localparam QUAD_W = 2;
  localparam MAC_W = 48;
  localparam IP_W = 32;
  localparam SHARE_W = BRU_PORT_CTRL_RETX_SHARE_WIDTH;
  localparam QUOTA_W = BRU_STREAM_QUOTA_BYTES_WIDTH;
  localparam STREAMS = 64;
  localparam LINK_STREAMS = 16;
  localparam MEMBER_W = 4;
  localparam PAIRS = LINK_STREAMS / 2;
  localparam PAIR_W = QUOTA_W + 1;
  localparam HALF_W = QUOTA_W + 3;
  localparam COUNT_W = 5;  // streams counted in a link sum
  localparam SUM_W = QUOTA_W + 6;  // sixteen streams of quota plus 512
  localparam LOG2_W = BRU_DEST_REGION_LOG2_WIDTH;
  localparam SIZE_W = 16;  // region size up to 2^15
  localparam RTO_W = BRU_DEST_RTO_MIN_WIDTH;
  localparam RETX_RATE_W = BRU_DEST_STANDBY_MAC_HI_RETX_RATE_WIDTH;
  localparam PAYLOAD_W = BRU_GLOBAL_PAYLOAD_SIZE_SIZE_WIDTH;
  localparam BYTES_W = BRU_GLOBAL_SKID_BYTES_WIDTH;
  localparam NEED_W = BYTES_W + 2;  // payload, part words, skid and hysteresis
  localparam [NEED_W-1:0] PART_WORDS = 16;  // part-cut first word and part-filled last word
  localparam [QUOTA_W-1:0] QUOTA_ZERO = 0;
  localparam [QUOTA_W-1:0] CHARGE_RESET = BRU_STREAM_CTRL_ENABLE_RESET ?
      BRU_STREAM_QUOTA_BYTES_RESET : QUOTA_ZERO;
  localparam STREAM_OVERHEAD_LOG2 = 9;  // 512 bytes for the head and tail pages of a stream
  localparam integer STAGING_BYTES_VALUE = STAGING_PAGES * 256;
  localparam [SUM_W-1:0] STAGING_BYTES = STAGING_BYTES_VALUE[SUM_W-1:0];
  localparam [SIZE_W:0] FRAME_STATE_LIMIT = FRAME_STATE_ENTRIES[SIZE_W:0];
  localparam [LOG2_W-1:0] REGION_LOG2_MIN = 6;
  localparam [LOG2_W-1:0] REGION_LOG2_MAX = 12;
  localparam [INDEX_W-1:0] DEST_INDEX_LIMIT = NUM_DESTS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] PORT_INDEX_LIMIT = PORTS;
  localparam [BRU_DEST_W:0] DEST_FIELD_LIMIT = NUM_DESTS[BRU_DEST_W:0];
  localparam [QUAD_W+1:0] LAST_WORD = BRU_DEST_INTAKE_OFFSET[5:2];
  localparam [QUAD_W-1:0] QUAD_ZERO = 0;
  localparam [QUAD_W-1:0] QUAD_ONE = 1;
  localparam [QUAD_W-1:0] QUAD_LAST = 3;

  // WORD POSITIONS
  localparam CTRL_WORD = BRU_DEST_CTRL_OFFSET >> 2;
  localparam SERVER_IP_WORD = BRU_DEST_SERVER_IP_OFFSET >> 2;
  localparam SERVER_MAC_LO_WORD = BRU_DEST_SERVER_MAC_LO_OFFSET >> 2;
  localparam SERVER_MAC_HI_WORD = BRU_DEST_SERVER_MAC_HI_OFFSET >> 2;
  localparam STANDBY_IP_WORD = BRU_DEST_STANDBY_IP_OFFSET >> 2;
  localparam STANDBY_MAC_LO_WORD = BRU_DEST_STANDBY_MAC_LO_OFFSET >> 2;
  localparam STANDBY_MAC_HI_WORD = BRU_DEST_STANDBY_MAC_HI_OFFSET >> 2;
  localparam REGION_WORD = BRU_DEST_REGION_OFFSET >> 2;
  localparam WINDOW_WORD = BRU_DEST_WINDOW_OFFSET >> 2;
  localparam START_SEQ_WORD = BRU_DEST_START_SEQ_OFFSET >> 2;
  localparam RTO_WORD = BRU_DEST_RTO_OFFSET >> 2;
  localparam WEIGHT_WORD = BRU_DEST_WEIGHT_OFFSET >> 2;
  localparam INTAKE_WORD = BRU_DEST_INTAKE_OFFSET >> 2;
  localparam PORT_CTRL_WORD = BRU_PORT_CTRL_OFFSET >> 2;
  localparam PORT_MAC_LO_WORD = BRU_PORT_MAC_LO_OFFSET >> 2;
  localparam PORT_MAC_HI_WORD = BRU_PORT_MAC_HI_OFFSET >> 2;
  localparam PORT_IP_WORD = BRU_PORT_IP_OFFSET >> 2;
  localparam STREAM_CTRL_WORD = BRU_STREAM_CTRL_OFFSET >> 2;
  localparam STREAM_QUOTA_WORD = BRU_STREAM_QUOTA_OFFSET >> 2;

  // ENGINE STATES
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] STEP_IDLE = 5'd0;
  localparam [STEP_W-1:0] STEP_PORT_CHECK = 5'd1;
  localparam [STEP_W-1:0] STEP_PORT_APPLY = 5'd2;
  localparam [STEP_W-1:0] STEP_STREAM_READ = 5'd3;
  localparam [STEP_W-1:0] STEP_STREAM_SHARES = 5'd4;
  localparam [STEP_W-1:0] STEP_STREAM_CHARGE = 5'd5;
  localparam [STEP_W-1:0] STEP_STREAM_SUM = 5'd6;
  localparam [STEP_W-1:0] STEP_STREAM_COMPARE = 5'd7;
  localparam [STEP_W-1:0] STEP_STREAM_APPLY = 5'd8;
  localparam [STEP_W-1:0] STEP_DEST_READ = 5'd9;
  localparam [STEP_W-1:0] STEP_DEST_WAIT = 5'd10;
  localparam [STEP_W-1:0] STEP_DEST_CHECK = 5'd11;
  localparam [STEP_W-1:0] STEP_DEST_APPLY = 5'd12;
  localparam [STEP_W-1:0] STEP_MOVE_READ = 5'd13;
  localparam [STEP_W-1:0] STEP_MOVE_LOAD = 5'd14;
  localparam [STEP_W-1:0] STEP_MOVE_APPLY = 5'd15;
  localparam [STEP_W-1:0] STEP_SWAP_READ = 5'd16;
  localparam [STEP_W-1:0] STEP_SWAP_WRITE = 5'd17;

  // PORTS
  input wire clk;
  input wire rst;
  input wire commit_valid;
  input wire [KIND_W-1:0] commit_kind;
  input wire [INDEX_W-1:0] commit_index;
  output wire outcome_valid;
  output wire outcome_refused;
  output wire [REASON_W-1:0] outcome_reason;
  output wire outcome_deferred;
  output wire idle;
  input wire [PORTS*PORT_WORDS*WORD_W-1:0] port_rows;
  output wire stream_read_valid;
  output wire [STREAM_INDEX_W-1:0] stream_read_index;
  // Rows arrive as whole register words, and only their field bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [STREAM_WORDS*WORD_W-1:0] stream_read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dest_read_valid;
  output wire [DEST_INDEX_W-1:0] dest_read_index;
  output wire [QUAD_W-1:0] dest_read_quad;
  input wire [BANKS*WORD_W-1:0] dest_read_data;
  output wire swap_valid;
  output wire [DEST_INDEX_W-1:0] swap_index;
  output wire [BANKS*WORD_W-1:0] swap_data;
  output wire active_dest_read_valid;
  output wire [DEST_INDEX_W-1:0] active_dest_read_index;
  input wire [DEST_ROW_W-1:0] active_dest_read_data;
  output wire active_dest_write_valid;
  output wire [DEST_INDEX_W-1:0] active_dest_write_index;
  output wire [DEST_ROW_W-1:0] active_dest_write_data;
  input wire [NUM_DESTS*STATE_W-1:0] s_dest_state;
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] s_dest_epoch;
  input wire [NUM_DESTS-1:0] s_dest_busy;
  input wire [STREAMS-1:0] s_stream_held;  // staged words or a staging write on the way
  input wire s_failover_valid;
  input wire [BRU_DEST_W-1:0] s_failover_dest;
  input wire s_restart_taken_valid;
  input wire [BRU_DEST_W-1:0] s_restart_taken_dest;
  input wire s_restart_refused_valid;
  input wire [BRU_DEST_W-1:0] s_restart_refused_dest;
  input wire [PAYLOAD_W-1:0] s_payload_size;
  input wire [BYTES_W-1:0] s_skid_bytes;
  input wire [BYTES_W-1:0] s_xoff_hysteresis;
  output wire [PORTS-1:0] cfg_port_enable;
  output wire [PORTS-1:0] cfg_port_rate_25g;
  output wire [PORTS*SHARE_W-1:0] cfg_port_retx_share;
  output wire [PORTS*MAC_W-1:0] cfg_port_mac;
  output wire [PORTS*IP_W-1:0] cfg_port_ip;
  output wire cfg_stream_we;
  output wire [BRU_STREAM_W-1:0] cfg_stream_index;
  output wire cfg_stream_enable;
  output wire [BRU_DEST_W-1:0] cfg_stream_dest;
  output wire [QUOTA_W-1:0] cfg_stream_quota;
  output wire cfg_dest_we;
  output wire [BRU_DEST_W-1:0] cfg_dest_index;
  output wire cfg_dest_enable;
  output wire [BRU_PORT_W-1:0] cfg_dest_port;
  output wire [IP_W-1:0] cfg_dest_server_ip;
  output wire [MAC_W-1:0] cfg_dest_server_mac;
  output wire [BRU_DEST_SERVER_MAC_HI_UDP_PORT_WIDTH-1:0] cfg_dest_server_udp;
  output wire [IP_W-1:0] cfg_dest_standby_ip;
  output wire [MAC_W-1:0] cfg_dest_standby_mac;
  output wire cfg_dest_standby_valid;
  output wire [BRU_DEST_WEIGHT_WEIGHT_WIDTH-1:0] cfg_dest_weight;
  output wire [BRU_DEST_WINDOW_QUOTA_WIDTH-1:0] cfg_dest_quota;
  output wire [BRU_DEST_REGION_BASE_WIDTH-1:0] cfg_dest_region_base;
  output wire [LOG2_W-1:0] cfg_dest_region_log2;
  output wire [BRU_DEST_WINDOW_LIMIT_WIDTH-1:0] cfg_dest_window_limit;
  output wire [BRU_SEQ_W-1:0] cfg_dest_start_seq;
  output wire [RTO_W-1:0] cfg_dest_rto_min;
  output wire [RTO_W-1:0] cfg_dest_rto_max;
  output wire [BRU_DEST_CTRL_RETRY_LIMIT_WIDTH-1:0] cfg_dest_retry_limit;
  output wire [BRU_DEST_CTRL_BACKOFF_CAP_WIDTH-1:0] cfg_dest_backoff_cap;
  output wire [BRU_DEST_INTAKE_RATE_WIDTH-1:0] cfg_dest_intake_rate;
  output wire [BRU_DEST_INTAKE_BURST_WIDTH-1:0] cfg_dest_intake_burst;
  output wire [BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH-1:0] cfg_dest_loss_backoff;
  output wire [BRU_DEST_WEIGHT_LOSS_DEAD_WIDTH-1:0] cfg_dest_loss_dead;
  output wire [BRU_EPOCH_W-1:0] cfg_dest_epoch;
  output wire [RETX_RATE_W-1:0] cfg_dest_retx_rate;
  output reg cfg_dest_restart;
  output reg cfg_dest_server_parity;
  output wire [NUM_DESTS-1:0] m_dest_port_pending;

  // UNIT STATUS
  reg [NUM_DESTS*STATE_W-1:0] dest_state_reg;
  reg [NUM_DESTS*BRU_EPOCH_W-1:0] dest_epoch_reg;
  reg [NUM_DESTS-1:0] dest_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      dest_state_reg <= {NUM_DESTS * STATE_W{1'b0}};
      dest_epoch_reg <= {NUM_DESTS * BRU_EPOCH_W{1'b0}};
      dest_busy_reg  <= {NUM_DESTS{1'b0}};
    end else begin
      dest_state_reg <= s_dest_state;
      dest_epoch_reg <= s_dest_epoch;
      dest_busy_reg  <= s_dest_busy;
    end
  end

  // FAILOVER REQUESTS
  // Failover pulses are always taken and wait here, one bit per destination, until the
  // engine is free to swap the row. A pulse that finds a restart of the destination still
  // outstanding asks instead for the restart row to be written again with the next parity.
  reg [NUM_DESTS-1:0] failover_pending_reg;
  reg [NUM_DESTS-1:0] reemit_pending_reg;
  reg [NUM_DESTS-1:0] restart_reg;
  reg [NUM_DESTS-1:0] parity_reg;
  wire [DEST_INDEX_W-1:0] failover_grant_index;
  wire failover_grant_valid;

  // ENGINE STATE
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] step_next;
  reg [INDEX_W-1:0] index_reg;
  reg [QUAD_W-1:0] quad_reg;
  reg capture_reg;
  reg [QUAD_W-1:0] capture_quad_reg;

  // DESTINATION ACTIVE FLAGS
  reg [NUM_DESTS-1:0] dest_enable_reg;
  reg [NUM_DESTS*BRU_PORT_W-1:0] dest_port_reg;
  reg [NUM_DESTS-1:0] pending_reg;
  reg [NUM_DESTS*BRU_PORT_W-1:0] pending_port_reg;

  // DEFERRED PORT CHANGES
  wire [NUM_DESTS-1:0] move_request = pending_reg & ~dest_busy_reg;
  wire [DEST_INDEX_W-1:0] move_grant_index;
  wire move_grant_valid;
  wire move_start;

  // Only the index of a grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_DESTS-1:0] move_grant_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) move_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (move_request),
      .advance    (move_start),
      .grant      (move_grant_unused),
      .grant_index(move_grant_index),
      .grant_valid(move_grant_valid)
  );

  // Register writes and commits come only while idle. A waiting swap goes ahead of a commit,
  // which then waits here, and a commit goes ahead of a port move.
  reg commit_wait_reg;
  reg [KIND_W-1:0] commit_kind_reg;
  reg [INDEX_W-1:0] commit_index_reg;
  wire commit_request = commit_valid || commit_wait_reg;
  wire [KIND_W-1:0] request_kind = commit_wait_reg ? commit_kind_reg : commit_kind;
  wire [INDEX_W-1:0] request_index = commit_wait_reg ? commit_index_reg : commit_index;
  wire swap_start = step_reg == STEP_IDLE && failover_grant_valid;
  wire commit_start = step_reg == STEP_IDLE && !failover_grant_valid && commit_request;
  assign move_start = step_reg == STEP_IDLE && !failover_grant_valid && !commit_request &&
      move_grant_valid;
  assign idle = step_reg == STEP_IDLE && !failover_grant_valid && !move_grant_valid &&
      !commit_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      commit_wait_reg <= 1'b0;
    end else if (commit_start) begin
      commit_wait_reg <= 1'b0;
    end else if (commit_valid) begin
      commit_wait_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (commit_valid) begin
      commit_kind_reg  <= commit_kind;
      commit_index_reg <= commit_index;
    end
  end

  // Only the index of a grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_DESTS-1:0] failover_grant_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) failover_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (failover_pending_reg | reemit_pending_reg),
      .advance    (swap_start),
      .grant      (failover_grant_unused),
      .grant_index(failover_grant_index),
      .grant_valid(failover_grant_valid)
  );

  // ROW ASSEMBLY
  reg [DEST_ROW_W-1:0] row_words_reg;
  reg [DEST_ROW_W-1:0] swapped_row;
  reg [DEST_ROW_W-1:0] swapped_words;
  reg [DEST_ROW_W-1:0] swapped_with_port;
  wire service_write;
  wire service_reemit;
  wire commit_swap;
  wire move_swap;
  reg [WORD_W-1:0] old_region_reg;
  reg [BRU_PORT_W-1:0] apply_port;

  wire [WORD_W-1:0] row_ctrl = row_words_reg[CTRL_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] row_server_mac_hi = row_words_reg[SERVER_MAC_HI_WORD*WORD_W+:WORD_W];
  wire [BRU_DEST_STANDBY_MAC_HI_MAC_WIDTH-1:0] row_standby_mac_hi =
      row_words_reg[STANDBY_MAC_HI_WORD*WORD_W+BRU_DEST_STANDBY_MAC_HI_MAC_LSB+:
      BRU_DEST_STANDBY_MAC_HI_MAC_WIDTH];
  wire [WORD_W-1:0] row_region = row_words_reg[REGION_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] row_rto = row_words_reg[RTO_WORD*WORD_W+:WORD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] row_weight = row_words_reg[WEIGHT_WORD*WORD_W+:WORD_W];  // bits 15:8 reserved
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] row_intake = row_words_reg[INTAKE_WORD*WORD_W+:WORD_W];

  wire row_enable = row_ctrl[BRU_DEST_CTRL_ENABLE_LSB];
  wire [BRU_PORT_W-1:0] row_port = row_ctrl[BRU_DEST_CTRL_PORT_LSB+:BRU_PORT_W];
  wire [BRU_DEST_REGION_BASE_WIDTH-1:0] row_region_base =
      row_region[BRU_DEST_REGION_BASE_LSB+:BRU_DEST_REGION_BASE_WIDTH];
  wire [LOG2_W-1:0] row_region_log2 = row_region[BRU_DEST_REGION_LOG2_LSB+:LOG2_W];
  wire [BRU_DEST_WINDOW_LIMIT_WIDTH-1:0] row_window_limit =
      row_words_reg[WINDOW_WORD*WORD_W+BRU_DEST_WINDOW_LIMIT_LSB+:BRU_DEST_WINDOW_LIMIT_WIDTH];
  wire [BRU_DEST_WINDOW_QUOTA_WIDTH-1:0] row_window_quota =
      row_words_reg[WINDOW_WORD*WORD_W+BRU_DEST_WINDOW_QUOTA_LSB+:BRU_DEST_WINDOW_QUOTA_WIDTH];
  wire [RTO_W-1:0] row_rto_min = row_rto[BRU_DEST_RTO_MIN_LSB+:RTO_W];
  wire [RTO_W-1:0] row_rto_max = row_rto[BRU_DEST_RTO_MAX_LSB+:RTO_W];
  wire [BRU_DEST_WEIGHT_WEIGHT_WIDTH-1:0] row_sched_weight =
      row_weight[BRU_DEST_WEIGHT_WEIGHT_LSB+:BRU_DEST_WEIGHT_WEIGHT_WIDTH];
  wire [BRU_EPOCH_W-1:0] row_epoch = row_ctrl[BRU_DEST_CTRL_EPOCH_LSB+:BRU_EPOCH_W];
  wire [RETX_RATE_W-1:0] row_retx_rate =
      row_words_reg[STANDBY_MAC_HI_WORD*WORD_W+BRU_DEST_STANDBY_MAC_HI_RETX_RATE_LSB+:RETX_RATE_W];

  // The active copy carries the port in use, which lags the shadow during a deferred move.
  reg [DEST_ROW_W-1:0] row_with_port;

  always @* begin
    row_with_port = row_words_reg;
    row_with_port[CTRL_WORD*WORD_W+BRU_DEST_CTRL_PORT_LSB+:BRU_PORT_W] = apply_port;
  end

  integer capture_word;

  always @(posedge clk) begin
    if (capture_reg) begin
      for (capture_word = 0; capture_word < BANKS; capture_word = capture_word + 1) begin
        if ({capture_quad_reg, capture_word[QUAD_W-1:0]} <= LAST_WORD) begin
          row_words_reg[{capture_quad_reg, capture_word[QUAD_W-1:0]}*WORD_W+:WORD_W] <=
              dest_read_data[capture_word*WORD_W+:WORD_W];
        end
      end
    end else if (step_reg == STEP_MOVE_LOAD) begin
      row_words_reg <= active_dest_read_data;
    end else if (service_write) begin
      row_words_reg <= service_reemit ? active_dest_read_data : swapped_row;
    end else if (commit_swap || move_swap) begin
      row_words_reg <= swapped_words;
    end
    if (step_reg == STEP_DEST_READ && quad_reg == QUAD_ONE) begin
      old_region_reg <= active_dest_read_data[REGION_WORD*WORD_W+:WORD_W];
    end
  end

  // PORT CHECK
  wire [PORT_INDEX_W-1:0] port_index = index_reg[PORT_INDEX_W-1:0];
  // Only the field bits of the row words are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PORT_WORDS*WORD_W-1:0] port_row = port_rows[port_index*PORT_WORDS*WORD_W+:
      PORT_WORDS*WORD_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] port_row_ctrl = port_row[PORT_CTRL_WORD*WORD_W+:WORD_W];
  reg [NUM_DESTS-1:0] port_users;
  integer user;

  always @* begin
    for (user = 0; user < NUM_DESTS; user = user + 1) begin
      port_users[user] = dest_enable_reg[user] &&
          (dest_port_reg[user*BRU_PORT_W+:BRU_PORT_W] == port_index ||
           (pending_reg[user] && pending_port_reg[user*BRU_PORT_W+:BRU_PORT_W] == port_index));
    end
  end

  reg port_index_bad_reg;
  reg port_in_use_reg;

  always @(posedge clk) begin
    port_index_bad_reg <= index_reg >= PORT_INDEX_LIMIT;
    port_in_use_reg    <= !port_row_ctrl[BRU_PORT_CTRL_ENABLE_LSB] && (|port_users);
  end

  // STREAM CHECK
  // Every stream that is enabled or still holds staged words counts its charge plus 512 in
  // its link's sum. The charge is the QUOTA in force while the stream is empty (zero while
  // disabled) and only rises while it holds words, so it never drops below what the stream
  // holds. The sum is formed anew for each commit from the charges of the link.
  wire [WORD_W-1:0] stream_ctrl = stream_read_data[STREAM_CTRL_WORD*WORD_W+:WORD_W];
  wire stream_enable = stream_ctrl[BRU_STREAM_CTRL_ENABLE_LSB];
  wire [BRU_DEST_W-1:0] stream_dest = stream_ctrl[BRU_STREAM_CTRL_DEST_LSB+:BRU_DEST_W];
  wire [QUOTA_W-1:0] stream_quota =
      stream_read_data[STREAM_QUOTA_WORD*WORD_W+BRU_STREAM_QUOTA_BYTES_LSB+:QUOTA_W];
  wire [STREAM_INDEX_W-1:0] stream_index = index_reg[STREAM_INDEX_W-1:0];
  wire [LINK_W-1:0] link = index_reg[STREAM_INDEX_W-1:STREAM_INDEX_W-LINK_W];
  wire [MEMBER_W-1:0] own_member = index_reg[MEMBER_W-1:0];

  // The held flags are sampled in the shares step, two cycles or more after the row write of
  // the commit before. A beat that the ingress took in the cycle of that row write, before the
  // row disabled its stream, already shows as held then.
  wire share_sample = step_reg == STEP_STREAM_SHARES;

  reg [STREAMS-1:0] active_enable_reg;
  reg [STREAMS*QUOTA_W-1:0] active_quota_reg;
  reg [STREAMS*QUOTA_W-1:0] charge_reg;
  reg [STREAMS-1:0] held_reg;
  wire [STREAMS-1:0] counted = active_enable_reg | held_reg;

  reg [PAIRS*PAIR_W-1:0] pair_sum_reg;
  reg [COUNT_W-1:0] other_count_reg;
  reg [HALF_W-1:0] low_half_reg;
  reg [HALF_W-1:0] high_half_reg;
  reg own_held_reg;
  reg own_enable_reg;
  reg [QUOTA_W-1:0] own_charge_reg;
  reg [QUOTA_W-1:0] new_charge_reg;
  reg new_counted_reg;
  reg [SUM_W-1:0] candidate_sum_reg;
  reg stream_dest_bad_reg;
  reg stream_over_reg;
  reg stream_short_reg;
  reg [NEED_W-1:0] margin_reg;
  reg [NEED_W-1:0] frame_need_reg;
  reg [NEED_W-1:0] quota_need_reg;
  reg stream_enable_reg;
  reg [BRU_DEST_W-1:0] stream_dest_reg;
  reg [QUOTA_W-1:0] stream_quota_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= {STREAMS{1'b0}};
    end else begin
      held_reg <= s_stream_held;
    end
  end

  // shares of the other streams of the link
  reg [LINK_STREAMS*QUOTA_W-1:0] other_charges;
  reg [COUNT_W-1:0] other_count;
  reg [PAIRS*PAIR_W-1:0] pair_sums;
  reg other;
  integer member;
  integer pair;

  always @* begin
    other_count = {COUNT_W{1'b0}};
    for (member = 0; member < LINK_STREAMS; member = member + 1) begin
      other = counted[{link, member[MEMBER_W-1:0]}] && member[MEMBER_W-1:0] != own_member;
      other_charges[member*QUOTA_W+:QUOTA_W] = other ?
          charge_reg[{link, member[MEMBER_W-1:0]}*QUOTA_W+:QUOTA_W] : QUOTA_ZERO;
      other_count = other_count + {{(COUNT_W - 1) {1'b0}}, other};
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      pair_sums[pair*PAIR_W+:PAIR_W] = {1'b0, other_charges[2*pair*QUOTA_W+:QUOTA_W]} +
          {1'b0, other_charges[(2*pair+1)*QUOTA_W+:QUOTA_W]};
    end
  end

  // new charge of the committed stream
  wire [QUOTA_W-1:0] new_effective = stream_enable_reg ? stream_quota_reg : QUOTA_ZERO;
  wire charge_kept = own_held_reg && own_charge_reg > new_effective;
  wire [COUNT_W-1:0] count_total = other_count_reg + {{(COUNT_W - 1) {1'b0}}, new_counted_reg};
  wire [QUOTA_W-1:0] new_share = new_counted_reg ? new_charge_reg : QUOTA_ZERO;

  function [HALF_W-1:0] half_sum;
    input [4*PAIR_W-1:0] pairs;
    begin
      half_sum = {2'b00, pairs[0*PAIR_W+:PAIR_W]} + {2'b00, pairs[1*PAIR_W+:PAIR_W]} +
          {2'b00, pairs[2*PAIR_W+:PAIR_W]} + {2'b00, pairs[3*PAIR_W+:PAIR_W]};
    end
  endfunction

  always @(posedge clk) begin
    if (share_sample) begin
      pair_sum_reg <= pair_sums;
      other_count_reg <= other_count;
      own_held_reg <= held_reg[stream_index];
      own_enable_reg <= active_enable_reg[stream_index];
      own_charge_reg <= charge_reg[stream_index*QUOTA_W+:QUOTA_W];
      stream_dest_bad_reg <= {1'b0, stream_dest} >= DEST_FIELD_LIMIT;
      stream_enable_reg <= stream_enable;
      stream_dest_reg <= stream_dest;
      stream_quota_reg <= stream_quota;
    end

    low_half_reg <= half_sum(pair_sum_reg[0+:4*PAIR_W]);
    high_half_reg <= half_sum(pair_sum_reg[4*PAIR_W+:4*PAIR_W]);

    // A stream that is being disabled keeps 512 bytes in the sum, because a beat the ingress
    // takes before the row reaches it can still stage a word or two.
    new_charge_reg <= charge_kept ? own_charge_reg : new_effective;
    new_counted_reg <= stream_enable_reg || own_held_reg || own_enable_reg;

    candidate_sum_reg <= {{(SUM_W - HALF_W) {1'b0}}, low_half_reg} +
        {{(SUM_W - HALF_W) {1'b0}}, high_half_reg} + {{(SUM_W - QUOTA_W) {1'b0}}, new_share} +
        {{(SUM_W - COUNT_W - STREAM_OVERHEAD_LOG2) {1'b0}}, count_total,
         {STREAM_OVERHEAD_LOG2{1'b0}}};
    stream_over_reg <= candidate_sum_reg > STAGING_BYTES;
    stream_short_reg  <= stream_enable_reg &&
        {{(NEED_W - QUOTA_W) {1'b0}}, stream_quota_reg} < quota_need_reg;
  end

  // An enabled stream needs room for one whole frame besides the skid and the hysteresis,
  // or XOFF can stay high with an event too short to cut. The sum follows the global
  // registers two cycles behind, well before a commit that follows their write.
  always @(posedge clk) begin
    margin_reg     <= {2'b00, s_skid_bytes} + {2'b00, s_xoff_hysteresis};
    frame_need_reg <= {{(NEED_W - PAYLOAD_W) {1'b0}}, s_payload_size} + PART_WORDS;
    quota_need_reg <= margin_reg + frame_need_reg;
  end

  // DESTINATION CHECK
  wire [SIZE_W-1:0] region_size = {{(SIZE_W - 1) {1'b0}}, 1'b1} << row_region_log2;
  wire [BRU_DEST_REGION_BASE_WIDTH-1:0] region_offset_mask =
      region_size[BRU_DEST_REGION_BASE_WIDTH-1:0] - {{(BRU_DEST_REGION_BASE_WIDTH - 1) {1'b0}}, 1'b1};
  wire [DEST_INDEX_W-1:0] dest_index = index_reg[DEST_INDEX_W-1:0];
  wire [STATE_W-1:0] dest_state = dest_state_reg[dest_index*STATE_W+:STATE_W];
  wire [BRU_PORT_W-1:0] dest_old_port = dest_port_reg[dest_index*BRU_PORT_W+:BRU_PORT_W];

  reg dest_index_bad_reg;
  reg window_bad_reg;
  reg region_bad_reg;
  reg dest_busy_bad_reg;
  reg timeout_bad_reg;
  reg weight_bad_reg;
  reg port_disabled_reg;
  reg epoch_reused_reg;
  reg defer_reg;

  always @(posedge clk) begin
    dest_index_bad_reg <= index_reg >= DEST_INDEX_LIMIT;
    window_bad_reg <= row_window_limit == 0 || {3'b000, row_window_limit} > region_size;
    region_bad_reg <= row_region_log2 < REGION_LOG2_MIN || row_region_log2 > REGION_LOG2_MAX ||
        (row_region_base & region_offset_mask) != {BRU_DEST_REGION_BASE_WIDTH{1'b0}} ||
        {1'b0, region_size} > FRAME_STATE_LIMIT ||
        {3'b000, row_region_base} >= FRAME_STATE_LIMIT;
    dest_busy_bad_reg <= (row_region != old_region_reg &&
                          dest_state != BRU_DEST_STATE_DISABLED) ||
        (row_enable && dest_state == BRU_DEST_STATE_DRAINING);
    timeout_bad_reg <= row_rto_min == 0 || row_rto_min > row_rto_max;
    weight_bad_reg <= row_sched_weight == 0 || row_retx_rate == 0;
    port_disabled_reg <= row_enable && !cfg_port_enable[row_port];
    epoch_reused_reg <= row_enable && dest_state == BRU_DEST_STATE_DISABLED &&
        row_epoch == dest_epoch_reg[dest_index*BRU_EPOCH_W+:BRU_EPOCH_W];
    defer_reg <= row_port != dest_old_port && dest_busy_reg[dest_index];
  end

  // REFUSAL REASON
  reg [REASON_W-1:0] reason;

  always @* begin
    reason = BRU_REFUSE_NONE;
    case (step_reg)
      STEP_PORT_APPLY: begin
        if (port_index_bad_reg) begin
          reason = BRU_REFUSE_INDEX_RANGE;
        end else if (port_in_use_reg) begin
          reason = BRU_REFUSE_PORT_DISABLED;
        end
      end
      STEP_STREAM_APPLY: begin
        if (stream_dest_bad_reg) begin
          reason = BRU_REFUSE_INDEX_RANGE;
        end else if (stream_over_reg) begin
          reason = BRU_REFUSE_QUOTA_SUM;
        end else if (stream_short_reg) begin
          reason = BRU_REFUSE_STREAM_QUOTA;
        end
      end
      default: begin
        if (dest_index_bad_reg) begin
          reason = BRU_REFUSE_INDEX_RANGE;
        end else if (window_bad_reg) begin
          reason = BRU_REFUSE_WINDOW_LIMIT;
        end else if (region_bad_reg) begin
          reason = BRU_REFUSE_REGION_RANGE;
        end else if (dest_busy_bad_reg) begin
          reason = BRU_REFUSE_DEST_BUSY;
        end else if (timeout_bad_reg) begin
          reason = BRU_REFUSE_TIMEOUT_RANGE;
        end else if (weight_bad_reg) begin
          reason = BRU_REFUSE_ZERO_WEIGHT;
        end else if (port_disabled_reg) begin
          reason = BRU_REFUSE_PORT_DISABLED;
        end else if (epoch_reused_reg) begin
          reason = BRU_REFUSE_EPOCH_REUSED;
        end
      end
    endcase
  end

  wire commit_apply = step_reg == STEP_PORT_APPLY || step_reg == STEP_STREAM_APPLY ||
      step_reg == STEP_DEST_APPLY;
  wire accepted = reason == BRU_REFUSE_NONE;
  wire port_accept = step_reg == STEP_PORT_APPLY && accepted;
  wire stream_accept = step_reg == STEP_STREAM_APPLY && accepted;
  wire dest_accept = step_reg == STEP_DEST_APPLY && accepted;
  wire move_apply = step_reg == STEP_MOVE_APPLY;
  wire [DEST_INDEX_W-1:0] move_index = index_reg[DEST_INDEX_W-1:0];
  wire [BRU_PORT_W-1:0] move_port = pending_port_reg[move_index*BRU_PORT_W+:BRU_PORT_W];

  always @* begin
    if (move_apply) begin
      apply_port = move_port;
    end else if (defer_reg) begin
      apply_port = dest_old_port;
    end else begin
      apply_port = row_port;
    end
  end

  // STEP SEQUENCE
  always @* begin
    step_next = step_reg;
    case (step_reg)
      STEP_IDLE: begin
        if (swap_start) begin
          step_next = STEP_SWAP_READ;
        end else if (commit_start) begin
          case (request_kind)
            BRU_COMMIT_KIND_PORT: step_next = STEP_PORT_CHECK;
            BRU_COMMIT_KIND_STREAM: step_next = STEP_STREAM_READ;
            default: step_next = STEP_DEST_READ;
          endcase
        end else if (move_start) begin
          step_next = STEP_MOVE_READ;
        end
      end
      STEP_PORT_CHECK: step_next = STEP_PORT_APPLY;
      STEP_STREAM_READ: step_next = STEP_STREAM_SHARES;
      STEP_STREAM_SHARES: step_next = STEP_STREAM_CHARGE;
      STEP_STREAM_CHARGE: step_next = STEP_STREAM_SUM;
      STEP_STREAM_SUM: step_next = STEP_STREAM_COMPARE;
      STEP_STREAM_COMPARE: step_next = STEP_STREAM_APPLY;
      STEP_DEST_READ: begin
        if (quad_reg == QUAD_LAST) begin
          step_next = STEP_DEST_WAIT;
        end
      end
      STEP_DEST_WAIT: step_next = STEP_DEST_CHECK;
      STEP_DEST_CHECK: step_next = STEP_DEST_APPLY;
      STEP_MOVE_READ: step_next = STEP_MOVE_LOAD;
      STEP_MOVE_LOAD: step_next = STEP_MOVE_APPLY;
      STEP_SWAP_READ: step_next = STEP_SWAP_WRITE;
      default: step_next = STEP_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      step_reg    <= STEP_IDLE;
      quad_reg    <= QUAD_ZERO;
      capture_reg <= 1'b0;
    end else begin
      step_reg    <= step_next;
      quad_reg    <= (step_reg == STEP_DEST_READ) ? quad_reg + QUAD_ONE : QUAD_ZERO;
      capture_reg <= step_reg == STEP_DEST_READ;
    end
  end

  always @(posedge clk) begin
    capture_quad_reg <= quad_reg;
    if (step_reg == STEP_IDLE) begin
      if (swap_start) begin
        index_reg <= {{(INDEX_W - DEST_INDEX_W) {1'b0}}, failover_grant_index};
      end else if (commit_start) begin
        index_reg <= request_index;
      end else begin
        index_reg <= {{(INDEX_W - DEST_INDEX_W) {1'b0}}, move_grant_index};
      end
    end
  end

  // ROW READS
  assign stream_read_valid = step_reg == STEP_STREAM_READ;
  assign stream_read_index = index_reg[STREAM_INDEX_W-1:0];
  assign dest_read_valid = step_reg == STEP_DEST_READ || step_reg == STEP_SWAP_READ;
  assign dest_read_index = index_reg[DEST_INDEX_W-1:0];
  assign dest_read_quad = quad_reg;
  assign active_dest_read_valid = (step_reg == STEP_DEST_READ && quad_reg == QUAD_ZERO) ||
      step_reg == STEP_MOVE_READ || step_reg == STEP_SWAP_READ;
  assign active_dest_read_index = index_reg[DEST_INDEX_W-1:0];

  // FAILOVER SWAP
  // The standby address in use becomes the server address in the active and the
  // shadow row, and the standby is no longer valid. The UDP port stays.
  wire [WORD_W-1:0] active_ctrl = active_dest_read_data[CTRL_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] active_server_mac_hi = active_dest_read_data[SERVER_MAC_HI_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] active_standby_ip = active_dest_read_data[STANDBY_IP_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] active_standby_mac_lo =
      active_dest_read_data[STANDBY_MAC_LO_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] active_standby_mac_hi =
      active_dest_read_data[STANDBY_MAC_HI_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] shadow_ctrl = dest_read_data[CTRL_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] shadow_server_mac_hi = dest_read_data[SERVER_MAC_HI_WORD*WORD_W+:WORD_W];
  wire [WORD_W-1:0] standby_mac_bits = active_standby_mac_hi & BRU_DEST_STANDBY_MAC_HI_MAC_MASK;

  always @* begin
    swapped_row = active_dest_read_data;
    swapped_row[CTRL_WORD*WORD_W+:WORD_W] = active_ctrl & ~BRU_DEST_CTRL_STANDBY_VALID_MASK;
    swapped_row[SERVER_IP_WORD*WORD_W+:WORD_W] = active_standby_ip;
    swapped_row[SERVER_MAC_LO_WORD*WORD_W+:WORD_W] = active_standby_mac_lo;
    swapped_row[SERVER_MAC_HI_WORD*WORD_W+:WORD_W] =
        (active_server_mac_hi & BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK) | standby_mac_bits;
  end

  // SWAP IN A ROW WRITE
  // A commit or a port move that writes the row after the failover pulse carries the swapped
  // address too, so no row of the old server follows the pulse. The standby in use is the
  // one of the active row, read beside the shadow row of a commit.
  reg [WORD_W-1:0] standby_ip_reg;
  reg [WORD_W-1:0] standby_mac_lo_reg;
  reg [WORD_W-1:0] standby_mac_bits_reg;

  always @(posedge clk) begin
    if ((step_reg == STEP_DEST_READ && quad_reg == QUAD_ONE) || step_reg == STEP_MOVE_LOAD) begin
      standby_ip_reg       <= active_standby_ip;
      standby_mac_lo_reg   <= active_standby_mac_lo;
      standby_mac_bits_reg <= standby_mac_bits;
    end
  end

  always @* begin
    swapped_words = row_words_reg;
    swapped_words[CTRL_WORD*WORD_W+:WORD_W] = row_ctrl & ~BRU_DEST_CTRL_STANDBY_VALID_MASK;
    swapped_words[SERVER_IP_WORD*WORD_W+:WORD_W] = standby_ip_reg;
    swapped_words[SERVER_MAC_LO_WORD*WORD_W+:WORD_W] = standby_mac_lo_reg;
    swapped_words[SERVER_MAC_HI_WORD*WORD_W+:WORD_W] =
        (row_server_mac_hi & BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK) | standby_mac_bits_reg;
    swapped_with_port = swapped_words;
    swapped_with_port[CTRL_WORD*WORD_W+BRU_DEST_CTRL_PORT_LSB+:BRU_PORT_W] = apply_port;
  end

  // ROW WRITE KIND AND PARITY
  // The parity names the epoch under which the row's server address is used. It follows the
  // row's EPOCH at a session start, turns at every failover pulse and turns once for a restart,
  // however often the restart row is written before the tracker takes it. A restart stays
  // outstanding until the loss monitor reports its take or refuses its row, whatever state the
  // destination shows in between.
  assign service_write = step_reg == STEP_SWAP_WRITE;
  wire row_write = dest_accept || move_apply || service_write;
  wire [NUM_DESTS-1:0] pulse_hit;
  wire [NUM_DESTS-1:0] restart_end;
  wire pulse_now = pulse_hit[dest_index];
  wire parity_base = parity_reg[dest_index] ^ pulse_now;
  wire restart_open = restart_reg[dest_index] && !restart_end[dest_index];
  wire swap_wanted = failover_pending_reg[dest_index] || (pulse_now && !restart_open);
  wire commit_session = row_enable && dest_state == BRU_DEST_STATE_DISABLED;
  wire commit_restart = row_enable && dest_state == BRU_DEST_STATE_HALTED;
  assign commit_swap = dest_accept && swap_wanted && !commit_restart && !commit_session;
  assign move_swap = move_apply && swap_wanted;
  assign service_reemit = service_write && reemit_pending_reg[dest_index];
  reg parity_out;
  reg restart_out;

  always @* begin
    if (dest_accept && commit_session) begin
      parity_out = row_epoch[0];
    end else if (dest_accept && commit_restart) begin
      parity_out = restart_open ? parity_base : !parity_base;
    end else begin
      parity_out = parity_base;
    end
    restart_out = (dest_accept && commit_restart) || (move_apply && restart_open) || service_reemit;
  end

  genvar swap_dest;
  generate
    for (swap_dest = 0; swap_dest < NUM_DESTS; swap_dest = swap_dest + 1) begin : swap
      localparam [BRU_DEST_W-1:0] INDEX = swap_dest;
      localparam [DEST_INDEX_W-1:0] ROW = swap_dest;
      wire written = row_write && dest_index == ROW;
      wire restart_live = restart_reg[swap_dest] && !restart_end[swap_dest];

      assign restart_end[swap_dest] = (s_restart_taken_valid && s_restart_taken_dest == INDEX) ||
          (s_restart_refused_valid && s_restart_refused_dest == INDEX);

      // A pulse of a destination whose ENABLE is clear belongs to an ended session and is
      // dropped, so no swap reaches a later session.
      assign pulse_hit[swap_dest] = s_failover_valid && s_failover_dest == INDEX &&
          dest_enable_reg[swap_dest];

      always @(posedge clk) begin
        if (rst) begin
          failover_pending_reg[swap_dest] <= 1'b0;
          reemit_pending_reg[swap_dest]   <= 1'b0;
          restart_reg[swap_dest]          <= 1'b0;
          parity_reg[swap_dest]           <= 1'b0;
        end else begin
          if (pulse_hit[swap_dest]) begin
            parity_reg[swap_dest] <= !parity_reg[swap_dest];
            if (restart_live) begin
              reemit_pending_reg[swap_dest] <= 1'b1;
            end else begin
              failover_pending_reg[swap_dest] <= 1'b1;
            end
          end
          if (restart_end[swap_dest]) begin
            restart_reg[swap_dest] <= 1'b0;
          end

          // A commit applies a waiting swap, and a restart or a session boundary drops it.
          if (written) begin
            parity_reg[swap_dest] <= parity_out;
          end
          if (written && dest_accept) begin
            failover_pending_reg[swap_dest] <= 1'b0;
            reemit_pending_reg[swap_dest]   <= 1'b0;
            restart_reg[swap_dest]          <= commit_restart;
          end
          if (written && service_write) begin
            failover_pending_reg[swap_dest] <= 1'b0;
            reemit_pending_reg[swap_dest]   <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign swap_valid = (service_write && !service_reemit) || commit_swap;
  assign swap_index = index_reg[DEST_INDEX_W-1:0];
  assign swap_data = commit_swap ? {
    (row_server_mac_hi & BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK) | standby_mac_bits_reg,
    standby_mac_lo_reg,
    standby_ip_reg,
    row_ctrl & ~BRU_DEST_CTRL_STANDBY_VALID_MASK
  } : {
    (shadow_server_mac_hi & BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK) | standby_mac_bits,
    active_standby_mac_lo,
    active_standby_ip,
    shadow_ctrl & ~BRU_DEST_CTRL_STANDBY_VALID_MASK
  };

  assign active_dest_write_valid = row_write;
  assign active_dest_write_index = index_reg[DEST_INDEX_W-1:0];
  assign active_dest_write_data = service_write ?
      (service_reemit ? active_dest_read_data : swapped_row) :
      ((commit_swap || move_swap) ? swapped_with_port : row_with_port);

  // ACTIVE PORT LEVELS
  reg [PORTS-1:0] port_enable_reg;
  reg [PORTS-1:0] port_rate_reg;
  reg [PORTS*SHARE_W-1:0] port_share_reg;
  reg [PORTS*MAC_W-1:0] port_mac_reg;
  reg [PORTS*IP_W-1:0] port_ip_reg;
  wire [WORD_W-1:0] port_row_mac_lo = port_row[PORT_MAC_LO_WORD*WORD_W+:WORD_W];
  wire [BRU_PORT_MAC_HI_MAC_WIDTH-1:0] port_row_mac_hi =
      port_row[PORT_MAC_HI_WORD*WORD_W+:BRU_PORT_MAC_HI_MAC_WIDTH];
  wire [WORD_W-1:0] port_row_ip = port_row[PORT_IP_WORD*WORD_W+:WORD_W];

  always @(posedge clk) begin
    if (rst) begin
      port_enable_reg <= {PORTS{BRU_PORT_CTRL_ENABLE_RESET}};
      port_rate_reg   <= {PORTS{BRU_PORT_CTRL_RATE_25G_RESET}};
      port_share_reg  <= {PORTS{BRU_PORT_CTRL_RETX_SHARE_RESET}};
      port_mac_reg    <= {PORTS * MAC_W{1'b0}};
      port_ip_reg     <= {PORTS * IP_W{1'b0}};
    end else if (port_accept) begin
      port_enable_reg[port_index] <= port_row_ctrl[BRU_PORT_CTRL_ENABLE_LSB];
      port_rate_reg[port_index] <= port_row_ctrl[BRU_PORT_CTRL_RATE_25G_LSB];
      port_share_reg[port_index*SHARE_W+:SHARE_W] <=
          port_row_ctrl[BRU_PORT_CTRL_RETX_SHARE_LSB+:SHARE_W];
      port_mac_reg[port_index*MAC_W+:MAC_W] <= {port_row_mac_hi, port_row_mac_lo};
      port_ip_reg[port_index*IP_W+:IP_W] <= port_row_ip;
    end
  end

  // ACTIVE STREAMS AND CHARGES
  // An empty stream's charge follows its QUOTA, or zero while disabled. A held stream keeps
  // its charge, and a commit raises it to the new QUOTA.
  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : charge
      localparam [STREAM_INDEX_W-1:0] ROW = stream;
      wire [QUOTA_W-1:0] quota = active_quota_reg[stream*QUOTA_W+:QUOTA_W];
      wire [QUOTA_W-1:0] effective = active_enable_reg[stream] ? quota : QUOTA_ZERO;

      always @(posedge clk) begin
        if (rst) begin
          active_enable_reg[stream] <= BRU_STREAM_CTRL_ENABLE_RESET;
          active_quota_reg[stream*QUOTA_W+:QUOTA_W] <= BRU_STREAM_QUOTA_BYTES_RESET;
          charge_reg[stream*QUOTA_W+:QUOTA_W] <= CHARGE_RESET;
        end else if (stream_accept && stream_index == ROW) begin
          active_enable_reg[stream] <= stream_enable_reg;
          active_quota_reg[stream*QUOTA_W+:QUOTA_W] <= stream_quota_reg;
          charge_reg[stream*QUOTA_W+:QUOTA_W] <= new_charge_reg;
        end else if (!held_reg[stream]) begin
          charge_reg[stream*QUOTA_W+:QUOTA_W] <= effective;
        end
      end
    end
  endgenerate

  // ACTIVE DESTINATION FLAGS
  always @(posedge clk) begin
    if (rst) begin
      dest_enable_reg  <= {NUM_DESTS{1'b0}};
      dest_port_reg    <= {NUM_DESTS * BRU_PORT_W{1'b0}};
      pending_reg      <= {NUM_DESTS{1'b0}};
      pending_port_reg <= {NUM_DESTS * BRU_PORT_W{1'b0}};
    end else if (dest_accept) begin
      dest_enable_reg[dest_index] <= row_enable;
      dest_port_reg[dest_index*BRU_PORT_W+:BRU_PORT_W] <= apply_port;
      pending_reg[dest_index] <= defer_reg;
      pending_port_reg[dest_index*BRU_PORT_W+:BRU_PORT_W] <= row_port;
    end else if (move_apply) begin
      dest_port_reg[move_index*BRU_PORT_W+:BRU_PORT_W] <= move_port;
      pending_reg[move_index] <= 1'b0;
    end
  end

  // ROW WRITE OUTPUTS
  reg stream_we_reg;
  reg [BRU_STREAM_W-1:0] stream_index_reg;
  reg dest_we_reg;
  reg [BRU_DEST_W-1:0] dest_index_reg;
  reg [BRU_PORT_W-1:0] dest_port_out_reg;

  always @(posedge clk) begin
    if (rst) begin
      cfg_dest_restart       <= 1'b0;
      cfg_dest_server_parity <= 1'b0;
    end else if (row_write) begin
      cfg_dest_restart       <= restart_out;
      cfg_dest_server_parity <= parity_out;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stream_we_reg <= 1'b0;
      dest_we_reg   <= 1'b0;
    end else begin
      stream_we_reg <= stream_accept;
      dest_we_reg   <= row_write;
    end
  end

  always @(posedge clk) begin
    if (stream_accept) begin
      stream_index_reg <= index_reg[BRU_STREAM_W-1:0];
    end
    if (dest_accept || move_apply) begin
      dest_index_reg    <= index_reg[BRU_DEST_W-1:0];
      dest_port_out_reg <= apply_port;
    end else if (service_write) begin
      dest_index_reg    <= index_reg[BRU_DEST_W-1:0];
      dest_port_out_reg <= dest_port_reg[swap_index*BRU_PORT_W+:BRU_PORT_W];
    end
  end

  // OUTPUTS
  assign outcome_valid = commit_apply;
  assign outcome_refused = !accepted;
  assign outcome_reason = reason;
  assign outcome_deferred = dest_accept && defer_reg;

  assign cfg_port_enable = port_enable_reg;
  assign cfg_port_rate_25g = port_rate_reg;
  assign cfg_port_retx_share = port_share_reg;
  assign cfg_port_mac = port_mac_reg;
  assign cfg_port_ip = port_ip_reg;

  assign cfg_stream_we = stream_we_reg;
  assign cfg_stream_index = stream_index_reg;
  assign cfg_stream_enable = stream_enable_reg;
  assign cfg_stream_dest = stream_dest_reg;
  assign cfg_stream_quota = stream_quota_reg;

  assign cfg_dest_we = dest_we_reg;
  assign cfg_dest_index = dest_index_reg;
  assign cfg_dest_enable = row_enable;
  assign cfg_dest_port = dest_port_out_reg;
  assign cfg_dest_server_ip = row_words_reg[SERVER_IP_WORD*WORD_W+:IP_W];
  assign cfg_dest_server_mac = {
    row_server_mac_hi[BRU_DEST_SERVER_MAC_HI_MAC_LSB+:BRU_DEST_SERVER_MAC_HI_MAC_WIDTH],
    row_words_reg[SERVER_MAC_LO_WORD*WORD_W+:WORD_W]
  };
  assign cfg_dest_server_udp =
      row_server_mac_hi[BRU_DEST_SERVER_MAC_HI_UDP_PORT_LSB+:BRU_DEST_SERVER_MAC_HI_UDP_PORT_WIDTH];
  assign cfg_dest_standby_ip = row_words_reg[STANDBY_IP_WORD*WORD_W+:IP_W];
  assign cfg_dest_standby_mac = {
    row_standby_mac_hi, row_words_reg[STANDBY_MAC_LO_WORD*WORD_W+:WORD_W]
  };
  assign cfg_dest_standby_valid = row_ctrl[BRU_DEST_CTRL_STANDBY_VALID_LSB];
  assign cfg_dest_weight = row_sched_weight;
  assign cfg_dest_quota = row_window_quota;
  assign cfg_dest_region_base = row_region_base;
  assign cfg_dest_region_log2 = row_region_log2;
  assign cfg_dest_window_limit = row_window_limit;
  assign cfg_dest_start_seq = row_words_reg[START_SEQ_WORD*WORD_W+:BRU_SEQ_W];
  assign cfg_dest_rto_min = row_rto_min;
  assign cfg_dest_rto_max = row_rto_max;
  assign cfg_dest_retry_limit =
      row_ctrl[BRU_DEST_CTRL_RETRY_LIMIT_LSB+:BRU_DEST_CTRL_RETRY_LIMIT_WIDTH];
  assign cfg_dest_backoff_cap =
      row_ctrl[BRU_DEST_CTRL_BACKOFF_CAP_LSB+:BRU_DEST_CTRL_BACKOFF_CAP_WIDTH];
  assign cfg_dest_intake_rate = row_intake[BRU_DEST_INTAKE_RATE_LSB+:BRU_DEST_INTAKE_RATE_WIDTH];
  assign cfg_dest_intake_burst = row_intake[BRU_DEST_INTAKE_BURST_LSB+:BRU_DEST_INTAKE_BURST_WIDTH];
  assign cfg_dest_loss_backoff =
      row_weight[BRU_DEST_WEIGHT_LOSS_BACKOFF_LSB+:BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH];
  assign cfg_dest_loss_dead =
      row_weight[BRU_DEST_WEIGHT_LOSS_DEAD_LSB+:BRU_DEST_WEIGHT_LOSS_DEAD_WIDTH];
  assign cfg_dest_epoch = row_epoch;
  assign cfg_dest_retx_rate = row_retx_rate;
  assign m_dest_port_pending = pending_reg;

endmodule
