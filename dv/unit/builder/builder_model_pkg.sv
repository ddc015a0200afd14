// Frame records, checksums, the expected frame bytes and a pcap writer for the builder test.
package builder_model_pkg;

  typedef byte unsigned bytes_t[$];

  localparam int HEADER_BYTES = 74;
  localparam int WIRE_OVERHEAD = 98;
  localparam int MAX_PAYLOAD = 8940;

  // RANDOM NUMBERS
  // One xorshift generator for the whole test, so a seed gives the same run in any process order.
  int unsigned rng_state = 32'h1234_5678;

  function automatic void seed_random(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h6A09_E667;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  // CHECKSUMS
  // Sums are kept wide and folded at the end, so no byte order trick is shared with the design.
  function automatic longint unsigned sum_bytes(longint unsigned sum, const ref bytes_t data,
                                                input int first, input int count);
    for (int i = 0; i < count; i += 2) begin
      int unsigned high = data[first+i];
      int unsigned low = (i + 1 < count) ? data[first+i+1] : 0;
      sum += (high << 8) | low;
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold(longint unsigned sum);
    while (sum >> 16 != 0) sum = (sum & 64'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  function automatic void put16(ref bytes_t data, input int offset, input logic [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic void put32(ref bytes_t data, input int offset, input logic [31:0] value);
    for (int i = 0; i < 4; i++) data[offset+i] = value[31-8*i-:8];
  endfunction

  function automatic logic [15:0] get16(const ref bytes_t data, input int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic logic [31:0] get32(const ref bytes_t data, input int offset);
    return {data[offset], data[offset+1], data[offset+2], data[offset+3]};
  endfunction

  // The IPv4 header of a frame sums to 0xFFFF with its checksum in place.
  function automatic bit ip_checksum_good(const ref bytes_t frame);
    return fold(sum_bytes(0, frame, 14, 20)) == 16'hFFFF;
  endfunction

  // Pseudo-header, UDP header and the whole UDP payload, with the checksum in place.
  function automatic bit udp_checksum_good(const ref bytes_t frame);
    int udp_length = get16(frame, 38);
    longint unsigned sum = sum_bytes(0, frame, 26, 8) + 17 + udp_length;
    if (get16(frame, 40) == 16'h0000) return 0;
    sum = sum_bytes(sum, frame, 34, udp_length);
    return fold(sum) == 16'hFFFF;
  endfunction

  // FRAME RECORD
  class builder_frame;
    int id;
    bit retx;
    bit [31:0] seq;
    bit [7:0] epoch;
    int dest;
    int stream;
    bit [3:0] flags;
    int length;
    bit [15:0] csum;
    bit [31:0] event_number;
    bit [31:0] offset;
    int slot;
    int pos;
    int retries;
    bytes_t payload;
    longint offer_cycle;
    bit sent;
    longint arm_cycle;
    longint end_cycle;

    function int words();
      return (length + 31) / 32;
    endfunction

    function logic [255:0] word(int index);
      logic [255:0] value = '0;
      for (int i = 0; i < 32; i++) if (32 * index + i < length) value[8*i+:8] = payload[32*index+i];
      return value;
    endfunction

    // Metadata word as the splicer or the memory interface writes it.
    function logic [255:0] meta();
      logic [255:0] value = '0;
      value[31:0] = seq;
      value[39:32] = epoch;
      value[44:40] = 5'(dest);
      value[53:48] = 6'(stream);
      value[59:56] = flags;
      value[60] = retx;
      value[77:64] = 14'(length);
      value[95:80] = csum;
      value[127:96] = event_number;
      value[159:128] = offset;
      value[173:160] = 14'(slot);
      value[189:176] = 14'(pos);
      value[195:192] = 4'(retries);
      return value;
    endfunction

    function void fill_payload(int bytes);
      longint unsigned sum;
      length = bytes;
      payload.delete();
      for (int i = 0; i < bytes; i++) payload.push_back(8'(rand32()));
      sum  = sum_bytes(0, payload, 0, bytes);
      csum = fold(sum);
    endfunction
  endclass

  // EXPECTED FRAME
  // Header fields as the specification lists them, then the payload. The UDP checksum is
  // taken over the full payload bytes, not from the stored sum.
  function automatic bytes_t expected_frame(
      builder_frame f, logic [47:0] port_mac, logic [31:0] port_ip, logic [15:0] local_udp,
      logic [47:0] server_mac, logic [31:0] server_ip, logic [15:0] server_udp,
      logic [31:0] time_us, logic [31:0] base, logic [7:0] epoch, logic [15:0] ident);
    bytes_t frame;
    logic [15:0] check;
    longint unsigned sum;
    for (int i = 0; i < HEADER_BYTES; i++) frame.push_back(0);
    for (int i = 0; i < 6; i++) frame[i] = server_mac[47-8*i-:8];
    for (int i = 0; i < 6; i++) frame[6+i] = port_mac[47-8*i-:8];
    put16(frame, 12, 16'h0800);
    frame[14] = 8'h45;
    frame[15] = 8'h00;
    put16(frame, 16, 16'(60 + f.length));
    put16(frame, 18, ident);
    put16(frame, 20, 16'h4000);
    frame[22] = 8'd64;
    frame[23] = 8'd17;
    put32(frame, 26, port_ip);
    put32(frame, 30, server_ip);
    put16(frame, 24, ~fold(sum_bytes(0, frame, 14, 20)));
    put16(frame, 34, local_udp);
    put16(frame, 36, server_udp);
    put16(frame, 38, 16'(40 + f.length));
    frame[42] = 8'h11;
    frame[43] = {3'b000, f.retx, f.flags};
    frame[44] = 8'(f.dest);
    frame[45] = epoch;
    frame[46] = 8'(f.stream);
    frame[47] = 8'(f.retries);
    put16(frame, 48, 16'(f.length));
    put32(frame, 50, f.seq);
    put32(frame, 54, base);
    put32(frame, 58, f.event_number);
    put32(frame, 62, f.offset);
    put32(frame, 66, time_us);
    put32(frame, 70, 32'd0);
    foreach (f.payload[i]) frame.push_back(f.payload[i]);
    sum   = sum_bytes(0, frame, 26, 8) + 17 + 40 + f.length;
    sum   = sum_bytes(sum, frame, 34, 40 + f.length);
    check = ~fold(sum);
    put16(frame, 40, (check == 16'h0000) ? 16'hFFFF : check);
    return frame;
  endfunction

  // PCAP WRITER
  // Classic pcap, microsecond stamps from the cycle count, Ethernet link type, no FCS.
  class pcap_writer;
    int fd;
    int frames;

    function new(string name);
      fd = $fopen(name, "wb");
      frames = 0;
      if (fd != 0) begin
        put32le(32'ha1b2_c3d4);
        put16le(2);
        put16le(4);
        put32le(0);
        put32le(0);
        put32le(65535);
        put32le(1);
      end
    endfunction

    function void put16le(bit [15:0] value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void put32le(bit [31:0] value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void write(const ref bytes_t frame, input longint cycle);
      if (fd == 0) return;
      put32le(32'(cycle / 1000000));
      put32le(32'(cycle % 1000000));
      put32le(frame.size());
      put32le(frame.size());
      foreach (frame[i]) $fwrite(fd, "%c", frame[i]);
      frames++;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

endpackage
