// EPOCH AND ADDRESS TAP
// Keeps the addresses and header fields of every data frame that leaves a
// port, so a test can check which server got which epoch.
class bru_tx_note;
  longint    start;  // first beat
  longint    cycle;  // last beat
  int        port;
  int        dest;
  bit [47:0] mac;
  bit [31:0] ip;
  bit [ 7:0] epoch;
  bit [31:0] seq;
  bit [31:0] base;
  bit        retx;
  int        retries;
  int        length;
  int        stream;
  bit [31:0] event_no;
  bit [31:0] offset;
endclass

class bru_epoch_tap extends bru_frame_sink;
  bru_mac_model mac;
  bru_tx_note   notes[$];

  function new(bru_mac_model mac);
    this.mac = mac;
  endfunction

  virtual function void frame_tx(int port, ref bytes_t f);
    bru_pkt p = new();
    bru_data_hdr h = new();
    bru_tx_note n;
    if (!p.parse(f) || p.is_arp || !p.is_udp || p.payload_len < BRU_HDR_BYTES) return;
    h.unpack(f, PAYLOAD_OFF);
    n = new();
    n.start = mac != null ? mac.frame_start : bru_cycle();
    n.cycle = bru_cycle();
    n.port = port;
    n.dest = h.dest;
    n.mac = p.eth_dst;
    n.ip = p.ip_dst;
    n.epoch = h.epoch;
    n.seq = h.seq;
    n.base = h.base;
    n.retx = h.flags[BRU_FLAG_RETX];
    n.retries = h.retries;
    n.length = h.length;
    n.stream = h.stream;
    n.event_no = h.event_no;
    n.offset = h.offset;
    notes.push_back(n);
  endfunction
endclass
