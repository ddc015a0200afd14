// ARP resolution of the destination servers and ARP responder of the four ports.
module bru_arp #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    s_tick,
    s_time_us,
    cfg_port_enable,
    cfg_port_mac,
    cfg_port_ip,
    cfg_arp_rate,
    cfg_arp_retry_us,
    cfg_arp_refresh_ms,
    cfg_arp_attempts,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_port,
    cfg_dest_server_ip,
    cfg_dest_server_mac,
    cfg_dest_standby_ip,
    cfg_dest_standby_mac,
    cfg_dest_standby_valid,
    s_arp_valid,
    s_arp_ready,
    s_arp_frame,
    s_arp_length,
    m_ctl_tvalid,
    m_ctl_tready,
    m_ctl_tdata,
    m_ctl_tkeep,
    m_ctl_tlast,
    m_mac_update_valid,
    m_mac_update_dest,
    m_mac_update_ip,
    m_mac_update_mac,
    m_dest_resolved,
    m_stat_request,
    m_stat_reply,
    m_stat_answered,
    m_stat_limited,
    m_err_arp_fail,
    m_err_arp_fail_dest
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 4;
  localparam MAC_ADDR_W = 48;
  localparam IP_W = 32;
  localparam ARP_W = 512;
  localparam ARP_LENGTH_W = 7;
  localparam KEEP_W = 8;
  localparam CONFIG_W = 16;
  localparam ATTEMPT_W = 4;
  localparam WINDOW_LSB = 10;  // a rate window is 1,024 us
  localparam WINDOW_W = BRU_TIME_W - WINDOW_LSB;
  localparam FIELDS_W = 2 + MAC_ADDR_W + 2 * IP_W;

  localparam [15:0] HARDWARE_ETHERNET = 16'h0001;
  localparam [15:0] PROTOCOL_IPV4 = 16'h0800;
  localparam [7:0] HARDWARE_LENGTH = 8'd6;
  localparam [7:0] PROTOCOL_LENGTH = 8'd4;
  localparam [15:0] OPCODE_REQUEST = 16'd1;
  localparam [15:0] OPCODE_REPLY = 16'd2;
  localparam [ARP_LENGTH_W-1:0] ARP_MIN_LENGTH = 7'd42;
  localparam [MAC_ADDR_W-1:0] MAC_ZERO = 48'd0;
  localparam [CONFIG_W-1:0] COUNT_ZERO = 16'd0;
  localparam [CONFIG_W-1:0] COUNT_ONE = 16'd1;

  input wire clk;
  input wire rst;
  /* verilator lint_off UNUSEDSIGNAL */ input wire s_tick;  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BRU_TIME_W-1:0] s_time_us;
  input wire [PORTS-1:0] cfg_port_enable;
  input wire [PORTS*MAC_ADDR_W-1:0] cfg_port_mac;
  input wire [PORTS*IP_W-1:0] cfg_port_ip;
  input wire [CONFIG_W-1:0] cfg_arp_rate;
  input wire [CONFIG_W-1:0] cfg_arp_retry_us;
  input wire [CONFIG_W-1:0] cfg_arp_refresh_ms;
  input wire [ATTEMPT_W-1:0] cfg_arp_attempts;
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire cfg_dest_enable;
  input wire [BRU_PORT_W-1:0] cfg_dest_port;
  input wire [IP_W-1:0] cfg_dest_server_ip;
  input wire [MAC_ADDR_W-1:0] cfg_dest_server_mac;
  input wire [IP_W-1:0] cfg_dest_standby_ip;
  input wire [MAC_ADDR_W-1:0] cfg_dest_standby_mac;
  input wire cfg_dest_standby_valid;
  input wire [PORTS-1:0] s_arp_valid;
  output wire [PORTS-1:0] s_arp_ready;
  input wire [PORTS*ARP_W-1:0] s_arp_frame;
  input wire [PORTS*ARP_LENGTH_W-1:0] s_arp_length;
  output wire [PORTS-1:0] m_ctl_tvalid;
  input wire [PORTS-1:0] m_ctl_tready;
  output wire [PORTS*BRU_MAC_W-1:0] m_ctl_tdata;
  output wire [PORTS*KEEP_W-1:0] m_ctl_tkeep;
  output wire [PORTS-1:0] m_ctl_tlast;
  output wire m_mac_update_valid;
  output wire [BRU_DEST_W-1:0] m_mac_update_dest;
  output wire [IP_W-1:0] m_mac_update_ip;
  output wire [MAC_ADDR_W-1:0] m_mac_update_mac;
  output wire [NUM_DESTS-1:0] m_dest_resolved;
  output wire m_stat_request;
  output wire m_stat_reply;
  output wire m_stat_answered;
  output wire m_stat_limited;
  output wire m_err_arp_fail;
  output wire [BRU_DEST_W-1:0] m_err_arp_fail_dest;

  // INTAKE
  // Each port keeps the decoded fields of one frame. The four are served round robin, one per
  // cycle. A reply also waits for room in the table's reply slots, and a port whose held reply
  // waits takes no new frame, so its parser drops what it cannot hand over.
  reg [PORTS-1:0] held_valid_reg;
  reg [FIELDS_W-1:0] held_fields_reg[0:PORTS-1];
  wire [PORTS-1:0] grant;
  wire [BRU_PORT_W-1:0] grant_index;
  wire grant_valid;
  reg [FIELDS_W-1:0] decoded[0:PORTS-1];
  reg [ARP_W-1:0] frame;
  reg [15:0] hardware_type;
  reg [15:0] protocol_type;
  reg [15:0] opcode;
  reg format_good;
  integer port;

  // The frame is turned into byte order first, so a field at byte offset n of length k is
  // bits ARP_W - 8 n - 1 down to ARP_W - 8 (n + k).
  // The Ethernet header, the target hardware address and the padding are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ARP_W-1:0] frame_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  integer byte_index;

  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      frame = s_arp_frame[ARP_W*port+:ARP_W];
      for (byte_index = 0; byte_index < ARP_W / 8; byte_index = byte_index + 1) begin
        frame_bytes[ARP_W-8-8*byte_index+:8] = frame[8*byte_index+:8];
      end
      hardware_type = frame_bytes[ARP_W-8*14-1-:16];
      protocol_type = frame_bytes[ARP_W-8*16-1-:16];
      opcode = frame_bytes[ARP_W-8*20-1-:16];
      format_good = s_arp_length[ARP_LENGTH_W*port+:ARP_LENGTH_W] >= ARP_MIN_LENGTH &&
          hardware_type == HARDWARE_ETHERNET && protocol_type == PROTOCOL_IPV4 &&
          frame_bytes[ARP_W-8*18-1-:8] == HARDWARE_LENGTH &&
          frame_bytes[ARP_W-8*19-1-:8] == PROTOCOL_LENGTH;
      decoded[port] = {
        format_good && opcode == OPCODE_REQUEST,
        format_good && opcode == OPCODE_REPLY,
        frame_bytes[ARP_W-8*22-1-:MAC_ADDR_W],
        frame_bytes[ARP_W-8*28-1-:IP_W],
        frame_bytes[ARP_W-8*38-1-:IP_W]
      };
    end
  end

  reg [PORTS-1:0] held_reply;
  wire reply_room;
  wire reply_in_frame;
  wire reply_open = reply_room && !reply_in_frame;

  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      held_reply[port] = held_fields_reg[port][FIELDS_W-2];
    end
  end

  wire [PORTS-1:0] intake_request = held_valid_reg & ~(held_reply & {PORTS{!reply_open}});

  bru_rr_arbiter #(
      .COUNT(PORTS)
  ) intake_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (intake_request),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  wire [PORTS-1:0] intake_ready = ~held_valid_reg | grant;

  always @(posedge clk) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      if (rst) begin
        held_valid_reg[port] <= 1'b0;
      end else if (s_arp_valid[port] && intake_ready[port]) begin
        held_valid_reg[port] <= 1'b1;
      end else if (grant[port]) begin
        held_valid_reg[port] <= 1'b0;
      end
      if (s_arp_valid[port] && intake_ready[port]) begin
        held_fields_reg[port] <= decoded[port];
      end
    end
  end

  assign s_arp_ready = rst ? {PORTS{1'b0}} : intake_ready;

  // RECEIVED FRAME
  reg frame_valid_reg;
  reg [BRU_PORT_W-1:0] frame_port_reg;
  reg frame_request_reg;
  reg frame_reply_reg;
  reg [MAC_ADDR_W-1:0] frame_sender_mac_reg;
  reg [IP_W-1:0] frame_sender_ip_reg;
  reg [IP_W-1:0] frame_target_ip_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= grant_valid;
    end
    frame_port_reg <= grant_index;
    {frame_request_reg, frame_reply_reg, frame_sender_mac_reg, frame_sender_ip_reg,
     frame_target_ip_reg} <= held_fields_reg[grant_index];
  end

  assign reply_in_frame = frame_valid_reg && frame_reply_reg;

  wire frame_port_enabled = cfg_port_enable[frame_port_reg];
  wire [IP_W-1:0] frame_port_ip = cfg_port_ip[IP_W*frame_port_reg+:IP_W];
  // A reply from a multicast or zero hardware address is not learned.
  wire sender_unicast = frame_sender_mac_reg != MAC_ZERO && !frame_sender_mac_reg[40];
  wire reply_learn = frame_valid_reg && frame_port_enabled && frame_reply_reg && sender_unicast;
  wire own_request = frame_valid_reg && frame_port_enabled && frame_request_reg &&
      sender_unicast && frame_target_ip_reg == frame_port_ip;

  // ANSWER RATE LIMIT
  // The limit compare and the increment are formed side by side and picked after.
  reg [WINDOW_W-1:0] window_reg;
  reg [CONFIG_W-1:0] answer_count_reg[0:PORTS-1];
  wire [PORTS-1:0] answer_busy;
  wire window_changed = window_reg != s_time_us[BRU_TIME_W-1:WINDOW_LSB];
  wire answer_room = window_changed ? cfg_arp_rate != COUNT_ZERO :
      answer_count_reg[frame_port_reg] < cfg_arp_rate;
  wire answer = own_request && answer_room && !answer_busy[frame_port_reg];
  wire [PORTS-1:0] answer_valid = answer ? ({{(PORTS - 1) {1'b0}}, 1'b1} << frame_port_reg) :
      {PORTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      window_reg <= {WINDOW_W{1'b0}};
    end else begin
      window_reg <= s_time_us[BRU_TIME_W-1:WINDOW_LSB];
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      if (rst) begin
        answer_count_reg[port] <= COUNT_ZERO;
      end else if (window_changed) begin
        answer_count_reg[port] <= answer_valid[port] ? COUNT_ONE : COUNT_ZERO;
      end else if (answer_valid[port]) begin
        answer_count_reg[port] <= answer_count_reg[port] + COUNT_ONE;
      end
    end
  end

  // STATISTICS
  reg stat_answered_reg;
  reg stat_limited_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_answered_reg <= 1'b0;
      stat_limited_reg  <= 1'b0;
    end else begin
      stat_answered_reg <= answer;
      stat_limited_reg  <= own_request && !answer;
    end
  end

  // TABLE
  wire mac_update_valid;
  wire [NUM_DESTS-1:0] dest_resolved;
  wire stat_request;
  wire stat_reply;
  wire err_arp_fail;
  wire [PORTS-1:0] request_busy;
  wire [PORTS-1:0] request_valid;
  wire [IP_W-1:0] request_ip;

  bru_arp_table #(
      .NUM_DESTS(NUM_DESTS)
  ) table_unit (
      .clk                   (clk),
      .rst                   (rst),
      .s_time_us             (s_time_us),
      .cfg_port_enable       (cfg_port_enable),
      .cfg_arp_retry_us      (cfg_arp_retry_us),
      .cfg_arp_refresh_ms    (cfg_arp_refresh_ms),
      .cfg_arp_attempts      (cfg_arp_attempts),
      .cfg_dest_we           (cfg_dest_we),
      .cfg_dest_index        (cfg_dest_index),
      .cfg_dest_enable       (cfg_dest_enable),
      .cfg_dest_port         (cfg_dest_port),
      .cfg_dest_server_ip    (cfg_dest_server_ip),
      .cfg_dest_server_mac   (cfg_dest_server_mac),
      .cfg_dest_standby_ip   (cfg_dest_standby_ip),
      .cfg_dest_standby_mac  (cfg_dest_standby_mac),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .s_reply_valid         (reply_learn),
      .s_reply_port          (frame_port_reg),
      .s_reply_ip            (frame_sender_ip_reg),
      .s_reply_mac           (frame_sender_mac_reg),
      .m_reply_room          (reply_room),
      .s_request_busy        (request_busy),
      .m_request_valid       (request_valid),
      .m_request_ip          (request_ip),
      .m_mac_update_valid    (mac_update_valid),
      .m_mac_update_dest     (m_mac_update_dest),
      .m_mac_update_ip       (m_mac_update_ip),
      .m_mac_update_mac      (m_mac_update_mac),
      .m_dest_resolved       (dest_resolved),
      .m_stat_request        (stat_request),
      .m_stat_reply          (stat_reply),
      .m_err_arp_fail        (err_arp_fail),
      .m_err_arp_fail_dest   (m_err_arp_fail_dest)
  );

  // SENDERS
  wire [PORTS-1:0] ctl_tvalid;
  genvar sender_port;
  generate
    for (sender_port = 0; sender_port < PORTS; sender_port = sender_port + 1) begin : sender
      bru_arp_sender port_sender (
          .clk            (clk),
          .rst            (rst),
          .cfg_port_enable(cfg_port_enable[sender_port]),
          .cfg_port_mac   (cfg_port_mac[MAC_ADDR_W*sender_port+:MAC_ADDR_W]),
          .cfg_port_ip    (cfg_port_ip[IP_W*sender_port+:IP_W]),
          .s_request_valid(request_valid[sender_port]),
          .s_request_ip   (request_ip),
          .m_request_busy (request_busy[sender_port]),
          .s_answer_valid (answer_valid[sender_port]),
          .s_answer_mac   (frame_sender_mac_reg),
          .s_answer_ip    (frame_sender_ip_reg),
          .m_answer_busy  (answer_busy[sender_port]),
          .m_ctl_tvalid   (ctl_tvalid[sender_port]),
          .m_ctl_tready   (m_ctl_tready[sender_port]),
          .m_ctl_tdata    (m_ctl_tdata[BRU_MAC_W*sender_port+:BRU_MAC_W]),
          .m_ctl_tkeep    (m_ctl_tkeep[KEEP_W*sender_port+:KEEP_W]),
          .m_ctl_tlast    (m_ctl_tlast[sender_port])
      );
    end
  endgenerate

  // Outputs are held quiet in the first reset cycle too.
  assign m_ctl_tvalid = rst ? {PORTS{1'b0}} : ctl_tvalid;
  assign m_stat_reply = stat_reply && !rst;
  assign m_stat_answered = stat_answered_reg && !rst;
  assign m_stat_limited = stat_limited_reg && !rst;
  assign m_stat_request = stat_request && !rst;
  assign m_err_arp_fail = err_arp_fail && !rst;
  assign m_mac_update_valid = mac_update_valid && !rst;
  assign m_dest_resolved = rst ? {NUM_DESTS{1'b0}} : dest_resolved;

endmodule
