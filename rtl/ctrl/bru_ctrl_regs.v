// Global registers, checked writes, commit status, interrupts and the microsecond time.
module bru_ctrl_regs #(
    parameter NUM_DESTS = 32,
    parameter CLK_MHZ   = 533
) (
    clk,
    rst,
    write_valid,
    write_offset,
    write_data,
    write_wait,
    write_done,
    read_offset,
    read_data,
    commit_valid,
    commit_kind,
    commit_index,
    outcome_valid,
    outcome_refused,
    outcome_reason,
    outcome_deferred,
    dest_port_pending,
    s_fill_done,
    s_dest_state,
    s_link_truncated,
    s_link_disabled_beat,
    s_link_framing_error,
    s_link_quota_overrun,
    s_link_staging_full,
    s_write_fail,
    s_read_fail,
    s_unexpected,
    s_failover,
    s_halted,
    s_backoff,
    s_arp_resolved,
    s_arp_fail,
    s_late_expiry,
    cfg_global_enable,
    cfg_payload_size,
    cfg_slot_size_log2,
    cfg_dram_base,
    cfg_skid_bytes,
    cfg_xoff_hysteresis,
    cfg_tick_prescale,
    cfg_local_udp_port,
    cfg_mem_write_weight,
    cfg_mem_read_weight,
    cfg_junk_rate,
    cfg_arp_rate,
    cfg_arp_retry_us,
    cfg_arp_refresh_ms,
    cfg_arp_attempts,
    m_tick,
    m_time_us,
    irq
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam WORD_W = 32;
  localparam OFFSET_W = 8;
  localparam KIND_W = BRU_COMMIT_KIND_W;
  localparam INDEX_W = BRU_GLOBAL_COMMIT_INDEX_WIDTH;
  localparam REASON_W = BRU_REFUSE_W;
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam LINKS = 4;
  localparam STATUS_W = BRU_GLOBAL_INT_STATUS_ARP_RESOLVED_LSB + 1;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam PAYLOAD_W = BRU_GLOBAL_PAYLOAD_SIZE_SIZE_WIDTH;
  localparam LOG2_W = BRU_GLOBAL_SLOT_SIZE_LOG2_WIDTH;
  localparam BASE_LO_W = BRU_GLOBAL_DRAM_BASE_LO_ADDR_WIDTH;
  localparam BASE_HI_W = BRU_GLOBAL_DRAM_BASE_HI_ADDR_WIDTH;
  localparam PRESCALE_W = BRU_GLOBAL_TICK_PRESCALE_CYCLES_WIDTH;
  localparam UDP_W = BRU_GLOBAL_LOCAL_UDP_PORT_PORT_WIDTH;
  localparam BYTES_W = BRU_GLOBAL_SKID_BYTES_WIDTH;
  localparam WEIGHT_W = BRU_GLOBAL_MEM_WEIGHT_WRITE_WIDTH;
  localparam RATE_W = BRU_GLOBAL_RATE_LIMIT_JUNK_WIDTH;
  localparam ARP_TIME_W = BRU_GLOBAL_ARP_TIMING_RETRY_US_WIDTH;
  localparam ATTEMPTS_W = BRU_GLOBAL_ARP_ATTEMPTS_COUNT_WIDTH;
  localparam SLOT_BYTES_W = 16;  // slot size up to 2^15
  localparam [PAYLOAD_W-1:0] PAYLOAD_MIN = BRU_MIN_PAYLOAD;
  localparam [PAYLOAD_W-1:0] PAYLOAD_MAX = BRU_MAX_PAYLOAD;
  localparam [SLOT_BYTES_W-1:0] META_BYTES = BRU_META_BYTES;
  localparam [LOG2_W-1:0] SLOT_LOG2_MIN = 11;
  localparam [LOG2_W-1:0] SLOT_LOG2_MAX = 14;
  localparam [PRESCALE_W-1:0] PRESCALE_RESET = CLK_MHZ - 1;
  localparam [PRESCALE_W-1:0] PRESCALE_ONE = 1;
  localparam [BRU_TIME_W-1:0] TIME_ONE = 1;
  localparam [WEIGHT_W-1:0] WEIGHT_ZERO = 0;

  // REGISTER OFFSETS
  localparam [OFFSET_W-1:0] ID_OFFSET = BRU_GLOBAL_ID_OFFSET;
  localparam [OFFSET_W-1:0] VERSION_OFFSET = BRU_GLOBAL_VERSION_OFFSET;
  localparam [OFFSET_W-1:0] CTRL_OFFSET = BRU_GLOBAL_CTRL_OFFSET;
  localparam [OFFSET_W-1:0] STATUS_OFFSET = BRU_GLOBAL_STATUS_OFFSET;
  localparam [OFFSET_W-1:0] PAYLOAD_OFFSET = BRU_GLOBAL_PAYLOAD_SIZE_OFFSET;
  localparam [OFFSET_W-1:0] SLOT_OFFSET = BRU_GLOBAL_SLOT_SIZE_OFFSET;
  localparam [OFFSET_W-1:0] BASE_LO_OFFSET = BRU_GLOBAL_DRAM_BASE_LO_OFFSET;
  localparam [OFFSET_W-1:0] BASE_HI_OFFSET = BRU_GLOBAL_DRAM_BASE_HI_OFFSET;
  localparam [OFFSET_W-1:0] PRESCALE_OFFSET = BRU_GLOBAL_TICK_PRESCALE_OFFSET;
  localparam [OFFSET_W-1:0] TIME_OFFSET = BRU_GLOBAL_TIME_US_OFFSET;
  localparam [OFFSET_W-1:0] UDP_OFFSET = BRU_GLOBAL_LOCAL_UDP_PORT_OFFSET;
  localparam [OFFSET_W-1:0] SKID_OFFSET = BRU_GLOBAL_SKID_OFFSET;
  localparam [OFFSET_W-1:0] HYSTERESIS_OFFSET = BRU_GLOBAL_XOFF_HYSTERESIS_OFFSET;
  localparam [OFFSET_W-1:0] WEIGHT_OFFSET = BRU_GLOBAL_MEM_WEIGHT_OFFSET;
  localparam [OFFSET_W-1:0] RATE_OFFSET = BRU_GLOBAL_RATE_LIMIT_OFFSET;
  localparam [OFFSET_W-1:0] ARP_TIMING_OFFSET = BRU_GLOBAL_ARP_TIMING_OFFSET;
  localparam [OFFSET_W-1:0] ARP_ATTEMPTS_OFFSET = BRU_GLOBAL_ARP_ATTEMPTS_OFFSET;
  localparam [OFFSET_W-1:0] INT_STATUS_OFFSET = BRU_GLOBAL_INT_STATUS_OFFSET;
  localparam [OFFSET_W-1:0] INT_MASK_OFFSET = BRU_GLOBAL_INT_MASK_OFFSET;
  localparam [OFFSET_W-1:0] ERR_STATUS_OFFSET = BRU_GLOBAL_ERR_STATUS_OFFSET;
  localparam [OFFSET_W-1:0] COMMIT_OFFSET = BRU_GLOBAL_COMMIT_OFFSET;
  localparam [OFFSET_W-1:0] COMMIT_STATUS_OFFSET = BRU_GLOBAL_COMMIT_STATUS_OFFSET;

  // CHECKED REGISTERS
  localparam CHECK_W = 5;
  localparam CHECK_PAYLOAD = 0;
  localparam CHECK_SLOT = 1;
  localparam CHECK_BASE_LO = 2;
  localparam CHECK_BASE_HI = 3;
  localparam CHECK_WEIGHT = 4;

  // PORTS
  input wire clk;
  input wire rst;
  input wire write_valid;
  input wire [OFFSET_W-1:0] write_offset;
  input wire [WORD_W-1:0] write_data;
  output wire write_wait;
  output wire write_done;
  input wire [OFFSET_W-1:0] read_offset;
  output reg [WORD_W-1:0] read_data;
  output wire commit_valid;
  output wire [KIND_W-1:0] commit_kind;
  output wire [INDEX_W-1:0] commit_index;
  input wire outcome_valid;
  input wire outcome_refused;
  input wire [REASON_W-1:0] outcome_reason;
  input wire outcome_deferred;
  input wire [NUM_DESTS-1:0] dest_port_pending;
  input wire s_fill_done;
  input wire [NUM_DESTS*STATE_W-1:0] s_dest_state;
  input wire [LINKS-1:0] s_link_truncated;
  input wire [LINKS-1:0] s_link_disabled_beat;
  input wire [LINKS-1:0] s_link_framing_error;
  input wire [LINKS-1:0] s_link_quota_overrun;
  input wire [LINKS-1:0] s_link_staging_full;
  input wire s_write_fail;
  input wire s_read_fail;
  input wire s_unexpected;
  input wire s_failover;
  input wire s_halted;
  input wire s_backoff;
  input wire s_arp_resolved;
  input wire s_arp_fail;
  input wire s_late_expiry;
  output wire cfg_global_enable;
  output wire [PAYLOAD_W-1:0] cfg_payload_size;
  output wire [LOG2_W-1:0] cfg_slot_size_log2;
  output wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  output wire [BYTES_W-1:0] cfg_skid_bytes;
  output wire [BYTES_W-1:0] cfg_xoff_hysteresis;
  output wire [PRESCALE_W-1:0] cfg_tick_prescale;
  output wire [UDP_W-1:0] cfg_local_udp_port;
  output wire [WEIGHT_W-1:0] cfg_mem_write_weight;
  output wire [WEIGHT_W-1:0] cfg_mem_read_weight;
  output wire [RATE_W-1:0] cfg_junk_rate;
  output wire [RATE_W-1:0] cfg_arp_rate;
  output wire [ARP_TIME_W-1:0] cfg_arp_retry_us;
  output wire [ARP_TIME_W-1:0] cfg_arp_refresh_ms;
  output wire [ATTEMPTS_W-1:0] cfg_arp_attempts;
  output wire m_tick;
  output wire [BRU_TIME_W-1:0] m_time_us;
  output wire irq;

  // WRITE DECODE
  wire write_ctrl = write_valid && write_offset == CTRL_OFFSET;
  wire write_prescale = write_valid && write_offset == PRESCALE_OFFSET;
  wire write_udp = write_valid && write_offset == UDP_OFFSET;
  wire write_skid = write_valid && write_offset == SKID_OFFSET;
  wire write_hysteresis = write_valid && write_offset == HYSTERESIS_OFFSET;
  wire write_rate = write_valid && write_offset == RATE_OFFSET;
  wire write_arp_timing = write_valid && write_offset == ARP_TIMING_OFFSET;
  wire write_arp_attempts = write_valid && write_offset == ARP_ATTEMPTS_OFFSET;
  wire write_int_status = write_valid && write_offset == INT_STATUS_OFFSET;
  wire write_int_mask = write_valid && write_offset == INT_MASK_OFFSET;
  wire write_err_status = write_valid && write_offset == ERR_STATUS_OFFSET;
  wire write_commit = write_valid && write_offset == COMMIT_OFFSET;

  reg [CHECK_W-1:0] write_check;

  always @* begin
    write_check = {CHECK_W{1'b0}};
    write_check[CHECK_PAYLOAD] = write_valid && write_offset == PAYLOAD_OFFSET;
    write_check[CHECK_SLOT] = write_valid && write_offset == SLOT_OFFSET;
    write_check[CHECK_BASE_LO] = write_valid && write_offset == BASE_LO_OFFSET;
    write_check[CHECK_BASE_HI] = write_valid && write_offset == BASE_HI_OFFSET;
    write_check[CHECK_WEIGHT] = write_valid && write_offset == WEIGHT_OFFSET;
  end

  assign commit_kind  = write_data[BRU_GLOBAL_COMMIT_KIND_LSB+:KIND_W];
  assign commit_index = write_data[BRU_GLOBAL_COMMIT_INDEX_LSB+:INDEX_W];
  assign commit_valid = write_commit && commit_kind != BRU_COMMIT_KIND_GLOBAL;
  assign write_wait   = (|write_check) || commit_valid;

  // PLAIN REGISTERS
  reg enable_reg;
  reg [PRESCALE_W-1:0] prescale_reg;
  reg [UDP_W-1:0] udp_reg;
  reg [BYTES_W-1:0] skid_reg;
  reg [BYTES_W-1:0] hysteresis_reg;
  reg [RATE_W-1:0] junk_rate_reg;
  reg [RATE_W-1:0] arp_rate_reg;
  reg [ARP_TIME_W-1:0] arp_retry_reg;
  reg [ARP_TIME_W-1:0] arp_refresh_reg;
  reg [ATTEMPTS_W-1:0] arp_attempts_reg;
  reg [STATUS_W-1:0] int_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      enable_reg <= BRU_GLOBAL_CTRL_ENABLE_RESET;
      prescale_reg <= PRESCALE_RESET;
      udp_reg <= BRU_GLOBAL_LOCAL_UDP_PORT_PORT_RESET;
      skid_reg <= BRU_GLOBAL_SKID_BYTES_RESET;
      hysteresis_reg <= BRU_GLOBAL_XOFF_HYSTERESIS_BYTES_RESET;
      junk_rate_reg <= BRU_GLOBAL_RATE_LIMIT_JUNK_RESET;
      arp_rate_reg <= BRU_GLOBAL_RATE_LIMIT_ARP_RESET;
      arp_retry_reg <= BRU_GLOBAL_ARP_TIMING_RETRY_US_RESET;
      arp_refresh_reg <= BRU_GLOBAL_ARP_TIMING_REFRESH_MS_RESET;
      arp_attempts_reg <= BRU_GLOBAL_ARP_ATTEMPTS_COUNT_RESET;
      int_mask_reg <= {STATUS_W{1'b0}};
    end else begin
      if (write_ctrl) begin
        enable_reg <= write_data[BRU_GLOBAL_CTRL_ENABLE_LSB];
      end
      if (write_prescale) begin
        prescale_reg <= write_data[BRU_GLOBAL_TICK_PRESCALE_CYCLES_LSB+:PRESCALE_W];
      end
      if (write_udp) begin
        udp_reg <= write_data[BRU_GLOBAL_LOCAL_UDP_PORT_PORT_LSB+:UDP_W];
      end
      if (write_skid) begin
        skid_reg <= write_data[BRU_GLOBAL_SKID_BYTES_LSB+:BYTES_W];
      end
      if (write_hysteresis) begin
        hysteresis_reg <= write_data[BRU_GLOBAL_XOFF_HYSTERESIS_BYTES_LSB+:BYTES_W];
      end
      if (write_rate) begin
        junk_rate_reg <= write_data[BRU_GLOBAL_RATE_LIMIT_JUNK_LSB+:RATE_W];
        arp_rate_reg  <= write_data[BRU_GLOBAL_RATE_LIMIT_ARP_LSB+:RATE_W];
      end
      if (write_arp_timing) begin
        arp_retry_reg   <= write_data[BRU_GLOBAL_ARP_TIMING_RETRY_US_LSB+:ARP_TIME_W];
        arp_refresh_reg <= write_data[BRU_GLOBAL_ARP_TIMING_REFRESH_MS_LSB+:ARP_TIME_W];
      end
      if (write_arp_attempts) begin
        arp_attempts_reg <= write_data[BRU_GLOBAL_ARP_ATTEMPTS_COUNT_LSB+:ATTEMPTS_W];
      end
      if (write_int_mask) begin
        int_mask_reg <= write_data[STATUS_W-1:0];
      end
    end
  end

  // UNIT STATUS
  reg fill_done_reg;
  reg dest_active_reg;
  integer dest;

  always @(posedge clk) begin
    if (rst) begin
      fill_done_reg   <= 1'b0;
      dest_active_reg <= 1'b0;
    end else begin
      fill_done_reg   <= s_fill_done;
      dest_active_reg <= 1'b0;
      for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
        if (s_dest_state[dest*STATE_W+:STATE_W] != BRU_DEST_STATE_DISABLED) begin
          dest_active_reg <= 1'b1;
        end
      end
    end
  end

  // CHECKED WRITES
  // Stage one forms the payload plus metadata and the slot size under test, stage
  // two compares, and the cycle after it picks the lowest failing reason and writes
  // or refuses.
  reg [PAYLOAD_W-1:0] payload_reg;
  reg [LOG2_W-1:0] slot_log2_reg;
  reg [BASE_LO_W-1:0] base_lo_reg;
  reg [BASE_HI_W-1:0] base_hi_reg;
  reg [WEIGHT_W-1:0] write_weight_reg;
  reg [WEIGHT_W-1:0] read_weight_reg;

  reg [CHECK_W-1:0] check_one_reg;
  reg [CHECK_W-1:0] check_two_reg;
  reg [WORD_W-1:0] check_data_one_reg;
  reg [WORD_W-1:0] check_data_two_reg;
  reg [INDEX_W-1:0] check_offset_one_reg;
  reg [INDEX_W-1:0] check_offset_two_reg;
  reg [SLOT_BYTES_W-1:0] payload_plus_reg;
  reg [SLOT_BYTES_W-1:0] slot_bytes_reg;
  reg payload_range_reg;
  reg payload_slot_reg;
  reg slot_range_reg;
  reg traffic_reg;
  reg zero_weight_reg;

  wire [PAYLOAD_W-1:0] new_payload = write_data[BRU_GLOBAL_PAYLOAD_SIZE_SIZE_LSB+:PAYLOAD_W];
  wire [LOG2_W-1:0] new_slot_log2 = write_data[BRU_GLOBAL_SLOT_SIZE_LOG2_LSB+:LOG2_W];
  wire [PAYLOAD_W-1:0] check_payload = check_data_one_reg[BRU_GLOBAL_PAYLOAD_SIZE_SIZE_LSB+:
      PAYLOAD_W];
  wire [LOG2_W-1:0] check_slot_log2 = check_data_one_reg[BRU_GLOBAL_SLOT_SIZE_LOG2_LSB+:LOG2_W];
  wire [WEIGHT_W-1:0] check_write_weight = check_data_one_reg[BRU_GLOBAL_MEM_WEIGHT_WRITE_LSB+:
      WEIGHT_W];
  wire [WEIGHT_W-1:0] check_read_weight = check_data_one_reg[BRU_GLOBAL_MEM_WEIGHT_READ_LSB+:
      WEIGHT_W];

  always @(posedge clk) begin
    if (rst) begin
      check_one_reg <= {CHECK_W{1'b0}};
      check_two_reg <= {CHECK_W{1'b0}};
    end else begin
      check_one_reg <= write_check;
      check_two_reg <= check_one_reg;
    end
  end

  always @(posedge clk) begin
    check_data_one_reg <= write_data;
    check_data_two_reg <= check_data_one_reg;
    check_offset_one_reg <= write_offset[OFFSET_W-1:2];
    check_offset_two_reg <= check_offset_one_reg;
    payload_plus_reg <= {{(SLOT_BYTES_W - PAYLOAD_W) {1'b0}},
                         write_check[CHECK_PAYLOAD] ? new_payload : payload_reg} + META_BYTES;
    slot_bytes_reg <= {{(SLOT_BYTES_W - 1) {1'b0}}, 1'b1} <<
        (write_check[CHECK_SLOT] ? new_slot_log2 : slot_log2_reg);
    payload_range_reg <= check_one_reg[CHECK_PAYLOAD] &&
        (check_payload < PAYLOAD_MIN || check_payload > PAYLOAD_MAX);
    payload_slot_reg <= (check_one_reg[CHECK_PAYLOAD] || check_one_reg[CHECK_SLOT]) &&
        payload_plus_reg > slot_bytes_reg;
    slot_range_reg <= check_one_reg[CHECK_SLOT] &&
        (check_slot_log2 < SLOT_LOG2_MIN || check_slot_log2 > SLOT_LOG2_MAX);
    traffic_reg <= (check_one_reg[CHECK_SLOT] || check_one_reg[CHECK_BASE_LO] ||
                    check_one_reg[CHECK_BASE_HI]) && (enable_reg || dest_active_reg);
    zero_weight_reg <= check_one_reg[CHECK_WEIGHT] &&
        (check_write_weight == WEIGHT_ZERO || check_read_weight == WEIGHT_ZERO);
  end

  reg [REASON_W-1:0] check_reason;

  always @* begin
    if (payload_range_reg) begin
      check_reason = BRU_REFUSE_PAYLOAD_RANGE;
    end else if (payload_slot_reg) begin
      check_reason = BRU_REFUSE_PAYLOAD_SLOT;
    end else if (slot_range_reg) begin
      check_reason = BRU_REFUSE_SLOT_RANGE;
    end else if (traffic_reg) begin
      check_reason = BRU_REFUSE_TRAFFIC;
    end else if (zero_weight_reg) begin
      check_reason = BRU_REFUSE_ZERO_WEIGHT;
    end else begin
      check_reason = BRU_REFUSE_NONE;
    end
  end

  wire check_done = |check_two_reg;
  wire check_accept = check_done && check_reason == BRU_REFUSE_NONE;

  always @(posedge clk) begin
    if (rst) begin
      payload_reg <= BRU_GLOBAL_PAYLOAD_SIZE_SIZE_RESET;
      slot_log2_reg <= BRU_GLOBAL_SLOT_SIZE_LOG2_RESET;
      base_lo_reg <= BRU_GLOBAL_DRAM_BASE_LO_ADDR_RESET;
      base_hi_reg <= BRU_GLOBAL_DRAM_BASE_HI_ADDR_RESET;
      write_weight_reg <= BRU_GLOBAL_MEM_WEIGHT_WRITE_RESET;
      read_weight_reg <= BRU_GLOBAL_MEM_WEIGHT_READ_RESET;
    end else if (check_accept) begin
      if (check_two_reg[CHECK_PAYLOAD]) begin
        payload_reg <= check_data_two_reg[BRU_GLOBAL_PAYLOAD_SIZE_SIZE_LSB+:PAYLOAD_W];
      end
      if (check_two_reg[CHECK_SLOT]) begin
        slot_log2_reg <= check_data_two_reg[BRU_GLOBAL_SLOT_SIZE_LOG2_LSB+:LOG2_W];
      end
      if (check_two_reg[CHECK_BASE_LO]) begin
        base_lo_reg <= check_data_two_reg[BRU_GLOBAL_DRAM_BASE_LO_ADDR_LSB+:BASE_LO_W];
      end
      if (check_two_reg[CHECK_BASE_HI]) begin
        base_hi_reg <= check_data_two_reg[BRU_GLOBAL_DRAM_BASE_HI_ADDR_LSB+:BASE_HI_W];
      end
      if (check_two_reg[CHECK_WEIGHT]) begin
        write_weight_reg <= check_data_two_reg[BRU_GLOBAL_MEM_WEIGHT_WRITE_LSB+:WEIGHT_W];
        read_weight_reg  <= check_data_two_reg[BRU_GLOBAL_MEM_WEIGHT_READ_LSB+:WEIGHT_W];
      end
    end
  end

  assign write_done = check_done || outcome_valid;

  // COMMIT STATUS
  reg refused_reg;
  reg [REASON_W-1:0] reason_reg;
  reg [KIND_W-1:0] status_kind_reg;
  reg [INDEX_W-1:0] status_index_reg;
  reg deferred_reg;
  reg [KIND_W-1:0] commit_kind_reg;
  reg [INDEX_W-1:0] commit_index_reg;
  wire [REASON_W-1:0] outcome_code = outcome_refused ? outcome_reason : BRU_REFUSE_NONE;

  always @(posedge clk) begin
    if (commit_valid) begin
      commit_kind_reg  <= commit_kind;
      commit_index_reg <= commit_index;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      refused_reg      <= BRU_GLOBAL_COMMIT_STATUS_REFUSED_RESET;
      reason_reg       <= BRU_GLOBAL_COMMIT_STATUS_REASON_RESET;
      status_kind_reg  <= BRU_GLOBAL_COMMIT_STATUS_KIND_RESET;
      status_index_reg <= BRU_GLOBAL_COMMIT_STATUS_INDEX_RESET;
      deferred_reg     <= BRU_GLOBAL_COMMIT_STATUS_DEFERRED_RESET;
    end else if (check_done) begin
      refused_reg      <= !check_accept;
      reason_reg       <= check_reason;
      status_kind_reg  <= BRU_COMMIT_KIND_GLOBAL;
      status_index_reg <= check_offset_two_reg;
      deferred_reg     <= 1'b0;
    end else if (outcome_valid) begin
      refused_reg      <= outcome_refused;
      reason_reg       <= outcome_code;
      status_kind_reg  <= commit_kind_reg;
      status_index_reg <= commit_index_reg;
      deferred_reg     <= outcome_deferred;
    end
  end

  // The deferred flag reads as set while the change it reported is still waiting.
  wire deferred_live = deferred_reg && dest_port_pending[status_index_reg[DEST_INDEX_W-1:0]];

  // INTERRUPT AND ERROR STATUS
  reg [LINKS-1:0] truncated_reg;
  reg [LINKS-1:0] disabled_beat_reg;
  reg [LINKS-1:0] framing_reg;
  reg [LINKS-1:0] quota_overrun_reg;
  reg [LINKS-1:0] staging_full_reg;
  reg write_fail_reg;
  reg read_fail_reg;
  reg unexpected_reg;
  reg failover_reg;
  reg halted_reg;
  reg backoff_reg;
  reg arp_resolved_reg;
  reg arp_fail_reg;
  reg late_expiry_reg;
  reg [STATUS_W-1:0] int_status_reg;
  reg [STATUS_W-1:0] err_status_reg;
  reg irq_reg;

  always @(posedge clk) begin
    if (rst) begin
      truncated_reg     <= {LINKS{1'b0}};
      disabled_beat_reg <= {LINKS{1'b0}};
      framing_reg       <= {LINKS{1'b0}};
      quota_overrun_reg <= {LINKS{1'b0}};
      staging_full_reg  <= {LINKS{1'b0}};
      write_fail_reg    <= 1'b0;
      read_fail_reg     <= 1'b0;
      unexpected_reg    <= 1'b0;
      failover_reg      <= 1'b0;
      halted_reg        <= 1'b0;
      backoff_reg       <= 1'b0;
      arp_resolved_reg  <= 1'b0;
      arp_fail_reg      <= 1'b0;
      late_expiry_reg   <= 1'b0;
    end else begin
      truncated_reg     <= s_link_truncated;
      disabled_beat_reg <= s_link_disabled_beat;
      framing_reg       <= s_link_framing_error;
      quota_overrun_reg <= s_link_quota_overrun;
      staging_full_reg  <= s_link_staging_full;
      write_fail_reg    <= s_write_fail;
      read_fail_reg     <= s_read_fail;
      unexpected_reg    <= s_unexpected;
      failover_reg      <= s_failover;
      halted_reg        <= s_halted;
      backoff_reg       <= s_backoff;
      arp_resolved_reg  <= s_arp_resolved;
      arp_fail_reg      <= s_arp_fail;
      late_expiry_reg   <= s_late_expiry;
    end
  end

  reg [STATUS_W-1:0] err_set;
  reg [STATUS_W-1:0] int_set;
  wire refused_event = (check_done && !check_accept) || (outcome_valid && outcome_refused);
  wire [STATUS_W-1:0] int_clear = write_int_status ? write_data[STATUS_W-1:0] : {STATUS_W{1'b0}};
  wire [STATUS_W-1:0] err_clear = write_err_status ? write_data[STATUS_W-1:0] : {STATUS_W{1'b0}};
  wire [STATUS_W-1:0] int_status_next = (int_status_reg & ~int_clear) | int_set;
  wire [STATUS_W-1:0] int_mask_next = write_int_mask ? write_data[STATUS_W-1:0] : int_mask_reg;

  always @* begin
    err_set = {STATUS_W{1'b0}};
    err_set[BRU_GLOBAL_ERR_STATUS_FRAMING_LSB] = |framing_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_QUOTA_OVERRUN_LSB] = |quota_overrun_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_STAGING_FULL_LSB] = |staging_full_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB] = write_fail_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB] = read_fail_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_UNEXPECTED_LSB] = unexpected_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_ARP_FAIL_LSB] = arp_fail_reg;
    err_set[BRU_GLOBAL_ERR_STATUS_LATE_EXPIRY_LSB] = late_expiry_reg;
    int_set = {STATUS_W{1'b0}};
    int_set[BRU_GLOBAL_INT_STATUS_REFUSED_LSB] = refused_event;
    int_set[BRU_GLOBAL_INT_STATUS_ERROR_LSB] = |err_set;
    int_set[BRU_GLOBAL_INT_STATUS_TRUNCATED_LSB] = |truncated_reg;
    int_set[BRU_GLOBAL_INT_STATUS_DISABLED_BEAT_LSB] = |disabled_beat_reg;
    int_set[BRU_GLOBAL_INT_STATUS_FAILOVER_LSB] = failover_reg;
    int_set[BRU_GLOBAL_INT_STATUS_HALTED_LSB] = halted_reg;
    int_set[BRU_GLOBAL_INT_STATUS_BACKOFF_LSB] = backoff_reg;
    int_set[BRU_GLOBAL_INT_STATUS_ARP_RESOLVED_LSB] = arp_resolved_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      int_status_reg <= {STATUS_W{1'b0}};
      err_status_reg <= {STATUS_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= int_status_next;
      err_status_reg <= (err_status_reg & ~err_clear) | err_set;
      irq_reg        <= |(int_status_next & int_mask_next);
    end
  end

  // MICROSECOND TIME
  // A prescale write takes effect at the next tick.
  reg [PRESCALE_W-1:0] cycle_count_reg;
  reg [PRESCALE_W-1:0] tick_period_reg;
  reg [BRU_TIME_W-1:0] time_us_reg;
  reg tick_reg;
  wire tick = cycle_count_reg == tick_period_reg;

  always @(posedge clk) begin
    if (rst) begin
      cycle_count_reg <= {PRESCALE_W{1'b0}};
      tick_period_reg <= PRESCALE_RESET;
      time_us_reg <= {BRU_TIME_W{1'b0}};
      tick_reg <= 1'b0;
    end else begin
      cycle_count_reg <= tick ? {PRESCALE_W{1'b0}} : cycle_count_reg + PRESCALE_ONE;
      if (tick) begin
        tick_period_reg <= prescale_reg;
        time_us_reg <= time_us_reg + TIME_ONE;
      end
      tick_reg <= tick;
    end
  end

  // READ MUX
  always @* begin
    read_data = {WORD_W{1'b0}};
    case (read_offset)
      ID_OFFSET: read_data = BRU_GLOBAL_ID_RESET;
      VERSION_OFFSET: read_data = BRU_GLOBAL_VERSION_RESET;
      CTRL_OFFSET: read_data[BRU_GLOBAL_CTRL_ENABLE_LSB] = enable_reg;
      STATUS_OFFSET: read_data[BRU_GLOBAL_STATUS_FILL_DONE_LSB] = fill_done_reg;
      PAYLOAD_OFFSET: read_data[BRU_GLOBAL_PAYLOAD_SIZE_SIZE_LSB+:PAYLOAD_W] = payload_reg;
      SLOT_OFFSET: read_data[BRU_GLOBAL_SLOT_SIZE_LOG2_LSB+:LOG2_W] = slot_log2_reg;
      BASE_LO_OFFSET: read_data[BRU_GLOBAL_DRAM_BASE_LO_ADDR_LSB+:BASE_LO_W] = base_lo_reg;
      BASE_HI_OFFSET: read_data[BRU_GLOBAL_DRAM_BASE_HI_ADDR_LSB+:BASE_HI_W] = base_hi_reg;
      PRESCALE_OFFSET: read_data[BRU_GLOBAL_TICK_PRESCALE_CYCLES_LSB+:PRESCALE_W] = prescale_reg;
      TIME_OFFSET: read_data = time_us_reg;
      UDP_OFFSET: read_data[BRU_GLOBAL_LOCAL_UDP_PORT_PORT_LSB+:UDP_W] = udp_reg;
      SKID_OFFSET: read_data[BRU_GLOBAL_SKID_BYTES_LSB+:BYTES_W] = skid_reg;
      HYSTERESIS_OFFSET: read_data[BRU_GLOBAL_XOFF_HYSTERESIS_BYTES_LSB+:BYTES_W] = hysteresis_reg;
      WEIGHT_OFFSET: begin
        read_data[BRU_GLOBAL_MEM_WEIGHT_WRITE_LSB+:WEIGHT_W] = write_weight_reg;
        read_data[BRU_GLOBAL_MEM_WEIGHT_READ_LSB+:WEIGHT_W]  = read_weight_reg;
      end
      RATE_OFFSET: begin
        read_data[BRU_GLOBAL_RATE_LIMIT_JUNK_LSB+:RATE_W] = junk_rate_reg;
        read_data[BRU_GLOBAL_RATE_LIMIT_ARP_LSB+:RATE_W]  = arp_rate_reg;
      end
      ARP_TIMING_OFFSET: begin
        read_data[BRU_GLOBAL_ARP_TIMING_RETRY_US_LSB+:ARP_TIME_W]   = arp_retry_reg;
        read_data[BRU_GLOBAL_ARP_TIMING_REFRESH_MS_LSB+:ARP_TIME_W] = arp_refresh_reg;
      end
      ARP_ATTEMPTS_OFFSET:
      read_data[BRU_GLOBAL_ARP_ATTEMPTS_COUNT_LSB+:ATTEMPTS_W] = arp_attempts_reg;
      INT_STATUS_OFFSET: read_data[STATUS_W-1:0] = int_status_reg;
      INT_MASK_OFFSET: read_data[STATUS_W-1:0] = int_mask_reg;
      ERR_STATUS_OFFSET: read_data[STATUS_W-1:0] = err_status_reg;
      COMMIT_STATUS_OFFSET: begin
        read_data[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB] = refused_reg;
        read_data[BRU_GLOBAL_COMMIT_STATUS_DEFERRED_LSB] = deferred_live;
        read_data[BRU_GLOBAL_COMMIT_STATUS_REASON_LSB+:REASON_W] = reason_reg;
        read_data[BRU_GLOBAL_COMMIT_STATUS_KIND_LSB+:KIND_W] = status_kind_reg;
        read_data[BRU_GLOBAL_COMMIT_STATUS_INDEX_LSB+:INDEX_W] = status_index_reg;
      end
      default: read_data = {WORD_W{1'b0}};
    endcase
  end

  // OUTPUTS
  assign cfg_global_enable = enable_reg;
  assign cfg_payload_size = payload_reg;
  assign cfg_slot_size_log2 = slot_log2_reg;
  assign cfg_dram_base = {base_hi_reg, base_lo_reg, {BRU_GLOBAL_DRAM_BASE_LO_ADDR_LSB{1'b0}}};
  assign cfg_skid_bytes = skid_reg;
  assign cfg_xoff_hysteresis = hysteresis_reg;
  assign cfg_tick_prescale = prescale_reg;
  assign cfg_local_udp_port = udp_reg;
  assign cfg_mem_write_weight = write_weight_reg;
  assign cfg_mem_read_weight = read_weight_reg;
  assign cfg_junk_rate = junk_rate_reg;
  assign cfg_arp_rate = arp_rate_reg;
  assign cfg_arp_retry_us = arp_retry_reg;
  assign cfg_arp_refresh_ms = arp_refresh_reg;
  assign cfg_arp_attempts = arp_attempts_reg;
  assign m_tick = tick_reg;
  assign m_time_us = time_us_reg;
  // The interrupt is held low in reset from the first cycle, not only after the first edge.
  assign irq = irq_reg && !rst;

endmodule
