// Packet builder of one Ethernet port: new-frame queue, frame choice, headers and MAC output.
module bru_pkt_builder (
    clk,
    rst,
    cfg_port_mac,
    cfg_port_ip,
    cfg_local_udp_port,
    cfg_port_retx_share,
    cfg_port_rate_25g,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_server_ip,
    cfg_dest_server_udp,
    cfg_dest_standby_ip,
    cfg_dest_standby_valid,
    cfg_dest_restart,
    cfg_dest_server_parity,
    s_mac_update_valid,
    s_mac_update_dest,
    s_mac_update_ip,
    s_mac_update_mac,
    s_dest_base,
    s_dest_epoch,
    s_dest_state,
    s_time_us,
    s_new_data_valid,
    s_new_data_ready,
    s_new_data,
    s_new_data_last,
    s_new_desc_valid,
    s_new_desc_ready,
    s_new_desc,
    s_retx_desc_valid,
    s_retx_desc_ready,
    s_retx_desc,
    s_retx_data_valid,
    s_retx_data_ready,
    s_retx_data,
    s_retx_data_last,
    s_ctl_tvalid,
    s_ctl_tready,
    s_ctl_tdata,
    s_ctl_tkeep,
    s_ctl_tlast,
    m_mac_tx_tvalid,
    m_mac_tx_tready,
    m_mac_tx_tdata,
    m_mac_tx_tkeep,
    m_mac_tx_tlast,
    m_queue_credit_valid,
    m_queue_credit_words,
    m_arm_valid,
    m_arm_ready,
    m_arm_slot,
    m_arm_dest,
    m_arm_pos,
    m_arm_epoch,
    m_arm_retries,
    m_read_drop_valid,
    m_read_drop_slot,
    m_dest_queued,
    m_retx_sent_valid,
    m_retx_sent_dest,
    m_retx_sent_length,
    m_stat_frame,
    m_stat_retx,
    m_stat_bytes,
    m_stat_dest
);

  // The port number only names the instance; every port builds frames the same way.
  /* verilator lint_off UNUSEDPARAM */
  parameter PORT = 0;
  /* verilator lint_on UNUSEDPARAM */
  parameter NUM_DESTS = 32;
  parameter QUEUE_WORDS = 576;  // payload words of the new-frame queue
  parameter QUEUE_FRAMES = 32;  // descriptors of the new-frame queue

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam MAC_ADDRESS_W = 48;
  localparam IP_ADDRESS_W = 32;
  localparam UDP_PORT_W = 16;
  localparam SHARE_W = 8;
  localparam HEADER_W = 8 * 74;
  localparam WORDS_W = 9;
  localparam BEATS_W = 11;
  localparam CREDIT_W = 9;
  localparam KEEP_W = BRU_MAC_BYTES;
  localparam QUEUED_COUNT_W = $clog2(QUEUE_FRAMES + 4) + 1;

  input wire clk;
  input wire rst;
  // PORT SETTINGS
  input wire [MAC_ADDRESS_W-1:0] cfg_port_mac;
  input wire [IP_ADDRESS_W-1:0] cfg_port_ip;
  input wire [UDP_PORT_W-1:0] cfg_local_udp_port;
  input wire [SHARE_W-1:0] cfg_port_retx_share;
  input wire cfg_port_rate_25g;
  // DESTINATION ROWS
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire [IP_ADDRESS_W-1:0] cfg_dest_server_ip;
  input wire [UDP_PORT_W-1:0] cfg_dest_server_udp;
  input wire [IP_ADDRESS_W-1:0] cfg_dest_standby_ip;
  input wire cfg_dest_standby_valid;
  input wire cfg_dest_restart;
  input wire cfg_dest_server_parity;
  // SERVER ADDRESS UPDATES
  input wire s_mac_update_valid;
  input wire [BRU_DEST_W-1:0] s_mac_update_dest;
  input wire [IP_ADDRESS_W-1:0] s_mac_update_ip;
  input wire [MAC_ADDRESS_W-1:0] s_mac_update_mac;
  // WINDOW STATE AND TIME
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] s_dest_base;
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] s_dest_epoch;
  input wire [NUM_DESTS*BRU_DEST_STATE_W-1:0] s_dest_state;
  input wire [BRU_TIME_W-1:0] s_time_us;
  // NEW FRAMES
  input wire s_new_data_valid;
  output wire s_new_data_ready;
  input wire [BRU_DATA_W-1:0] s_new_data;
  // Word counts come from the descriptor length; the bound checker checks last against it.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_new_data_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_new_desc_valid;
  output wire s_new_desc_ready;
  input wire [BRU_DATA_W-1:0] s_new_desc;
  // RETRANSMISSIONS
  input wire s_retx_desc_valid;
  output wire s_retx_desc_ready;
  input wire [BRU_DATA_W-1:0] s_retx_desc;
  input wire s_retx_data_valid;
  output wire s_retx_data_ready;
  input wire [BRU_DATA_W-1:0] s_retx_data;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_retx_data_last;
  /* verilator lint_on UNUSEDSIGNAL */
  // CONTROL FRAMES
  input wire s_ctl_tvalid;
  output wire s_ctl_tready;
  input wire [BRU_MAC_W-1:0] s_ctl_tdata;
  input wire [KEEP_W-1:0] s_ctl_tkeep;
  input wire s_ctl_tlast;
  // MAC TRANSMIT
  output wire m_mac_tx_tvalid;
  input wire m_mac_tx_tready;
  output wire [BRU_MAC_W-1:0] m_mac_tx_tdata;
  output wire [KEEP_W-1:0] m_mac_tx_tkeep;
  output wire m_mac_tx_tlast;
  // SCHEDULER, TIMERS AND SLOTS
  output wire m_queue_credit_valid;
  output wire [CREDIT_W-1:0] m_queue_credit_words;
  output wire m_arm_valid;
  input wire m_arm_ready;
  output wire [BRU_SLOT_W-1:0] m_arm_slot;
  output wire [BRU_DEST_W-1:0] m_arm_dest;
  output wire [BRU_POS_W-1:0] m_arm_pos;
  output wire [BRU_EPOCH_W-1:0] m_arm_epoch;
  output wire [BRU_RETRY_W-1:0] m_arm_retries;
  output wire m_read_drop_valid;
  output wire [BRU_SLOT_W-1:0] m_read_drop_slot;
  output wire [NUM_DESTS-1:0] m_dest_queued;
  output wire m_retx_sent_valid;
  output wire [BRU_DEST_W-1:0] m_retx_sent_dest;
  output wire [BRU_LEN_W-1:0] m_retx_sent_length;
  // STATISTICS
  output wire m_stat_frame;
  output wire m_stat_retx;
  output wire [BRU_LEN_W-1:0] m_stat_bytes;
  output wire [BRU_DEST_W-1:0] m_stat_dest;

  // NEW-FRAME QUEUE
  wire new_word_valid;
  wire new_word_ready;
  wire [BRU_DATA_W-1:0] new_word;

  bru_pkt_builder_inlet #(
      .WIDTH(BRU_DATA_W),
      .DEPTH(QUEUE_WORDS)
  ) new_words (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_new_data_valid),
      .s_ready(s_new_data_ready),
      .s_data (s_new_data),
      .m_valid(new_word_valid),
      .m_ready(new_word_ready),
      .m_data (new_word)
  );

  // RETRANSMIT SHARE
  wire retx_credit;
  wire charge_valid;
  wire [BRU_LEN_W-1:0] charge_length;

  bru_pkt_builder_share retx_share (
      .clk                (clk),
      .rst                (rst),
      .cfg_port_retx_share(cfg_port_retx_share),
      .cfg_port_rate_25g  (cfg_port_rate_25g),
      .s_time_lsb         (s_time_us[0]),
      .s_charge_valid     (charge_valid),
      .s_charge_length    (charge_length),
      .m_credit           (retx_credit)
  );

  // HEADERS
  wire launch_allowed;
  wire job_valid;
  wire job_ready;
  wire job_discard;
  wire job_retx;
  wire [HEADER_W-1:0] job_header;
  wire [WORDS_W-1:0] job_words;
  wire [BEATS_W-1:0] job_tail_beats;
  wire [BEATS_W-1:0] job_beats;
  wire [KEEP_W-1:0] job_last_keep;
  wire job_carry_only;
  wire [BRU_DEST_W-1:0] job_dest;
  wire [BRU_LEN_W-1:0] job_length;
  wire [BRU_SLOT_W-1:0] job_slot;

  bru_pkt_builder_header #(
      .NUM_DESTS   (NUM_DESTS),
      .QUEUE_FRAMES(QUEUE_FRAMES)
  ) headers (
      .clk                   (clk),
      .rst                   (rst),
      .cfg_port_mac          (cfg_port_mac),
      .cfg_port_ip           (cfg_port_ip),
      .cfg_local_udp_port    (cfg_local_udp_port),
      .cfg_dest_we           (cfg_dest_we),
      .cfg_dest_index        (cfg_dest_index),
      .cfg_dest_server_ip    (cfg_dest_server_ip),
      .cfg_dest_server_udp   (cfg_dest_server_udp),
      .cfg_dest_standby_ip   (cfg_dest_standby_ip),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .cfg_dest_restart      (cfg_dest_restart),
      .cfg_dest_server_parity(cfg_dest_server_parity),
      .s_mac_update_valid    (s_mac_update_valid),
      .s_mac_update_dest     (s_mac_update_dest),
      .s_mac_update_ip       (s_mac_update_ip),
      .s_mac_update_mac      (s_mac_update_mac),
      .s_dest_base           (s_dest_base),
      .s_dest_epoch          (s_dest_epoch),
      .s_dest_state          (s_dest_state),
      .s_time_us             (s_time_us),
      .s_new_desc_valid      (s_new_desc_valid),
      .s_new_desc_ready      (s_new_desc_ready),
      .s_new_desc            (s_new_desc),
      .s_retx_desc_valid     (s_retx_desc_valid),
      .s_retx_desc_ready     (s_retx_desc_ready),
      .s_retx_desc           (s_retx_desc),
      .s_retx_credit         (retx_credit),
      .m_charge_valid        (charge_valid),
      .m_charge_length       (charge_length),
      .s_launch_allowed      (launch_allowed),
      .m_arm_valid           (m_arm_valid),
      .m_arm_ready           (m_arm_ready),
      .m_arm_slot            (m_arm_slot),
      .m_arm_dest            (m_arm_dest),
      .m_arm_pos             (m_arm_pos),
      .m_arm_epoch           (m_arm_epoch),
      .m_arm_retries         (m_arm_retries),
      .m_job_valid           (job_valid),
      .m_job_ready           (job_ready),
      .m_job_discard         (job_discard),
      .m_job_retx            (job_retx),
      .m_job_header          (job_header),
      .m_job_words           (job_words),
      .m_job_tail_beats      (job_tail_beats),
      .m_job_beats           (job_beats),
      .m_job_last_keep       (job_last_keep),
      .m_job_carry_only      (job_carry_only),
      .m_job_dest            (job_dest),
      .m_job_length          (job_length),
      .m_job_slot            (job_slot)
  );

  // BEATS
  wire retx_word_ready;
  wire frame_done_valid;
  wire [BRU_DEST_W-1:0] frame_done_dest;

  bru_pkt_builder_engine engine (
      .clk                 (clk),
      .rst                 (rst),
      .s_ctl_tvalid        (s_ctl_tvalid),
      .s_ctl_tready        (s_ctl_tready),
      .s_ctl_tdata         (s_ctl_tdata),
      .s_ctl_tkeep         (s_ctl_tkeep),
      .s_ctl_tlast         (s_ctl_tlast),
      .s_job_valid         (job_valid),
      .s_job_ready         (job_ready),
      .s_job_discard       (job_discard),
      .s_job_retx          (job_retx),
      .s_job_header        (job_header),
      .s_job_words         (job_words),
      .s_job_tail_beats    (job_tail_beats),
      .s_job_beats         (job_beats),
      .s_job_last_keep     (job_last_keep),
      .s_job_carry_only    (job_carry_only),
      .s_job_dest          (job_dest),
      .s_job_length        (job_length),
      .s_job_slot          (job_slot),
      .m_launch_allowed    (launch_allowed),
      .s_new_valid         (new_word_valid),
      .s_new_ready         (new_word_ready),
      .s_new_data          (new_word),
      .s_retx_valid        (s_retx_data_valid),
      .s_retx_ready        (retx_word_ready),
      .s_retx_data         (s_retx_data),
      .m_mac_tx_tvalid     (m_mac_tx_tvalid),
      .m_mac_tx_tready     (m_mac_tx_tready),
      .m_mac_tx_tdata      (m_mac_tx_tdata),
      .m_mac_tx_tkeep      (m_mac_tx_tkeep),
      .m_mac_tx_tlast      (m_mac_tx_tlast),
      .m_queue_credit_valid(m_queue_credit_valid),
      .m_queue_credit_words(m_queue_credit_words),
      .m_read_drop_valid   (m_read_drop_valid),
      .m_read_drop_slot    (m_read_drop_slot),
      .m_frame_done_valid  (frame_done_valid),
      .m_frame_done_dest   (frame_done_dest),
      .m_retx_sent_valid   (m_retx_sent_valid),
      .m_retx_sent_dest    (m_retx_sent_dest),
      .m_retx_sent_length  (m_retx_sent_length),
      .m_stat_frame        (m_stat_frame),
      .m_stat_retx         (m_stat_retx),
      .m_stat_bytes        (m_stat_bytes),
      .m_stat_dest         (m_stat_dest)
  );

  assign s_retx_data_ready = retx_word_ready && !rst;

  // QUEUED FRAMES PER DESTINATION
  // A frame counts from its descriptor entering this builder until it has left the port or
  // was drained. The new-frame queue, its input register, the retransmission taken into the
  // header and the frame in progress bound the count.
  wire [1:0] queued_increment_valid = {
    s_retx_desc_valid && s_retx_desc_ready, s_new_desc_valid && s_new_desc_ready
  };
  wire [2*BRU_DEST_W-1:0] queued_increment_dest = {
    s_retx_desc[BRU_META_DEST_LSB+:BRU_DEST_W], s_new_desc[BRU_META_DEST_LSB+:BRU_DEST_W]
  };

  bru_dest_count #(
      .NUM_DESTS (NUM_DESTS),
      .DEST_W    (BRU_DEST_W),
      .COUNT_W   (QUEUED_COUNT_W),
      .INCREMENTS(2)
  ) queued (
      .clk              (clk),
      .rst              (rst),
      .s_increment_valid(queued_increment_valid),
      .s_increment_dest (queued_increment_dest),
      .s_decrement_valid(frame_done_valid),
      .s_decrement_dest (frame_done_dest),
      .m_nonzero        (m_dest_queued)
  );

endmodule
