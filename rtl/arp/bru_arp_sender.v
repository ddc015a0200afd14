// ARP frame sender of one port, with one request slot and one answer slot.
module bru_arp_sender (
    clk,
    rst,
    cfg_port_enable,
    cfg_port_mac,
    cfg_port_ip,
    s_request_valid,
    s_request_ip,
    m_request_busy,
    s_answer_valid,
    s_answer_mac,
    s_answer_ip,
    m_answer_busy,
    m_ctl_tvalid,
    m_ctl_tready,
    m_ctl_tdata,
    m_ctl_tkeep,
    m_ctl_tlast
);

  localparam MAC_ADDR_W = 48;
  localparam IP_W = 32;
  localparam BEAT_W = 64;
  localparam KEEP_W = 8;
  localparam BEAT_INDEX_W = 3;
  localparam FRAME_BYTES = 60;
  localparam FRAME_W = 8 * FRAME_BYTES;
  localparam PAD_W = FRAME_W - 8 * 42;

  localparam [MAC_ADDR_W-1:0] BROADCAST_MAC = 48'hffff_ffff_ffff;
  localparam [15:0] ETHERTYPE_ARP = 16'h0806;
  localparam [15:0] HARDWARE_ETHERNET = 16'h0001;
  localparam [15:0] PROTOCOL_IPV4 = 16'h0800;
  localparam [7:0] HARDWARE_LENGTH = 8'd6;
  localparam [7:0] PROTOCOL_LENGTH = 8'd4;
  localparam [15:0] OPCODE_REQUEST = 16'd1;
  localparam [15:0] OPCODE_REPLY = 16'd2;
  localparam [BEAT_INDEX_W-1:0] BEAT_ZERO = 3'd0;
  localparam [BEAT_INDEX_W-1:0] BEAT_ONE = 3'd1;
  localparam [BEAT_INDEX_W-1:0] BEAT_LAST = 3'd7;
  localparam [KEEP_W-1:0] KEEP_ALL = 8'hff;
  localparam [KEEP_W-1:0] KEEP_LAST = 8'h0f;  // bytes 56 to 59

  input wire clk;
  input wire rst;
  input wire cfg_port_enable;
  input wire [MAC_ADDR_W-1:0] cfg_port_mac;
  input wire [IP_W-1:0] cfg_port_ip;
  input wire s_request_valid;
  input wire [IP_W-1:0] s_request_ip;
  output wire m_request_busy;
  input wire s_answer_valid;
  input wire [MAC_ADDR_W-1:0] s_answer_mac;
  input wire [IP_W-1:0] s_answer_ip;
  output wire m_answer_busy;
  output wire m_ctl_tvalid;
  input wire m_ctl_tready;
  output wire [BEAT_W-1:0] m_ctl_tdata;
  output wire [KEEP_W-1:0] m_ctl_tkeep;
  output wire m_ctl_tlast;

  // SLOTS
  // A disabled port drops what waits, and a frame already started is finished.
  reg request_valid_reg;
  reg [IP_W-1:0] request_ip_reg;
  reg answer_valid_reg;
  reg [MAC_ADDR_W-1:0] answer_mac_reg;
  reg [IP_W-1:0] answer_ip_reg;
  reg frame_active_reg;
  reg frame_answer_reg;
  reg [MAC_ADDR_W-1:0] frame_mac_reg;  // requester of an answer
  reg [IP_W-1:0] frame_ip_reg;  // target protocol address
  reg [BEAT_INDEX_W-1:0] beat_reg;
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [KEEP_W-1:0] out_keep_reg;
  reg out_last_reg;

  wire out_free = !out_valid_reg || m_ctl_tready;
  wire frame_start = !frame_active_reg && (answer_valid_reg || request_valid_reg);
  wire start_answer = frame_start && answer_valid_reg;
  wire start_request = frame_start && !answer_valid_reg;
  wire beat_out = frame_active_reg && out_free;
  wire beat_final = beat_reg == BEAT_LAST;

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
      answer_valid_reg  <= 1'b0;
    end else begin
      if (!cfg_port_enable) begin
        request_valid_reg <= 1'b0;
      end else if (s_request_valid) begin
        request_valid_reg <= 1'b1;
      end else if (start_request) begin
        request_valid_reg <= 1'b0;
      end
      if (!cfg_port_enable) begin
        answer_valid_reg <= 1'b0;
      end else if (s_answer_valid) begin
        answer_valid_reg <= 1'b1;
      end else if (start_answer) begin
        answer_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_request_valid) begin
      request_ip_reg <= s_request_ip;
    end
    if (s_answer_valid) begin
      answer_mac_reg <= s_answer_mac;
      answer_ip_reg  <= s_answer_ip;
    end
  end

  // FRAME
  always @(posedge clk) begin
    if (rst) begin
      frame_active_reg <= 1'b0;
      beat_reg <= BEAT_ZERO;
    end else begin
      if (frame_start) begin
        frame_active_reg <= 1'b1;
        beat_reg <= BEAT_ZERO;
      end else if (beat_out) begin
        frame_active_reg <= !beat_final;
        beat_reg <= beat_reg + BEAT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      frame_answer_reg <= answer_valid_reg;
      frame_mac_reg    <= answer_mac_reg;
      frame_ip_reg     <= answer_valid_reg ? answer_ip_reg : request_ip_reg;
    end
  end

  // BYTES
  // Fields are listed first byte first and reversed into lane order, so byte 0 of the frame
  // lands in bits 7:0 of beat 0.
  wire [MAC_ADDR_W-1:0] destination_mac = frame_answer_reg ? frame_mac_reg : BROADCAST_MAC;
  wire [MAC_ADDR_W-1:0] target_mac = frame_answer_reg ? frame_mac_reg : {MAC_ADDR_W{1'b0}};
  wire [15:0] opcode = frame_answer_reg ? OPCODE_REPLY : OPCODE_REQUEST;
  wire [FRAME_W-1:0] frame_big_endian = {
    destination_mac,
    cfg_port_mac,
    ETHERTYPE_ARP,
    HARDWARE_ETHERNET,
    PROTOCOL_IPV4,
    HARDWARE_LENGTH,
    PROTOCOL_LENGTH,
    opcode,
    cfg_port_mac,
    cfg_port_ip,
    target_mac,
    frame_ip_reg,
    {PAD_W{1'b0}}
  };
  reg [FRAME_W-1:0] frame_lanes;
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < FRAME_BYTES; byte_index = byte_index + 1) begin
      frame_lanes[8*byte_index+:8] = frame_big_endian[FRAME_W-8-8*byte_index+:8];
    end
  end

  wire [8*BEAT_W-1:0] frame_beats = {{(8 * BEAT_W - FRAME_W) {1'b0}}, frame_lanes};

  // OUTPUT
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= frame_active_reg;
    end
  end

  always @(posedge clk) begin
    if (beat_out) begin
      out_data_reg <= frame_beats[BEAT_W*beat_reg+:BEAT_W];
      out_keep_reg <= beat_final ? KEEP_LAST : KEEP_ALL;
      out_last_reg <= beat_final;
    end
  end

  assign m_request_busy = request_valid_reg;
  assign m_answer_busy = answer_valid_reg;
  assign m_ctl_tvalid = out_valid_reg;
  assign m_ctl_tdata = out_data_reg;
  assign m_ctl_tkeep = out_keep_reg;
  assign m_ctl_tlast = out_last_reg;

endmodule
