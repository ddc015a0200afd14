// Frame choice, header fields, both checksums and the timer arm of one port.
module bru_pkt_builder_header (
    clk,
    rst,
    cfg_port_mac,
    cfg_port_ip,
    cfg_local_udp_port,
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
    s_new_desc_valid,
    s_new_desc_ready,
    s_new_desc,
    s_retx_desc_valid,
    s_retx_desc_ready,
    s_retx_desc,
    s_retx_credit,
    m_charge_valid,
    m_charge_length,
    s_launch_allowed,
    m_arm_valid,
    m_arm_ready,
    m_arm_slot,
    m_arm_dest,
    m_arm_pos,
    m_arm_epoch,
    m_arm_retries,
    m_job_valid,
    m_job_ready,
    m_job_discard,
    m_job_retx,
    m_job_header,
    m_job_words,
    m_job_tail_beats,
    m_job_beats,
    m_job_last_keep,
    m_job_carry_only,
    m_job_dest,
    m_job_length,
    m_job_slot
);

  parameter NUM_DESTS = 32;
  parameter QUEUE_FRAMES = 32;

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam DESC_W = BRU_SEQ_W + BRU_EPOCH_W + BRU_DEST_W + BRU_STREAM_W + 4 + BRU_LEN_W +
      BRU_CSUM_W + BRU_EVENT_W + BRU_OFFSET_W + BRU_SLOT_W + BRU_POS_W + BRU_RETRY_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam MAC_ADDRESS_W = 48;
  localparam IP_ADDRESS_W = 32;
  localparam UDP_PORT_W = 16;
  localparam ENTRIES = 2;  // address entries per destination, one per epoch parity
  localparam FIELD_W = 16;
  localparam HEADER_BYTES = 74;
  localparam HEADER_W = 8 * HEADER_BYTES;
  localparam WORDS_W = 9;
  localparam BEATS_W = 11;
  localparam KEEP_W = BRU_MAC_BYTES;
  localparam FRAGMENT_FLAGS_W = 4;
  localparam STATIC_UDP_WORDS = 20;
  localparam STATIC_IP_WORDS = 8;
  localparam DYNAMIC_UDP_WORDS = 6;
  localparam DYNAMIC_IP_WORDS = 2;

  // HEADER BYTE OFFSETS
  localparam ETH_DEST_BYTE = 0;
  localparam ETH_SOURCE_BYTE = 6;
  localparam ETH_TYPE_BYTE = 12;
  localparam IP_VERSION_BYTE = 14;
  localparam IP_LENGTH_BYTE = 16;
  localparam IP_ID_BYTE = 18;
  localparam IP_FRAGMENT_BYTE = 20;
  localparam IP_TTL_BYTE = 22;
  localparam IP_CHECKSUM_BYTE = 24;
  localparam IP_SOURCE_BYTE = 26;
  localparam IP_DEST_BYTE = 30;
  localparam UDP_SOURCE_BYTE = 34;
  localparam UDP_DEST_BYTE = 36;
  localparam UDP_LENGTH_BYTE = 38;
  localparam UDP_CHECKSUM_BYTE = 40;
  localparam TRANSPORT_BYTE = 42;
  localparam HEADER_BEATS = 9;  // whole 64-bit beats of header, two bytes remain

  // CONSTANT FIELDS
  localparam [FIELD_W-1:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [FIELD_W-1:0] IP_VERSION_TOS = 16'h4500;
  localparam [FIELD_W-1:0] IP_DONT_FRAGMENT = 16'h4000;
  localparam [FIELD_W-1:0] IP_TTL_UDP = 16'h4011;  // TTL 64, protocol 17
  localparam [FIELD_W-1:0] PSEUDO_PROTOCOL = 16'h0011;
  localparam [7:0] TRANSPORT_TYPE = {BRU_VERSION, BRU_TYPE_DATA};
  localparam [FIELD_W-1:0] FIELD_ZERO = 0;
  localparam [FIELD_W-1:0] FIELD_ONE = 1;
  localparam [FIELD_W-1:0] IP_OVERHEAD = 60;  // IPv4, UDP and transport headers
  localparam [FIELD_W-1:0] UDP_OVERHEAD = 40;  // UDP and transport headers
  localparam [BRU_LEN_W-1:0] TAIL_ROUND = 9;  // two header bytes plus seven
  localparam [BRU_LEN_W-1:0] WORD_ROUND = BRU_DATA_BYTES - 1;
  localparam [BEATS_W-1:0] HEADER_BEATS_COUNT = HEADER_BEATS;
  localparam LANE_W = 3;  // byte lane of a 64-bit beat
  localparam [LANE_W-1:0] LANE_SHIFT = 2;
  localparam [LANE_W-1:0] LANE_ZERO = 0;
  localparam [LANE_W-1:0] LANE_LAST = 7;
  localparam [KEEP_W-1:0] KEEP_ALL = {KEEP_W{1'b1}};

  input wire clk;
  input wire rst;
  input wire [MAC_ADDRESS_W-1:0] cfg_port_mac;
  input wire [IP_ADDRESS_W-1:0] cfg_port_ip;
  input wire [UDP_PORT_W-1:0] cfg_local_udp_port;
  input wire cfg_dest_we;
  // Destination codes from NUM_DESTS up are never configured, so the bits of the indices
  // above DEST_INDEX_W are zero and not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [IP_ADDRESS_W-1:0] cfg_dest_server_ip;
  input wire [UDP_PORT_W-1:0] cfg_dest_server_udp;
  input wire [IP_ADDRESS_W-1:0] cfg_dest_standby_ip;
  input wire cfg_dest_standby_valid;
  input wire cfg_dest_restart;
  input wire cfg_dest_server_parity;
  input wire s_mac_update_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] s_mac_update_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [IP_ADDRESS_W-1:0] s_mac_update_ip;
  input wire [MAC_ADDRESS_W-1:0] s_mac_update_mac;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] s_dest_base;
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] s_dest_epoch;
  input wire [NUM_DESTS*BRU_DEST_STATE_W-1:0] s_dest_state;
  input wire [BRU_TIME_W-1:0] s_time_us;
  input wire s_new_desc_valid;
  output wire s_new_desc_ready;
  input wire [BRU_DATA_W-1:0] s_new_desc;
  input wire s_retx_desc_valid;
  output wire s_retx_desc_ready;
  input wire [BRU_DATA_W-1:0] s_retx_desc;
  input wire s_retx_credit;
  output wire m_charge_valid;
  output wire [BRU_LEN_W-1:0] m_charge_length;
  input wire s_launch_allowed;
  output wire m_arm_valid;
  input wire m_arm_ready;
  output wire [BRU_SLOT_W-1:0] m_arm_slot;
  output wire [BRU_DEST_W-1:0] m_arm_dest;
  output wire [BRU_POS_W-1:0] m_arm_pos;
  output wire [BRU_EPOCH_W-1:0] m_arm_epoch;
  output wire [BRU_RETRY_W-1:0] m_arm_retries;
  output wire m_job_valid;
  input wire m_job_ready;
  output wire m_job_discard;
  output wire m_job_retx;
  output wire [HEADER_W-1:0] m_job_header;
  output wire [WORDS_W-1:0] m_job_words;
  output wire [BEATS_W-1:0] m_job_tail_beats;
  output wire [BEATS_W-1:0] m_job_beats;
  output wire [KEEP_W-1:0] m_job_last_keep;
  output wire m_job_carry_only;
  output wire [BRU_DEST_W-1:0] m_job_dest;
  output wire [BRU_LEN_W-1:0] m_job_length;
  output wire [BRU_SLOT_W-1:0] m_job_slot;

  // BYTE ORDER
  // Header vectors hold byte 0 in bits 7:0; fields are sent most significant byte first.
  function [15:0] swap16;
    input [15:0] value;
    begin
      swap16 = {value[7:0], value[15:8]};
    end
  endfunction

  function [31:0] swap32;
    input [31:0] value;
    begin
      swap32 = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

  function [47:0] swap48;
    input [47:0] value;
    begin
      swap48 = {value[7:0], value[15:8], value[23:16], value[31:24], value[39:32], value[47:40]};
    end
  endfunction

  // DESCRIPTOR PACKING
  // Queued descriptors keep only the metadata fields that the header uses.
  function [DESC_W-1:0] pack;
    // Reserved bits of the metadata word are left out.
    /* verilator lint_off UNUSEDSIGNAL */
    input [BRU_DATA_W-1:0] meta;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pack = {
        meta[BRU_META_RETRIES_LSB+:BRU_RETRY_W],
        meta[BRU_META_POS_LSB+:BRU_POS_W],
        meta[BRU_META_SLOT_LSB+:BRU_SLOT_W],
        meta[BRU_META_OFFSET_LSB+:BRU_OFFSET_W],
        meta[BRU_META_EVENT_LSB+:BRU_EVENT_W],
        meta[BRU_META_CSUM_LSB+:BRU_CSUM_W],
        meta[BRU_META_LENGTH_LSB+:BRU_LEN_W],
        meta[BRU_META_FLAGS_LSB+:FRAGMENT_FLAGS_W],
        meta[BRU_META_STREAM_LSB+:BRU_STREAM_W],
        meta[BRU_META_DEST_LSB+:BRU_DEST_W],
        meta[BRU_META_EPOCH_LSB+:BRU_EPOCH_W],
        meta[BRU_META_SEQ_LSB+:BRU_SEQ_W]
      };
    end
  endfunction

  // NEW DESCRIPTOR QUEUE
  wire new_valid;
  wire new_ready;
  wire [DESC_W-1:0] new_desc;

  bru_pkt_builder_inlet #(
      .WIDTH(DESC_W),
      .DEPTH(QUEUE_FRAMES)
  ) new_descs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_new_desc_valid),
      .s_ready(s_new_desc_ready),
      .s_data (pack(s_new_desc)),
      .m_valid(new_valid),
      .m_ready(new_ready),
      .m_data (new_desc)
  );

  // FRAME CHOICE
  // Retransmissions go first while the share bucket has credit, new frames otherwise. The
  // section before insertion holds one frame. A new frame is read from the head of its queue at
  // issue and popped only at launch, so until then it can be withdrawn for a retransmission
  // with credit, which is issued in the next cycle. The withdraw waits for the static sums, so
  // no lookup or sum of the withdrawn choice is still in flight.
  reg chosen_valid_reg;
  reg chosen_ready_reg;
  reg chosen_retx_reg;
  wire launch;
  wire take_retx = s_retx_desc_valid && (s_retx_credit || !new_valid);
  wire take_new = new_valid && !take_retx;
  wire issue = !rst && !chosen_valid_reg && (take_retx || take_new);
  wire withdraw = !rst && chosen_ready_reg && !chosen_retx_reg && !launch && s_retx_desc_valid &&
      s_retx_credit;
  wire [DESC_W-1:0] desc = take_retx ? pack(s_retx_desc) : new_desc;

  wire [BRU_SEQ_W-1:0] desc_seq;
  wire [BRU_EPOCH_W-1:0] desc_epoch;
  wire [BRU_DEST_W-1:0] desc_dest;
  wire [BRU_STREAM_W-1:0] desc_stream;
  wire [FRAGMENT_FLAGS_W-1:0] desc_flags;
  wire [BRU_LEN_W-1:0] desc_length;
  wire [BRU_CSUM_W-1:0] desc_csum;
  wire [BRU_EVENT_W-1:0] desc_event;
  wire [BRU_OFFSET_W-1:0] desc_offset;
  wire [BRU_SLOT_W-1:0] desc_slot;
  wire [BRU_POS_W-1:0] desc_pos;
  wire [BRU_RETRY_W-1:0] desc_retries;

  assign {desc_retries, desc_pos, desc_slot, desc_offset, desc_event, desc_csum, desc_length,
      desc_flags, desc_stream, desc_dest, desc_epoch, desc_seq} = desc;

  wire [  FIELD_W-1:0] desc_length_wide = {{(FIELD_W - BRU_LEN_W) {1'b0}}, desc_length};
  // Low bits fall off the division by the beat and word sizes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BRU_LEN_W-1:0] tail_round = desc_length + TAIL_ROUND;
  wire [BRU_LEN_W-1:0] word_round = desc_length + WORD_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  assign new_ready = launch && !chosen_retx_reg;
  assign s_retx_desc_ready = issue && take_retx;
  assign m_charge_valid = issue && take_retx && s_retx_credit;
  assign m_charge_length = desc_length;

  // EPOCH AND STATE AT ISSUE
  // A destination has ended its session while it is DRAINING or DISABLED.
  wire [BRU_EPOCH_W-1:0] epoch_row  [0:NUM_DESTS-1];
  wire [  NUM_DESTS-1:0] dest_ended;

  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : dest_rows_split
      wire [BRU_DEST_STATE_W-1:0] state = s_dest_state[dest*BRU_DEST_STATE_W+:BRU_DEST_STATE_W];

      assign epoch_row[dest] = s_dest_epoch[dest*BRU_EPOCH_W+:BRU_EPOCH_W];
      assign dest_ended[dest] = state == BRU_DEST_STATE_DRAINING ||
          state == BRU_DEST_STATE_DISABLED;
    end
  endgenerate

  wire [BRU_EPOCH_W-1:0] issue_epoch = epoch_row[desc_dest[DEST_INDEX_W-1:0]];
  wire issue_ended = dest_ended[desc_dest[DEST_INDEX_W-1:0]];

  // ADDRESS ENTRIES
  // A frame takes the entry of its epoch's low bit. A row write loads the server address into
  // the entry of its parity and, unless it restarts the destination, the standby address into
  // the other entry.
  wire [ENTRIES-1:0] entry_write;
  wire [ENTRIES*IP_ADDRESS_W-1:0] entry_write_ip;
  wire [ENTRIES-1:0] entry_match;
  wire [ENTRIES*IP_ADDRESS_W-1:0] entry_ip;
  wire [ENTRIES*IP_ADDRESS_W-1:0] match_ip;
  wire [ENTRIES*MAC_ADDRESS_W-1:0] entry_mac;
  wire standby_write = cfg_dest_we && cfg_dest_standby_valid && !cfg_dest_restart;

  // MAC UPDATES
  // An update is compared with both entries of its destination one cycle after it arrives and
  // written into those that hold its IP address. The entries it reads are those after the
  // row writes up to its own cycle, so a row write of that cycle is forwarded around the RAM.
  reg update_valid_reg;
  reg [DEST_INDEX_W-1:0] update_dest_reg;
  reg [IP_ADDRESS_W-1:0] update_ip_reg;
  reg [MAC_ADDRESS_W-1:0] update_mac_reg;
  reg [ENTRIES-1:0] forward_write_reg;
  reg [DEST_INDEX_W-1:0] forward_dest_reg;
  reg [ENTRIES*IP_ADDRESS_W-1:0] forward_ip_reg;

  always @(posedge clk) begin
    if (rst) begin
      update_valid_reg  <= 1'b0;
      forward_write_reg <= {ENTRIES{1'b0}};
    end else begin
      update_valid_reg  <= s_mac_update_valid;
      forward_write_reg <= entry_write;
    end
  end

  always @(posedge clk) begin
    if (s_mac_update_valid) begin
      update_dest_reg <= s_mac_update_dest[DEST_INDEX_W-1:0];
      update_ip_reg   <= s_mac_update_ip;
      update_mac_reg  <= s_mac_update_mac;
    end
    forward_dest_reg <= cfg_dest_index[DEST_INDEX_W-1:0];
    forward_ip_reg   <= entry_write_ip;
  end

  wire forward_here = forward_dest_reg == update_dest_reg;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : entry_tables
      localparam [0:0] PARITY = entry;

      wire server_here = cfg_dest_server_parity == PARITY;
      wire [IP_ADDRESS_W-1:0] known_ip = (forward_write_reg[entry] && forward_here) ?
          forward_ip_reg[entry*IP_ADDRESS_W+:IP_ADDRESS_W] :
          match_ip[entry*IP_ADDRESS_W+:IP_ADDRESS_W];

      assign entry_write[entry] = (cfg_dest_we && server_here) || (standby_write && !server_here);
      assign entry_write_ip[entry*IP_ADDRESS_W+:IP_ADDRESS_W] = server_here ?
          cfg_dest_server_ip : cfg_dest_standby_ip;
      assign entry_match[entry] = update_valid_reg && known_ip == update_ip_reg;

      bru_ram_1r1w #(
          .WIDTH(IP_ADDRESS_W),
          .DEPTH(NUM_DESTS)
      ) ips (
          .clk          (clk),
          .rst          (rst),
          .write_enable (entry_write[entry]),
          .write_address(cfg_dest_index[DEST_INDEX_W-1:0]),
          .write_data   (entry_write_ip[entry*IP_ADDRESS_W+:IP_ADDRESS_W]),
          .read_enable  (issue),
          .read_address (desc_dest[DEST_INDEX_W-1:0]),
          .read_data    (entry_ip[entry*IP_ADDRESS_W+:IP_ADDRESS_W])
      );

      // A copy of the IP addresses serves the MAC updates, whose pulses cannot wait for the
      // issue read.
      bru_ram_1r1w #(
          .WIDTH(IP_ADDRESS_W),
          .DEPTH(NUM_DESTS)
      ) match_ips (
          .clk          (clk),
          .rst          (rst),
          .write_enable (entry_write[entry]),
          .write_address(cfg_dest_index[DEST_INDEX_W-1:0]),
          .write_data   (entry_write_ip[entry*IP_ADDRESS_W+:IP_ADDRESS_W]),
          .read_enable  (s_mac_update_valid),
          .read_address (s_mac_update_dest[DEST_INDEX_W-1:0]),
          .read_data    (match_ip[entry*IP_ADDRESS_W+:IP_ADDRESS_W])
      );

      bru_ram_1r1w #(
          .WIDTH(MAC_ADDRESS_W),
          .DEPTH(NUM_DESTS)
      ) macs (
          .clk          (clk),
          .rst          (rst),
          .write_enable (entry_match[entry]),
          .write_address(update_dest_reg),
          .write_data   (update_mac_reg),
          .read_enable  (issue),
          .read_address (desc_dest[DEST_INDEX_W-1:0]),
          .read_data    (entry_mac[entry*MAC_ADDRESS_W+:MAC_ADDRESS_W])
      );
    end
  endgenerate

  // The UDP port is one per destination.
  wire [UDP_PORT_W-1:0] row_udp;

  bru_ram_1r1w #(
      .WIDTH(UDP_PORT_W),
      .DEPTH(NUM_DESTS)
  ) udp_ports (
      .clk          (clk),
      .rst          (rst),
      .write_enable (cfg_dest_we),
      .write_address(cfg_dest_index[DEST_INDEX_W-1:0]),
      .write_data   (cfg_dest_server_udp),
      .read_enable  (issue),
      .read_address (desc_dest[DEST_INDEX_W-1:0]),
      .read_data    (row_udp)
  );

  // BEFORE INSERTION
  reg chosen_lookup_reg;
  reg [BRU_SEQ_W-1:0] chosen_seq_reg;
  reg [BRU_EPOCH_W-1:0] chosen_epoch_reg;
  reg [BRU_EPOCH_W-1:0] chosen_send_epoch_reg;  // the destination's epoch at issue
  reg [BRU_DEST_W-1:0] chosen_dest_reg;
  reg [BRU_STREAM_W-1:0] chosen_stream_reg;
  reg [FRAGMENT_FLAGS_W-1:0] chosen_flags_reg;
  reg [BRU_LEN_W-1:0] chosen_length_reg;
  reg [BRU_CSUM_W-1:0] chosen_csum_reg;
  reg [BRU_EVENT_W-1:0] chosen_event_reg;
  reg [BRU_OFFSET_W-1:0] chosen_offset_reg;
  reg [BRU_SLOT_W-1:0] chosen_slot_reg;
  reg [BRU_POS_W-1:0] chosen_pos_reg;
  reg [BRU_RETRY_W-1:0] chosen_retries_reg;
  reg [FIELD_W-1:0] chosen_ip_length_reg;
  reg [FIELD_W-1:0] chosen_udp_length_reg;
  reg [BEATS_W-1:0] chosen_tail_beats_reg;
  reg [WORDS_W-1:0] chosen_words_reg;
  reg [BEATS_W-1:0] chosen_beats_reg;
  reg [KEEP_W-1:0] chosen_last_keep_reg;
  reg chosen_carry_only_reg;
  reg [IP_ADDRESS_W-1:0] chosen_ip_reg;
  reg [UDP_PORT_W-1:0] chosen_udp_reg;
  reg [MAC_ADDRESS_W-1:0] chosen_mac_reg;
  reg chosen_ended_reg;  // the destination was DRAINING or DISABLED at issue
  reg chosen_stale_reg;
  wire static_udp_valid;
  wire static_ip_valid;
  wire [FIELD_W-1:0] static_udp_sum;
  wire [FIELD_W-1:0] static_ip_sum;

  // The entry of the epoch sampled at issue is chosen when the RAMs return.
  wire chosen_parity = chosen_send_epoch_reg[0];
  wire [IP_ADDRESS_W-1:0] row_ip = chosen_parity ? entry_ip[IP_ADDRESS_W+:IP_ADDRESS_W] :
      entry_ip[0+:IP_ADDRESS_W];
  wire [MAC_ADDRESS_W-1:0] row_mac = chosen_parity ? entry_mac[MAC_ADDRESS_W+:MAC_ADDRESS_W] :
      entry_mac[0+:MAC_ADDRESS_W];

  // A retransmission popped under an older epoch, or one whose session has ended, is launched
  // without waiting for the end of the frame on the wire, so its discard passes while that frame
  // is still being sent. A new frame whose session has ended is discarded too, but at its turn.
  always @(posedge clk) begin
    if (rst) begin
      chosen_stale_reg <= 1'b0;
    end else if (chosen_lookup_reg) begin
      chosen_stale_reg <= chosen_retx_reg &&
          (chosen_epoch_reg != chosen_send_epoch_reg || chosen_ended_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      chosen_valid_reg  <= 1'b0;
      chosen_lookup_reg <= 1'b0;
      chosen_ready_reg  <= 1'b0;
    end else begin
      if (issue) begin
        chosen_valid_reg <= 1'b1;
      end else if (launch || withdraw) begin
        chosen_valid_reg <= 1'b0;
      end
      chosen_lookup_reg <= issue;
      if (static_udp_valid && static_ip_valid) begin
        chosen_ready_reg <= 1'b1;
      end else if (launch || withdraw) begin
        chosen_ready_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      chosen_retx_reg       <= take_retx;
      chosen_seq_reg        <= desc_seq;
      chosen_epoch_reg      <= desc_epoch;
      chosen_send_epoch_reg <= issue_epoch;
      chosen_ended_reg      <= issue_ended;
      chosen_dest_reg       <= desc_dest;
      chosen_stream_reg     <= desc_stream;
      chosen_flags_reg      <= desc_flags;
      chosen_length_reg     <= desc_length;
      chosen_csum_reg       <= desc_csum;
      chosen_event_reg      <= desc_event;
      chosen_offset_reg     <= desc_offset;
      chosen_slot_reg       <= desc_slot;
      chosen_pos_reg        <= desc_pos;
      chosen_retries_reg    <= desc_retries;
      chosen_ip_length_reg  <= desc_length_wide + IP_OVERHEAD;
      chosen_udp_length_reg <= desc_length_wide + UDP_OVERHEAD;
      chosen_tail_beats_reg <= tail_round[BRU_LEN_W-1:LANE_W];
      chosen_words_reg      <= word_round[BRU_LEN_W-1:BRU_DATA_BYTES_LOG2];
    end
    // The last beat holds the two header bytes carried into the tail plus the payload bytes
    // past the last whole beat; one or two bytes means the carry alone.
    if (chosen_lookup_reg) begin
      chosen_ip_reg <= row_ip;
      chosen_udp_reg <= row_udp;
      chosen_mac_reg <= row_mac;
      chosen_beats_reg <= chosen_tail_beats_reg + HEADER_BEATS_COUNT;
      chosen_last_keep_reg <= (chosen_length_reg[LANE_W-1:0] + LANE_SHIFT == LANE_ZERO) ?
          KEEP_ALL : ~(KEEP_ALL << (chosen_length_reg[LANE_W-1:0] + LANE_SHIFT));
      chosen_carry_only_reg <= chosen_length_reg[LANE_W-1:0] == LANE_LAST ||
          chosen_length_reg[LANE_W-1:0] == LANE_ZERO;
    end
  end

  // STATIC SUMS
  wire [7:0] chosen_flags_byte = {3'b000, chosen_retx_reg, chosen_flags_reg};
  wire [7:0] chosen_dest_byte = {{(8 - BRU_DEST_W) {1'b0}}, chosen_dest_reg};
  wire [7:0] chosen_stream_byte = {{(8 - BRU_STREAM_W) {1'b0}}, chosen_stream_reg};
  wire [7:0] chosen_retries_byte = {{(8 - BRU_RETRY_W) {1'b0}}, chosen_retries_reg};
  wire [FIELD_W-1:0] chosen_length_wide = {{(FIELD_W - BRU_LEN_W) {1'b0}}, chosen_length_reg};

  wire [FIELD_W*STATIC_UDP_WORDS-1:0] static_udp_words = {
    swap16(chosen_csum_reg),
    swap16(chosen_offset_reg[15:0]),
    swap16(chosen_offset_reg[31:16]),
    swap16(chosen_event_reg[15:0]),
    swap16(chosen_event_reg[31:16]),
    swap16(chosen_seq_reg[15:0]),
    swap16(chosen_seq_reg[31:16]),
    swap16(chosen_length_wide),
    swap16({chosen_stream_byte, chosen_retries_byte}),
    swap16({chosen_dest_byte, 8'h00}),
    swap16({TRANSPORT_TYPE, chosen_flags_byte}),
    swap16(chosen_udp_length_reg),
    swap16(row_udp),
    swap16(cfg_local_udp_port),
    swap16(chosen_udp_length_reg),
    swap16(PSEUDO_PROTOCOL),
    swap16(row_ip[15:0]),
    swap16(row_ip[31:16]),
    swap16(cfg_port_ip[15:0]),
    swap16(cfg_port_ip[31:16])
  };

  wire [FIELD_W*STATIC_IP_WORDS-1:0] static_ip_words = {
    swap16(row_ip[15:0]),
    swap16(row_ip[31:16]),
    swap16(cfg_port_ip[15:0]),
    swap16(cfg_port_ip[31:16]),
    swap16(IP_TTL_UDP),
    swap16(IP_DONT_FRAGMENT),
    swap16(chosen_ip_length_reg),
    swap16(IP_VERSION_TOS)
  };

  bru_csum_add #(
      .WORDS(STATIC_UDP_WORDS)
  ) static_udp (
      .clk    (clk),
      .rst    (rst),
      .s_valid(chosen_lookup_reg),
      .s_data (static_udp_words),
      .m_valid(static_udp_valid),
      .m_sum  (static_udp_sum)
  );

  bru_csum_add #(
      .WORDS(STATIC_IP_WORDS)
  ) static_ip (
      .clk    (clk),
      .rst    (rst),
      .s_valid(chosen_lookup_reg),
      .s_data (static_ip_words),
      .m_valid(static_ip_valid),
      .m_sum  (static_ip_sum)
  );

  // INSERTION
  // Base and time are sampled when the frame is launched, a few beats before the current frame
  // ends, so the time stamp is close to the start of the frame on the wire. The epoch was
  // sampled at issue with the address entry. The state is read again beside base, and a frame
  // whose session has ended since its issue is discarded as well.
  wire [BRU_SEQ_W-1:0] base_row[0:NUM_DESTS-1];

  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : base_rows_split
      assign base_row[dest] = s_dest_base[dest*BRU_SEQ_W+:BRU_SEQ_W];
    end
  endgenerate

  reg insert_valid_reg;
  reg insert_start_reg;
  reg insert_done_reg;
  reg insert_discard_reg;
  reg insert_retx_reg;
  reg insert_ended_reg;  // DRAINING or DISABLED at issue or at launch
  reg [BRU_SEQ_W-1:0] insert_seq_reg;
  reg [BRU_EPOCH_W-1:0] insert_desc_epoch_reg;
  reg [BRU_DEST_W-1:0] insert_dest_reg;
  reg [BRU_STREAM_W-1:0] insert_stream_reg;
  reg [FRAGMENT_FLAGS_W-1:0] insert_flags_reg;
  reg [BRU_LEN_W-1:0] insert_length_reg;
  reg [BRU_EVENT_W-1:0] insert_event_reg;
  reg [BRU_OFFSET_W-1:0] insert_offset_reg;
  reg [BRU_SLOT_W-1:0] insert_slot_reg;
  reg [BRU_POS_W-1:0] insert_pos_reg;
  reg [BRU_RETRY_W-1:0] insert_retries_reg;
  reg [FIELD_W-1:0] insert_ip_length_reg;
  reg [FIELD_W-1:0] insert_udp_length_reg;
  reg [BEATS_W-1:0] insert_tail_beats_reg;
  reg [WORDS_W-1:0] insert_words_reg;
  reg [BEATS_W-1:0] insert_beats_reg;
  reg [KEEP_W-1:0] insert_last_keep_reg;
  reg insert_carry_only_reg;
  reg [IP_ADDRESS_W-1:0] insert_ip_reg;
  reg [UDP_PORT_W-1:0] insert_udp_reg;
  reg [MAC_ADDRESS_W-1:0] insert_mac_reg;
  reg [FIELD_W-1:0] insert_static_udp_reg;
  reg [FIELD_W-1:0] insert_static_ip_reg;
  reg [BRU_SEQ_W-1:0] insert_base_reg;
  reg [BRU_EPOCH_W-1:0] insert_epoch_reg;
  reg [BRU_TIME_W-1:0] insert_time_reg;
  reg [FIELD_W-1:0] insert_identification_reg;
  reg [FIELD_W-1:0] identification_reg;
  reg arm_valid_reg;
  wire dynamic_udp_valid;
  wire dynamic_ip_valid;
  wire [FIELD_W-1:0] udp_sum;
  wire [FIELD_W-1:0] ip_sum;

  // A retransmission whose frame was acknowledged while its read was in flight is dropped too.
  wire [BRU_SEQ_W-1:0] insert_distance = insert_seq_reg - insert_base_reg;
  wire take_job = m_job_ready && m_job_valid;
  wire discard = insert_ended_reg || (insert_retx_reg &&
      (insert_desc_epoch_reg != insert_epoch_reg || insert_distance[BRU_SEQ_W-1]));

  assign launch = chosen_ready_reg && !insert_valid_reg && (s_launch_allowed || chosen_stale_reg);

  wire launch_ended = dest_ended[chosen_dest_reg[DEST_INDEX_W-1:0]];

  always @(posedge clk) begin
    if (rst) begin
      insert_valid_reg   <= 1'b0;
      insert_start_reg   <= 1'b0;
      insert_done_reg    <= 1'b0;
      insert_discard_reg <= 1'b0;
      identification_reg <= FIELD_ZERO;
      arm_valid_reg      <= 1'b0;
    end else begin
      if (insert_start_reg) begin
        insert_discard_reg <= discard;
      end
      if (launch) begin
        insert_valid_reg <= 1'b1;
      end else if (take_job) begin
        insert_valid_reg <= 1'b0;
      end
      insert_start_reg <= launch;
      if (dynamic_udp_valid && dynamic_ip_valid) begin
        insert_done_reg <= 1'b1;
      end else if (take_job) begin
        insert_done_reg <= 1'b0;
      end
      if (insert_start_reg && !discard) begin
        identification_reg <= identification_reg + FIELD_ONE;
        arm_valid_reg      <= 1'b1;
      end else if (m_arm_ready) begin
        arm_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      insert_retx_reg       <= chosen_retx_reg;
      insert_ended_reg      <= chosen_ended_reg || launch_ended;
      insert_seq_reg        <= chosen_seq_reg;
      insert_desc_epoch_reg <= chosen_epoch_reg;
      insert_dest_reg       <= chosen_dest_reg;
      insert_stream_reg     <= chosen_stream_reg;
      insert_flags_reg      <= chosen_flags_reg;
      insert_length_reg     <= chosen_length_reg;
      insert_event_reg      <= chosen_event_reg;
      insert_offset_reg     <= chosen_offset_reg;
      insert_slot_reg       <= chosen_slot_reg;
      insert_pos_reg        <= chosen_pos_reg;
      insert_retries_reg    <= chosen_retries_reg;
      insert_ip_length_reg  <= chosen_ip_length_reg;
      insert_udp_length_reg <= chosen_udp_length_reg;
      insert_tail_beats_reg <= chosen_tail_beats_reg;
      insert_words_reg      <= chosen_words_reg;
      insert_beats_reg      <= chosen_beats_reg;
      insert_last_keep_reg  <= chosen_last_keep_reg;
      insert_carry_only_reg <= chosen_carry_only_reg;
      insert_ip_reg         <= chosen_ip_reg;
      insert_udp_reg        <= chosen_udp_reg;
      insert_mac_reg        <= chosen_mac_reg;
      insert_static_udp_reg <= static_udp_sum;
      insert_static_ip_reg  <= static_ip_sum;
      insert_base_reg       <= base_row[chosen_dest_reg[DEST_INDEX_W-1:0]];
      insert_epoch_reg      <= chosen_send_epoch_reg;
      insert_time_reg       <= s_time_us;
    end
    if (insert_start_reg) begin
      insert_identification_reg <= identification_reg;
    end
  end

  // INSERTION SUMS
  wire [FIELD_W*DYNAMIC_UDP_WORDS-1:0] dynamic_udp_words = {
    swap16(insert_time_reg[15:0]),
    swap16(insert_time_reg[31:16]),
    swap16(insert_base_reg[15:0]),
    swap16(insert_base_reg[31:16]),
    swap16({8'h00, insert_epoch_reg}),
    swap16(insert_static_udp_reg)
  };

  bru_csum_add #(
      .WORDS(DYNAMIC_UDP_WORDS)
  ) dynamic_udp (
      .clk    (clk),
      .rst    (rst),
      .s_valid(insert_start_reg),
      .s_data (dynamic_udp_words),
      .m_valid(dynamic_udp_valid),
      .m_sum  (udp_sum)
  );

  bru_csum_add #(
      .WORDS(DYNAMIC_IP_WORDS)
  ) dynamic_ip (
      .clk    (clk),
      .rst    (rst),
      .s_valid(insert_start_reg),
      .s_data ({swap16(identification_reg), swap16(insert_static_ip_reg)}),
      .m_valid(dynamic_ip_valid),
      .m_sum  (ip_sum)
  );

  // HEADER BYTES
  // A UDP checksum that comes out as zero is sent as all ones.
  wire [FIELD_W-1:0] udp_check = (udp_sum == {FIELD_W{1'b1}}) ? {FIELD_W{1'b1}} : ~udp_sum;
  wire [FIELD_W-1:0] ip_check = ~ip_sum;
  wire [MAC_ADDRESS_W-1:0] insert_mac = insert_mac_reg;
  wire [IP_ADDRESS_W-1:0] insert_ip = insert_ip_reg;
  wire [UDP_PORT_W-1:0] insert_udp = insert_udp_reg;
  wire [HEADER_W-1:0] header;

  assign header[8*ETH_DEST_BYTE+:MAC_ADDRESS_W] = swap48(insert_mac);
  assign header[8*ETH_SOURCE_BYTE+:MAC_ADDRESS_W] = swap48(cfg_port_mac);
  assign header[8*ETH_TYPE_BYTE+:FIELD_W] = swap16(ETHERTYPE_IPV4);
  assign header[8*IP_VERSION_BYTE+:FIELD_W] = swap16(IP_VERSION_TOS);
  assign header[8*IP_LENGTH_BYTE+:FIELD_W] = swap16(insert_ip_length_reg);
  assign header[8*IP_ID_BYTE+:FIELD_W] = swap16(insert_identification_reg);
  assign header[8*IP_FRAGMENT_BYTE+:FIELD_W] = swap16(IP_DONT_FRAGMENT);
  assign header[8*IP_TTL_BYTE+:FIELD_W] = swap16(IP_TTL_UDP);
  assign header[8*IP_CHECKSUM_BYTE+:FIELD_W] = swap16(ip_check);
  assign header[8*IP_SOURCE_BYTE+:IP_ADDRESS_W] = swap32(cfg_port_ip);
  assign header[8*IP_DEST_BYTE+:IP_ADDRESS_W] = swap32(insert_ip);
  assign header[8*UDP_SOURCE_BYTE+:FIELD_W] = swap16(cfg_local_udp_port);
  assign header[8*UDP_DEST_BYTE+:FIELD_W] = swap16(insert_udp);
  assign header[8*UDP_LENGTH_BYTE+:FIELD_W] = swap16(insert_udp_length_reg);
  assign header[8*UDP_CHECKSUM_BYTE+:FIELD_W] = swap16(udp_check);
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_TYPE)+:8] = TRANSPORT_TYPE;
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_FLAGS)+:8] = {3'b000, insert_retx_reg, insert_flags_reg};
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_DEST)+:8] = {{(8 - BRU_DEST_W) {1'b0}}, insert_dest_reg};
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_EPOCH)+:8] = insert_epoch_reg;
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_STREAM)+:8] = {
    {(8 - BRU_STREAM_W) {1'b0}}, insert_stream_reg
  };
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_RETRIES)+:8] = {
    {(8 - BRU_RETRY_W) {1'b0}}, insert_retries_reg
  };
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_LENGTH)+:FIELD_W] = swap16(
      {{(FIELD_W - BRU_LEN_W) {1'b0}}, insert_length_reg}
  );
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_SEQ)+:BRU_SEQ_W] = swap32(insert_seq_reg);
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_BASE)+:BRU_SEQ_W] = swap32(insert_base_reg);
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_EVENT)+:BRU_EVENT_W] = swap32(insert_event_reg);
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_OFFSET)+:BRU_OFFSET_W] = swap32(insert_offset_reg);
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_TIME)+:BRU_TIME_W] = swap32(insert_time_reg);
  assign header[8*(TRANSPORT_BYTE+BRU_HDR_RESERVED)+:32] = 32'd0;

  // JOB
  assign m_job_valid = insert_done_reg && !arm_valid_reg;
  assign m_job_discard = insert_discard_reg;
  assign m_job_retx = insert_retx_reg;
  assign m_job_header = header;
  assign m_job_words = insert_words_reg;
  assign m_job_tail_beats = insert_tail_beats_reg;
  assign m_job_beats = insert_beats_reg;
  assign m_job_last_keep = insert_last_keep_reg;
  assign m_job_carry_only = insert_carry_only_reg;
  assign m_job_dest = insert_dest_reg;
  assign m_job_length = insert_length_reg;
  assign m_job_slot = insert_slot_reg;

  // TIMER ARM
  assign m_arm_valid = arm_valid_reg && !rst;
  assign m_arm_slot = insert_slot_reg;
  assign m_arm_dest = insert_dest_reg;
  assign m_arm_pos = insert_pos_reg;
  assign m_arm_epoch = insert_epoch_reg;
  assign m_arm_retries = insert_retries_reg;

endmodule
