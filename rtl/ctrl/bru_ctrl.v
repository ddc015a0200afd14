// Control unit: AXI4-Lite registers, shadow rows with commit, statistics and interrupts.
module bru_ctrl #(
    parameter NUM_DESTS = 32,
    parameter FRAME_STATE_ENTRIES = 16384,
    parameter STAGING_PAGES = 256,
    parameter CLK_MHZ = 533
) (
    clk,
    rst,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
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
    m_dest_port_pending,
    s_dest_busy,
    s_stream_held,
    m_tick,
    m_time_us,
    s_fill_done,
    s_dest_state,
    s_dest_epoch,
    s_dest_base,
    s_dest_next,
    s_dest_resolved,
    s_dest_nocopy,
    s_failover_valid,
    s_failover_dest,
    s_restart_taken_valid,
    s_restart_taken_dest,
    s_restart_refused_valid,
    s_restart_refused_dest,
    s_stat_link_event,
    s_stat_link_truncated,
    s_stat_link_disabled_beat,
    s_stat_link_framing_error,
    s_stat_link_tuser_error,
    s_err_link_quota_overrun,
    s_err_link_staging_full,
    s_stat_port_frame,
    s_stat_port_bytes,
    s_stat_port_retx,
    s_stat_port_dest,
    s_stat_port_ack,
    s_stat_port_ack_dropped,
    s_stat_port_junk,
    s_stat_port_bad_checksum,
    s_stat_port_filtered,
    s_stat_dest_frame,
    s_stat_dest_frame_index,
    s_stat_dest_ack,
    s_stat_dest_ack_ignored,
    s_stat_dest_ack_index,
    s_stat_dest_expiry,
    s_stat_dest_expiry_index,
    s_stat_write_retry,
    s_stat_read_error,
    s_stat_expire_dropped,
    s_err_write_fail,
    s_err_read_fail,
    s_err_unexpected,
    s_event_failover,
    s_event_halted,
    s_stat_dest_backoff,
    s_stat_dest_backoff_index,
    s_stat_arp_request,
    s_stat_arp_reply,
    s_stat_arp_answered,
    s_stat_arp_limited,
    s_err_arp_fail,
    s_err_arp_fail_index,
    s_err_late_expiry
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam ADDRESS_W = 16;
  localparam WORD_W = 32;
  localparam STROBE_W = 4;
  localparam RESP_W = 2;
  localparam KIND_W = BRU_COMMIT_KIND_W;
  localparam INDEX_W = 6;
  localparam SLOT_W = 4;
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam LINKS = 4;
  localparam PORTS = BRU_PORT_COUNT;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam MAC_W = 48;
  localparam IP_W = 32;
  localparam PORT_WORDS = (BRU_PORT_IP_OFFSET >> 2) + 1;
  localparam STREAM_WORDS = (BRU_STREAM_QUOTA_OFFSET >> 2) + 1;
  localparam DEST_WORDS = (BRU_DEST_INTAKE_OFFSET >> 2) + 1;
  localparam BANKS = 4;
  localparam QUAD_W = 2;
  localparam PORT_ROW_W = 2;
  localparam STREAM_ROW_W = 6;
  localparam DEST_ROW_W = 5;
  localparam WORD_SHIFT = 2;
  localparam OFFSET_W = BRU_GLOBAL_STRIDE_LOG2;
  localparam ROW_BITS_LSB = BRU_STREAM_STRIDE_LOG2;
  localparam ROW_BITS_W = BRU_DEST_STRIDE_LOG2 + DEST_ROW_W - ROW_BITS_LSB;
  localparam [SLOT_W-1:0] PORT_LAST_WORD = BRU_PORT_IP_OFFSET[5:2];
  localparam [SLOT_W-1:0] STREAM_LAST_WORD = {2'b00, BRU_STREAM_QUOTA_OFFSET[3:2]};
  localparam [SLOT_W-1:0] DEST_LAST_WORD = BRU_DEST_INTAKE_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_STATUS_WORD = BRU_DEST_STATUS_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_BASE_WORD = BRU_DEST_SEQ_BASE_OFFSET[5:2];
  localparam [DEST_ROW_W:0] DEST_ROW_LIMIT = NUM_DESTS[DEST_ROW_W:0];
  localparam [ADDRESS_W-1:0] GLOBAL_END = BRU_GLOBAL_BASE + BRU_GLOBAL_STRIDE;
  localparam [ADDRESS_W-1:0] PORT_END = BRU_PORT_BASE + BRU_PORT_COUNT * BRU_PORT_STRIDE;
  localparam [ADDRESS_W-1:0] STREAM_END = BRU_STREAM_BASE + BRU_STREAM_COUNT * BRU_STREAM_STRIDE;
  localparam [ADDRESS_W-1:0] DEST_END = BRU_DEST_BASE + BRU_DEST_COUNT * BRU_DEST_STRIDE;
  localparam [ADDRESS_W-1:0] STATS_BASE = BRU_STAT_GLOBAL_BASE;
  localparam [ADDRESS_W-1:0] STATS_END = BRU_STAT_DEST_BASE + BRU_STAT_DEST_COUNT *
      BRU_STAT_DEST_STRIDE;

  // PORTS
  input wire clk;
  input wire rst;
  // Address bits 1:0 are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDRESS_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [WORD_W-1:0] s_axil_wdata;
  input wire [STROBE_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDRESS_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [WORD_W-1:0] s_axil_rdata;
  output wire [RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;
  output wire cfg_global_enable;
  output wire [BRU_LEN_W-1:0] cfg_payload_size;
  output wire [BRU_GLOBAL_SLOT_SIZE_LOG2_WIDTH-1:0] cfg_slot_size_log2;
  output wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  output wire [BRU_GLOBAL_SKID_BYTES_WIDTH-1:0] cfg_skid_bytes;
  output wire [BRU_GLOBAL_XOFF_HYSTERESIS_BYTES_WIDTH-1:0] cfg_xoff_hysteresis;
  output wire [BRU_GLOBAL_TICK_PRESCALE_CYCLES_WIDTH-1:0] cfg_tick_prescale;
  output wire [BRU_GLOBAL_LOCAL_UDP_PORT_PORT_WIDTH-1:0] cfg_local_udp_port;
  output wire [BRU_GLOBAL_MEM_WEIGHT_WRITE_WIDTH-1:0] cfg_mem_write_weight;
  output wire [BRU_GLOBAL_MEM_WEIGHT_READ_WIDTH-1:0] cfg_mem_read_weight;
  output wire [BRU_GLOBAL_RATE_LIMIT_JUNK_WIDTH-1:0] cfg_junk_rate;
  output wire [BRU_GLOBAL_RATE_LIMIT_ARP_WIDTH-1:0] cfg_arp_rate;
  output wire [BRU_GLOBAL_ARP_TIMING_RETRY_US_WIDTH-1:0] cfg_arp_retry_us;
  output wire [BRU_GLOBAL_ARP_TIMING_REFRESH_MS_WIDTH-1:0] cfg_arp_refresh_ms;
  output wire [BRU_GLOBAL_ARP_ATTEMPTS_COUNT_WIDTH-1:0] cfg_arp_attempts;
  output wire [PORTS-1:0] cfg_port_enable;
  output wire [PORTS-1:0] cfg_port_rate_25g;
  output wire [PORTS*BRU_PORT_CTRL_RETX_SHARE_WIDTH-1:0] cfg_port_retx_share;
  output wire [PORTS*MAC_W-1:0] cfg_port_mac;
  output wire [PORTS*IP_W-1:0] cfg_port_ip;
  output wire cfg_stream_we;
  output wire [BRU_STREAM_W-1:0] cfg_stream_index;
  output wire cfg_stream_enable;
  output wire [BRU_DEST_W-1:0] cfg_stream_dest;
  output wire [BRU_STREAM_QUOTA_BYTES_WIDTH-1:0] cfg_stream_quota;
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
  output wire [BRU_DEST_REGION_LOG2_WIDTH-1:0] cfg_dest_region_log2;
  output wire [BRU_DEST_WINDOW_LIMIT_WIDTH-1:0] cfg_dest_window_limit;
  output wire [BRU_SEQ_W-1:0] cfg_dest_start_seq;
  output wire [BRU_DEST_RTO_MIN_WIDTH-1:0] cfg_dest_rto_min;
  output wire [BRU_DEST_RTO_MAX_WIDTH-1:0] cfg_dest_rto_max;
  output wire [BRU_DEST_CTRL_RETRY_LIMIT_WIDTH-1:0] cfg_dest_retry_limit;
  output wire [BRU_DEST_CTRL_BACKOFF_CAP_WIDTH-1:0] cfg_dest_backoff_cap;
  output wire [BRU_DEST_INTAKE_RATE_WIDTH-1:0] cfg_dest_intake_rate;
  output wire [BRU_DEST_INTAKE_BURST_WIDTH-1:0] cfg_dest_intake_burst;
  output wire [BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH-1:0] cfg_dest_loss_backoff;
  output wire [BRU_DEST_WEIGHT_LOSS_DEAD_WIDTH-1:0] cfg_dest_loss_dead;
  output wire [BRU_EPOCH_W-1:0] cfg_dest_epoch;
  output wire [BRU_DEST_STANDBY_MAC_HI_RETX_RATE_WIDTH-1:0] cfg_dest_retx_rate;
  output wire cfg_dest_restart;
  output wire cfg_dest_server_parity;
  output wire [NUM_DESTS-1:0] m_dest_port_pending;
  input wire [NUM_DESTS-1:0] s_dest_busy;
  input wire [BRU_STREAM_COUNT-1:0] s_stream_held;
  output wire m_tick;
  output wire [BRU_TIME_W-1:0] m_time_us;
  input wire s_fill_done;
  input wire [NUM_DESTS*STATE_W-1:0] s_dest_state;
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] s_dest_epoch;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] s_dest_base;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] s_dest_next;
  input wire [NUM_DESTS-1:0] s_dest_resolved;
  input wire [NUM_DESTS-1:0] s_dest_nocopy;
  input wire s_failover_valid;
  input wire [BRU_DEST_W-1:0] s_failover_dest;
  input wire s_restart_taken_valid;
  input wire [BRU_DEST_W-1:0] s_restart_taken_dest;
  input wire s_restart_refused_valid;
  input wire [BRU_DEST_W-1:0] s_restart_refused_dest;
  input wire [LINKS-1:0] s_stat_link_event;
  input wire [LINKS-1:0] s_stat_link_truncated;
  input wire [LINKS-1:0] s_stat_link_disabled_beat;
  input wire [LINKS-1:0] s_stat_link_framing_error;
  input wire [LINKS-1:0] s_stat_link_tuser_error;
  input wire [LINKS-1:0] s_err_link_quota_overrun;
  input wire [LINKS-1:0] s_err_link_staging_full;
  input wire [PORTS-1:0] s_stat_port_frame;
  input wire [PORTS*BRU_LEN_W-1:0] s_stat_port_bytes;
  input wire [PORTS-1:0] s_stat_port_retx;
  input wire [PORTS*BRU_DEST_W-1:0] s_stat_port_dest;
  input wire [PORTS-1:0] s_stat_port_ack;
  input wire [PORTS-1:0] s_stat_port_ack_dropped;
  input wire [PORTS-1:0] s_stat_port_junk;
  input wire [PORTS-1:0] s_stat_port_bad_checksum;
  input wire [PORTS-1:0] s_stat_port_filtered;
  input wire s_stat_dest_frame;
  input wire [BRU_DEST_W-1:0] s_stat_dest_frame_index;
  input wire s_stat_dest_ack;
  input wire s_stat_dest_ack_ignored;
  input wire [BRU_DEST_W-1:0] s_stat_dest_ack_index;
  input wire s_stat_dest_expiry;
  input wire [BRU_DEST_W-1:0] s_stat_dest_expiry_index;
  input wire s_stat_write_retry;
  input wire s_stat_read_error;
  input wire s_stat_expire_dropped;
  input wire s_err_write_fail;
  input wire s_err_read_fail;
  input wire s_err_unexpected;
  input wire s_event_failover;
  input wire s_event_halted;
  input wire s_stat_dest_backoff;
  input wire [BRU_DEST_W-1:0] s_stat_dest_backoff_index;
  input wire s_stat_arp_request;
  input wire s_stat_arp_reply;
  input wire s_stat_arp_answered;
  input wire s_stat_arp_limited;
  input wire s_err_arp_fail;
  input wire [BRU_DEST_W-1:0] s_err_arp_fail_index;
  input wire s_err_late_expiry;

  // ADDRESS DECODE
  // Rows are aligned to their block size, so row index and word come from address bits.
  function [KIND_W-1:0] row_kind;
    input [ADDRESS_W-1:0] address;
    begin
      if (address >= BRU_PORT_BASE && address < PORT_END) begin
        row_kind = BRU_COMMIT_KIND_PORT;
      end else if (address >= BRU_STREAM_BASE && address < STREAM_END) begin
        row_kind = BRU_COMMIT_KIND_STREAM;
      end else if (address >= BRU_DEST_BASE && address < DEST_END) begin
        row_kind = BRU_COMMIT_KIND_DEST;
      end else begin
        row_kind = BRU_COMMIT_KIND_GLOBAL;
      end
    end
  endfunction

  function [INDEX_W-1:0] row_index;
    input [KIND_W-1:0] kind;
    input [ROW_BITS_W-1:0] row_bits;
    begin
      case (kind)
        BRU_COMMIT_KIND_PORT:
        row_index = {
          {(INDEX_W - PORT_ROW_W) {1'b0}}, row_bits[BRU_PORT_STRIDE_LOG2-ROW_BITS_LSB+:PORT_ROW_W]
        };
        BRU_COMMIT_KIND_STREAM:
        row_index = row_bits[BRU_STREAM_STRIDE_LOG2-ROW_BITS_LSB+:STREAM_ROW_W];
        default:
        row_index = {
          {(INDEX_W - DEST_ROW_W) {1'b0}}, row_bits[BRU_DEST_STRIDE_LOG2-ROW_BITS_LSB+:DEST_ROW_W]
        };
      endcase
    end
  endfunction

  function [SLOT_W-1:0] row_word;
    input [KIND_W-1:0] kind;
    input [SLOT_W-1:0] word_bits;
    begin
      if (kind == BRU_COMMIT_KIND_STREAM) begin
        row_word = {2'b00, word_bits[BRU_STREAM_STRIDE_LOG2-WORD_SHIFT-1:0]};
      end else begin
        row_word = word_bits;
      end
    end
  endfunction

  // A row word that the shadow holds; words past it are live or unmapped.
  function row_stored;
    input [KIND_W-1:0] kind;
    input [INDEX_W-1:0] index;
    input [SLOT_W-1:0] word;
    begin
      case (kind)
        BRU_COMMIT_KIND_PORT: row_stored = word <= PORT_LAST_WORD;
        BRU_COMMIT_KIND_STREAM: row_stored = word <= STREAM_LAST_WORD;
        BRU_COMMIT_KIND_DEST: row_stored = word <= DEST_LAST_WORD && index < DEST_ROW_LIMIT;
        default: row_stored = 1'b0;
      endcase
    end
  endfunction

  // WRITE CHANNEL
  reg write_busy_reg;
  reg write_request_reg;
  reg write_full_reg;
  reg write_waiting_reg;
  reg [ADDRESS_W-1:WORD_SHIFT] write_word_reg;
  reg [WORD_W-1:0] write_data_reg;
  reg bvalid_reg;
  reg [RESP_W-1:0] bresp_reg;
  wire engine_idle;
  wire regs_write_wait;
  wire regs_write_done;

  wire write_accept = !rst && s_axil_awvalid && s_axil_wvalid && !write_busy_reg && engine_idle;
  wire [ADDRESS_W-1:0] write_address = {write_word_reg, {WORD_SHIFT{1'b0}}};
  wire write_global = write_address < GLOBAL_END;
  wire [KIND_W-1:0] write_kind = row_kind(write_address);
  wire [INDEX_W-1:0] write_index = row_index(write_kind, write_address[ROW_BITS_LSB+:ROW_BITS_W]);
  wire [SLOT_W-1:0] write_word = row_word(write_kind, write_address[WORD_SHIFT+:SLOT_W]);
  wire write_row = write_request_reg && write_full_reg && row_stored(
      write_kind, write_index, write_word
  );
  wire regs_write = write_request_reg && write_full_reg && write_global;
  wire write_finish = write_request_reg ? !(regs_write && regs_write_wait) :
      (write_waiting_reg && regs_write_done);

  always @(posedge clk) begin
    if (rst) begin
      write_busy_reg <= 1'b0;
      write_request_reg <= 1'b0;
      write_waiting_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= BRU_RESP_OKAY;
    end else begin
      write_request_reg <= write_accept;
      if (write_accept) begin
        write_busy_reg <= 1'b1;
      end else if (bvalid_reg && s_axil_bready) begin
        write_busy_reg <= 1'b0;
      end
      if (write_request_reg) begin
        write_waiting_reg <= regs_write && regs_write_wait;
      end else if (regs_write_done) begin
        write_waiting_reg <= 1'b0;
      end
      if (write_finish) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= (write_request_reg && !write_full_reg) ? BRU_RESP_SLVERR : BRU_RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (write_accept) begin
      write_word_reg <= s_axil_awaddr[ADDRESS_W-1:WORD_SHIFT];
      write_data_reg <= s_axil_wdata;
      write_full_reg <= &s_axil_wstrb;
    end
  end

  // READ CHANNEL
  reg read_busy_reg;
  reg read_request_reg;
  reg read_waiting_reg;
  reg [ADDRESS_W-1:WORD_SHIFT] read_word_reg;
  reg rvalid_reg;
  reg [WORD_W-1:0] rdata_reg;
  wire [WORD_W-1:0] regs_read_data;
  wire rows_read_done;
  wire [WORD_W-1:0] rows_read_data;
  wire stats_read_done;
  wire [WORD_W-1:0] stats_read_data;

  wire read_accept = !rst && s_axil_arvalid && !read_busy_reg;
  wire [ADDRESS_W-1:0] read_address = {read_word_reg, {WORD_SHIFT{1'b0}}};
  wire read_global = read_address < GLOBAL_END;
  wire read_stats = read_address >= STATS_BASE && read_address < STATS_END;
  wire [KIND_W-1:0] read_kind = row_kind(read_address);
  wire [INDEX_W-1:0] read_index = row_index(read_kind, read_address[ROW_BITS_LSB+:ROW_BITS_W]);
  wire [SLOT_W-1:0] read_word = row_word(read_kind, read_address[WORD_SHIFT+:SLOT_W]);
  wire read_row = read_request_reg && row_stored(read_kind, read_index, read_word);
  wire read_slow = read_row || (read_request_reg && read_stats);

  // Live destination words
  wire [DEST_INDEX_W-1:0] live_dest = read_index[DEST_INDEX_W-1:0];
  wire read_live = read_kind == BRU_COMMIT_KIND_DEST && read_word >= DEST_STATUS_WORD &&
      read_index < DEST_ROW_LIMIT;
  reg [WORD_W-1:0] live_data;

  always @* begin
    live_data = {WORD_W{1'b0}};
    if (read_word == DEST_STATUS_WORD) begin
      live_data[BRU_DEST_STATUS_STATE_LSB+:STATE_W] = s_dest_state[live_dest*STATE_W+:STATE_W];
      live_data[BRU_DEST_STATUS_RESOLVED_LSB] = s_dest_resolved[live_dest];
      live_data[BRU_DEST_STATUS_PORT_PENDING_LSB] = m_dest_port_pending[live_dest];
      live_data[BRU_DEST_STATUS_NOCOPY_LSB] = s_dest_nocopy[live_dest];
      live_data[BRU_DEST_STATUS_EPOCH_LSB+:BRU_EPOCH_W] =
          s_dest_epoch[live_dest*BRU_EPOCH_W+:BRU_EPOCH_W];
    end else if (read_word == DEST_BASE_WORD) begin
      live_data = s_dest_base[live_dest*BRU_SEQ_W+:BRU_SEQ_W];
    end else begin
      live_data = s_dest_next[live_dest*BRU_SEQ_W+:BRU_SEQ_W];
    end
  end

  wire [WORD_W-1:0] fast_data = read_global ? regs_read_data :
      (read_live ? live_data : {WORD_W{1'b0}});
  wire read_finish = (read_request_reg && !read_slow) ||
      (read_waiting_reg && (rows_read_done || stats_read_done));

  always @(posedge clk) begin
    if (rst) begin
      read_busy_reg <= 1'b0;
      read_request_reg <= 1'b0;
      read_waiting_reg <= 1'b0;
      rvalid_reg <= 1'b0;
    end else begin
      read_request_reg <= read_accept;
      if (read_accept) begin
        read_busy_reg <= 1'b1;
      end else if (rvalid_reg && s_axil_rready) begin
        read_busy_reg <= 1'b0;
      end
      if (read_request_reg) begin
        read_waiting_reg <= read_slow;
      end else if (rows_read_done || stats_read_done) begin
        read_waiting_reg <= 1'b0;
      end
      if (read_finish) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_accept) begin
      read_word_reg <= s_axil_araddr[ADDRESS_W-1:WORD_SHIFT];
    end
    if (read_finish) begin
      rdata_reg <= read_request_reg ? fast_data : (rows_read_done ? rows_read_data :
          stats_read_data);
    end
  end

  // AXI4-LITE OUTPUTS
  // Ready outputs come from the valids in the same cycle, so an access in the first
  // cycle after reset is taken. Every ready and valid output is held low in reset.
  assign s_axil_awready = write_accept;
  assign s_axil_wready  = write_accept;
  assign s_axil_bvalid  = bvalid_reg && !rst;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = read_accept;
  assign s_axil_rvalid  = rvalid_reg && !rst;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = BRU_RESP_OKAY;

  // GLOBAL REGISTERS
  // The loss monitor reports only the halts it requests. The tracker halts a destination itself
  // when a needed frame has no copy, so INT_STATUS.HALTED also follows each rise of its no-copy
  // bits.
  reg [NUM_DESTS-1:0] dest_nocopy_reg;
  wire halt_entered = |(s_dest_nocopy & ~dest_nocopy_reg);

  always @(posedge clk) begin
    if (rst) begin
      dest_nocopy_reg <= {NUM_DESTS{1'b0}};
    end else begin
      dest_nocopy_reg <= s_dest_nocopy;
    end
  end

  wire commit_valid;
  wire [KIND_W-1:0] commit_kind;
  wire [INDEX_W-1:0] commit_index;
  wire outcome_valid;
  wire outcome_refused;
  wire [BRU_REFUSE_W-1:0] outcome_reason;
  wire outcome_deferred;

  bru_ctrl_regs #(
      .NUM_DESTS(NUM_DESTS),
      .CLK_MHZ  (CLK_MHZ)
  ) regs (
      .clk                 (clk),
      .rst                 (rst),
      .write_valid         (regs_write),
      .write_offset        (write_address[OFFSET_W-1:0]),
      .write_data          (write_data_reg),
      .write_wait          (regs_write_wait),
      .write_done          (regs_write_done),
      .read_offset         (read_address[OFFSET_W-1:0]),
      .read_data           (regs_read_data),
      .commit_valid        (commit_valid),
      .commit_kind         (commit_kind),
      .commit_index        (commit_index),
      .outcome_valid       (outcome_valid),
      .outcome_refused     (outcome_refused),
      .outcome_reason      (outcome_reason),
      .outcome_deferred    (outcome_deferred),
      .dest_port_pending   (m_dest_port_pending),
      .s_fill_done         (s_fill_done),
      .s_dest_state        (s_dest_state),
      .s_link_truncated    (s_stat_link_truncated),
      .s_link_disabled_beat(s_stat_link_disabled_beat),
      .s_link_framing_error(s_stat_link_framing_error),
      .s_link_quota_overrun(s_err_link_quota_overrun),
      .s_link_staging_full (s_err_link_staging_full),
      .s_write_fail        (s_err_write_fail),
      .s_read_fail         (s_err_read_fail),
      .s_unexpected        (s_err_unexpected),
      .s_failover          (s_event_failover),
      .s_halted            (s_event_halted || halt_entered),
      .s_backoff           (s_stat_dest_backoff),
      .s_arp_resolved      (s_stat_arp_reply),
      .s_arp_fail          (s_err_arp_fail),
      .s_late_expiry       (s_err_late_expiry),
      .cfg_global_enable   (cfg_global_enable),
      .cfg_payload_size    (cfg_payload_size),
      .cfg_slot_size_log2  (cfg_slot_size_log2),
      .cfg_dram_base       (cfg_dram_base),
      .cfg_skid_bytes      (cfg_skid_bytes),
      .cfg_xoff_hysteresis (cfg_xoff_hysteresis),
      .cfg_tick_prescale   (cfg_tick_prescale),
      .cfg_local_udp_port  (cfg_local_udp_port),
      .cfg_mem_write_weight(cfg_mem_write_weight),
      .cfg_mem_read_weight (cfg_mem_read_weight),
      .cfg_junk_rate       (cfg_junk_rate),
      .cfg_arp_rate        (cfg_arp_rate),
      .cfg_arp_retry_us    (cfg_arp_retry_us),
      .cfg_arp_refresh_ms  (cfg_arp_refresh_ms),
      .cfg_arp_attempts    (cfg_arp_attempts),
      .m_tick              (m_tick),
      .m_time_us           (m_time_us),
      .irq                 (irq)
  );

  // SHADOW AND ACTIVE ROWS
  wire [PORTS*PORT_WORDS*WORD_W-1:0] port_rows;
  wire stream_read_valid;
  wire [STREAM_ROW_W-1:0] stream_read_index;
  wire [STREAM_WORDS*WORD_W-1:0] stream_read_data;
  wire dest_read_valid;
  wire [DEST_INDEX_W-1:0] dest_read_index;
  wire [QUAD_W-1:0] dest_read_quad;
  wire [BANKS*WORD_W-1:0] dest_read_data;
  wire swap_valid;
  wire [DEST_INDEX_W-1:0] swap_index;
  wire [BANKS*WORD_W-1:0] swap_data;
  wire active_dest_read_valid;
  wire [DEST_INDEX_W-1:0] active_dest_read_index;
  wire [DEST_WORDS*WORD_W-1:0] active_dest_read_data;
  wire active_dest_write_valid;
  wire [DEST_INDEX_W-1:0] active_dest_write_index;
  wire [DEST_WORDS*WORD_W-1:0] active_dest_write_data;

  bru_ctrl_rows #(
      .NUM_DESTS(NUM_DESTS)
  ) rows (
      .clk                      (clk),
      .rst                      (rst),
      .write_valid              (write_row),
      .write_kind               (write_kind),
      .write_index              (write_index),
      .write_word               (write_word),
      .write_data               (write_data_reg),
      .read_valid               (read_row),
      .read_kind                (read_kind),
      .read_index               (read_index),
      .read_word                (read_word),
      .read_done                (rows_read_done),
      .read_data                (rows_read_data),
      .port_rows                (port_rows),
      .stream_read_valid        (stream_read_valid),
      .stream_read_index        (stream_read_index),
      .stream_read_data         (stream_read_data),
      .dest_read_valid          (dest_read_valid),
      .dest_read_index          (dest_read_index),
      .dest_read_quad           (dest_read_quad),
      .dest_read_data           (dest_read_data),
      .swap_valid               (swap_valid),
      .swap_index               (swap_index),
      .swap_data                (swap_data),
      .active_dest_read_valid   (active_dest_read_valid),
      .active_dest_read_index   (active_dest_read_index),
      .active_dest_read_data    (active_dest_read_data),
      .active_dest_write_valid  (active_dest_write_valid),
      .active_dest_write_index  (active_dest_write_index),
      .active_dest_write_data   (active_dest_write_data)
  );

  // COMMIT ENGINE
  bru_ctrl_commit #(
      .NUM_DESTS          (NUM_DESTS),
      .FRAME_STATE_ENTRIES(FRAME_STATE_ENTRIES),
      .STAGING_PAGES      (STAGING_PAGES)
  ) commit (
      .clk                      (clk),
      .rst                      (rst),
      .commit_valid             (commit_valid),
      .commit_kind              (commit_kind),
      .commit_index             (commit_index),
      .outcome_valid            (outcome_valid),
      .outcome_refused          (outcome_refused),
      .outcome_reason           (outcome_reason),
      .outcome_deferred         (outcome_deferred),
      .idle                     (engine_idle),
      .port_rows                (port_rows),
      .stream_read_valid        (stream_read_valid),
      .stream_read_index        (stream_read_index),
      .stream_read_data         (stream_read_data),
      .dest_read_valid          (dest_read_valid),
      .dest_read_index          (dest_read_index),
      .dest_read_quad           (dest_read_quad),
      .dest_read_data           (dest_read_data),
      .swap_valid               (swap_valid),
      .swap_index               (swap_index),
      .swap_data                (swap_data),
      .active_dest_read_valid   (active_dest_read_valid),
      .active_dest_read_index   (active_dest_read_index),
      .active_dest_read_data    (active_dest_read_data),
      .active_dest_write_valid  (active_dest_write_valid),
      .active_dest_write_index  (active_dest_write_index),
      .active_dest_write_data   (active_dest_write_data),
      .s_dest_state             (s_dest_state),
      .s_dest_epoch             (s_dest_epoch),
      .s_dest_busy              (s_dest_busy),
      .s_stream_held            (s_stream_held),
      .s_failover_valid         (s_failover_valid),
      .s_failover_dest          (s_failover_dest),
      .s_restart_taken_valid    (s_restart_taken_valid),
      .s_restart_taken_dest     (s_restart_taken_dest),
      .s_restart_refused_valid  (s_restart_refused_valid),
      .s_restart_refused_dest   (s_restart_refused_dest),
      .s_payload_size           (cfg_payload_size),
      .s_skid_bytes             (cfg_skid_bytes),
      .s_xoff_hysteresis        (cfg_xoff_hysteresis),
      .cfg_port_enable          (cfg_port_enable),
      .cfg_port_rate_25g        (cfg_port_rate_25g),
      .cfg_port_retx_share      (cfg_port_retx_share),
      .cfg_port_mac             (cfg_port_mac),
      .cfg_port_ip              (cfg_port_ip),
      .cfg_stream_we            (cfg_stream_we),
      .cfg_stream_index         (cfg_stream_index),
      .cfg_stream_enable        (cfg_stream_enable),
      .cfg_stream_dest          (cfg_stream_dest),
      .cfg_stream_quota         (cfg_stream_quota),
      .cfg_dest_we              (cfg_dest_we),
      .cfg_dest_index           (cfg_dest_index),
      .cfg_dest_enable          (cfg_dest_enable),
      .cfg_dest_port            (cfg_dest_port),
      .cfg_dest_server_ip       (cfg_dest_server_ip),
      .cfg_dest_server_mac      (cfg_dest_server_mac),
      .cfg_dest_server_udp      (cfg_dest_server_udp),
      .cfg_dest_standby_ip      (cfg_dest_standby_ip),
      .cfg_dest_standby_mac     (cfg_dest_standby_mac),
      .cfg_dest_standby_valid   (cfg_dest_standby_valid),
      .cfg_dest_weight          (cfg_dest_weight),
      .cfg_dest_quota           (cfg_dest_quota),
      .cfg_dest_region_base     (cfg_dest_region_base),
      .cfg_dest_region_log2     (cfg_dest_region_log2),
      .cfg_dest_window_limit    (cfg_dest_window_limit),
      .cfg_dest_start_seq       (cfg_dest_start_seq),
      .cfg_dest_rto_min         (cfg_dest_rto_min),
      .cfg_dest_rto_max         (cfg_dest_rto_max),
      .cfg_dest_retry_limit     (cfg_dest_retry_limit),
      .cfg_dest_backoff_cap     (cfg_dest_backoff_cap),
      .cfg_dest_intake_rate     (cfg_dest_intake_rate),
      .cfg_dest_intake_burst    (cfg_dest_intake_burst),
      .cfg_dest_loss_backoff    (cfg_dest_loss_backoff),
      .cfg_dest_loss_dead       (cfg_dest_loss_dead),
      .cfg_dest_epoch           (cfg_dest_epoch),
      .cfg_dest_retx_rate       (cfg_dest_retx_rate),
      .cfg_dest_restart         (cfg_dest_restart),
      .cfg_dest_server_parity   (cfg_dest_server_parity),
      .m_dest_port_pending      (m_dest_port_pending)
  );

  // STATISTICS
  bru_stats #(
      .NUM_DESTS(NUM_DESTS)
  ) stats (
      .clk                      (clk),
      .rst                      (rst),
      .read_valid               (read_request_reg && read_stats),
      .read_address             (read_address),
      .read_done                (stats_read_done),
      .read_data                (stats_read_data),
      .s_stat_link_event        (s_stat_link_event),
      .s_stat_link_truncated    (s_stat_link_truncated),
      .s_stat_link_disabled_beat(s_stat_link_disabled_beat),
      .s_stat_link_framing_error(s_stat_link_framing_error),
      .s_stat_link_tuser_error  (s_stat_link_tuser_error),
      .s_stat_port_frame        (s_stat_port_frame),
      .s_stat_port_bytes        (s_stat_port_bytes),
      .s_stat_port_retx         (s_stat_port_retx),
      .s_stat_port_dest         (s_stat_port_dest),
      .s_stat_port_ack          (s_stat_port_ack),
      .s_stat_port_ack_dropped  (s_stat_port_ack_dropped),
      .s_stat_port_junk         (s_stat_port_junk),
      .s_stat_port_bad_checksum (s_stat_port_bad_checksum),
      .s_stat_port_filtered     (s_stat_port_filtered),
      .s_stat_dest_frame        (s_stat_dest_frame),
      .s_stat_dest_frame_index  (s_stat_dest_frame_index),
      .s_stat_dest_ack          (s_stat_dest_ack),
      .s_stat_dest_ack_ignored  (s_stat_dest_ack_ignored),
      .s_stat_dest_ack_index    (s_stat_dest_ack_index),
      .s_stat_dest_expiry       (s_stat_dest_expiry),
      .s_stat_dest_expiry_index (s_stat_dest_expiry_index),
      .s_stat_write_retry       (s_stat_write_retry),
      .s_stat_write_fail        (s_err_write_fail),
      .s_stat_read_error        (s_stat_read_error),
      .s_stat_unexpected        (s_err_unexpected),
      .s_stat_expire_dropped    (s_stat_expire_dropped),
      .s_stat_dead_report       (s_event_failover),
      .s_stat_failover          (s_failover_valid),
      .s_stat_failover_index    (s_failover_dest),
      .s_stat_halt              (s_event_halted),
      .s_stat_backoff           (s_stat_dest_backoff),
      .s_stat_backoff_index     (s_stat_dest_backoff_index),
      .s_stat_late_expiry       (s_err_late_expiry),
      .s_stat_arp_request       (s_stat_arp_request),
      .s_stat_arp_reply         (s_stat_arp_reply),
      .s_stat_arp_answered      (s_stat_arp_answered),
      .s_stat_arp_limited       (s_stat_arp_limited),
      .s_stat_arp_fail          (s_err_arp_fail),
      .s_stat_arp_fail_index    (s_err_arp_fail_index)
  );

endmodule
