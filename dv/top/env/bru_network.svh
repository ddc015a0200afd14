// NETWORK MODEL
// One per port. Frames from the MAC reach the servers after a random delay,
// so frames overtake each other, and may be duplicated, lost or corrupted.
// Acks go back the same way to the MAC receive side with their own delay,
// duplication, loss and corruption. The network also answers ARP requests
// for the addresses of the servers, unless a server is set to ignore them.
class bru_net_item;
  longint t;
  bytes_t f;
  bit     corrupted;
  int     server;
endclass

class bru_network extends bru_frame_sink;
  int           port;
  bru_cfg       cfg;
  bru_mac_model mac;
  bru_server    servers      [$];

  // KNOBS
  int           delay_min         = 20;  // cycles
  int           delay_max         = 400;
  int           dup_ppm           = 0;
  int           loss_ppm          = 0;
  int           corrupt_ppm       = 0;
  int           ack_delay_min     = 20;
  int           ack_delay_max     = 400;
  int           ack_dup_ppm       = 0;
  int           ack_loss_ppm      = 0;
  int           ack_corrupt_ppm   = 0;
  bit           arp_reply         = 1;
  bit           stray_ok          = 0;  // frames to an address nobody holds are lost quietly
  bit           drop_first[bit [39:0]];  // {dest, seq} whose next copy is lost

  // STATE
  bru_net_item  fwd          [$];
  bru_net_item  rev          [$];

  // COUNTERS
  longint       frames            = 0;
  longint       lost              = 0;
  longint       duplicated        = 0;
  longint       corrupted         = 0;
  longint       acks              = 0;
  longint       acks_lost         = 0;
  longint       arp_requests      = 0;
  longint       arp_replies       = 0;
  longint       acks_corrupted    = 0;
  longint       stray             = 0;
  longint       data_frames       = 0;

  function new(int port, bru_cfg cfg, bru_mac_model mac);
    this.port = port;
    this.cfg  = cfg;
    this.mac  = mac;
  endfunction

  function void insert(ref bru_net_item q[$], input bru_net_item it);
    int i = q.size();
    while (i > 0 && q[i-1].t > it.t) i--;
    q.insert(i, it);
  endfunction

  function int find_server(bit [31:0] ip);
    foreach (servers[i]) if (servers[i].ip == ip && servers[i].active) return i;
    foreach (servers[i]) if (servers[i].ip == ip) return i;
    return -1;
  endfunction

  function void schedule(ref bytes_t f, input int server, input bit dup_copy);
    bru_net_item it = new();
    it.t = bru_cycle() + bru_urange(delay_min, delay_max);
    it.f = f;
    it.server = server;
    if (bru_chance(corrupt_ppm)) begin
      int at = bru_urange(0, f.size() - 1);
      it.f[at] ^= 8'(bru_urange(1, 255));
      it.corrupted = 1;
      corrupted++;
    end
    insert(fwd, it);
  endfunction

  virtual function void frame_tx(int port, ref bytes_t f);
    bru_pkt p = new();
    int s;
    frames++;
    if (!p.parse(f)) return;  // the scoreboard reports it
    if (p.is_arp) begin
      if (p.arp_op == 1 && arp_reply) begin
        s = find_server(p.arp_tpa);
        arp_requests++;
        if (s >= 0 && !servers[s].arp_ignore) begin
          bytes_t r = bru_build_arp(
              2, p.arp_sha, servers[s].mac, servers[s].ip, p.arp_sha, p.arp_spa
          );
          if (servers[s].arp_drop > 0) servers[s].arp_drop--;
          else begin
            arp_replies++;
            send_reverse(r, 0, 1);
          end
        end
      end
      return;
    end
    if (!p.is_udp) return;
    s = find_server(p.ip_dst);
    if (s < 0) begin
      stray++;
      if (!stray_ok) bru_log::error($sformatf(
                     "network %0d: frame to %s, no server there", port, bru_ip_str(p.ip_dst)));
      return;
    end
    data_frames++;
    if (p.payload_len >= BRU_HDR_BYTES && drop_first.size() != 0) begin
      bru_data_hdr h = new();
      bit [39:0] key;
      h.unpack(f, PAYLOAD_OFF);
      key = {h.dest, h.seq};
      if (drop_first.exists(key)) begin
        drop_first.delete(key);
        lost++;
        return;
      end
    end
    if (bru_chance(loss_ppm)) begin
      lost++;
      return;
    end
    schedule(f, s, 0);
    if (bru_chance(dup_ppm)) begin
      duplicated++;
      schedule(f, s, 1);
    end
  endfunction

  // Ack or ARP reply towards the block
  function void send_reverse(bytes_t f, int extra_delay, bit is_arp = 0);
    bru_net_item it;
    if (!is_arp && bru_chance(ack_loss_ppm)) begin
      acks_lost++;
      return;
    end
    it   = new();
    it.t = bru_cycle() + extra_delay + bru_urange(ack_delay_min, ack_delay_max);
    it.f = f;
    if (!is_arp && bru_chance(ack_corrupt_ppm)) begin
      int at = bru_urange(IP_OFF, f.size() - 1);
      it.f[at] ^= 8'(bru_urange(1, 255));
      acks_corrupted++;
    end
    insert(rev, it);
    acks++;
    if (bru_chance(ack_dup_ppm)) begin
      bru_net_item d = new();
      d.t = it.t + bru_urange(1, ack_delay_max);
      d.f = f;
      insert(rev, d);
    end
  endfunction

  function void clear();
    fwd.delete();
    rev.delete();
  endfunction

  function bit busy();
    return fwd.size() != 0 || rev.size() != 0;
  endfunction

  function void tick();
    if (mac.vif.rst_next) begin
      clear();
      return;
    end
    while (fwd.size() != 0 && fwd[0].t <= bru_cycle()) begin
      bru_net_item it = fwd.pop_front();
      servers[it.server].receive(it.f, it.corrupted, this);
    end
    while (rev.size() != 0 && rev[0].t <= bru_cycle()) begin
      bru_net_item it = rev.pop_front();
      mac.rx_send(it.f);
    end
  endfunction
endclass
