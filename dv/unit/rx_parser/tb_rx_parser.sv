// Unit test of the receive parser against a byte-level model of the receive checks.
`timescale 1ns / 1ps

module tb_rx_parser;

  localparam int PORT = 1;
  localparam int NUM_DESTS = 32;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef enum int {
    CLASS_ACK,
    CLASS_JUNK,
    CLASS_BAD_CHECKSUM,
    CLASS_FILTERED,
    CLASS_ARP,
    CLASS_NONE
  } frame_class_t;

  typedef byte unsigned bytes_t[$];

  bit clk = 0;
  bit rst = 1;
  always #1 clk = ~clk;

  // DUT
  logic s_mac_rx_tvalid = 0;
  logic s_mac_rx_tready;
  logic [63:0] s_mac_rx_tdata = '0;
  logic [7:0] s_mac_rx_tkeep = '0;
  logic s_mac_rx_tlast = 0;
  logic s_mac_rx_tuser = 0;
  logic cfg_port_enable = 1;
  logic [47:0] cfg_port_mac = 48'h02_00_00_00_01_01;
  logic [31:0] cfg_port_ip = 32'h0A00_0101;
  logic [15:0] cfg_local_udp_port = 16'hBE1A;
  logic [15:0] cfg_junk_rate = 16'hFFFF;
  logic [31:0] s_time_us = 0;
  logic cfg_dest_we = 0;
  logic [4:0] cfg_dest_index = 0;
  logic [1:0] cfg_dest_port = 0;
  logic [31:0] cfg_dest_server_ip = 0;
  logic [15:0] cfg_dest_server_udp = 0;
  logic m_ack_valid;
  logic m_ack_ready = 1;
  logic [4:0] m_ack_dest;
  logic [7:0] m_ack_epoch;
  logic [31:0] m_ack_cum, m_ack_trigger, m_ack_echo;
  logic [63:0] m_ack_bitmap;
  logic m_arp_valid;
  logic m_arp_ready = 1;
  logic [511:0] m_arp_frame;
  logic [6:0] m_arp_length;
  logic m_stat_ack, m_stat_ack_dropped, m_stat_junk, m_stat_bad_checksum, m_stat_filtered;

  bru_rx_parser #(
      .PORT(PORT),
      .NUM_DESTS(NUM_DESTS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_mac_rx_tvalid(s_mac_rx_tvalid),
      .s_mac_rx_tready(s_mac_rx_tready),
      .s_mac_rx_tdata(s_mac_rx_tdata),
      .s_mac_rx_tkeep(s_mac_rx_tkeep),
      .s_mac_rx_tlast(s_mac_rx_tlast),
      .s_mac_rx_tuser(s_mac_rx_tuser),
      .cfg_port_enable(cfg_port_enable),
      .cfg_port_mac(cfg_port_mac),
      .cfg_port_ip(cfg_port_ip),
      .cfg_local_udp_port(cfg_local_udp_port),
      .cfg_junk_rate(cfg_junk_rate),
      .s_time_us(s_time_us),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_port(cfg_dest_port),
      .cfg_dest_server_ip(cfg_dest_server_ip),
      .cfg_dest_server_udp(cfg_dest_server_udp),
      .m_ack_valid(m_ack_valid),
      .m_ack_ready(m_ack_ready),
      .m_ack_dest(m_ack_dest),
      .m_ack_epoch(m_ack_epoch),
      .m_ack_cum(m_ack_cum),
      .m_ack_trigger(m_ack_trigger),
      .m_ack_bitmap(m_ack_bitmap),
      .m_ack_echo(m_ack_echo),
      .m_arp_valid(m_arp_valid),
      .m_arp_ready(m_arp_ready),
      .m_arp_frame(m_arp_frame),
      .m_arp_length(m_arp_length),
      .m_stat_ack(m_stat_ack),
      .m_stat_ack_dropped(m_stat_ack_dropped),
      .m_stat_junk(m_stat_junk),
      .m_stat_bad_checksum(m_stat_bad_checksum),
      .m_stat_filtered(m_stat_filtered)
  );

  // MODEL STATE
  logic [1:0] row_port[NUM_DESTS];
  logic [31:0] row_ip[NUM_DESTS];
  logic [15:0] row_udp[NUM_DESTS];
  bytes_t expected_acks[$];
  bytes_t expected_arps[$];
  int expected_count[frame_class_t];
  int seen_ack, seen_dropped, seen_junk, seen_bad, seen_filtered, seen_arp;
  int errors = 0;
  int seed = 1;
  string failure = "";

  task automatic fail(string message);
    if (errors == 0) failure = message;
    errors++;
    $display("ERROR %s", message);
  endtask

  // CHECKSUMS
  function automatic int unsigned csum_add(int unsigned sum, bytes_t data, int first, int count);
    for (int i = 0; i < count; i += 2) begin
      int unsigned word = {data[first+i], (i + 1 < count) ? data[first+i+1] : 8'd0};
      sum += word;
    end
    return sum;
  endfunction

  function automatic logic [15:0] csum_fold(int unsigned sum);
    while (sum >> 16 != 0) sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  function automatic void put16(ref bytes_t data, input int offset, input logic [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic void put32(ref bytes_t data, input int offset, input logic [31:0] value);
    for (int i = 0; i < 4; i++) data[offset+i] = value[31-8*i-:8];
  endfunction

  function automatic logic [15:0] get16(bytes_t data, int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic logic [31:0] get32(bytes_t data, int offset);
    return {data[offset], data[offset+1], data[offset+2], data[offset+3]};
  endfunction

  // Builds a well-formed ack for `dest` from the given server address.
  function automatic bytes_t make_ack_from(int dest, logic [31:0] ip, logic [15:0] udp);
    bytes_t frame = make_ack(dest);
    put32(frame, 26, ip);
    put16(frame, 34, udp);
    set_ip_checksum(frame);
    set_udp_checksum(frame);
    return frame;
  endfunction

  task automatic write_row(int dest, logic [1:0] port, logic [31:0] ip, logic [15:0] udp);
    row_port[dest] = port;
    row_ip[dest]   = ip;
    row_udp[dest]  = udp;
    cfg_dest_we <= 1;
    cfg_dest_index <= 5'(dest);
    cfg_dest_port <= port;
    cfg_dest_server_ip <= ip;
    cfg_dest_server_udp <= udp;
    @(posedge clk);
    cfg_dest_we <= 0;
  endtask

  // Builds a well-formed ack from the server of `dest`.
  function automatic bytes_t make_ack(int dest);
    bytes_t frame;
    int unsigned sum;
    for (int i = 0; i < 74; i++) frame.push_back(8'($urandom()));
    for (int i = 0; i < 6; i++) frame[i] = cfg_port_mac[47-8*i-:8];
    put16(frame, 12, 16'h0800);
    frame[14] = 8'h45;
    frame[15] = 0;
    put16(frame, 16, 16'd60);
    put16(frame, 20, 16'h4000);
    frame[22] = 64;
    frame[23] = 17;
    put16(frame, 24, 0);
    put32(frame, 26, row_ip[dest]);
    put32(frame, 30, cfg_port_ip);
    put16(frame, 24, ~csum_fold(csum_add(0, frame, 14, 20)));
    put16(frame, 34, row_udp[dest]);
    put16(frame, 36, cfg_local_udp_port);
    put16(frame, 38, 16'd40);
    put16(frame, 40, 0);
    frame[42] = 8'h12;
    frame[44] = 8'(dest);
    set_udp_checksum(frame);
    return frame;
  endfunction

  function automatic void set_udp_checksum(ref bytes_t frame);
    int unsigned sum;
    int udp_length = get16(frame, 38);
    logic [15:0] value;
    put16(frame, 40, 0);
    sum   = csum_add(0, frame, 26, 8) + 17 + udp_length;
    sum   = csum_add(sum, frame, 34, udp_length);
    value = ~csum_fold(sum);
    put16(frame, 40, value == 0 ? 16'hFFFF : value);
  endfunction

  function automatic void set_ip_checksum(ref bytes_t frame);
    put16(frame, 24, 0);
    put16(frame, 24, ~csum_fold(csum_add(0, frame, 14, 20)));
  endfunction

  // REFERENCE CLASSIFICATION
  // The receive checks in the order of the specification.
  function automatic frame_class_t classify(bytes_t frame, bit user);
    int length = frame.size();
    int ip_length, udp_length, dest;
    logic [15:0] udp_sum;
    if (!cfg_port_enable) return CLASS_NONE;
    if (user) return CLASS_JUNK;
    if (length >= 14 && get16(frame, 12) == 16'h0806) return CLASS_ARP;
    if (length < 34) return CLASS_JUNK;
    for (int i = 0; i < 6; i++) if (frame[i] != cfg_port_mac[47-8*i-:8]) return CLASS_JUNK;
    if (get16(frame, 12) != 16'h0800 || frame[14] != 8'h45) return CLASS_JUNK;
    ip_length = get16(frame, 16);
    if (ip_length < 28 || ip_length + 14 > length) return CLASS_JUNK;
    if (csum_fold(csum_add(0, frame, 14, 20)) != 16'hFFFF) return CLASS_BAD_CHECKSUM;
    udp_length = get16(frame, 38);
    if ((get16(
            frame, 20
        ) & 16'h3FFF) != 0 || frame[23] != 17 || get32(
            frame, 30
        ) != cfg_port_ip || udp_length != ip_length - 20)
      return CLASS_JUNK;
    if (get16(frame, 40) != 0) begin
      udp_sum =
          csum_fold(csum_add(csum_add(0, frame, 26, 8) + 17 + udp_length, frame, 34, udp_length));
      if (udp_sum != 16'hFFFF) return CLASS_BAD_CHECKSUM;
    end
    if (get16(frame, 36) != cfg_local_udp_port || udp_length != 40 || frame[42] != 8'h12)
      return CLASS_JUNK;
    dest = frame[44];
    if (dest >= NUM_DESTS || row_port[dest] != PORT || get32(
            frame, 26
        ) != row_ip[dest] || get16(
            frame, 34
        ) != row_udp[dest])
      return CLASS_FILTERED;
    return CLASS_ACK;
  endfunction

  // FRAME VARIANTS
  function automatic bytes_t make_frame(output bit user);
    bytes_t frame;
    int dest = $urandom_range(0, NUM_DESTS - 1);
    int kind = $urandom_range(0, 22);
    user  = 0;
    frame = make_ack(dest);
    case (kind)
      0: user = 1;
      1: begin
        put16(frame, 12, 16'h0806);
        frame = frame[0:$urandom_range(41, 73)];
      end
      2: frame[$urandom_range(0, 5)] ^= 8'h01;
      3: put16(frame, 12, 16'h86DD);
      4: frame[14] = 8'h46;
      5: begin
        put16(frame, 16, 16'd20);
        set_ip_checksum(frame);
      end
      6: frame[24] ^= 8'h10;
      7: begin
        put16(frame, 20, 16'h2000);
        set_ip_checksum(frame);
      end
      8: begin
        frame[23] = 6;
        set_ip_checksum(frame);
      end
      9: begin
        frame[33] ^= 8'h01;
        set_ip_checksum(frame);
        set_udp_checksum(frame);
      end
      10: begin
        put16(frame, 38, 16'd41);
        set_udp_checksum(frame);
      end
      11: frame[$urandom_range(46, 73)] ^= 8'h40;
      12: begin
        put16(frame, 40, 0);
        frame[50] ^= 8'h01;
      end
      13: begin
        put16(frame, 36, 16'h1234);
        set_udp_checksum(frame);
      end
      14: begin
        frame[42] = 8'h11;
        set_udp_checksum(frame);
      end
      15: begin
        frame[44] = 8'($urandom_range(NUM_DESTS, 255));
        set_udp_checksum(frame);
      end
      16: begin
        frame[29] ^= 8'h01;
        set_ip_checksum(frame);
        set_udp_checksum(frame);
      end
      17: begin
        put16(frame, 34, row_udp[dest] ^ 16'h0001);
        set_udp_checksum(frame);
      end
      18: for (int i = $urandom_range(1, 40); i > 0; i--) frame.push_back(8'($urandom()));
      19: frame = frame[0:$urandom_range(0, 72)];
      20: begin
        // long junk frame with an odd IPv4 length
        put16(frame, 16, 16'd1001);
        put16(frame, 38, 16'd981);
        for (int i = 74; i < 1015; i++) frame.push_back(8'($urandom()));
        set_ip_checksum(frame);
        set_udp_checksum(frame);
      end
      default: ;
    endcase
    return frame;
  endfunction

  // DRIVER
  task automatic send(bytes_t frame, bit user, bit gaps);
    int beats = (frame.size() + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      logic [63:0] data = '0;
      logic [ 7:0] keep = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < frame.size()) begin
          data[8*i+:8] = frame[8*b+i];
          keep[i] = 1'b1;
        end
      end
      while (gaps && $urandom_range(
          0, 3
      ) == 0) begin
        s_mac_rx_tvalid <= 0;
        @(posedge clk);
      end
      s_mac_rx_tvalid <= 1;
      s_mac_rx_tdata  <= data;
      s_mac_rx_tkeep  <= keep;
      s_mac_rx_tlast  <= (b == beats - 1);
      s_mac_rx_tuser  <= (b == beats - 1) ? user : 1'b0;
      @(posedge clk);
    end
  endtask

  // Valid drops only here and in the gaps of `send`, so that a frame sent
  // right after another never sees two assignments in one time step.
  task automatic idle();
    s_mac_rx_tvalid <= 0;
    @(posedge clk);
  endtask

  task automatic expect_frame(bytes_t frame, bit user);
    frame_class_t frame_class = classify(frame, user);
    expected_count[frame_class]++;
    if (frame_class == CLASS_ACK) expected_acks.push_back(frame);
    if (frame_class == CLASS_ARP) expected_arps.push_back(frame);
  endtask

  // Rows of the model follow the block's reset: port 0, address 0, UDP port 0.
  always @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        row_port[d] = 2'd0;
        row_ip[d]   = 32'd0;
        row_udp[d]  = 16'd0;
      end
    end
  end

  // MONITORS
  always @(posedge clk) begin
    if (rst) begin
      if (m_ack_valid !== 1'b0 || m_arp_valid !== 1'b0) fail("valid output high in reset");
    end
    if (!rst) begin
      seen_ack += m_stat_ack;
      seen_dropped += m_stat_ack_dropped;
      seen_junk += m_stat_junk;
      seen_bad += m_stat_bad_checksum;
      seen_filtered += m_stat_filtered;
      if (s_mac_rx_tready !== 1'b1) fail("tready low outside reset");
      if (m_ack_valid && m_ack_ready) check_ack();
      if (m_arp_valid && m_arp_ready) check_arp();
    end
  end

  task automatic check_ack();
    bytes_t frame;
    if (expected_acks.size() == 0) begin
      fail("unexpected ack");
      return;
    end
    frame = expected_acks.pop_front();
    if (m_ack_dest != frame[44] || m_ack_epoch != frame[45] || m_ack_cum != get32(
            frame, 46
        ) || m_ack_trigger != get32(
            frame, 50
        ) || m_ack_bitmap != {get32(
            frame, 54
        ), get32(
            frame, 58
        )} || m_ack_echo != get32(
            frame, 62
        ))
      fail($sformatf(
           "ack fields: dest %0d cum %h trigger %h, expected dest %0d cum %h trigger %h",
           m_ack_dest,
           m_ack_cum,
           m_ack_trigger,
           frame[44],
           get32(
               frame, 46
           ),
           get32(
               frame, 50
           )
           ));
  endtask

  task automatic check_arp();
    bytes_t frame;
    int length;
    if (expected_arps.size() == 0) begin
      fail("unexpected ARP frame");
      return;
    end
    frame  = expected_arps.pop_front();
    length = frame.size() > 64 ? 64 : frame.size();
    if (m_arp_length != length)
      fail($sformatf("ARP length %0d, expected %0d", m_arp_length, length));
    for (int i = 0; i < length; i++)
      if (m_arp_frame[8*i+:8] != frame[i]) fail($sformatf("ARP byte %0d", i));
    seen_arp++;
  endtask

  task automatic configure();
    for (int d = 0; d < NUM_DESTS; d++) begin
      row_port[d] = (d % 3 == 0) ? 2'(PORT) : 2'($urandom_range(0, 3));
      row_ip[d]   = 32'h0A01_0000 + 32'(d);
      row_udp[d]  = 16'(16'h4000 + d);
      cfg_dest_we <= 1;
      cfg_dest_index <= 5'(d);
      cfg_dest_port <= row_port[d];
      cfg_dest_server_ip <= row_ip[d];
      cfg_dest_server_udp <= row_udp[d];
      @(posedge clk);
    end
    cfg_dest_we <= 0;
  endtask

  task automatic drain();
    idle();
    repeat (40) @(posedge clk);
  endtask

  task automatic check_counts(string phase);
    int expected_acks_total = expected_count[CLASS_ACK];
    if (seen_ack + seen_dropped != expected_acks_total)
      fail($sformatf(
           "%s: %0d acks + %0d dropped, expected %0d",
           phase,
           seen_ack,
           seen_dropped,
           expected_acks_total
           ));
    if (seen_junk != expected_count[CLASS_JUNK])
      fail($sformatf("%s: junk %0d, expected %0d", phase, seen_junk, expected_count[CLASS_JUNK]));
    if (seen_bad != expected_count[CLASS_BAD_CHECKSUM])
      fail($sformatf(
           "%s: bad checksum %0d, expected %0d", phase, seen_bad, expected_count[CLASS_BAD_CHECKSUM]
           ));
    if (seen_filtered != expected_count[CLASS_FILTERED])
      fail($sformatf(
           "%s: filtered %0d, expected %0d", phase, seen_filtered, expected_count[CLASS_FILTERED]));
    if (seen_arp != expected_count[CLASS_ARP])
      fail($sformatf("%s: ARP %0d, expected %0d", phase, seen_arp, expected_count[CLASS_ARP]));
    $display("%s: acks %0d dropped %0d junk %0d bad %0d filtered %0d arp %0d", phase, seen_ack,
             seen_dropped, seen_junk, seen_bad, seen_filtered, seen_arp);
  endtask

  task automatic clear_counts();
    foreach (expected_count[key]) expected_count[key] = 0;
    expected_acks.delete();
    expected_arps.delete();
    seen_ack = 0;
    seen_dropped = 0;
    seen_junk = 0;
    seen_bad = 0;
    seen_filtered = 0;
    seen_arp = 0;
  endtask

  // PHASES
  task automatic random_traffic(int frames, bit gaps);
    for (int n = 0; n < frames; n++) begin
      bit user;
      bytes_t frame = make_frame(user);
      expect_frame(frame, user);
      send(frame, user, gaps);
    end
    drain();
  endtask

  // An ack reader that stalls long enough to fill the FIFO: dropped acks are
  // counted, and the acks that do arrive keep their order.
  task automatic ack_backpressure();
    int sent = 0;
    clear_counts();
    m_ack_ready <= 0;
    for (int n = 0; n < 40; n++) begin
      bytes_t frame = make_ack(0);
      expected_count[CLASS_ACK]++;
      if (n < 16) expected_acks.push_back(frame);
      send(frame, 0, 0);
    end
    drain();
    m_ack_ready <= 1;
    drain();
    if (seen_dropped != 24)
      fail($sformatf("dropped %0d acks with a full FIFO, expected 24", seen_dropped));
    check_counts("ack_backpressure");
  endtask

  task automatic junk_rate_limit();
    clear_counts();
    cfg_junk_rate <= 3;
    s_time_us <= s_time_us + 1024;
    @(posedge clk);
    for (int n = 0; n < 10; n++) begin
      bytes_t frame = make_ack(0);
      send(frame, 1, 0);
    end
    drain();
    if (seen_junk != 3) fail($sformatf("junk counted %0d times in one window, limit 3", seen_junk));
    clear_counts();
    s_time_us <= s_time_us + 1024;
    @(posedge clk);
    for (int n = 0; n < 5; n++) send(make_ack(0), 1, 0);
    drain();
    if (seen_junk != 3)
      fail($sformatf("junk counted %0d times in the next window, limit 3", seen_junk));
    cfg_junk_rate <= 16'hFFFF;
    clear_counts();
  endtask

  task automatic port_disabled();
    clear_counts();
    cfg_port_enable <= 0;
    @(posedge clk);
    random_traffic(50, 0);
    if (seen_ack + seen_junk + seen_bad + seen_filtered + seen_arp != 0)
      fail("frames counted on a disabled port");
    cfg_port_enable <= 1;
    @(posedge clk);
    clear_counts();
  endtask

  // Reset in the middle of a frame, then a frame in the first cycle after.
  task automatic reset_mid_frame();
    bytes_t frame = make_ack(0);
    fork
      send(frame, 0, 0);
      begin
        repeat (4) @(posedge clk);
        rst <= 1;
      end
    join
    @(posedge clk);
    if (s_mac_rx_tready !== 1'b0) fail("tready high in reset");
    rst <= 0;
    clear_counts();
    frame = make_ack(0);
    expect_frame(frame, 0);
    send(frame, 0, 0);
    drain();
    check_counts("reset_mid_frame");
  endtask

  // ROWS AFTER RESET
  // Acks from the servers configured before a reset are filtered after it, because every row
  // is back at its reset value and port 0 is not this port.
  task automatic rows_after_reset();
    clear_counts();
    rst <= 1;
    repeat (3) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    // rows 0, 3, 6 and so on named this port before the reset
    for (int n = 0; n < 20; n++) begin
      int dest = 3 * (n % 10);
      bytes_t frame = make_ack_from(dest, 32'h0A01_0000 + 32'(dest), 16'(16'h4000 + dest));
      expect_frame(frame, 0);
      send(frame, 0, 0);
    end
    // an ack from the reset address of a row reaches the FIFO once the row names this port
    idle();
    write_row(5, PORT, 32'd0, 16'd0);
    begin
      bytes_t frame = make_ack_from(5, 32'd0, 16'd0);
      expect_frame(frame, 0);
      send(frame, 0, 0);
    end
    drain();
    if (expected_count[CLASS_FILTERED] != 20 || expected_count[CLASS_ACK] != 1) begin
      fail("rows_after_reset: the model does not filter the old servers");
    end
    check_counts("rows_after_reset");
    configure();
  endtask

  // VALID LOW IN RESET
  // An ack and an ARP frame wait at their outputs when reset rises; both valids fall with it.
  task automatic outputs_quiet_in_reset();
    bytes_t arp = make_ack(0);
    clear_counts();
    m_ack_ready <= 0;
    m_arp_ready <= 0;
    put16(arp, 12, 16'h0806);
    send(make_ack(0), 0, 0);
    send(make_ack(3), 0, 0);
    send(arp, 0, 0);
    drain();
    if (!m_ack_valid || !m_arp_valid) fail("outputs_quiet_in_reset: nothing waits at the outputs");
    rst <= 1;
    repeat (4) @(posedge clk);
    m_ack_ready <= 1;
    m_arp_ready <= 1;
    rst <= 0;
    @(posedge clk);
    drain();
    clear_counts();
    configure();
    $display("outputs_quiet_in_reset: done");
  endtask

  // ARP HAND-OFF
  // Unpadded 42-byte ARP frames back to back, one per six cycles, all reach the ARP unit while
  // it takes them at once. While it takes none, the first frame waits in the hand-off and the
  // ones behind it are dropped, and TREADY stays high throughout.
  function automatic bytes_t make_arp(int index);
    bytes_t frame = make_ack(index % NUM_DESTS);
    put16(frame, 12, 16'h0806);
    put16(frame, 20, 16'(1 + index % 2));
    frame = frame[0:41];
    return frame;
  endfunction

  task automatic arp_handoff();
    clear_counts();
    for (int n = 0; n < 20; n++) begin
      bytes_t frame = make_arp(n);
      expect_frame(frame, 0);
      send(frame, 0, 0);
    end
    drain();
    if (expected_count[CLASS_ARP] != 20) fail("arp_handoff: the model does not call them ARP");
    check_counts("arp_handoff");
    clear_counts();
    m_arp_ready <= 0;
    for (int n = 0; n < 5; n++) begin
      bytes_t frame = make_arp(20 + n);
      if (n == 0) expect_frame(frame, 0);
      send(frame, 0, 0);
    end
    drain();
    m_arp_ready <= 1;
    drain();
    check_counts("arp_handoff_full");
    clear_counts();
  endtask

  // LARGE UDP FRAME
  // A jumbo UDP frame of 0xff bytes with a correct checksum sent to another UDP port is junk.
  // Its words sum past 2^28 before the fold.
  task automatic large_udp_frame();
    bytes_t frame = make_ack(0);
    int payload = 8900;
    clear_counts();
    for (int i = 42; i < 74; i++) frame[i] = 8'hff;
    for (int i = 74; i < 42 + payload; i++) frame.push_back(8'hff);
    put16(frame, 16, 16'(20 + 8 + payload));
    put16(frame, 38, 16'(8 + payload));
    put16(frame, 36, 16'hffff);
    set_ip_checksum(frame);
    set_udp_checksum(frame);
    expect_frame(frame, 0);
    if (expected_count[CLASS_JUNK] != 1) fail("large_udp_frame: the model does not call it junk");
    send(frame, 0, 0);
    drain();
    check_counts("large_udp_frame");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    foreach (expected_count[key]) expected_count[key] = 0;
    for (int k = 0; k <= CLASS_NONE; k++) expected_count[frame_class_t'(k)] = 0;
    repeat (5) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    configure();
    clear_counts();
    random_traffic(2000, 0);
    check_counts("back_to_back");
    clear_counts();
    random_traffic(2000, 1);
    check_counts("with_gaps");
    ack_backpressure();
    junk_rate_limit();
    port_disabled();
    reset_mid_frame();
    configure();
    rows_after_reset();
    outputs_quiet_in_reset();
    large_udp_frame();
    arp_handoff();
    if (errors == 0) $display("TEST rx_parser PASS");
    else $display("TEST rx_parser FAIL %s", failure);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST rx_parser FAIL watchdog");
    $finish;
  end

endmodule
