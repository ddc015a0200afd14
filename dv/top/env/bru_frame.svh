// FRAME OFFSETS
localparam int ETH_HDR = 14;
localparam int IP_OFF = 14;
localparam int UDP_OFF = 34;
localparam int PAYLOAD_OFF = 42;
localparam bit [15:0] ETHERTYPE_IPV4 = 16'h0800;
localparam bit [15:0] ETHERTYPE_ARP = 16'h0806;
localparam bit [47:0] MAC_BROADCAST = 48'hffff_ffff_ffff;

// Transport header fields
class bru_data_hdr;
  bit [ 3:0] version;
  bit [ 3:0] ftype;
  bit [ 7:0] flags;
  bit [ 7:0] dest;
  bit [ 7:0] epoch;
  bit [ 7:0] stream;
  bit [ 7:0] retries;
  bit [15:0] length;
  bit [31:0] seq;
  bit [31:0] base;
  bit [31:0] event_no;
  bit [31:0] offset;
  bit [31:0] time_us;
  bit [31:0] reserved;

  function void unpack(ref bytes_t b, input int at);
    version  = b[at+BRU_HDR_TYPE][7:4];
    ftype    = b[at+BRU_HDR_TYPE][3:0];
    flags    = b[at+BRU_HDR_FLAGS];
    dest     = b[at+BRU_HDR_DEST];
    epoch    = b[at+BRU_HDR_EPOCH];
    stream   = b[at+BRU_HDR_STREAM];
    retries  = b[at+BRU_HDR_RETRIES];
    length   = bru_get16(b, at + BRU_HDR_LENGTH);
    seq      = bru_get32(b, at + BRU_HDR_SEQ);
    base     = bru_get32(b, at + BRU_HDR_BASE);
    event_no = bru_get32(b, at + BRU_HDR_EVENT);
    offset   = bru_get32(b, at + BRU_HDR_OFFSET);
    time_us  = bru_get32(b, at + BRU_HDR_TIME);
    reserved = bru_get32(b, at + BRU_HDR_RESERVED);
  endfunction

  function void pack(ref bytes_t b);
    int at = b.size();
    repeat (BRU_HDR_BYTES) b.push_back(0);
    b[at+BRU_HDR_TYPE]    = {version, ftype};
    b[at+BRU_HDR_FLAGS]   = flags;
    b[at+BRU_HDR_DEST]    = dest;
    b[at+BRU_HDR_EPOCH]   = epoch;
    b[at+BRU_HDR_STREAM]  = stream;
    b[at+BRU_HDR_RETRIES] = retries;
    bru_put16(b, at + BRU_HDR_LENGTH, length);
    bru_put32(b, at + BRU_HDR_SEQ, seq);
    bru_put32(b, at + BRU_HDR_BASE, base);
    bru_put32(b, at + BRU_HDR_EVENT, event_no);
    bru_put32(b, at + BRU_HDR_OFFSET, offset);
    bru_put32(b, at + BRU_HDR_TIME, time_us);
    bru_put32(b, at + BRU_HDR_RESERVED, reserved);
  endfunction

  function string sprint();
    return $sformatf(
        "dest %0d epoch %0d stream %0d seq %0h base %0h event %0d offset %0d len %0d flags %02h retries %0d",
        dest,
        epoch,
        stream,
        seq,
        base,
        event_no,
        offset,
        length,
        flags,
        retries
    );
  endfunction
endclass

// Acknowledgment fields
class bru_ack;
  bit [ 3:0] version;
  bit [ 3:0] ftype;
  bit [ 7:0] flags;
  bit [ 7:0] dest;
  bit [ 7:0] epoch;
  bit [31:0] cum;
  bit [31:0] trigger;
  bit [63:0] bitmap;
  bit [31:0] echo;

  function void pack(ref bytes_t b);
    int at = b.size();
    repeat (BRU_ACK_BYTES) b.push_back(0);
    b[at+BRU_ACK_TYPE]  = {version, ftype};
    b[at+BRU_ACK_FLAGS] = flags;
    b[at+BRU_ACK_DEST]  = dest;
    b[at+BRU_ACK_EPOCH] = epoch;
    bru_put32(b, at + BRU_ACK_CUM, cum);
    bru_put32(b, at + BRU_ACK_TRIGGER, trigger);
    bru_put32(b, at + BRU_ACK_BITMAP, bitmap[63:32]);
    bru_put32(b, at + BRU_ACK_BITMAP + 4, bitmap[31:0]);
    bru_put32(b, at + BRU_ACK_ECHO, echo);
  endfunction

  function void unpack(ref bytes_t b, input int at);
    version = b[at+BRU_ACK_TYPE][7:4];
    ftype   = b[at+BRU_ACK_TYPE][3:0];
    flags   = b[at+BRU_ACK_FLAGS];
    dest    = b[at+BRU_ACK_DEST];
    epoch   = b[at+BRU_ACK_EPOCH];
    cum     = bru_get32(b, at + BRU_ACK_CUM);
    trigger = bru_get32(b, at + BRU_ACK_TRIGGER);
    bitmap  = {bru_get32(b, at + BRU_ACK_BITMAP), bru_get32(b, at + BRU_ACK_BITMAP + 4)};
    echo    = bru_get32(b, at + BRU_ACK_ECHO);
  endfunction

  // Frame seq is acknowledged by this ack
  function bit covers(bit [31:0] seq);
    bit [31:0] back = trigger - seq;
    if (bru_seq_lt(seq, cum)) return 1;
    if (back < 64) return bitmap[back];
    return 0;
  endfunction

  function string sprint();
    return $sformatf(
        "ack dest %0d epoch %0d cum %0h trigger %0h bitmap %016h echo %0d",
        dest,
        epoch,
        cum,
        trigger,
        bitmap,
        echo
    );
  endfunction
endclass

// Ethernet, ARP, IPv4 and UDP fields of one frame
class bru_pkt;
  bit    [47:0] eth_dst;
  bit    [47:0] eth_src;
  bit    [15:0] eth_type;
  bit           is_ip;
  bit           is_arp;
  // IPV4
  bit    [ 3:0] ip_ver;
  bit    [ 3:0] ip_ihl;
  bit    [ 7:0] ip_tos;
  bit    [15:0] ip_len;
  bit    [15:0] ip_id;
  bit    [ 2:0] ip_flags;
  bit    [12:0] ip_frag;
  bit    [ 7:0] ip_ttl;
  bit    [ 7:0] ip_proto;
  bit    [15:0] ip_csum;
  bit    [31:0] ip_src;
  bit    [31:0] ip_dst;
  bit           ip_csum_ok;
  // UDP
  bit           is_udp;
  bit    [15:0] udp_src;
  bit    [15:0] udp_dst;
  bit    [15:0] udp_len;
  bit    [15:0] udp_csum;
  bit           udp_csum_ok;
  int           payload_at;
  int           payload_len;
  // ARP
  bit    [15:0] arp_op;
  bit    [47:0] arp_sha;
  bit    [31:0] arp_spa;
  bit    [47:0] arp_tha;
  bit    [31:0] arp_tpa;
  string        error;

  // Returns 0 and sets error when the frame is not well formed
  function bit parse(ref bytes_t f);
    error  = "";
    is_ip  = 0;
    is_arp = 0;
    is_udp = 0;
    if (f.size() < ETH_HDR) begin
      error = $sformatf("runt frame of %0d bytes", f.size());
      return 0;
    end
    eth_dst  = bru_get48(f, 0);
    eth_src  = bru_get48(f, 6);
    eth_type = bru_get16(f, 12);
    if (eth_type == ETHERTYPE_ARP) begin
      if (f.size() < ETH_HDR + 28) begin
        error = "short ARP";
        return 0;
      end
      is_arp  = 1;
      arp_op  = bru_get16(f, ETH_HDR + 6);
      arp_sha = bru_get48(f, ETH_HDR + 8);
      arp_spa = bru_get32(f, ETH_HDR + 14);
      arp_tha = bru_get48(f, ETH_HDR + 18);
      arp_tpa = bru_get32(f, ETH_HDR + 24);
      if (bru_get16(
              f, ETH_HDR
          ) != 1 || bru_get16(
              f, ETH_HDR + 2
          ) != ETHERTYPE_IPV4 || f[ETH_HDR+4] != 6 || f[ETH_HDR+5] != 4) begin
        error = "ARP hardware or protocol fields";
        return 0;
      end
      return 1;
    end
    if (eth_type != ETHERTYPE_IPV4) begin
      error = $sformatf("ethertype %04h", eth_type);
      return 0;
    end
    if (f.size() < UDP_OFF) begin
      error = "short IPv4";
      return 0;
    end
    is_ip      = 1;
    ip_ver     = f[IP_OFF][7:4];
    ip_ihl     = f[IP_OFF][3:0];
    ip_tos     = f[IP_OFF+1];
    ip_len     = bru_get16(f, IP_OFF + 2);
    ip_id      = bru_get16(f, IP_OFF + 4);
    ip_flags   = f[IP_OFF+6][7:5];
    ip_frag    = {f[IP_OFF+6][4:0], f[IP_OFF+7]};
    ip_ttl     = f[IP_OFF+8];
    ip_proto   = f[IP_OFF+9];
    ip_csum    = bru_get16(f, IP_OFF + 10);
    ip_src     = bru_get32(f, IP_OFF + 12);
    ip_dst     = bru_get32(f, IP_OFF + 16);
    ip_csum_ok = bru_fold(bru_sum16(f, IP_OFF, 20, 0)) == 16'hffff;
    if (ip_ver != 4 || ip_ihl != 5) begin
      error = $sformatf("IPv4 version %0d IHL %0d", ip_ver, ip_ihl);
      return 0;
    end
    if (ip_len != f.size() - IP_OFF) begin
      error = $sformatf("IPv4 total length %0d in a frame of %0d bytes", ip_len, f.size());
      return 0;
    end
    if (ip_proto != 17) return 1;
    if (f.size() < PAYLOAD_OFF) begin
      error = "short UDP";
      return 0;
    end
    is_udp   = 1;
    udp_src  = bru_get16(f, UDP_OFF);
    udp_dst  = bru_get16(f, UDP_OFF + 2);
    udp_len  = bru_get16(f, UDP_OFF + 4);
    udp_csum = bru_get16(f, UDP_OFF + 6);
    if (udp_len != ip_len - 20) begin
      error = $sformatf("UDP length %0d against IPv4 length %0d", udp_len, ip_len);
      return 0;
    end
    begin
      bit [31:0] s;
      s = {16'd0, ip_src[31:16]} + {16'd0, ip_src[15:0]} + {16'd0, ip_dst[31:16]} +
          {16'd0, ip_dst[15:0]} + 32'd17 + {16'd0, udp_len};
      s = bru_sum16(f, UDP_OFF, udp_len, s);
      udp_csum_ok = (udp_csum != 0) && (bru_fold(s) == 16'hffff);
    end
    payload_at  = PAYLOAD_OFF;
    payload_len = udp_len - 8;
    return 1;
  endfunction
endclass

// Ethernet, IPv4 and UDP frame around a UDP payload, both checksums filled in
function automatic bytes_t bru_build_udp(bit [47:0] eth_dst, bit [47:0] eth_src, bit [31:0] ip_src,
                                         bit [31:0] ip_dst, bit [15:0] ip_id, bit [15:0] udp_src,
                                         bit [15:0] udp_dst, ref bytes_t payload);
  bytes_t f;
  int ulen = 8 + payload.size();
  bit [31:0] s;
  bit [15:0] c;
  repeat (PAYLOAD_OFF) f.push_back(0);
  bru_put48(f, 0, eth_dst);
  bru_put48(f, 6, eth_src);
  bru_put16(f, 12, ETHERTYPE_IPV4);
  f[IP_OFF]   = 8'h45;
  f[IP_OFF+1] = 0;
  bru_put16(f, IP_OFF + 2, 16'(20 + ulen));
  bru_put16(f, IP_OFF + 4, ip_id);
  bru_put16(f, IP_OFF + 6, 16'h4000);
  f[IP_OFF+8] = 64;
  f[IP_OFF+9] = 17;
  bru_put32(f, IP_OFF + 12, ip_src);
  bru_put32(f, IP_OFF + 16, ip_dst);
  bru_put16(f, IP_OFF + 10, bru_csum(f, IP_OFF, 20));
  bru_put16(f, UDP_OFF, udp_src);
  bru_put16(f, UDP_OFF + 2, udp_dst);
  bru_put16(f, UDP_OFF + 4, 16'(ulen));
  foreach (payload[i]) f.push_back(payload[i]);
  s = {16'd0, ip_src[31:16]} + {16'd0, ip_src[15:0]} + {16'd0, ip_dst[31:16]} +
      {16'd0, ip_dst[15:0]} + 32'd17 + ulen;
  s = bru_sum16(f, UDP_OFF, ulen, s);
  c = ~bru_fold(s);
  if (c == 0) c = 16'hffff;
  bru_put16(f, UDP_OFF + 6, c);
  return f;
endfunction

function automatic bytes_t bru_build_arp(bit [15:0] op, bit [47:0] eth_dst, bit [47:0] sha,
                                         bit [31:0] spa, bit [47:0] tha, bit [31:0] tpa);
  bytes_t f;
  repeat (ETH_HDR + 28) f.push_back(0);
  bru_put48(f, 0, eth_dst);
  bru_put48(f, 6, sha);
  bru_put16(f, 12, ETHERTYPE_ARP);
  bru_put16(f, ETH_HDR, 1);
  bru_put16(f, ETH_HDR + 2, ETHERTYPE_IPV4);
  f[ETH_HDR+4] = 6;
  f[ETH_HDR+5] = 4;
  bru_put16(f, ETH_HDR + 6, op);
  bru_put48(f, ETH_HDR + 8, sha);
  bru_put32(f, ETH_HDR + 14, spa);
  bru_put48(f, ETH_HDR + 18, tha);
  bru_put32(f, ETH_HDR + 24, tpa);
  while (f.size() < 60) f.push_back(0);
  return f;
endfunction
