// Receive parser of one port: validates frames and queues decoded acks.
module bru_rx_parser #(
    parameter PORT = 0,
    parameter NUM_DESTS = 32,
    parameter ACK_FIFO_DEPTH = 16
) (
    clk,
    rst,
    s_mac_rx_tvalid,
    s_mac_rx_tready,
    s_mac_rx_tdata,
    s_mac_rx_tkeep,
    s_mac_rx_tlast,
    s_mac_rx_tuser,
    cfg_port_enable,
    cfg_port_mac,
    cfg_port_ip,
    cfg_local_udp_port,
    cfg_junk_rate,
    s_time_us,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_port,
    cfg_dest_server_ip,
    cfg_dest_server_udp,
    m_ack_valid,
    m_ack_ready,
    m_ack_dest,
    m_ack_epoch,
    m_ack_cum,
    m_ack_trigger,
    m_ack_bitmap,
    m_ack_echo,
    m_arp_valid,
    m_arp_ready,
    m_arp_frame,
    m_arp_length,
    m_stat_ack,
    m_stat_ack_dropped,
    m_stat_junk,
    m_stat_bad_checksum,
    m_stat_filtered
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 8;
  localparam WORDS = 4;  // 16-bit words of a beat
  localparam BEAT_W = 11;  // beats of a jumbo frame
  // Running sums are folded once at the end. A frame of 2,047 beats holds under 8,200 words,
  // so a 30-bit sum cannot overflow.
  localparam SUM_W = 30;
  localparam WORD_W = 17;  // a 16-bit word, or the UDP length word doubled
  localparam WORD_SUM_W = 19;  // four words of a beat
  localparam LEN_W = 16;
  localparam TIME_W = 32;
  localparam WINDOW_LSB = 10;  // a rate window is 1,024 us
  localparam WINDOW_W = TIME_W - WINDOW_LSB;
  localparam JUNK_W = 16;
  localparam DEST_INDEX_W = $clog2(NUM_DESTS);
  localparam ACK_W = BRU_DEST_W + BRU_EPOCH_W + 3 * BRU_SEQ_W + BRU_BITMAP_W;
  localparam ARP_W = 512;
  localparam ARP_BEATS = 8;
  localparam ARP_LENGTH_W = 7;
  localparam FOLD_W = 17;

  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_ARP = 16'h0806;
  localparam [7:0] IP_VERSION_IHL = 8'h45;
  localparam [7:0] IP_PROTOCOL_UDP = 8'd17;
  localparam [15:0] ACK_UDP_LENGTH = 16'd40;
  localparam [7:0] ACK_TYPE_BYTE = {BRU_VERSION, BRU_TYPE_ACK};
  localparam [LEN_W-1:0] IP_MIN_LENGTH = 16'd28;
  localparam [LEN_W-1:0] IP_HEADER_BYTES = 16'd20;
  localparam [LEN_W-1:0] ETH_HEADER_BYTES = 16'd14;
  localparam [LEN_W-1:0] IP_HEADER_END = 16'd34;
  localparam [LEN_W-1:0] PSEUDO_START = 16'd26;  // source IP, start of the UDP sum
  localparam [BEAT_W-1:0] LENGTH_BEAT = 4;  // beat that holds the UDP length in lane pair 3
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [BEAT_W+1:0] POSITION_ONE = 1;
  // The count of IPv4 bytes before the first byte of beat b is 8 b - 14, so the count before
  // word i of the beat is 8 (b - 2) + 2 i + 2, and for word 3 it is 8 (b - 1).
  localparam [BEAT_W+1:0] POSITION_START = {{BEAT_W{1'b1}}, 2'b10};
  localparam [BEAT_W+1:0] POSITION_NEXT_START = {(BEAT_W + 2) {1'b1}};
  localparam [SUM_W-1:0] PSEUDO_PROTOCOL = {{(SUM_W - 8) {1'b0}}, IP_PROTOCOL_UDP};
  // A one's-complement sum folded once to 17 bits is all ones after the end-around carry
  // exactly for these two values.
  localparam [FOLD_W-1:0] FOLD_GOOD = 17'h0ffff;
  localparam [FOLD_W-1:0] FOLD_GOOD_CARRY = 17'h1fffe;
  localparam [JUNK_W-1:0] JUNK_ZERO = 0;
  localparam [JUNK_W-1:0] JUNK_ONE = 1;
  localparam [ARP_LENGTH_W-1:0] ARP_LENGTH_MAX = 7'd64;
  localparam [LEN_W-1:0] ARP_BYTES = 16'd64;
  localparam [BRU_DEST_W:0] DEST_LIMIT = NUM_DESTS[BRU_DEST_W:0];
  localparam [7:0] DEST_BYTE_LIMIT = NUM_DESTS[7:0];

  input wire clk;
  input wire rst;
  input wire s_mac_rx_tvalid;
  output wire s_mac_rx_tready;
  input wire [BRU_MAC_W-1:0] s_mac_rx_tdata;
  input wire [BRU_MAC_BYTES-1:0] s_mac_rx_tkeep;
  input wire s_mac_rx_tlast;
  input wire s_mac_rx_tuser;
  input wire cfg_port_enable;
  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire [15:0] cfg_local_udp_port;
  input wire [JUNK_W-1:0] cfg_junk_rate;
  // Only the rate window number is used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIME_W-1:0] s_time_us;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire [BRU_PORT_W-1:0] cfg_dest_port;
  input wire [31:0] cfg_dest_server_ip;
  input wire [15:0] cfg_dest_server_udp;
  output wire m_ack_valid;
  input wire m_ack_ready;
  output wire [BRU_DEST_W-1:0] m_ack_dest;
  output wire [BRU_EPOCH_W-1:0] m_ack_epoch;
  output wire [BRU_SEQ_W-1:0] m_ack_cum;
  output wire [BRU_SEQ_W-1:0] m_ack_trigger;
  output wire [BRU_BITMAP_W-1:0] m_ack_bitmap;
  output wire [BRU_TIME_W-1:0] m_ack_echo;
  output wire m_arp_valid;
  input wire m_arp_ready;
  output wire [ARP_W-1:0] m_arp_frame;
  output wire [ARP_LENGTH_W-1:0] m_arp_length;
  output wire m_stat_ack;
  output wire m_stat_ack_dropped;
  output wire m_stat_junk;
  output wire m_stat_bad_checksum;
  output wire m_stat_filtered;

  // INPUT BEAT
  // Ready follows reset directly, so a frame is taken in the first cycle after reset ends.
  wire beat = s_mac_rx_tvalid && !rst;

  assign s_mac_rx_tready = !rst;

  wire [7:0] lane[0:LANES-1];
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : byte_lane
      assign lane[lane_index] = s_mac_rx_tdata[8*lane_index+:8];
    end
  endgenerate

  wire [BRU_MAC_W-1:0] data_big_endian = {
    lane[0], lane[1], lane[2], lane[3], lane[4], lane[5], lane[6], lane[7]
  };

  // BEAT POSITION
  reg [BEAT_W-1:0] beat_index_reg;
  reg [BEAT_W+1:0] position_reg;  // beat index less two
  reg [BEAT_W+1:0] position_next_reg;  // beat index less one
  wire beat_index_full = &beat_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_index_reg <= {BEAT_W{1'b0}};
      position_reg <= POSITION_START;
      position_next_reg <= POSITION_NEXT_START;
    end else if (beat) begin
      if (s_mac_rx_tlast) begin
        beat_index_reg <= {BEAT_W{1'b0}};
        position_reg <= POSITION_START;
        position_next_reg <= POSITION_NEXT_START;
      end else if (!beat_index_full) begin
        beat_index_reg <= beat_index_reg + BEAT_ONE;
        position_reg <= position_reg + POSITION_ONE;
        position_next_reg <= position_next_reg + POSITION_ONE;
      end
    end
  end

  // FIELD CAPTURE
  reg [47:0] eth_dst_reg;
  reg [15:0] ethertype_reg;
  reg [7:0] ip_version_ihl_reg;
  reg [LEN_W-1:0] ip_length_reg;
  reg [13:0] ip_fragment_reg;  // MF and offset
  reg [7:0] ip_protocol_reg;
  reg [31:0] ip_source_reg;
  reg [31:0] ip_destination_reg;
  reg [15:0] udp_source_reg;
  reg [15:0] udp_destination_reg;
  reg [15:0] udp_length_reg;
  reg [15:0] udp_checksum_reg;
  reg [ACK_W-1:0] ack_reg;
  reg [7:0] ack_type_reg;
  reg dest_high_reg;  // destination byte at or past NUM_DESTS
  reg [ARP_W-1:0] arp_capture_reg;

  // Field bytes are packed big-endian as they arrive. The ack fields land in ack_reg in the
  // order dest, epoch, cum, trigger, bitmap, echo.
  always @(posedge clk) begin
    if (beat) begin
      case (beat_index_reg)
        0: begin
          eth_dst_reg <= {lane[0], lane[1], lane[2], lane[3], lane[4], lane[5]};
        end
        1: begin
          ethertype_reg <= {lane[4], lane[5]};
          ip_version_ihl_reg <= lane[6];
        end
        2: begin
          ip_length_reg   <= {lane[0], lane[1]};
          ip_fragment_reg <= {lane[4][5:0], lane[5]};
          ip_protocol_reg <= lane[7];
        end
        3: begin
          ip_source_reg <= {lane[2], lane[3], lane[4], lane[5]};
          ip_destination_reg[31:16] <= {lane[6], lane[7]};
        end
        4: begin
          ip_destination_reg[15:0] <= {lane[0], lane[1]};
          udp_source_reg <= {lane[2], lane[3]};
          udp_destination_reg <= {lane[4], lane[5]};
          udp_length_reg <= {lane[6], lane[7]};
        end
        5: begin
          udp_checksum_reg <= {lane[0], lane[1]};
          ack_type_reg <= lane[2];
          ack_reg[ACK_W-1-:5] <= lane[4][4:0];
          ack_reg[ACK_W-6-:8] <= lane[5];
          ack_reg[ACK_W-14-:16] <= {lane[6], lane[7]};
          dest_high_reg <= lane[4] >= DEST_BYTE_LIMIT;
        end
        6: ack_reg[ACK_W-30-:64] <= data_big_endian;
        7: ack_reg[ACK_W-94-:64] <= data_big_endian;
        8: ack_reg[ACK_W-158-:16] <= {lane[0], lane[1]};
        default: ;
      endcase
      if (beat_index_reg < ARP_BEATS) begin
        arp_capture_reg[BRU_MAC_W*beat_index_reg[2:0]+:BRU_MAC_W] <= s_mac_rx_tdata;
      end
    end
  end

  // WORD MASKS
  // Masks are decided from registers as the beat arrives, so the next stage only adds. A word
  // is in the UDP sum from the source IP to the end of the IPv4 packet, and its second byte is
  // zero when it lies past that end.
  reg [WORDS-1:0] ip_mask;
  reg [WORDS-1:0] udp_mask;
  reg [WORDS-1:0] low_zero;
  reg [LEN_W-1:0] word_offset;
  reg [LEN_W-1:0] word_position;
  integer mask_word;

  always @* begin
    for (mask_word = 0; mask_word < WORDS; mask_word = mask_word + 1) begin
      word_offset = {{(LEN_W - BEAT_W - 3) {1'b0}}, beat_index_reg, mask_word[1:0], 1'b0};
      if (mask_word == WORDS - 1) begin
        word_position = {position_next_reg, 3'b000};
      end else begin
        word_position = {position_reg, mask_word[1:0] + 2'd1, 1'b0};
      end
      ip_mask[mask_word]  = word_offset >= ETH_HEADER_BYTES && word_offset < IP_HEADER_END;
      udp_mask[mask_word] = word_offset >= PSEUDO_START && word_position < ip_length_reg;
      low_zero[mask_word] = {word_position[LEN_W-1:1], 1'b1} >= ip_length_reg;
    end
  end

  // CHECKSUM PIPELINE
  // Stage 1 holds the beat and its masks, stage 2 holds the words of the beat added, and the
  // running sums follow. The UDP length is added a second time and the protocol number at the
  // start, which completes the pseudo-header. The frame end travels along.
  reg sum1_valid_reg;
  reg sum1_last_reg;
  reg [BRU_MAC_W-1:0] sum1_data_reg;
  reg [LEN_W-1:0] sum1_offset_reg;
  reg [BRU_MAC_BYTES-1:0] sum1_keep_reg;
  reg sum1_user_reg;
  reg [WORDS-1:0] sum1_ip_mask_reg;
  reg [WORDS-1:0] sum1_udp_mask_reg;
  reg [WORDS-1:0] sum1_low_zero_reg;
  reg sum1_length_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum1_valid_reg <= 1'b0;
      sum1_last_reg  <= 1'b0;
    end else begin
      sum1_valid_reg <= beat;
      sum1_last_reg  <= beat && s_mac_rx_tlast;
    end
    sum1_data_reg <= data_big_endian;
    sum1_offset_reg <= {{(LEN_W - BEAT_W - 3) {1'b0}}, beat_index_reg, 3'b000};
    sum1_keep_reg <= s_mac_rx_tkeep;
    sum1_user_reg <= s_mac_rx_tuser;
    sum1_ip_mask_reg <= ip_mask;
    sum1_udp_mask_reg <= udp_mask;
    sum1_low_zero_reg <= low_zero;
    sum1_length_word_reg <= beat_index_reg == LENGTH_BEAT;
  end

  // The words of a beat are added as a balanced tree of two levels. The UDP length word is
  // doubled in place, which adds it a second time without a fifth term.
  reg [WORDS*WORD_W-1:0] ip_terms;
  reg [WORDS*WORD_W-1:0] udp_terms;
  reg [15:0] data_word;
  reg [15:0] udp_word;
  reg [3:0] keep_bytes;
  integer sum_word;
  integer keep_lane;

  always @* begin
    for (sum_word = 0; sum_word < WORDS; sum_word = sum_word + 1) begin
      data_word = sum1_data_reg[BRU_MAC_W-1-16*sum_word-:16];
      udp_word = sum1_low_zero_reg[sum_word] ? {data_word[15:8], 8'd0} : data_word;
      ip_terms[sum_word*WORD_W+:WORD_W] = sum1_ip_mask_reg[sum_word] ? {1'b0, data_word} :
          {WORD_W{1'b0}};
      if (!sum1_udp_mask_reg[sum_word]) begin
        udp_terms[sum_word*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end else if (sum_word == WORDS - 1 && sum1_length_word_reg) begin
        udp_terms[sum_word*WORD_W+:WORD_W] = {udp_word, 1'b0};
      end else begin
        udp_terms[sum_word*WORD_W+:WORD_W] = {1'b0, udp_word};
      end
    end
    keep_bytes = 4'd0;
    for (keep_lane = 0; keep_lane < LANES; keep_lane = keep_lane + 1) begin
      keep_bytes = keep_bytes + {3'b000, sum1_keep_reg[keep_lane]};
    end
  end

  wire [WORD_SUM_W-1:0] ip_words = ({2'b00, ip_terms[0+:WORD_W]} + {2'b00, ip_terms[WORD_W+:WORD_W]}) +
      ({2'b00, ip_terms[2*WORD_W+:WORD_W]} + {2'b00, ip_terms[3*WORD_W+:WORD_W]});
  wire [WORD_SUM_W-1:0] udp_words = ({2'b00, udp_terms[0+:WORD_W]} +
      {2'b00, udp_terms[WORD_W+:WORD_W]}) + ({2'b00, udp_terms[2*WORD_W+:WORD_W]} +
      {2'b00, udp_terms[3*WORD_W+:WORD_W]});

  reg sum2_valid_reg;
  reg sum2_last_reg;
  reg [WORD_SUM_W-1:0] sum2_ip_reg;
  reg [WORD_SUM_W-1:0] sum2_udp_reg;
  reg [LEN_W-1:0] sum2_length_reg;
  reg sum2_user_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum2_valid_reg <= 1'b0;
      sum2_last_reg  <= 1'b0;
    end else begin
      sum2_valid_reg <= sum1_valid_reg;
      sum2_last_reg  <= sum1_last_reg;
    end
    sum2_ip_reg     <= ip_words;
    sum2_udp_reg    <= udp_words;
    sum2_length_reg <= sum1_offset_reg + {{(LEN_W - 4) {1'b0}}, keep_bytes};
    sum2_user_reg   <= sum1_user_reg;
  end

  reg [SUM_W-1:0] ip_sum_reg;
  reg [SUM_W-1:0] udp_sum_reg;
  reg sum2_first_reg;
  wire [SUM_W-1:0] ip_sum_next = (sum2_first_reg ? {SUM_W{1'b0}} : ip_sum_reg) +
      {{(SUM_W - WORD_SUM_W) {1'b0}}, sum2_ip_reg};
  wire [SUM_W-1:0] udp_sum_next = (sum2_first_reg ? PSEUDO_PROTOCOL : udp_sum_reg) +
      {{(SUM_W - WORD_SUM_W) {1'b0}}, sum2_udp_reg};

  always @(posedge clk) begin
    if (rst) begin
      sum2_first_reg <= 1'b1;
    end else if (sum2_valid_reg) begin
      sum2_first_reg <= sum2_last_reg;
    end
  end

  always @(posedge clk) begin
    if (sum2_valid_reg) begin
      ip_sum_reg  <= ip_sum_next;
      udp_sum_reg <= udp_sum_next;
    end
  end

  // FRAME FIELDS
  // The fields are copied one cycle after the last beat, before the next frame's first beat
  // can overwrite them, and the two length sums needed by the checks are formed here.
  reg [47:0] frame_eth_dst_reg;
  reg [15:0] frame_ethertype_reg;
  reg [7:0] frame_ip_version_ihl_reg;
  reg [LEN_W-1:0] frame_ip_length_reg;
  reg [LEN_W-1:0] frame_ip_end_reg;  // IPv4 total length plus the Ethernet header
  reg [13:0] frame_ip_fragment_reg;
  reg [7:0] frame_ip_protocol_reg;
  reg [31:0] frame_ip_source_reg;
  reg [31:0] frame_ip_destination_reg;
  reg [15:0] frame_udp_source_reg;
  reg [15:0] frame_udp_destination_reg;
  reg [15:0] frame_udp_length_reg;
  reg [LEN_W-1:0] frame_udp_ip_length_reg;  // UDP length plus the IPv4 header
  reg [15:0] frame_udp_checksum_reg;
  reg [7:0] frame_ack_type_reg;
  reg [ACK_W-1:0] frame_ack_reg;
  reg frame_dest_high_reg;
  reg [ARP_W-1:0] frame_arp_reg;

  always @(posedge clk) begin
    if (sum1_valid_reg && sum1_last_reg) begin
      frame_eth_dst_reg         <= eth_dst_reg;
      frame_ethertype_reg       <= ethertype_reg;
      frame_ip_version_ihl_reg  <= ip_version_ihl_reg;
      frame_ip_length_reg       <= ip_length_reg;
      frame_ip_end_reg          <= ip_length_reg + ETH_HEADER_BYTES;
      frame_ip_fragment_reg     <= ip_fragment_reg;
      frame_ip_protocol_reg     <= ip_protocol_reg;
      frame_ip_source_reg       <= ip_source_reg;
      frame_ip_destination_reg  <= ip_destination_reg;
      frame_udp_source_reg      <= udp_source_reg;
      frame_udp_destination_reg <= udp_destination_reg;
      frame_udp_length_reg      <= udp_length_reg;
      frame_udp_ip_length_reg   <= udp_length_reg + IP_HEADER_BYTES;
      frame_udp_checksum_reg    <= udp_checksum_reg;
      frame_ack_type_reg        <= ack_type_reg;
      frame_ack_reg             <= ack_reg;
      frame_dest_high_reg       <= dest_high_reg;
      frame_arp_reg             <= arp_capture_reg;
    end
  end

  // DECISION STAGE 1
  reg d1_valid_reg;
  reg d1_user_reg;
  reg [SUM_W-1:0] d1_ip_sum_reg;
  reg [SUM_W-1:0] d1_udp_sum_reg;
  reg [LEN_W-1:0] d1_length_reg;
  reg [47:0] d1_eth_dst_reg;
  reg [15:0] d1_ethertype_reg;
  reg [7:0] d1_ip_version_ihl_reg;
  reg [LEN_W-1:0] d1_ip_length_reg;
  reg [LEN_W-1:0] d1_ip_end_reg;
  reg [13:0] d1_ip_fragment_reg;
  reg [7:0] d1_ip_protocol_reg;
  reg [31:0] d1_ip_source_reg;
  reg [31:0] d1_ip_destination_reg;
  reg [15:0] d1_udp_source_reg;
  reg [15:0] d1_udp_destination_reg;
  reg [15:0] d1_udp_length_reg;
  reg [LEN_W-1:0] d1_udp_ip_length_reg;
  reg [15:0] d1_udp_checksum_reg;
  reg [7:0] d1_ack_type_reg;
  reg [ACK_W-1:0] d1_ack_reg;
  reg d1_dest_high_reg;
  reg [ARP_W-1:0] d1_arp_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= sum2_valid_reg && sum2_last_reg;
    end
    d1_user_reg            <= sum2_user_reg;
    d1_ip_sum_reg          <= ip_sum_next;
    d1_udp_sum_reg         <= udp_sum_next;
    d1_length_reg          <= sum2_length_reg;
    d1_eth_dst_reg         <= frame_eth_dst_reg;
    d1_ethertype_reg       <= frame_ethertype_reg;
    d1_ip_version_ihl_reg  <= frame_ip_version_ihl_reg;
    d1_ip_length_reg       <= frame_ip_length_reg;
    d1_ip_end_reg          <= frame_ip_end_reg;
    d1_ip_fragment_reg     <= frame_ip_fragment_reg;
    d1_ip_protocol_reg     <= frame_ip_protocol_reg;
    d1_ip_source_reg       <= frame_ip_source_reg;
    d1_ip_destination_reg  <= frame_ip_destination_reg;
    d1_udp_source_reg      <= frame_udp_source_reg;
    d1_udp_destination_reg <= frame_udp_destination_reg;
    d1_udp_length_reg      <= frame_udp_length_reg;
    d1_udp_ip_length_reg   <= frame_udp_ip_length_reg;
    d1_udp_checksum_reg    <= frame_udp_checksum_reg;
    d1_ack_type_reg        <= frame_ack_type_reg;
    d1_ack_reg             <= frame_ack_reg;
    d1_dest_high_reg       <= frame_dest_high_reg;
    d1_arp_reg             <= frame_arp_reg;
  end

  // Short frames never reach the later beats, so their captured fields are stale. Every check
  // that uses a field also requires the frame to be long enough to hold it.

  // DESTINATION ROWS
  // Rows start at the register reset values (port 0, address 0, UDP port 0) and follow the
  // committed rows. The row of the ack's destination is read beside the checks.
  reg [NUM_DESTS*BRU_PORT_W-1:0] row_port_reg;
  reg [NUM_DESTS*32-1:0] row_ip_reg;
  reg [NUM_DESTS*16-1:0] row_udp_reg;
  reg [BRU_PORT_W-1:0] d2_row_port_reg;
  reg [31:0] d2_row_ip_reg;
  reg [15:0] d2_row_udp_reg;
  wire [DEST_INDEX_W-1:0] row_write_index = cfg_dest_index[DEST_INDEX_W-1:0];
  wire row_write = cfg_dest_we && {1'b0, cfg_dest_index} < DEST_LIMIT;
  wire [DEST_INDEX_W-1:0] row_read_index = d1_ack_reg[ACK_W-BRU_DEST_W+:DEST_INDEX_W];

  always @(posedge clk) begin
    if (rst) begin
      row_port_reg <= {(NUM_DESTS * BRU_PORT_W) {1'b0}};
      row_ip_reg   <= {(NUM_DESTS * 32) {1'b0}};
      row_udp_reg  <= {(NUM_DESTS * 16) {1'b0}};
    end else if (row_write) begin
      row_port_reg[row_write_index*BRU_PORT_W+:BRU_PORT_W] <= cfg_dest_port;
      row_ip_reg[row_write_index*32+:32] <= cfg_dest_server_ip;
      row_udp_reg[row_write_index*16+:16] <= cfg_dest_server_udp;
    end
  end

  always @(posedge clk) begin
    d2_row_port_reg <= row_port_reg[row_read_index*BRU_PORT_W+:BRU_PORT_W];
    d2_row_ip_reg   <= row_ip_reg[row_read_index*32+:32];
    d2_row_udp_reg  <= row_udp_reg[row_read_index*16+:16];
  end

  // DECISION STAGE 2
  // Each sum is folded once and compared against its two all-ones forms.
  reg d2_valid_reg;
  reg d2_junk_frame_reg;
  reg d2_arp_reg;
  reg d2_eth_bad_reg;
  reg d2_ip_sum_bad_reg;
  reg d2_ip_bad_reg;
  reg d2_udp_sum_bad_reg;
  reg d2_udp_bad_reg;
  reg [ACK_W-1:0] d2_ack_reg;
  reg d2_dest_high_reg;
  reg [ARP_W-1:0] d2_arp_frame_reg;
  reg [ARP_LENGTH_W-1:0] d2_arp_length_reg;
  reg [31:0] d2_ip_source_reg;
  reg [15:0] d2_udp_source_reg;

  wire [FOLD_W-1:0] ip_fold = {1'b0, d1_ip_sum_reg[15:0]} +
      {{(FOLD_W - SUM_W + 16) {1'b0}}, d1_ip_sum_reg[SUM_W-1:16]};
  wire [FOLD_W-1:0] udp_fold = {1'b0, d1_udp_sum_reg[15:0]} +
      {{(FOLD_W - SUM_W + 16) {1'b0}}, d1_udp_sum_reg[SUM_W-1:16]};

  always @(posedge clk) begin
    if (rst) begin
      d2_valid_reg <= 1'b0;
    end else begin
      d2_valid_reg <= d1_valid_reg && cfg_port_enable;
    end
    d2_junk_frame_reg <= d1_user_reg;
    d2_arp_reg <= d1_length_reg >= ETH_HEADER_BYTES && d1_ethertype_reg == ETHERTYPE_ARP;
    d2_eth_bad_reg <= d1_length_reg < IP_HEADER_END || d1_eth_dst_reg != cfg_port_mac ||
        d1_ethertype_reg != ETHERTYPE_IPV4 || d1_ip_version_ihl_reg != IP_VERSION_IHL ||
        d1_ip_length_reg < IP_MIN_LENGTH || d1_ip_end_reg > d1_length_reg;
    d2_ip_sum_bad_reg <= ip_fold != FOLD_GOOD && ip_fold != FOLD_GOOD_CARRY;
    d2_ip_bad_reg <= d1_ip_fragment_reg != 14'd0 || d1_ip_protocol_reg != IP_PROTOCOL_UDP ||
        d1_ip_destination_reg != cfg_port_ip || d1_udp_ip_length_reg != d1_ip_length_reg;
    d2_udp_sum_bad_reg <= d1_udp_checksum_reg != 16'd0 && udp_fold != FOLD_GOOD &&
        udp_fold != FOLD_GOOD_CARRY;
    d2_udp_bad_reg <= d1_udp_destination_reg != cfg_local_udp_port ||
        d1_udp_length_reg != ACK_UDP_LENGTH || d1_ack_type_reg != ACK_TYPE_BYTE;
    d2_ack_reg <= d1_ack_reg;
    d2_dest_high_reg <= d1_dest_high_reg;
    d2_arp_frame_reg <= d1_arp_reg;
    d2_arp_length_reg <= d1_length_reg > ARP_BYTES ? ARP_LENGTH_MAX : d1_length_reg[ARP_LENGTH_W-1:0];
    d2_ip_source_reg <= d1_ip_source_reg;
    d2_udp_source_reg <= d1_udp_source_reg;
  end

  // CLASSIFICATION
  // In the order of the receive checks, the first failing check decides.
  wire row_port_match = d2_row_port_reg == PORT;
  wire row_ip_match = d2_row_ip_reg == d2_ip_source_reg;
  wire row_udp_match = d2_row_udp_reg == d2_udp_source_reg;
  wire filtered = d2_dest_high_reg || !row_port_match || !row_ip_match || !row_udp_match;

  wire is_junk = d2_junk_frame_reg || (!d2_arp_reg && (d2_eth_bad_reg ||
      (!d2_ip_sum_bad_reg && d2_ip_bad_reg) ||
      (!d2_ip_sum_bad_reg && !d2_ip_bad_reg && !d2_udp_sum_bad_reg && d2_udp_bad_reg)));
  wire is_arp = !d2_junk_frame_reg && d2_arp_reg;
  wire is_bad_checksum = !d2_junk_frame_reg && !d2_arp_reg && !d2_eth_bad_reg &&
      (d2_ip_sum_bad_reg || (!d2_ip_bad_reg && d2_udp_sum_bad_reg));
  wire is_candidate = !is_junk && !is_arp && !is_bad_checksum;
  wire is_filtered = is_candidate && filtered;
  wire is_ack = is_candidate && !filtered;

  // JUNK RATE LIMIT
  // The limit compare and the increment are formed side by side and picked after.
  reg [WINDOW_W-1:0] window_reg;
  reg [JUNK_W-1:0] junk_count_reg;
  wire window_changed = window_reg != s_time_us[TIME_W-1:WINDOW_LSB];
  wire junk_room = window_changed ? cfg_junk_rate != JUNK_ZERO : junk_count_reg < cfg_junk_rate;
  wire count_junk = d2_valid_reg && is_junk && junk_room;
  wire [JUNK_W-1:0] junk_kept = window_changed ? JUNK_ZERO : junk_count_reg;
  wire [JUNK_W-1:0] junk_grown = window_changed ? JUNK_ONE : junk_count_reg + JUNK_ONE;

  always @(posedge clk) begin
    if (rst) begin
      window_reg <= {WINDOW_W{1'b0}};
      junk_count_reg <= JUNK_ZERO;
    end else begin
      window_reg <= s_time_us[TIME_W-1:WINDOW_LSB];
      junk_count_reg <= count_junk ? junk_grown : junk_kept;
    end
  end

  // ACK FIFO
  wire ack_fifo_ready;
  wire ack_fifo_valid;
  wire push_ack = d2_valid_reg && is_ack && ack_fifo_ready;
  wire [ACK_W-1:0] ack_fifo_data;
  // Occupancy is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ACK_FIFO_DEPTH+1)-1:0] ack_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(ACK_FIFO_DEPTH)
  ) ack_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_ack),
      .s_ready(ack_fifo_ready),
      .s_data (d2_ack_reg),
      .m_valid(ack_fifo_valid),
      .m_ready(m_ack_ready && !rst),
      .m_data (ack_fifo_data),
      .count  (ack_fifo_count)
  );

  assign m_ack_valid = ack_fifo_valid && !rst;
  assign {m_ack_dest, m_ack_epoch, m_ack_cum, m_ack_trigger, m_ack_bitmap, m_ack_echo} =
      ack_fifo_data;

  // ARP HAND-OFF
  // One frame is held until the ARP unit takes it, whatever the rate. An ARP frame that finds
  // it full is dropped, so the receive path never waits on the ARP unit.
  reg arp_valid_reg;
  reg [ARP_W-1:0] arp_frame_reg;
  reg [ARP_LENGTH_W-1:0] arp_length_reg;
  wire arp_load = d2_valid_reg && is_arp && (!arp_valid_reg || m_arp_ready);

  always @(posedge clk) begin
    if (rst) begin
      arp_valid_reg <= 1'b0;
    end else if (arp_load) begin
      arp_valid_reg <= 1'b1;
    end else if (m_arp_ready) begin
      arp_valid_reg <= 1'b0;
    end
    if (arp_load) begin
      arp_frame_reg  <= d2_arp_frame_reg;
      arp_length_reg <= d2_arp_length_reg;
    end
  end

  assign m_arp_valid  = arp_valid_reg && !rst;
  assign m_arp_frame  = arp_frame_reg;
  assign m_arp_length = arp_length_reg;

  // STATISTICS
  reg stat_ack_reg;
  reg stat_ack_dropped_reg;
  reg stat_junk_reg;
  reg stat_bad_checksum_reg;
  reg stat_filtered_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_ack_reg          <= 1'b0;
      stat_ack_dropped_reg  <= 1'b0;
      stat_junk_reg         <= 1'b0;
      stat_bad_checksum_reg <= 1'b0;
      stat_filtered_reg     <= 1'b0;
    end else begin
      stat_ack_reg          <= push_ack;
      stat_ack_dropped_reg  <= d2_valid_reg && is_ack && !ack_fifo_ready;
      stat_junk_reg         <= count_junk;
      stat_bad_checksum_reg <= d2_valid_reg && is_bad_checksum;
      stat_filtered_reg     <= d2_valid_reg && is_filtered;
    end
  end

  assign m_stat_ack          = stat_ack_reg && !rst;
  assign m_stat_ack_dropped  = stat_ack_dropped_reg && !rst;
  assign m_stat_junk         = stat_junk_reg && !rst;
  assign m_stat_bad_checksum = stat_bad_checksum_reg && !rst;
  assign m_stat_filtered     = stat_filtered_reg && !rst;

endmodule
