// Four-port reliable-UDP readout engine.
module bru_top #(
    parameter NUM_DESTS = 32,
    parameter NUM_SLOTS = 16384,
    parameter FRAME_STATE_ENTRIES = 16384,
    parameter STAGING_PAGES = 256,
    parameter CLK_MHZ = 533
) (
    input wire clk,
    input wire rst,

    // input links
    input  wire [  3:0] s_link_tvalid,
    output wire [  3:0] s_link_tready,
    input  wire [255:0] s_link_tdata,
    input  wire [ 31:0] s_link_tkeep,
    input  wire [  3:0] s_link_tlast,
    input  wire [ 15:0] s_link_tdest,
    input  wire [  3:0] s_link_tuser,
    output wire [ 63:0] m_xoff,

    // MAC transmit
    output wire [  3:0] m_mac_tx_tvalid,
    input  wire [  3:0] m_mac_tx_tready,
    output wire [255:0] m_mac_tx_tdata,
    output wire [ 31:0] m_mac_tx_tkeep,
    output wire [  3:0] m_mac_tx_tlast,

    // MAC receive
    input  wire [  3:0] s_mac_rx_tvalid,
    output wire [  3:0] s_mac_rx_tready,
    input  wire [255:0] s_mac_rx_tdata,
    input  wire [ 31:0] s_mac_rx_tkeep,
    input  wire [  3:0] s_mac_rx_tlast,
    input  wire [  3:0] s_mac_rx_tuser,

    // DRAM
    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // control
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq
);

  `include "bru_defs.vh"
  `include "bru_regs.vh"

  localparam LINKS = 4;
  localparam PORTS = 4;
  localparam STREAMS = 64;
  localparam LINK_STREAMS = 16;
  localparam TDEST_W = 4;
  localparam SHIFT_W = 3;
  localparam MAC_W = 48;
  localparam IP_W = 32;
  localparam UDP_W = 16;
  localparam LANES = 4;
  localparam QUEUE_WORDS = 576;
  localparam QUEUE_FRAMES = 32;
  localparam CREDIT_W = 9;
  localparam RTO_W = 16;
  localparam ARP_FRAME_W = 512;
  localparam ARP_LENGTH_W = 7;
  localparam DEST_CODES = 1 << BRU_DEST_W;
  localparam [BRU_LEN_W-1:0] FRAME_HEADER_BYTES = 14'd74;

  genvar unit;

  /* verilator lint_off PINCONNECTEMPTY */

  // CONFIGURATION
  wire cfg_global_enable;
  wire [BRU_LEN_W-1:0] cfg_payload_size;
  wire [BRU_GLOBAL_SLOT_SIZE_LOG2_WIDTH-1:0] cfg_slot_size_log2;
  wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  wire [BRU_GLOBAL_SKID_BYTES_WIDTH-1:0] cfg_skid_bytes;
  wire [BRU_GLOBAL_XOFF_HYSTERESIS_BYTES_WIDTH-1:0] cfg_xoff_hysteresis;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BRU_GLOBAL_TICK_PRESCALE_CYCLES_WIDTH-1:0] cfg_tick_prescale;  // used inside bru_ctrl only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UDP_W-1:0] cfg_local_udp_port;
  wire [BRU_GLOBAL_MEM_WEIGHT_WRITE_WIDTH-1:0] cfg_mem_write_weight;
  wire [BRU_GLOBAL_MEM_WEIGHT_READ_WIDTH-1:0] cfg_mem_read_weight;
  wire [BRU_GLOBAL_RATE_LIMIT_JUNK_WIDTH-1:0] cfg_junk_rate;
  wire [BRU_GLOBAL_RATE_LIMIT_ARP_WIDTH-1:0] cfg_arp_rate;
  wire [BRU_GLOBAL_ARP_TIMING_RETRY_US_WIDTH-1:0] cfg_arp_retry_us;
  wire [BRU_GLOBAL_ARP_TIMING_REFRESH_MS_WIDTH-1:0] cfg_arp_refresh_ms;
  wire [BRU_GLOBAL_ARP_ATTEMPTS_COUNT_WIDTH-1:0] cfg_arp_attempts;
  wire [PORTS-1:0] cfg_port_enable;
  wire [PORTS-1:0] cfg_port_rate_25g;
  wire [PORTS*BRU_PORT_CTRL_RETX_SHARE_WIDTH-1:0] cfg_port_retx_share;
  wire [PORTS*MAC_W-1:0] cfg_port_mac;
  wire [PORTS*IP_W-1:0] cfg_port_ip;
  wire cfg_stream_we;
  wire [BRU_STREAM_W-1:0] cfg_stream_index;
  wire cfg_stream_enable;
  wire [BRU_DEST_W-1:0] cfg_stream_dest;
  wire [BRU_STREAM_QUOTA_BYTES_WIDTH-1:0] cfg_stream_quota;
  wire cfg_dest_we;
  wire [BRU_DEST_W-1:0] cfg_dest_index;
  wire cfg_dest_enable;
  wire [BRU_PORT_W-1:0] cfg_dest_port;
  wire [IP_W-1:0] cfg_dest_server_ip;
  wire [MAC_W-1:0] cfg_dest_server_mac;
  wire [UDP_W-1:0] cfg_dest_server_udp;
  wire [IP_W-1:0] cfg_dest_standby_ip;
  wire [MAC_W-1:0] cfg_dest_standby_mac;
  wire cfg_dest_standby_valid;
  wire [BRU_DEST_WEIGHT_WEIGHT_WIDTH-1:0] cfg_dest_weight;
  wire [BRU_DEST_WINDOW_QUOTA_WIDTH-1:0] cfg_dest_quota;
  wire [BRU_DEST_REGION_BASE_WIDTH-1:0] cfg_dest_region_base;
  wire [BRU_DEST_REGION_LOG2_WIDTH-1:0] cfg_dest_region_log2;
  wire [BRU_DEST_WINDOW_LIMIT_WIDTH-1:0] cfg_dest_window_limit;
  wire [BRU_SEQ_W-1:0] cfg_dest_start_seq;
  wire [BRU_DEST_RTO_MIN_WIDTH-1:0] cfg_dest_rto_min;
  wire [BRU_DEST_RTO_MAX_WIDTH-1:0] cfg_dest_rto_max;
  wire [BRU_DEST_CTRL_RETRY_LIMIT_WIDTH-1:0] cfg_dest_retry_limit;
  wire [BRU_DEST_CTRL_BACKOFF_CAP_WIDTH-1:0] cfg_dest_backoff_cap;
  wire [BRU_DEST_INTAKE_RATE_WIDTH-1:0] cfg_dest_intake_rate;
  wire [BRU_DEST_INTAKE_BURST_WIDTH-1:0] cfg_dest_intake_burst;
  wire [BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH-1:0] cfg_dest_loss_backoff;
  wire [BRU_DEST_WEIGHT_LOSS_DEAD_WIDTH-1:0] cfg_dest_loss_dead;
  wire [BRU_EPOCH_W-1:0] cfg_dest_epoch;
  wire [BRU_DEST_STANDBY_MAC_HI_RETX_RATE_WIDTH-1:0] cfg_dest_retx_rate;
  wire cfg_dest_restart;
  wire cfg_dest_server_parity;
  wire tick;
  wire [BRU_TIME_W-1:0] time_us;

  // INGRESS TO SPLICER
  // An ingress gives a ready bit for every destination code, and codes from NUM_DESTS up are
  // never configured.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINKS*DEST_CODES-1:0] link_code_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINKS*NUM_DESTS-1:0] link_dest_ready;
  wire [STREAMS-1:0] link_stream_held;
  wire [STREAMS-1:0] link_stream_ready;
  wire [STREAMS*BRU_DEST_W-1:0] link_stream_dest;
  wire [LINKS-1:0] link_cut_valid;
  wire [LINKS-1:0] link_cut_ready;
  wire [TDEST_W-1:0] link_cut_stream;
  wire [LINKS-1:0] link_frag_valid;
  wire [LINKS*BRU_LEN_W-1:0] link_frag_length;
  wire [LINKS-1:0] link_frag_first;
  wire [LINKS-1:0] link_frag_last;
  wire [LINKS-1:0] link_frag_trunc;
  wire [LINKS-1:0] link_frag_error;
  wire [LINKS*SHIFT_W-1:0] link_frag_shift;
  wire [LINKS-1:0] link_data_valid;
  wire [LINKS-1:0] link_data_ready;
  wire [LINKS*BRU_DATA_W-1:0] link_data;
  wire [LINKS-1:0] link_data_last;
  wire [LINKS-1:0] stat_link_event;
  wire [LINKS-1:0] stat_link_truncated;
  wire [LINKS-1:0] stat_link_disabled_beat;
  wire [LINKS-1:0] stat_link_framing_error;
  wire [LINKS-1:0] stat_link_tuser_error;
  wire [LINKS-1:0] err_link_quota_overrun;
  wire [LINKS-1:0] err_link_staging_full;

  // SCHEDULERS AND SPLICER
  wire [PORTS-1:0] cut_valid;
  wire [PORTS-1:0] cut_ready;
  wire [PORTS*BRU_DEST_W-1:0] cut_dest;
  wire [PORTS-1:0] cut_done_valid;
  wire cut_done_ok;
  wire [BRU_DEST_W-1:0] cut_done_dest;
  wire [BRU_LEN_W-1:0] cut_done_length;
  wire [NUM_DESTS-1:0] dest_ready;
  wire [NUM_DESTS-1:0] dest_resolved;
  wire [PORTS-1:0] queue_credit_valid;
  wire [PORTS*CREDIT_W-1:0] queue_credit_words;
  wire [PORTS-1:0] retx_sent_valid;
  wire [PORTS*BRU_LEN_W-1:0] retx_sent_length;

  // SLOTS AND SEQUENCE NUMBERS
  wire alloc_valid;
  wire alloc_ready;
  wire [BRU_DEST_W-1:0] alloc_dest;
  wire alloc_rsp_valid;
  wire alloc_rsp_ok;
  wire [BRU_SLOT_W-1:0] alloc_rsp_slot;
  wire alloc_cancel_valid;
  wire [BRU_SLOT_W-1:0] alloc_cancel_slot;
  wire reserve_valid;
  wire reserve_ready;
  wire [BRU_DEST_W-1:0] reserve_dest;
  wire reserve_rsp_valid;
  wire reserve_rsp_ok;
  wire [BRU_SEQ_W-1:0] reserve_rsp_seq;
  wire [BRU_EPOCH_W-1:0] reserve_rsp_epoch;
  wire [BRU_POS_W-1:0] reserve_rsp_pos;
  wire record_valid;
  wire record_ready;
  wire [BRU_DEST_W-1:0] record_dest;
  wire [BRU_SEQ_W-1:0] record_seq;
  wire [BRU_SLOT_W-1:0] record_slot;
  wire [BRU_LEN_W-1:0] record_length;
  wire [NUM_DESTS-1:0] dest_quota_room;
  wire [NUM_DESTS-1:0] dest_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_DESTS*BRU_DEST_WINDOW_QUOTA_WIDTH-1:0] dest_occupancy;  // read by the testbench
  /* verilator lint_on UNUSEDSIGNAL */
  wire fill_done;
  wire timer_cancel_valid;
  wire timer_cancel_ready;
  wire [BRU_SLOT_W-1:0] timer_cancel_slot;

  // NEW FRAMES
  wire frame_data_valid;
  wire frame_data_ready;
  wire [BRU_DATA_W-1:0] frame_data;
  wire frame_data_last;
  wire frame_desc_valid;
  wire frame_desc_ready;
  wire [BRU_DATA_W-1:0] frame_desc;
  wire [BRU_PORT_W-1:0] frame_port;
  wire wbuf_data_valid;
  wire wbuf_data_ready;
  wire [BRU_DATA_W:0] wbuf_data;
  wire wbuf_desc_valid;
  wire wbuf_desc_ready;
  wire [BRU_DATA_W-1:0] wbuf_desc;
  wire queue_data_valid;
  wire queue_data_ready;
  wire [BRU_DATA_W:0] queue_data;
  wire queue_desc_valid;
  wire queue_desc_ready;
  wire [BRU_DATA_W-1:0] queue_desc;
  wire [PORTS-1:0] new_data_ready;
  wire [PORTS-1:0] new_desc_ready;
  wire wbuf_room;

  // DRAM COPIES AND RETRANSMISSION
  wire write_done_valid;
  wire [BRU_SLOT_W-1:0] write_done_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire write_done_nocopy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire nocopy_valid;
  wire nocopy_ready;
  wire [BRU_DEST_W-1:0] nocopy_dest;
  wire [BRU_POS_W-1:0] nocopy_pos;
  wire [BRU_SLOT_W-1:0] nocopy_slot;
  wire nocopy_write;
  wire nocopy_taken_valid;
  wire [BRU_SLOT_W-1:0] nocopy_taken_slot;
  wire nocopy_taken_write;
  wire read_valid;
  wire read_ready;
  wire [BRU_PORT_W-1:0] read_port;
  wire [BRU_SLOT_W-1:0] read_slot;
  wire [BRU_DEST_W-1:0] read_dest;
  wire [BRU_SEQ_W-1:0] read_seq;
  wire [BRU_LEN_W-1:0] read_length;
  wire [BRU_EPOCH_W-1:0] read_epoch;
  wire [BRU_POS_W-1:0] read_pos;
  wire [BRU_RETRY_W-1:0] read_retries;
  wire read_ref_valid;
  wire [BRU_SLOT_W-1:0] read_ref_slot;
  wire [PORTS-1:0] read_drop_valid;
  wire [PORTS*BRU_SLOT_W-1:0] read_drop_slot;
  wire read_return_valid;
  wire [BRU_SLOT_W-1:0] read_return_slot;
  wire [NUM_DESTS-1:0] dest_reading;
  wire [PORTS*NUM_DESTS-1:0] dest_pop_allow;
  wire [NUM_DESTS-1:0] dest_pop_hold = ~(dest_pop_allow[0*NUM_DESTS+:NUM_DESTS] |
      dest_pop_allow[1*NUM_DESTS+:NUM_DESTS] | dest_pop_allow[2*NUM_DESTS+:NUM_DESTS] |
      dest_pop_allow[3*NUM_DESTS+:NUM_DESTS]);
  wire [PORTS-1:0] retx_room;
  wire [PORTS-1:0] retx_desc_valid;
  wire [PORTS-1:0] retx_desc_ready;
  wire [PORTS*BRU_DATA_W-1:0] retx_desc;
  wire [PORTS-1:0] retx_data_valid;
  wire [PORTS-1:0] retx_data_ready;
  wire [PORTS*BRU_DATA_W-1:0] retx_data;
  wire [PORTS-1:0] retx_data_last;
  wire err_write;
  wire err_read;
  wire err_read_fail;
  wire err_unexpected;
  wire stat_write_retry;

  // ACKNOWLEDGMENTS
  wire [PORTS-1:0] ack_valid;
  wire [PORTS-1:0] ack_ready;
  wire [PORTS*BRU_DEST_W-1:0] ack_dest;
  wire [PORTS*BRU_EPOCH_W-1:0] ack_epoch;
  wire [PORTS*BRU_SEQ_W-1:0] ack_cum;
  wire [PORTS*BRU_SEQ_W-1:0] ack_trigger;
  wire [PORTS*BRU_BITMAP_W-1:0] ack_bitmap;
  wire [PORTS*BRU_TIME_W-1:0] ack_echo;
  wire [LANES-1:0] release_valid;
  wire [LANES*BRU_SLOT_W-1:0] release_slot;
  wire [LANES*BRU_DEST_W-1:0] release_dest;
  wire [NUM_DESTS-1:0] dest_window_room;
  wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  wire [NUM_DESTS*BRU_EPOCH_W-1:0] dest_epoch;
  wire [NUM_DESTS-1:0] dest_halted;
  wire [NUM_DESTS-1:0] dest_nocopy;
  wire stat_ack;
  wire stat_ack_ignored;
  wire stat_expire_dropped;
  wire [BRU_DEST_W-1:0] stat_window_dest;
  wire stat_expiry;
  wire [BRU_DEST_W-1:0] stat_expiry_dest;
  wire [NUM_DESTS*BRU_DEST_STATE_W-1:0] dest_state;
  wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_next;
  wire rtt_valid;
  wire [BRU_DEST_W-1:0] rtt_dest;
  wire [BRU_TIME_W-1:0] rtt_echo;

  // TIMERS
  wire [PORTS-1:0] arm_valid;
  wire [PORTS-1:0] arm_ready;
  wire [PORTS*BRU_SLOT_W-1:0] arm_slot;
  wire [PORTS*BRU_DEST_W-1:0] arm_dest;
  wire [PORTS*BRU_POS_W-1:0] arm_pos;
  wire [PORTS*BRU_EPOCH_W-1:0] arm_epoch;
  wire [PORTS*BRU_RETRY_W-1:0] arm_retries;
  wire expire_valid;
  wire expire_ready;
  wire [BRU_SLOT_W-1:0] expire_slot;
  wire [BRU_DEST_W-1:0] expire_dest;
  wire [BRU_POS_W-1:0] expire_pos;
  wire [BRU_EPOCH_W-1:0] expire_epoch;
  wire err_late_expiry;
  wire timer_ready;
  wire [NUM_DESTS*RTO_W-1:0] dest_rto;
  wire [NUM_DESTS*RTO_W-1:0] dest_srtt;
  wire [NUM_DESTS-1:0] dest_srtt_valid;

  // LOSS AND FAILOVER
  wire dead_valid;
  wire [BRU_DEST_W-1:0] dead_dest;
  wire [BRU_EPOCH_W-1:0] dead_epoch;
  wire [NUM_DESTS*BRU_DEST_INTAKE_RATE_WIDTH-1:0] dest_intake_rate;
  wire failover_valid;
  wire [BRU_DEST_W-1:0] failover_dest;
  wire replay_valid;
  wire replay_ready;
  wire [BRU_DEST_W-1:0] replay_dest;
  wire replay_restart;
  wire halt_valid;
  wire halt_ready;
  wire [BRU_DEST_W-1:0] halt_dest;
  wire [BRU_EPOCH_W-1:0] halt_epoch;
  wire session_valid;
  wire [BRU_DEST_W-1:0] session_dest;
  wire restart_taken_valid;
  wire [BRU_DEST_W-1:0] restart_taken_dest;
  wire restart_refused_valid;
  wire [BRU_DEST_W-1:0] restart_refused_dest;
  wire event_failover;
  wire event_halted;
  wire stat_backoff;
  wire [BRU_DEST_W-1:0] stat_backoff_dest;

  // ARP
  wire [PORTS-1:0] arp_valid;
  wire [PORTS-1:0] arp_ready;
  wire [PORTS*ARP_FRAME_W-1:0] arp_frame;
  wire [PORTS*ARP_LENGTH_W-1:0] arp_length;
  wire [PORTS-1:0] ctl_tvalid;
  wire [PORTS-1:0] ctl_tready;
  wire [PORTS*BRU_MAC_W-1:0] ctl_tdata;
  wire [PORTS*BRU_MAC_BYTES-1:0] ctl_tkeep;
  wire [PORTS-1:0] ctl_tlast;
  wire mac_update_valid;
  wire [BRU_DEST_W-1:0] mac_update_dest;
  wire [MAC_W-1:0] mac_update_mac;
  wire [IP_W-1:0] mac_update_ip;
  wire stat_arp_request;
  wire stat_arp_reply;
  wire stat_arp_answered;
  wire stat_arp_limited;
  wire err_arp_fail;
  wire [BRU_DEST_W-1:0] err_arp_fail_dest;

  // PORT CHANGES
  // A destination whose port change waits gets no new cut or pop on either port. The change
  // waits until no cut, read or queued frame of the destination is left on the old port.
  wire [NUM_DESTS-1:0] dest_port_pending;
  wire [PORTS*NUM_DESTS-1:0] dest_cut_busy;
  wire [PORTS*NUM_DESTS-1:0] dest_queued;
  wire [NUM_DESTS-1:0] dest_busy = dest_cut_busy[0*NUM_DESTS+:NUM_DESTS] |
      dest_cut_busy[1*NUM_DESTS+:NUM_DESTS] | dest_cut_busy[2*NUM_DESTS+:NUM_DESTS] |
      dest_cut_busy[3*NUM_DESTS+:NUM_DESTS] | dest_queued[0*NUM_DESTS+:NUM_DESTS] |
      dest_queued[1*NUM_DESTS+:NUM_DESTS] | dest_queued[2*NUM_DESTS+:NUM_DESTS] |
      dest_queued[3*NUM_DESTS+:NUM_DESTS] | dest_reading;

  // PORT STATISTICS
  wire [PORTS-1:0] stat_port_frame;
  wire [PORTS-1:0] stat_port_retx;
  wire [PORTS*BRU_LEN_W-1:0] stat_port_bytes;
  wire [PORTS*BRU_DEST_W-1:0] stat_port_dest;
  wire [PORTS-1:0] stat_port_ack;
  wire [PORTS-1:0] stat_port_ack_dropped;
  wire [PORTS-1:0] stat_port_junk;
  wire [PORTS-1:0] stat_port_bad_checksum;
  wire [PORTS-1:0] stat_port_filtered;
  wire [PORTS*BRU_LEN_W-1:0] stat_port_wire_bytes;

  // CONTROL
  bru_ctrl #(
      .NUM_DESTS(NUM_DESTS),
      .FRAME_STATE_ENTRIES(FRAME_STATE_ENTRIES),
      .STAGING_PAGES(STAGING_PAGES),
      .CLK_MHZ(CLK_MHZ)
  ) u_ctrl (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .cfg_global_enable(cfg_global_enable),
      .cfg_payload_size(cfg_payload_size),
      .cfg_slot_size_log2(cfg_slot_size_log2),
      .cfg_dram_base(cfg_dram_base),
      .cfg_skid_bytes(cfg_skid_bytes),
      .cfg_xoff_hysteresis(cfg_xoff_hysteresis),
      .cfg_tick_prescale(cfg_tick_prescale),
      .cfg_local_udp_port(cfg_local_udp_port),
      .cfg_mem_write_weight(cfg_mem_write_weight),
      .cfg_mem_read_weight(cfg_mem_read_weight),
      .cfg_junk_rate(cfg_junk_rate),
      .cfg_arp_rate(cfg_arp_rate),
      .cfg_arp_retry_us(cfg_arp_retry_us),
      .cfg_arp_refresh_ms(cfg_arp_refresh_ms),
      .cfg_arp_attempts(cfg_arp_attempts),
      .cfg_port_enable(cfg_port_enable),
      .cfg_port_rate_25g(cfg_port_rate_25g),
      .cfg_port_retx_share(cfg_port_retx_share),
      .cfg_port_mac(cfg_port_mac),
      .cfg_port_ip(cfg_port_ip),
      .cfg_stream_we(cfg_stream_we),
      .cfg_stream_index(cfg_stream_index),
      .cfg_stream_enable(cfg_stream_enable),
      .cfg_stream_dest(cfg_stream_dest),
      .cfg_stream_quota(cfg_stream_quota),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_enable(cfg_dest_enable),
      .cfg_dest_port(cfg_dest_port),
      .cfg_dest_server_ip(cfg_dest_server_ip),
      .cfg_dest_server_mac(cfg_dest_server_mac),
      .cfg_dest_server_udp(cfg_dest_server_udp),
      .cfg_dest_standby_ip(cfg_dest_standby_ip),
      .cfg_dest_standby_mac(cfg_dest_standby_mac),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .cfg_dest_weight(cfg_dest_weight),
      .cfg_dest_quota(cfg_dest_quota),
      .cfg_dest_region_base(cfg_dest_region_base),
      .cfg_dest_region_log2(cfg_dest_region_log2),
      .cfg_dest_window_limit(cfg_dest_window_limit),
      .cfg_dest_start_seq(cfg_dest_start_seq),
      .cfg_dest_rto_min(cfg_dest_rto_min),
      .cfg_dest_rto_max(cfg_dest_rto_max),
      .cfg_dest_retry_limit(cfg_dest_retry_limit),
      .cfg_dest_backoff_cap(cfg_dest_backoff_cap),
      .cfg_dest_intake_rate(cfg_dest_intake_rate),
      .cfg_dest_intake_burst(cfg_dest_intake_burst),
      .cfg_dest_loss_backoff(cfg_dest_loss_backoff),
      .cfg_dest_loss_dead(cfg_dest_loss_dead),
      .cfg_dest_epoch(cfg_dest_epoch),
      .cfg_dest_retx_rate(cfg_dest_retx_rate),
      .cfg_dest_restart(cfg_dest_restart),
      .cfg_dest_server_parity(cfg_dest_server_parity),
      .m_dest_port_pending(dest_port_pending),
      .s_dest_busy(dest_busy),
      .s_stream_held(link_stream_held),
      .m_tick(tick),
      .m_time_us(time_us),
      .s_fill_done(fill_done && timer_ready),
      .s_dest_state(dest_state),
      .s_dest_epoch(dest_epoch),
      .s_dest_base(dest_base),
      .s_dest_next(dest_next),
      .s_dest_resolved(dest_resolved),
      .s_dest_nocopy(dest_nocopy),
      .s_failover_valid(failover_valid),
      .s_failover_dest(failover_dest),
      .s_restart_taken_valid(restart_taken_valid),
      .s_restart_taken_dest(restart_taken_dest),
      .s_restart_refused_valid(restart_refused_valid),
      .s_restart_refused_dest(restart_refused_dest),
      .s_stat_link_event(stat_link_event),
      .s_stat_link_truncated(stat_link_truncated),
      .s_stat_link_disabled_beat(stat_link_disabled_beat),
      .s_stat_link_framing_error(stat_link_framing_error),
      .s_stat_link_tuser_error(stat_link_tuser_error),
      .s_err_link_quota_overrun(err_link_quota_overrun),
      .s_err_link_staging_full(err_link_staging_full),
      .s_stat_port_frame(stat_port_frame),
      .s_stat_port_bytes(stat_port_wire_bytes),
      .s_stat_port_retx(stat_port_retx),
      .s_stat_port_dest(stat_port_dest),
      .s_stat_port_ack(stat_port_ack),
      .s_stat_port_ack_dropped(stat_port_ack_dropped),
      .s_stat_port_junk(stat_port_junk),
      .s_stat_port_bad_checksum(stat_port_bad_checksum),
      .s_stat_port_filtered(stat_port_filtered),
      .s_stat_dest_frame(|cut_done_valid && cut_done_ok),
      .s_stat_dest_frame_index(cut_done_dest),
      .s_stat_dest_ack(stat_ack),
      .s_stat_dest_ack_ignored(stat_ack_ignored),
      .s_stat_dest_ack_index(stat_window_dest),
      .s_stat_dest_expiry(stat_expiry),
      .s_stat_dest_expiry_index(stat_expiry_dest),
      .s_stat_write_retry(stat_write_retry),
      .s_stat_read_error(err_read),
      .s_stat_expire_dropped(stat_expire_dropped),
      .s_err_write_fail(err_write),
      .s_err_read_fail(err_read_fail),
      .s_err_unexpected(err_unexpected),
      .s_event_failover(event_failover),
      .s_event_halted(event_halted),
      .s_stat_dest_backoff(stat_backoff),
      .s_stat_dest_backoff_index(stat_backoff_dest),
      .s_stat_arp_request(stat_arp_request),
      .s_stat_arp_reply(stat_arp_reply),
      .s_stat_arp_answered(stat_arp_answered),
      .s_stat_arp_limited(stat_arp_limited),
      .s_err_arp_fail(err_arp_fail),
      .s_err_arp_fail_index(err_arp_fail_dest),
      .s_err_late_expiry(err_late_expiry)
  );

  // ARP
  bru_arp #(
      .NUM_DESTS(NUM_DESTS)
  ) u_arp (
      .clk(clk),
      .rst(rst),
      .s_tick(tick),
      .s_time_us(time_us),
      .cfg_port_enable(cfg_port_enable),
      .cfg_port_mac(cfg_port_mac),
      .cfg_port_ip(cfg_port_ip),
      .cfg_arp_rate(cfg_arp_rate),
      .cfg_arp_retry_us(cfg_arp_retry_us),
      .cfg_arp_refresh_ms(cfg_arp_refresh_ms),
      .cfg_arp_attempts(cfg_arp_attempts),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_enable(cfg_dest_enable),
      .cfg_dest_port(cfg_dest_port),
      .cfg_dest_server_ip(cfg_dest_server_ip),
      .cfg_dest_server_mac(cfg_dest_server_mac),
      .cfg_dest_standby_ip(cfg_dest_standby_ip),
      .cfg_dest_standby_mac(cfg_dest_standby_mac),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .s_arp_valid(arp_valid),
      .s_arp_ready(arp_ready),
      .s_arp_frame(arp_frame),
      .s_arp_length(arp_length),
      .m_ctl_tvalid(ctl_tvalid),
      .m_ctl_tready(ctl_tready),
      .m_ctl_tdata(ctl_tdata),
      .m_ctl_tkeep(ctl_tkeep),
      .m_ctl_tlast(ctl_tlast),
      .m_mac_update_valid(mac_update_valid),
      .m_mac_update_dest(mac_update_dest),
      .m_mac_update_ip(mac_update_ip),
      .m_mac_update_mac(mac_update_mac),
      .m_dest_resolved(dest_resolved),
      .m_stat_request(stat_arp_request),
      .m_stat_reply(stat_arp_reply),
      .m_stat_answered(stat_arp_answered),
      .m_stat_limited(stat_arp_limited),
      .m_err_arp_fail(err_arp_fail),
      .m_err_arp_fail_dest(err_arp_fail_dest)
  );

  // INGRESS
  generate
    for (unit = 0; unit < LINKS; unit = unit + 1) begin : g_link
      bru_ingress #(
          .LINK(unit),
          .STAGING_PAGES(STAGING_PAGES)
      ) u_ingress (
          .clk(clk),
          .rst(rst),
          .s_link_tvalid(s_link_tvalid[unit]),
          .s_link_tready(s_link_tready[unit]),
          .s_link_tdata(s_link_tdata[unit*BRU_LINK_W+:BRU_LINK_W]),
          .s_link_tkeep(s_link_tkeep[unit*BRU_LINK_BYTES+:BRU_LINK_BYTES]),
          .s_link_tlast(s_link_tlast[unit]),
          .s_link_tdest(s_link_tdest[unit*TDEST_W+:TDEST_W]),
          .s_link_tuser(s_link_tuser[unit]),
          .m_xoff(m_xoff[unit*LINK_STREAMS+:LINK_STREAMS]),
          .cfg_payload_size(cfg_payload_size),
          .cfg_skid_bytes(cfg_skid_bytes),
          .cfg_xoff_hysteresis(cfg_xoff_hysteresis),
          .cfg_stream_we(cfg_stream_we),
          .cfg_stream_index(cfg_stream_index),
          .cfg_stream_enable(cfg_stream_enable),
          .cfg_stream_dest(cfg_stream_dest),
          .cfg_stream_quota(cfg_stream_quota),
          .m_stream_held(link_stream_held[unit*LINK_STREAMS+:LINK_STREAMS]),
          .m_stream_ready(link_stream_ready[unit*LINK_STREAMS+:LINK_STREAMS]),
          .m_stream_dest(link_stream_dest[unit*LINK_STREAMS*BRU_DEST_W+:LINK_STREAMS*BRU_DEST_W]),
          .m_dest_ready(link_code_ready[unit*DEST_CODES+:DEST_CODES]),
          .s_cut_valid(link_cut_valid[unit]),
          .s_cut_ready(link_cut_ready[unit]),
          .s_cut_stream(link_cut_stream),
          .m_frag_valid(link_frag_valid[unit]),
          .m_frag_length(link_frag_length[unit*BRU_LEN_W+:BRU_LEN_W]),
          .m_frag_first(link_frag_first[unit]),
          .m_frag_last(link_frag_last[unit]),
          .m_frag_trunc(link_frag_trunc[unit]),
          .m_frag_error(link_frag_error[unit]),
          .m_frag_shift(link_frag_shift[unit*SHIFT_W+:SHIFT_W]),
          .m_data_valid(link_data_valid[unit]),
          .m_data_ready(link_data_ready[unit]),
          .m_data(link_data[unit*BRU_DATA_W+:BRU_DATA_W]),
          .m_data_last(link_data_last[unit]),
          .m_stat_event(stat_link_event[unit]),
          .m_stat_truncated(stat_link_truncated[unit]),
          .m_stat_disabled_beat(stat_link_disabled_beat[unit]),
          .m_stat_framing_error(stat_link_framing_error[unit]),
          .m_stat_tuser_error(stat_link_tuser_error[unit]),
          .m_err_quota_overrun(err_link_quota_overrun[unit]),
          .m_err_staging_full(err_link_staging_full[unit])
      );

      assign link_dest_ready[unit*NUM_DESTS+:NUM_DESTS] =
          link_code_ready[unit*DEST_CODES+:NUM_DESTS];
    end
  endgenerate

  assign dest_ready = link_dest_ready[0*NUM_DESTS+:NUM_DESTS] |
      link_dest_ready[1*NUM_DESTS+:NUM_DESTS] | link_dest_ready[2*NUM_DESTS+:NUM_DESTS] |
      link_dest_ready[3*NUM_DESTS+:NUM_DESTS];

  // SPLICER
  bru_splicer #(
      .DESTS(NUM_DESTS)
  ) u_splicer (
      .clk(clk),
      .rst(rst),
      .s_cut_valid(cut_valid),
      .s_cut_ready(cut_ready),
      .s_cut_dest(cut_dest),
      .m_cut_done_valid(cut_done_valid),
      .m_cut_done_ok(cut_done_ok),
      .m_cut_done_dest(cut_done_dest),
      .m_cut_done_length(cut_done_length),
      .s_link_dest_ready(link_dest_ready),
      .s_link_stream_ready(link_stream_ready),
      .s_link_stream_dest(link_stream_dest),
      .m_link_cut_valid(link_cut_valid),
      .m_link_cut_ready(link_cut_ready),
      .m_link_cut_stream(link_cut_stream),
      .s_link_frag_valid(link_frag_valid),
      .s_link_frag_length(link_frag_length),
      .s_link_frag_first(link_frag_first),
      .s_link_frag_last(link_frag_last),
      .s_link_frag_trunc(link_frag_trunc),
      .s_link_frag_error(link_frag_error),
      .s_link_frag_shift(link_frag_shift),
      .s_link_data_valid(link_data_valid),
      .s_link_data_ready(link_data_ready),
      .s_link_data(link_data),
      .s_link_data_last(link_data_last),
      .m_alloc_valid(alloc_valid),
      .m_alloc_ready(alloc_ready),
      .m_alloc_dest(alloc_dest),
      .s_alloc_rsp_valid(alloc_rsp_valid),
      .s_alloc_rsp_ok(alloc_rsp_ok),
      .s_alloc_rsp_slot(alloc_rsp_slot),
      .m_alloc_cancel_valid(alloc_cancel_valid),
      .m_alloc_cancel_slot(alloc_cancel_slot),
      .m_reserve_valid(reserve_valid),
      .m_reserve_ready(reserve_ready),
      .m_reserve_dest(reserve_dest),
      .s_reserve_rsp_valid(reserve_rsp_valid),
      .s_reserve_rsp_ok(reserve_rsp_ok),
      .s_reserve_rsp_seq(reserve_rsp_seq),
      .s_reserve_rsp_epoch(reserve_rsp_epoch),
      .s_reserve_rsp_pos(reserve_rsp_pos),
      .m_record_valid(record_valid),
      .m_record_ready(record_ready),
      .m_record_dest(record_dest),
      .m_record_seq(record_seq),
      .m_record_slot(record_slot),
      .m_record_length(record_length),
      .s_wbuf_room(wbuf_room),
      .m_frame_data_valid(frame_data_valid),
      .m_frame_data_ready(frame_data_ready),
      .m_frame_data(frame_data),
      .m_frame_data_last(frame_data_last),
      .m_frame_desc_valid(frame_desc_valid),
      .m_frame_desc_ready(frame_desc_ready),
      .m_frame_desc(frame_desc),
      .m_frame_port(frame_port)
  );

  // FRAME FORK
  // Every frame goes to the DRAM write buffer and to its port's queue.
  bru_axis_fork #(
      .WIDTH(BRU_DATA_W + 1)
  ) u_data_fork (
      .clk(clk),
      .rst(rst),
      .s_valid(frame_data_valid),
      .s_ready(frame_data_ready),
      .s_data({frame_data_last, frame_data}),
      .m_a_valid(wbuf_data_valid),
      .m_a_ready(wbuf_data_ready),
      .m_a_data(wbuf_data),
      .m_b_valid(queue_data_valid),
      .m_b_ready(queue_data_ready),
      .m_b_data(queue_data)
  );

  bru_axis_fork #(
      .WIDTH(BRU_DATA_W)
  ) u_desc_fork (
      .clk(clk),
      .rst(rst),
      .s_valid(frame_desc_valid),
      .s_ready(frame_desc_ready),
      .s_data(frame_desc),
      .m_a_valid(wbuf_desc_valid),
      .m_a_ready(wbuf_desc_ready),
      .m_a_data(wbuf_desc),
      .m_b_valid(queue_desc_valid),
      .m_b_ready(queue_desc_ready),
      .m_b_data(queue_desc)
  );

  assign queue_data_ready = new_data_ready[frame_port];
  assign queue_desc_ready = new_desc_ready[frame_port];

  // SLOT ALLOCATOR
  bru_slot_alloc #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_DESTS(NUM_DESTS)
  ) u_slot_alloc (
      .clk(clk),
      .rst(rst),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_quota(cfg_dest_quota),
      .s_alloc_valid(alloc_valid),
      .s_alloc_ready(alloc_ready),
      .s_alloc_dest(alloc_dest),
      .m_alloc_rsp_valid(alloc_rsp_valid),
      .m_alloc_rsp_ok(alloc_rsp_ok),
      .m_alloc_rsp_slot(alloc_rsp_slot),
      .s_cancel_valid(alloc_cancel_valid),
      .s_cancel_slot(alloc_cancel_slot),
      .s_write_done_valid(write_done_valid),
      .s_write_done_slot(write_done_slot),
      .s_release_valid(release_valid),
      .s_release_slot(release_slot),
      .s_release_dest(release_dest),
      .s_read_ref_valid({record_valid && record_ready, read_ref_valid}),
      .s_read_ref_slot({record_slot, read_ref_slot}),
      .s_read_drop_valid({read_return_valid, read_drop_valid}),
      .s_read_drop_slot({read_return_slot, read_drop_slot}),
      .m_cancel_valid(timer_cancel_valid),
      .m_cancel_ready(timer_cancel_ready),
      .m_cancel_slot(timer_cancel_slot),
      .m_dest_room(dest_quota_room),
      .m_dest_occupancy(dest_occupancy),
      .m_dest_empty(dest_empty),
      .m_fill_done(fill_done)
  );

  // MEMORY INTERFACE
  bru_mem_if #(
      .NUM_DESTS(NUM_DESTS)
  ) u_mem_if (
      .clk(clk),
      .rst(rst),
      .cfg_dram_base(cfg_dram_base),
      .cfg_slot_size_log2(cfg_slot_size_log2),
      .cfg_mem_write_weight(cfg_mem_write_weight),
      .cfg_mem_read_weight(cfg_mem_read_weight),
      .s_frame_data_valid(wbuf_data_valid),
      .s_frame_data_ready(wbuf_data_ready),
      .s_frame_data(wbuf_data[BRU_DATA_W-1:0]),
      .s_frame_data_last(wbuf_data[BRU_DATA_W]),
      .s_frame_desc_valid(wbuf_desc_valid),
      .s_frame_desc_ready(wbuf_desc_ready),
      .s_frame_desc(wbuf_desc),
      .m_wbuf_room(wbuf_room),
      .m_write_done_valid(write_done_valid),
      .m_write_done_slot(write_done_slot),
      .m_write_done_nocopy(write_done_nocopy),
      .m_nocopy_valid(nocopy_valid),
      .m_nocopy_ready(nocopy_ready),
      .m_nocopy_dest(nocopy_dest),
      .m_nocopy_pos(nocopy_pos),
      .m_nocopy_slot(nocopy_slot),
      .m_nocopy_write(nocopy_write),
      .s_nocopy_taken_valid(nocopy_taken_valid),
      .s_nocopy_taken_slot(nocopy_taken_slot),
      .s_nocopy_taken_write(nocopy_taken_write),
      .s_read_valid(read_valid),
      .s_read_ready(read_ready),
      .s_read_port(read_port),
      .s_read_slot(read_slot),
      .s_read_dest(read_dest),
      .s_read_seq(read_seq),
      .s_read_length(read_length),
      .s_read_epoch(read_epoch),
      .s_read_pos(read_pos),
      .s_read_retries(read_retries),
      .m_retx_room(retx_room),
      .m_retx_desc_valid(retx_desc_valid),
      .m_retx_desc_ready(retx_desc_ready),
      .m_retx_desc(retx_desc),
      .m_retx_data_valid(retx_data_valid),
      .m_retx_data_ready(retx_data_ready),
      .m_retx_data(retx_data),
      .m_retx_data_last(retx_data_last),
      .m_read_drop_valid(read_return_valid),
      .m_read_drop_slot(read_return_slot),
      .m_dest_reading(dest_reading),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_err_write(err_write),
      .m_err_read(err_read),
      .m_err_read_fail(err_read_fail),
      .m_err_unexpected(err_unexpected),
      .m_stat_write_retry(stat_write_retry)
  );

  // WINDOW TRACKER
  // Expiries and replay marks come with the timer wheel and failover.
  bru_window #(
      .NUM_DESTS(NUM_DESTS)
  ) u_window (
      .clk(clk),
      .rst(rst),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_enable(cfg_dest_enable),
      .cfg_dest_port(cfg_dest_port),
      .cfg_dest_region_base(cfg_dest_region_base),
      .cfg_dest_region_log2(cfg_dest_region_log2),
      .cfg_dest_window_limit(cfg_dest_window_limit),
      .cfg_dest_start_seq(cfg_dest_start_seq),
      .cfg_dest_retry_limit(cfg_dest_retry_limit),
      .cfg_dest_epoch(cfg_dest_epoch),
      .s_reserve_valid(reserve_valid),
      .s_reserve_ready(reserve_ready),
      .s_reserve_dest(reserve_dest),
      .m_reserve_rsp_valid(reserve_rsp_valid),
      .m_reserve_rsp_ok(reserve_rsp_ok),
      .m_reserve_rsp_seq(reserve_rsp_seq),
      .m_reserve_rsp_epoch(reserve_rsp_epoch),
      .m_reserve_rsp_pos(reserve_rsp_pos),
      .s_record_valid(record_valid),
      .s_record_ready(record_ready),
      .s_record_dest(record_dest),
      .s_record_seq(record_seq),
      .s_record_slot(record_slot),
      .s_record_length(record_length),
      .s_ack_valid(ack_valid),
      .s_ack_ready(ack_ready),
      .s_ack_dest(ack_dest),
      .s_ack_epoch(ack_epoch),
      .s_ack_cum(ack_cum),
      .s_ack_trigger(ack_trigger),
      .s_ack_bitmap(ack_bitmap),
      .s_ack_echo(ack_echo),
      .s_expire_valid(expire_valid),
      .s_expire_ready(expire_ready),
      .s_expire_slot(expire_slot),
      .s_expire_dest(expire_dest),
      .s_expire_pos(expire_pos),
      .s_expire_epoch(expire_epoch),
      .s_nocopy_valid(nocopy_valid),
      .s_nocopy_ready(nocopy_ready),
      .s_nocopy_dest(nocopy_dest),
      .s_nocopy_pos(nocopy_pos),
      .s_nocopy_slot(nocopy_slot),
      .s_nocopy_write(nocopy_write),
      .m_nocopy_taken_valid(nocopy_taken_valid),
      .m_nocopy_taken_slot(nocopy_taken_slot),
      .m_nocopy_taken_write(nocopy_taken_write),
      .s_replay_valid(replay_valid),
      .s_replay_ready(replay_ready),
      .s_replay_dest(replay_dest),
      .s_replay_restart(replay_restart),
      .s_halt_valid(halt_valid),
      .s_halt_ready(halt_ready),
      .s_halt_dest(halt_dest),
      .s_halt_epoch(halt_epoch),
      .s_pump_room(retx_room),
      .s_dest_hold(dest_port_pending | dest_pop_hold | ~dest_resolved |
                   {NUM_DESTS{!cfg_global_enable}}),
      .s_dest_empty(dest_empty),
      .m_read_valid(read_valid),
      .m_read_ready(read_ready),
      .m_read_port(read_port),
      .m_read_slot(read_slot),
      .m_read_dest(read_dest),
      .m_read_seq(read_seq),
      .m_read_length(read_length),
      .m_read_epoch(read_epoch),
      .m_read_pos(read_pos),
      .m_read_retries(read_retries),
      .m_read_ref_valid(read_ref_valid),
      .m_read_ref_slot(read_ref_slot),
      .m_release_valid(release_valid),
      .m_release_slot(release_slot),
      .m_release_dest(release_dest),
      .m_dead_valid(dead_valid),
      .m_dead_dest(dead_dest),
      .m_dead_epoch(dead_epoch),
      .m_rtt_valid(rtt_valid),
      .m_rtt_dest(rtt_dest),
      .m_rtt_echo(rtt_echo),
      .m_dest_room(dest_window_room),
      .m_dest_base(dest_base),
      .m_dest_epoch(dest_epoch),
      .m_dest_halted(dest_halted),
      .m_dest_nocopy(dest_nocopy),
      .m_dest_state(dest_state),
      .m_dest_next(dest_next),
      .m_stat_ack(stat_ack),
      .m_stat_ack_ignored(stat_ack_ignored),
      .m_stat_expire_dropped(stat_expire_dropped),
      .m_stat_dest(stat_window_dest),
      .m_stat_expiry(stat_expiry),
      .m_stat_expiry_dest(stat_expiry_dest),
      .m_err_record()
  );

  // TIMERS
  bru_timer_wheel #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_DESTS(NUM_DESTS),
      .ARM_LANES(PORTS)
  ) u_timer_wheel (
      .clk(clk),
      .rst(rst),
      .s_tick(tick),
      .s_time_us(time_us),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_rto_max(cfg_dest_rto_max),
      .cfg_dest_backoff_cap(cfg_dest_backoff_cap),
      .s_dest_rto(dest_rto),
      .s_arm_valid(arm_valid),
      .s_arm_ready(arm_ready),
      .s_arm_slot(arm_slot),
      .s_arm_dest(arm_dest),
      .s_arm_pos(arm_pos),
      .s_arm_epoch(arm_epoch),
      .s_arm_retries(arm_retries),
      .s_cancel_valid(timer_cancel_valid),
      .s_cancel_ready(timer_cancel_ready),
      .s_cancel_slot(timer_cancel_slot),
      .m_expire_valid(expire_valid),
      .m_expire_ready(expire_ready),
      .m_expire_slot(expire_slot),
      .m_expire_dest(expire_dest),
      .m_expire_pos(expire_pos),
      .m_expire_epoch(expire_epoch),
      .m_stat_late(err_late_expiry),
      .m_ready(timer_ready)
  );

  bru_rtt #(
      .NUM_DESTS(NUM_DESTS)
  ) u_rtt (
      .clk(clk),
      .rst(rst),
      .s_time_us(time_us),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_enable(cfg_dest_enable),
      .cfg_dest_rto_min(cfg_dest_rto_min),
      .cfg_dest_rto_max(cfg_dest_rto_max),
      .s_sample_valid(rtt_valid),
      .s_sample_dest(rtt_dest),
      .s_sample_echo(rtt_echo),
      .s_session_valid(session_valid),
      .s_session_dest(session_dest),
      .m_dest_rto(dest_rto),
      .m_dest_srtt(dest_srtt),
      .m_dest_srtt_valid(dest_srtt_valid)
  );

  // LOSS MONITOR AND FAILOVER
  bru_loss_monitor #(
      .NUM_DESTS(NUM_DESTS)
  ) u_loss_monitor (
      .clk(clk),
      .rst(rst),
      .s_tick(tick),
      .s_time_us(time_us),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_enable(cfg_dest_enable),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .cfg_dest_restart(cfg_dest_restart),
      .cfg_dest_server_parity(cfg_dest_server_parity),
      .cfg_dest_epoch(cfg_dest_epoch),
      .cfg_dest_intake_rate(cfg_dest_intake_rate),
      .cfg_dest_loss_backoff(cfg_dest_loss_backoff),
      .cfg_dest_loss_dead(cfg_dest_loss_dead),
      .cfg_dest_rto_min(cfg_dest_rto_min),
      .s_sent_valid(stat_port_frame),
      .s_sent_dest(stat_port_dest),
      .s_expiry_valid(stat_expiry),
      .s_expiry_dest(stat_expiry_dest),
      .s_dead_valid(dead_valid),
      .s_dead_dest(dead_dest),
      .s_dead_epoch(dead_epoch),
      .s_dest_state(dest_state),
      .s_dest_srtt(dest_srtt),
      .s_dest_srtt_valid(dest_srtt_valid),
      .m_dest_intake_rate(dest_intake_rate),
      .m_failover_valid(failover_valid),
      .m_failover_dest(failover_dest),
      .m_replay_valid(replay_valid),
      .m_replay_ready(replay_ready),
      .m_replay_dest(replay_dest),
      .m_replay_restart(replay_restart),
      .m_halt_valid(halt_valid),
      .m_halt_ready(halt_ready),
      .m_halt_dest(halt_dest),
      .m_halt_epoch(halt_epoch),
      .m_session_valid(session_valid),
      .m_session_dest(session_dest),
      .m_restart_taken_valid(restart_taken_valid),
      .m_restart_taken_dest(restart_taken_dest),
      .m_restart_refused_valid(restart_refused_valid),
      .m_restart_refused_dest(restart_refused_dest),
      .m_event_failover(event_failover),
      .m_event_halted(event_halted),
      .m_stat_backoff(stat_backoff),
      .m_stat_backoff_dest(stat_backoff_dest)
  );

  // PORTS
  generate
    for (unit = 0; unit < PORTS; unit = unit + 1) begin : g_port
      bru_egress_sched #(
          .PORT(unit),
          .NUM_DESTS(NUM_DESTS),
          .CLK_MHZ(CLK_MHZ),
          .QUEUE_WORDS(QUEUE_WORDS),
          .QUEUE_FRAMES(QUEUE_FRAMES)
      ) u_sched (
          .clk(clk),
          .rst(rst),
          .cfg_port_rate_25g(cfg_port_rate_25g[unit]),
          .cfg_port_retx_share(cfg_port_retx_share[unit*BRU_PORT_CTRL_RETX_SHARE_WIDTH+:BRU_PORT_CTRL_RETX_SHARE_WIDTH]),
          .cfg_dest_we(cfg_dest_we),
          .cfg_dest_index(cfg_dest_index),
          .cfg_dest_enable(cfg_dest_enable),
          .cfg_dest_port(cfg_dest_port),
          .cfg_dest_weight(cfg_dest_weight),
          .cfg_dest_intake_burst(cfg_dest_intake_burst),
          .cfg_dest_retx_rate(cfg_dest_retx_rate),
          .s_dest_intake_rate(dest_intake_rate),
          .s_dest_ready(dest_ready),
          .s_dest_window_room(dest_window_room),
          .s_dest_quota_room(dest_quota_room),
          .s_dest_resolved(dest_resolved),
          .s_dest_halted(dest_halted | dest_port_pending | {NUM_DESTS{!cfg_global_enable || !timer_ready}}),
          .m_cut_valid(cut_valid[unit]),
          .m_cut_ready(cut_ready[unit]),
          .m_cut_dest(cut_dest[unit*BRU_DEST_W+:BRU_DEST_W]),
          .s_cut_done_valid(cut_done_valid[unit]),
          .s_cut_done_ok(cut_done_ok),
          .s_cut_done_dest(cut_done_dest),
          .s_cut_done_length(cut_done_length),
          .s_queue_credit_valid(queue_credit_valid[unit]),
          .s_queue_credit_words(queue_credit_words[unit*CREDIT_W+:CREDIT_W]),
          .s_retx_sent_valid(retx_sent_valid[unit]),
          .s_retx_sent_length(retx_sent_length[unit*BRU_LEN_W+:BRU_LEN_W]),
          .s_tick(tick),
          .s_pop_valid(read_valid && read_ready),
          .s_pop_dest(read_dest),
          .s_pop_length(read_length),
          .s_pop_retries(read_retries),
          .s_expiry_valid(stat_expiry),
          .s_expiry_dest(stat_expiry_dest),
          .s_refill_valid(session_valid),
          .s_refill_dest(session_dest),
          .m_dest_pop_allow(dest_pop_allow[unit*NUM_DESTS+:NUM_DESTS]),
          .m_dest_cut_busy(dest_cut_busy[unit*NUM_DESTS+:NUM_DESTS])
      );

      bru_pkt_builder #(
          .PORT(unit),
          .NUM_DESTS(NUM_DESTS),
          .QUEUE_WORDS(QUEUE_WORDS),
          .QUEUE_FRAMES(QUEUE_FRAMES)
      ) u_builder (
          .clk(clk),
          .rst(rst),
          .cfg_port_mac(cfg_port_mac[unit*MAC_W+:MAC_W]),
          .cfg_port_ip(cfg_port_ip[unit*IP_W+:IP_W]),
          .cfg_local_udp_port(cfg_local_udp_port),
          .cfg_port_retx_share(cfg_port_retx_share[unit*BRU_PORT_CTRL_RETX_SHARE_WIDTH+:BRU_PORT_CTRL_RETX_SHARE_WIDTH]),
          .cfg_port_rate_25g(cfg_port_rate_25g[unit]),
          .cfg_dest_we(cfg_dest_we),
          .cfg_dest_index(cfg_dest_index),
          .cfg_dest_server_ip(cfg_dest_server_ip),
          .cfg_dest_server_udp(cfg_dest_server_udp),
          .cfg_dest_standby_ip(cfg_dest_standby_ip),
          .cfg_dest_standby_valid(cfg_dest_standby_valid),
          .cfg_dest_restart(cfg_dest_restart),
          .cfg_dest_server_parity(cfg_dest_server_parity),
          .s_mac_update_valid(mac_update_valid),
          .s_mac_update_dest(mac_update_dest),
          .s_mac_update_ip(mac_update_ip),
          .s_mac_update_mac(mac_update_mac),
          .s_dest_base(dest_base),
          .s_dest_epoch(dest_epoch),
          .s_dest_state(dest_state),
          .s_time_us(time_us),
          .s_new_data_valid(queue_data_valid && frame_port == unit),
          .s_new_data_ready(new_data_ready[unit]),
          .s_new_data(queue_data[BRU_DATA_W-1:0]),
          .s_new_data_last(queue_data[BRU_DATA_W]),
          .s_new_desc_valid(queue_desc_valid && frame_port == unit),
          .s_new_desc_ready(new_desc_ready[unit]),
          .s_new_desc(queue_desc),
          .s_retx_desc_valid(retx_desc_valid[unit]),
          .s_retx_desc_ready(retx_desc_ready[unit]),
          .s_retx_desc(retx_desc[unit*BRU_DATA_W+:BRU_DATA_W]),
          .s_retx_data_valid(retx_data_valid[unit]),
          .s_retx_data_ready(retx_data_ready[unit]),
          .s_retx_data(retx_data[unit*BRU_DATA_W+:BRU_DATA_W]),
          .s_retx_data_last(retx_data_last[unit]),
          .s_ctl_tvalid(ctl_tvalid[unit]),
          .s_ctl_tready(ctl_tready[unit]),
          .s_ctl_tdata(ctl_tdata[unit*BRU_MAC_W+:BRU_MAC_W]),
          .s_ctl_tkeep(ctl_tkeep[unit*BRU_MAC_BYTES+:BRU_MAC_BYTES]),
          .s_ctl_tlast(ctl_tlast[unit]),
          .m_mac_tx_tvalid(m_mac_tx_tvalid[unit]),
          .m_mac_tx_tready(m_mac_tx_tready[unit]),
          .m_mac_tx_tdata(m_mac_tx_tdata[unit*BRU_MAC_W+:BRU_MAC_W]),
          .m_mac_tx_tkeep(m_mac_tx_tkeep[unit*BRU_MAC_BYTES+:BRU_MAC_BYTES]),
          .m_mac_tx_tlast(m_mac_tx_tlast[unit]),
          .m_queue_credit_valid(queue_credit_valid[unit]),
          .m_queue_credit_words(queue_credit_words[unit*CREDIT_W+:CREDIT_W]),
          .m_arm_valid(arm_valid[unit]),
          .m_arm_ready(arm_ready[unit]),
          .m_arm_slot(arm_slot[unit*BRU_SLOT_W+:BRU_SLOT_W]),
          .m_arm_dest(arm_dest[unit*BRU_DEST_W+:BRU_DEST_W]),
          .m_arm_pos(arm_pos[unit*BRU_POS_W+:BRU_POS_W]),
          .m_arm_epoch(arm_epoch[unit*BRU_EPOCH_W+:BRU_EPOCH_W]),
          .m_arm_retries(arm_retries[unit*BRU_RETRY_W+:BRU_RETRY_W]),
          .m_read_drop_valid(read_drop_valid[unit]),
          .m_read_drop_slot(read_drop_slot[unit*BRU_SLOT_W+:BRU_SLOT_W]),
          .m_retx_sent_valid(retx_sent_valid[unit]),
          .m_retx_sent_dest(),
          .m_retx_sent_length(retx_sent_length[unit*BRU_LEN_W+:BRU_LEN_W]),
          .m_stat_frame(stat_port_frame[unit]),
          .m_stat_retx(stat_port_retx[unit]),
          .m_stat_bytes(stat_port_bytes[unit*BRU_LEN_W+:BRU_LEN_W]),
          .m_stat_dest(stat_port_dest[unit*BRU_DEST_W+:BRU_DEST_W]),
          .m_dest_queued(dest_queued[unit*NUM_DESTS+:NUM_DESTS])
      );

      // Frame bytes on the MAC stream: payload plus the 74 header bytes.
      assign stat_port_wire_bytes[unit*BRU_LEN_W+:BRU_LEN_W] =
          stat_port_bytes[unit*BRU_LEN_W+:BRU_LEN_W] + FRAME_HEADER_BYTES;

      bru_rx_parser #(
          .PORT(unit),
          .NUM_DESTS(NUM_DESTS)
      ) u_rx_parser (
          .clk(clk),
          .rst(rst),
          .s_mac_rx_tvalid(s_mac_rx_tvalid[unit]),
          .s_mac_rx_tready(s_mac_rx_tready[unit]),
          .s_mac_rx_tdata(s_mac_rx_tdata[unit*BRU_MAC_W+:BRU_MAC_W]),
          .s_mac_rx_tkeep(s_mac_rx_tkeep[unit*BRU_MAC_BYTES+:BRU_MAC_BYTES]),
          .s_mac_rx_tlast(s_mac_rx_tlast[unit]),
          .s_mac_rx_tuser(s_mac_rx_tuser[unit]),
          .cfg_port_enable(cfg_port_enable[unit]),
          .cfg_port_mac(cfg_port_mac[unit*MAC_W+:MAC_W]),
          .cfg_port_ip(cfg_port_ip[unit*IP_W+:IP_W]),
          .cfg_local_udp_port(cfg_local_udp_port),
          .cfg_junk_rate(cfg_junk_rate),
          .s_time_us(time_us),
          .cfg_dest_we(cfg_dest_we),
          .cfg_dest_index(cfg_dest_index),
          .cfg_dest_port(cfg_dest_port),
          .cfg_dest_server_ip(cfg_dest_server_ip),
          .cfg_dest_server_udp(cfg_dest_server_udp),
          .m_ack_valid(ack_valid[unit]),
          .m_ack_ready(ack_ready[unit]),
          .m_ack_dest(ack_dest[unit*BRU_DEST_W+:BRU_DEST_W]),
          .m_ack_epoch(ack_epoch[unit*BRU_EPOCH_W+:BRU_EPOCH_W]),
          .m_ack_cum(ack_cum[unit*BRU_SEQ_W+:BRU_SEQ_W]),
          .m_ack_trigger(ack_trigger[unit*BRU_SEQ_W+:BRU_SEQ_W]),
          .m_ack_bitmap(ack_bitmap[unit*BRU_BITMAP_W+:BRU_BITMAP_W]),
          .m_ack_echo(ack_echo[unit*BRU_TIME_W+:BRU_TIME_W]),
          .m_arp_valid(arp_valid[unit]),
          .m_arp_ready(arp_ready[unit]),
          .m_arp_frame(arp_frame[unit*ARP_FRAME_W+:ARP_FRAME_W]),
          .m_arp_length(arp_length[unit*ARP_LENGTH_W+:ARP_LENGTH_W]),
          .m_stat_ack(stat_port_ack[unit]),
          .m_stat_ack_dropped(stat_port_ack_dropped[unit]),
          .m_stat_junk(stat_port_junk[unit]),
          .m_stat_bad_checksum(stat_port_bad_checksum[unit]),
          .m_stat_filtered(stat_port_filtered[unit])
      );
    end
  endgenerate

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
