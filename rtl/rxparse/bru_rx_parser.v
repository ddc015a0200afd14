// Receive parser of one port: validates frames and queues decoded acks.
module bru_rx_parser #(
    parameter PORT = 0,
    parameter NUM_DESTS = 32,
    parameter ACK_FIFO_DEPTH = 16
) (
    input wire clk,
    input wire rst,

    // MAC receive
    input  wire        s_mac_rx_tvalid,
    output wire        s_mac_rx_tready,
    input  wire [63:0] s_mac_rx_tdata,
    input  wire [ 7:0] s_mac_rx_tkeep,
    input  wire        s_mac_rx_tlast,
    input  wire        s_mac_rx_tuser,

    // port configuration
    input wire        cfg_port_enable,
    input wire [47:0] cfg_port_mac,
    input wire [31:0] cfg_port_ip,
    input wire [15:0] cfg_local_udp_port,
    input wire [15:0] cfg_junk_rate,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the rate window number is used.
    input wire [31:0] s_time_us,
    /* verilator lint_on UNUSEDSIGNAL */

    // destination rows
    input wire        cfg_dest_we,
    input wire [ 4:0] cfg_dest_index,
    input wire [ 1:0] cfg_dest_port,
    input wire [31:0] cfg_dest_server_ip,
    input wire [15:0] cfg_dest_server_udp,

    // decoded acks
    output wire        m_ack_valid,
    input  wire        m_ack_ready,
    output wire [ 4:0] m_ack_dest,
    output wire [ 7:0] m_ack_epoch,
    output wire [31:0] m_ack_cum,
    output wire [31:0] m_ack_trigger,
    output wire [63:0] m_ack_bitmap,
    output wire [31:0] m_ack_echo,

    // ARP frames, first 64 bytes
    output reg          m_arp_valid,
    input  wire         m_arp_ready,
    output reg  [511:0] m_arp_frame,
    output reg  [  6:0] m_arp_length,

    // statistics
    output reg m_stat_ack,
    output reg m_stat_ack_dropped,
    output reg m_stat_junk,
    output reg m_stat_bad_checksum,
    output reg m_stat_filtered
);

  `include "bru_defs.vh"

  localparam BEAT_W = 11;  // beats of a jumbo frame
  localparam SUM_W = 28;  // running sums, folded at the end
  localparam LEN_W = 16;
  localparam ACK_W = BRU_DEST_W + BRU_EPOCH_W + 3 * BRU_SEQ_W + BRU_BITMAP_W;
  localparam ROW_W = BRU_PORT_W + 32 + 16;
  localparam ARP_BEATS = 8;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [15:0] ETHERTYPE_ARP = 16'h0806;
  localparam [7:0] IP_VERSION_IHL = 8'h45;
  localparam [7:0] IP_PROTOCOL_UDP = 8'd17;
  localparam [15:0] ACK_UDP_LENGTH = 16'd40;
  localparam [7:0] ACK_TYPE_BYTE = {BRU_VERSION, BRU_TYPE_ACK};
  localparam [LEN_W-1:0] IP_MIN_LENGTH = 16'd28;
  localparam [LEN_W-1:0] ETH_HEADER_BYTES = 16'd14;
  localparam [LEN_W-1:0] IP_HEADER_END = 16'd34;
  localparam [LEN_W-1:0] PSEUDO_START = 16'd26;  // source IP, start of the UDP sum
  localparam [63:0] WORD_STEP = {16'd6, 16'd4, 16'd2, 16'd0};

  // JUNK RATE WINDOW
  localparam WINDOW_LSB = 10;

  integer i;

  // INPUT BEAT
  // Ready follows reset directly, so a frame is taken in the first cycle
  // after reset ends.
  wire beat = s_mac_rx_tvalid && !rst;

  assign s_mac_rx_tready = !rst;

  wire [7:0] lane[0:7];
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_lane
      assign lane[g] = s_mac_rx_tdata[8*g+:8];
    end
  endgenerate

  wire [63:0] s_mac_rx_tdata_be = {
    lane[0], lane[1], lane[2], lane[3], lane[4], lane[5], lane[6], lane[7]
  };

  // FIELD CAPTURE
  reg [BEAT_W-1:0] beat_index_reg;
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
  reg [511:0] arp_capture_reg;

  wire [BEAT_W-1:0] beat_index_next = beat_index_reg + 1'b1;
  wire beat_index_full = &beat_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_index_reg <= {BEAT_W{1'b0}};
    end else if (beat) begin
      if (s_mac_rx_tlast) beat_index_reg <= {BEAT_W{1'b0}};
      else if (!beat_index_full) beat_index_reg <= beat_index_next;
    end
  end

  // Field bytes are packed big-endian as they arrive; the ack fields land in
  // ack_reg in the order dest, epoch, cum, trigger, bitmap, echo.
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
        end
        6: ack_reg[ACK_W-30-:64] <= s_mac_rx_tdata_be;
        7: ack_reg[ACK_W-94-:64] <= s_mac_rx_tdata_be;
        8: ack_reg[ACK_W-158-:16] <= {lane[0], lane[1]};
        default: ;
      endcase
      if (beat_index_reg < ARP_BEATS) arp_capture_reg[64*beat_index_reg[2:0]+:64] <= s_mac_rx_tdata;
    end
  end

  // A frame whose destination byte holds an index past NUM_DESTS is filtered.
  reg dest_high_reg;
  always @(posedge clk) begin
    if (beat && beat_index_reg == 5) dest_high_reg <= (lane[4] >= NUM_DESTS);
  end

  // CHECKSUM PIPELINE
  // Stage 1 registers the beat and its byte offset, stage 2 masks and adds
  // the four 16-bit words, stage 3 accumulates. The frame end travels along.
  reg             sum1_valid_reg;
  reg             sum1_last_reg;
  reg [     63:0] sum1_data_reg;
  reg [LEN_W-1:0] sum1_offset_reg;
  reg [      7:0] sum1_keep_reg;
  reg             sum1_user_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum1_valid_reg <= 1'b0;
      sum1_last_reg  <= 1'b0;
    end else begin
      sum1_valid_reg <= beat;
      sum1_last_reg  <= beat && s_mac_rx_tlast;
    end
    sum1_data_reg   <= s_mac_rx_tdata_be;
    sum1_offset_reg <= {{(LEN_W - BEAT_W - 3) {1'b0}}, beat_index_reg, 3'b000};
    sum1_keep_reg   <= s_mac_rx_tkeep;
    sum1_user_reg   <= s_mac_rx_tuser;
  end

  // UDP end offset, known from beat 3 on
  wire [LEN_W-1:0] udp_end = ip_length_reg + ETH_HEADER_BYTES;

  reg [17:0] ip_words;
  reg [17:0] udp_words;
  reg [LEN_W-1:0] word_offset;
  reg [15:0] udp_word;
  always @(*) begin
    ip_words  = 18'd0;
    udp_words = 18'd0;
    for (i = 0; i < 4; i = i + 1) begin
      word_offset = sum1_offset_reg + WORD_STEP[16*i+:16];
      if (word_offset >= ETH_HEADER_BYTES && word_offset < IP_HEADER_END)
        ip_words = ip_words + {2'b00, sum1_data_reg[63-16*i-:16]};
      udp_word = sum1_data_reg[63-16*i-:16];
      if (word_offset + 1 >= udp_end) udp_word[7:0] = 8'd0;
      if (word_offset >= PSEUDO_START && word_offset < udp_end)
        udp_words = udp_words + {2'b00, udp_word};
    end
  end

  reg             sum2_valid_reg;
  reg             sum2_last_reg;
  reg [     17:0] sum2_ip_reg;
  reg [     17:0] sum2_udp_reg;
  reg [LEN_W-1:0] sum2_length_reg;
  reg             sum2_user_reg;

  reg [      3:0] keep_bytes;
  always @(*) begin
    keep_bytes = 4'd0;
    for (i = 0; i < 8; i = i + 1) keep_bytes = keep_bytes + {3'b000, sum1_keep_reg[i]};
  end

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
      {{(SUM_W - 18) {1'b0}}, sum2_ip_reg};
  wire [SUM_W-1:0] udp_sum_next = (sum2_first_reg ? {SUM_W{1'b0}} : udp_sum_reg) +
      {{(SUM_W - 18) {1'b0}}, sum2_udp_reg};

  always @(posedge clk) begin
    if (rst) sum2_first_reg <= 1'b1;
    else if (sum2_valid_reg) sum2_first_reg <= sum2_last_reg;
  end

  always @(posedge clk) begin
    if (sum2_valid_reg) begin
      ip_sum_reg  <= ip_sum_next;
      udp_sum_reg <= udp_sum_next;
    end
  end

  // DECISION PIPELINE
  // The fields are copied one cycle after the last beat, before the next
  // frame's first beat can overwrite them; the sums follow a cycle later.
  reg [47:0] frame_eth_dst_reg;
  reg [15:0] frame_ethertype_reg;
  reg [7:0] frame_ip_version_ihl_reg;
  reg [LEN_W-1:0] frame_ip_length_reg;
  reg [13:0] frame_ip_fragment_reg;
  reg [7:0] frame_ip_protocol_reg;
  reg [31:0] frame_ip_source_reg;
  reg [31:0] frame_ip_destination_reg;
  reg [15:0] frame_udp_source_reg;
  reg [15:0] frame_udp_destination_reg;
  reg [15:0] frame_udp_length_reg;
  reg [15:0] frame_udp_checksum_reg;
  reg [7:0] frame_ack_type_reg;
  reg [ACK_W-1:0] frame_ack_reg;
  reg frame_dest_high_reg;
  reg [511:0] frame_arp_reg;

  always @(posedge clk) begin
    if (sum1_valid_reg && sum1_last_reg) begin
      frame_eth_dst_reg         <= eth_dst_reg;
      frame_ethertype_reg       <= ethertype_reg;
      frame_ip_version_ihl_reg  <= ip_version_ihl_reg;
      frame_ip_length_reg       <= ip_length_reg;
      frame_ip_fragment_reg     <= ip_fragment_reg;
      frame_ip_protocol_reg     <= ip_protocol_reg;
      frame_ip_source_reg       <= ip_source_reg;
      frame_ip_destination_reg  <= ip_destination_reg;
      frame_udp_source_reg      <= udp_source_reg;
      frame_udp_destination_reg <= udp_destination_reg;
      frame_udp_length_reg      <= udp_length_reg;
      frame_udp_checksum_reg    <= udp_checksum_reg;
      frame_ack_type_reg        <= ack_type_reg;
      frame_ack_reg             <= ack_reg;
      frame_dest_high_reg       <= dest_high_reg;
      frame_arp_reg             <= arp_capture_reg;
    end
  end

  reg d1_valid_reg;
  reg d1_user_reg;
  reg [SUM_W-1:0] d1_ip_sum_reg;
  reg [SUM_W-1:0] d1_udp_sum_reg;
  reg [LEN_W-1:0] d1_length_reg;
  reg [47:0] d1_eth_dst_reg;
  reg [15:0] d1_ethertype_reg;
  reg [7:0] d1_ip_version_ihl_reg;
  reg [LEN_W-1:0] d1_ip_length_reg;
  reg [13:0] d1_ip_fragment_reg;
  reg [7:0] d1_ip_protocol_reg;
  reg [31:0] d1_ip_source_reg;
  reg [31:0] d1_ip_destination_reg;
  reg [15:0] d1_udp_source_reg;
  reg [15:0] d1_udp_destination_reg;
  reg [15:0] d1_udp_length_reg;
  reg [15:0] d1_udp_checksum_reg;
  reg [7:0] d1_ack_type_reg;
  reg [ACK_W-1:0] d1_ack_reg;
  reg d1_dest_high_reg;
  reg [511:0] d1_arp_reg;

  always @(posedge clk) begin
    if (rst) d1_valid_reg <= 1'b0;
    else d1_valid_reg <= sum2_valid_reg && sum2_last_reg;
    d1_user_reg            <= sum2_user_reg;
    d1_ip_sum_reg          <= ip_sum_next;
    d1_udp_sum_reg         <= udp_sum_next;
    d1_length_reg          <= sum2_length_reg;
    d1_eth_dst_reg         <= frame_eth_dst_reg;
    d1_ethertype_reg       <= frame_ethertype_reg;
    d1_ip_version_ihl_reg  <= frame_ip_version_ihl_reg;
    d1_ip_length_reg       <= frame_ip_length_reg;
    d1_ip_fragment_reg     <= frame_ip_fragment_reg;
    d1_ip_protocol_reg     <= frame_ip_protocol_reg;
    d1_ip_source_reg       <= frame_ip_source_reg;
    d1_ip_destination_reg  <= frame_ip_destination_reg;
    d1_udp_source_reg      <= frame_udp_source_reg;
    d1_udp_destination_reg <= frame_udp_destination_reg;
    d1_udp_length_reg      <= frame_udp_length_reg;
    d1_udp_checksum_reg    <= frame_udp_checksum_reg;
    d1_ack_type_reg        <= frame_ack_type_reg;
    d1_ack_reg             <= frame_ack_reg;
    d1_dest_high_reg       <= frame_dest_high_reg;
    d1_arp_reg             <= frame_arp_reg;
  end

  // Short frames never reach the later beats, so their captured fields are
  // stale; every check that uses a field also requires the frame to be long
  // enough to hold it.

  // DESTINATION ROWS
  wire [ROW_W-1:0] row_read_data;
  bru_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_DESTS)
  ) u_rows (
      .clk          (clk),
      .rst          (rst),
      .write_enable (cfg_dest_we),
      .write_address(cfg_dest_index[$clog2(NUM_DESTS)-1:0]),
      .write_data   ({cfg_dest_port, cfg_dest_server_ip, cfg_dest_server_udp}),
      .read_enable  (d1_valid_reg),
      .read_address (d1_ack_reg[ACK_W-1-:5]),
      .read_data    (row_read_data)
  );

  // Stage D2: fold the sums and evaluate the checks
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
  reg [511:0] d2_arp_frame_reg;
  reg [6:0] d2_arp_length_reg;
  reg [31:0] d2_ip_source_reg;
  reg [15:0] d2_udp_source_reg;

  wire [16:0] ip_fold = {1'b0, d1_ip_sum_reg[15:0]} + {{(33 - SUM_W) {1'b0}}, d1_ip_sum_reg[SUM_W-1:16]};
  // Pseudo-header: protocol and UDP length; the addresses are in the sum.
  wire [SUM_W-1:0] udp_total = d1_udp_sum_reg + {{(SUM_W - 8) {1'b0}}, IP_PROTOCOL_UDP} +
      {{(SUM_W - 16) {1'b0}}, d1_udp_length_reg};
  wire [16:0] udp_fold = {1'b0, udp_total[15:0]} + {{(33 - SUM_W) {1'b0}}, udp_total[SUM_W-1:16]};

  always @(posedge clk) begin
    if (rst) d2_valid_reg <= 1'b0;
    else d2_valid_reg <= d1_valid_reg && cfg_port_enable;
    d2_junk_frame_reg <= d1_user_reg;
    d2_arp_reg <= d1_length_reg >= ETH_HEADER_BYTES && d1_ethertype_reg == ETHERTYPE_ARP;
    d2_eth_bad_reg <= d1_length_reg < IP_HEADER_END || d1_eth_dst_reg != cfg_port_mac ||
        d1_ethertype_reg != ETHERTYPE_IPV4 || d1_ip_version_ihl_reg != IP_VERSION_IHL ||
        d1_ip_length_reg < IP_MIN_LENGTH || d1_ip_length_reg + ETH_HEADER_BYTES > d1_length_reg;
    d2_ip_sum_bad_reg <= (ip_fold[15:0] + ip_fold[16]) != 16'hFFFF;
    d2_ip_bad_reg <= d1_ip_fragment_reg != 14'd0 || d1_ip_protocol_reg != IP_PROTOCOL_UDP ||
        d1_ip_destination_reg != cfg_port_ip || d1_udp_length_reg + 16'd20 != d1_ip_length_reg;
    d2_udp_sum_bad_reg <= d1_udp_checksum_reg != 16'd0 && (udp_fold[15:0] + udp_fold[16]) != 16'hFFFF;
    d2_udp_bad_reg <= d1_udp_destination_reg != cfg_local_udp_port ||
        d1_udp_length_reg != ACK_UDP_LENGTH || d1_ack_type_reg != ACK_TYPE_BYTE;
    d2_ack_reg <= d1_ack_reg;
    d2_dest_high_reg <= d1_dest_high_reg;
    d2_arp_frame_reg <= d1_arp_reg;
    d2_arp_length_reg <= d1_length_reg > 16'd64 ? 7'd64 : d1_length_reg[6:0];
    d2_ip_source_reg <= d1_ip_source_reg;
    d2_udp_source_reg <= d1_udp_source_reg;
  end

  // Stage D3: classify in the order of the receive checks
  wire row_port_match = row_read_data[ROW_W-1-:BRU_PORT_W] == PORT;
  wire row_ip_match = row_read_data[16+:32] == d2_ip_source_reg;
  wire row_udp_match = row_read_data[15:0] == d2_udp_source_reg;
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
  reg [31-WINDOW_LSB:0] window_reg;
  reg [15:0] junk_count_reg;
  wire window_changed = window_reg != s_time_us[31:WINDOW_LSB];
  wire [15:0] junk_count = window_changed ? 16'd0 : junk_count_reg;
  wire count_junk = d2_valid_reg && is_junk && junk_count < cfg_junk_rate;

  always @(posedge clk) begin
    if (rst) begin
      window_reg <= {(32 - WINDOW_LSB) {1'b0}};
      junk_count_reg <= 16'd0;
    end else begin
      window_reg <= s_time_us[31:WINDOW_LSB];
      junk_count_reg <= junk_count + count_junk;
    end
  end

  // ACK FIFO
  wire ack_fifo_ready;
  wire push_ack = d2_valid_reg && is_ack && ack_fifo_ready;
  wire [ACK_W-1:0] ack_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is read only by the bound checker.
  wire [$clog2(ACK_FIFO_DEPTH+1)-1:0] ack_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(ACK_FIFO_DEPTH)
  ) u_ack_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_ack),
      .s_ready(ack_fifo_ready),
      .s_data (d2_ack_reg),
      .m_valid(m_ack_valid),
      .m_ready(m_ack_ready),
      .m_data (ack_fifo_data),
      .count  (ack_fifo_count)
  );

  assign {m_ack_dest, m_ack_epoch, m_ack_cum, m_ack_trigger, m_ack_bitmap, m_ack_echo} = ack_fifo_data;

  // ARP HAND-OFF
  // One frame is held; an ARP frame that finds it full is dropped.
  always @(posedge clk) begin
    if (rst) begin
      m_arp_valid <= 1'b0;
    end else if (d2_valid_reg && is_arp && (!m_arp_valid || m_arp_ready)) begin
      m_arp_valid <= 1'b1;
    end else if (m_arp_ready) begin
      m_arp_valid <= 1'b0;
    end
    if (d2_valid_reg && is_arp && (!m_arp_valid || m_arp_ready)) begin
      m_arp_frame  <= d2_arp_frame_reg;
      m_arp_length <= d2_arp_length_reg;
    end
  end

  // STATISTICS
  always @(posedge clk) begin
    if (rst) begin
      m_stat_ack          <= 1'b0;
      m_stat_ack_dropped  <= 1'b0;
      m_stat_junk         <= 1'b0;
      m_stat_bad_checksum <= 1'b0;
      m_stat_filtered     <= 1'b0;
    end else begin
      m_stat_ack          <= push_ack;
      m_stat_ack_dropped  <= d2_valid_reg && is_ack && !ack_fifo_ready;
      m_stat_junk         <= count_junk;
      m_stat_bad_checksum <= d2_valid_reg && is_bad_checksum;
      m_stat_filtered     <= d2_valid_reg && is_filtered;
    end
  end

endmodule
