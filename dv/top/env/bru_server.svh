// SERVER MODEL
// One server per destination, and one per standby address. It checks and
// reassembles the frames of its destination, releases them in sequence order,
// drops duplicates and answers each frame (or every ack_every frames) with a
// cumulative point, the trigger sequence number, the 64-bit selective bitmap
// anchored at the trigger and the echoed timestamp. Every sequence number
// below a frame's base counts as received. A newer epoch starts a session at
// the frame's base, and frames of an older epoch are dropped without an ack.
// The ack goes back through the network and port the frame came from.
typedef class bru_network;

class bru_rx_frame;
  bru_data_hdr hdr;
  bytes_t      f;
endclass

virtual class bru_delivery_sink;
  // Every copy that reaches a server, before duplicate removal
  pure virtual function void frame_copy(int dest, bru_data_hdr hdr, ref bytes_t f, input bit dup);
  // Frames in sequence order, each sequence number once
  pure virtual function void frame_release(int dest, bru_data_hdr hdr, ref bytes_t f);
endclass

class bru_server;
  int dest;
  bru_cfg cfg;
  bru_network net;
  bru_delivery_sink sink;
  bit [47:0] mac;
  bit [31:0] ip;
  bit [15:0] udp;

  // KNOBS
  bit silent = 0;
  longint silent_from = -1;  // no acks from this cycle on
  bit keep_state = 0;  // the session survives a reset of the block
  bit arp_ignore = 0;  // ARP requests for this address go unanswered
  int arp_drop = 0;  // ARP replies still to be lost
  int ack_at_deadline_us = -1;  // ack timed to reach the block at the frame's deadline
  int ack_at_deadline_jitter = 0;  // cycles either side of the deadline
  int ack_at_deadline_lead = 0;  // cycles the ack takes from the network into the block
  int ack_every = 1;
  int ack_delay_min = 0;  // cycles before the ack leaves the server
  int ack_delay_max = 0;
  int ack_loss_ppm = 0;
  int window_check = 1;
  // a frame of the destination's previous epoch continues that session
  // until a frame of a newer epoch arrives
  bit prev_epoch_ok = 0;

  // STATE
  bit active = 0;
  bit retired = 0;  // replaced by its standby, drops whatever still arrives
  bit session_checked = 1;  // the first frame must carry START_SEQ as base
  bit epoch_seen = 0;
  bit [31:0] cum;
  bit [7:0] epoch;
  bru_rx_frame pending[bit [31:0]];
  bit [63:0] sig[bit [31:0]];  // fields of released frames, for duplicates
  bit [31:0] sig_order[$];
  bit [31:0] highest;
  bit [15:0] ip_id = 0;
  int since_ack = 0;
  bytes_t last_ack;  // kept for tests that replay it

  // COUNTERS
  longint frames = 0;
  longint dups = 0;
  longint dropped_bad = 0;
  longint acks = 0;
  longint released = 0;
  longint released_bytes = 0;
  longint old_epoch = 0;
  longint skipped = 0;
  longint after_retire = 0;
  longint misaddressed = 0;

  function new(int dest, bru_cfg cfg);
    this.dest = dest;
    this.cfg  = cfg;
    mac       = cfg.dests[dest].server_mac;
    ip        = cfg.dests[dest].server_ip;
    udp       = cfg.dests[dest].server_udp;
  endfunction

  // A session starts at the destination's first sequence number
  function void start_session();
    active     = 1;
    retired    = 0;
    session_checked = 1;
    epoch_seen = 0;
    cum        = cfg.dests[dest].init_seq;
    highest    = cum - 1;
    epoch      = cfg.dests[dest].epoch;
    mac        = cfg.dests[dest].wire_mac();
    ip         = cfg.dests[dest].server_ip;
    udp        = cfg.dests[dest].server_udp;
    pending.delete();
    sig.delete();
    sig_order.delete();
    since_ack = 0;
  endfunction

  function void stop_session();
    if (keep_state) return;
    active = 0;
    pending.delete();
  endfunction

  // A standby waits for the first frame of a newer epoch
  function void start_standby(bit [47:0] mac, bit [31:0] ip, bit [15:0] udp);
    active = 1;
    retired = 0;
    epoch_seen = 0;
    session_checked = 0;
    this.mac = mac;
    this.ip = ip;
    this.udp = udp;
    pending.delete();
    sig.delete();
    sig_order.delete();
    since_ack = 0;
  endfunction

  function void retire();
    retired = 1;
    pending.delete();
  endfunction

  function bit muted();
    return silent || (silent_from >= 0 && bru_cycle() >= silent_from);
  endfunction

  // Releases every frame held from the cumulative point on
  function void release_ready();
    while (pending.exists(cum)) begin
      bru_rx_frame q = pending[cum];
      pending.delete(cum);
      remember(q.hdr);
      released++;
      released_bytes += q.hdr.length;
      if (sink != null) sink.frame_release(dest, q.hdr, q.f);
      cum++;
    end
  endfunction

  function bit received(bit [31:0] seq);
    if (bru_seq_lt(seq, cum)) return 1;
    return pending.exists(seq);
  endfunction

  function bit [63:0] signature(bru_data_hdr h);
    return {h.stream, h.event_no[23:0], h.offset[23:0], h.flags & 8'hef};
  endfunction

  function void remember(bru_data_hdr h);
    sig[h.seq] = signature(h);
    sig_order.push_back(h.seq);
    if (sig_order.size() > 16384) sig.delete(sig_order.pop_front());
  endfunction

  // Frame from the network; corrupted is set when the network damaged it
  function void receive(ref bytes_t f, input bit corrupted, input bru_network from = null);
    bru_pkt p = new();
    bru_data_hdr h = new();
    bit dup;
    if (retired) begin
      after_retire++;
      return;
    end
    if (!p.parse(f) || !p.is_udp || !p.ip_csum_ok || !p.udp_csum_ok) begin
      dropped_bad++;
      if (!corrupted)
        bru_log::error($sformatf(
                       "server %0d: frame dropped (%s%s%s)",
                       dest,
                       p.error,
                       p.ip_csum_ok ? "" : " bad IPv4 checksum",
                       p.udp_csum_ok ? "" : " bad UDP checksum"
                       ));
      return;
    end
    if (p.payload_len < BRU_HDR_BYTES) begin
      bru_log::error($sformatf("server %0d: UDP payload of %0d bytes", dest, p.payload_len));
      return;
    end
    h.unpack(f, PAYLOAD_OFF);
    if (!active) begin
      bru_log::error($sformatf("server %0d: frame outside a session: %s", dest, h.sprint()));
      return;
    end
    if (p.eth_dst != mac) begin
      misaddressed++;
      return;
    end
    frames++;
    // The first frame of a newer epoch sets the cumulative point
    if (!epoch_seen || h.epoch != epoch) begin
      bit [7:0] ahead = h.epoch - epoch;
      bit prev = prev_epoch_ok && h.epoch == 8'(cfg.dests[dest].epoch - 1);
      if (epoch_seen && ahead[7]) begin
        old_epoch++;
        return;
      end
      if (h.epoch != cfg.dests[dest].epoch && !prev)
        bru_log::error(
            $sformatf(
            "server %0d: epoch %0d, session epoch %0d", dest, h.epoch, cfg.dests[dest].epoch));
      else if (!epoch_seen && session_checked && !prev && h.base != cfg.dests[dest].init_seq)
        bru_log::error($sformatf(
                       "server %0d: first frame of the session has base %0h, START_SEQ %0h",
                       dest,
                       h.base,
                       cfg.dests[dest].init_seq
                       ));
      epoch_seen = 1;
      epoch = h.epoch;
      cum = h.base;
      highest = cum - 1;
      pending.delete();
      sig.delete();
      sig_order.delete();
    end
    if (h.version != BRU_VERSION || h.ftype != BRU_TYPE_DATA)
      bru_log::error($sformatf("server %0d: version %0d type %0d", dest, h.version, h.ftype));
    if (h.dest != dest) bru_log::error($sformatf("server %0d: frame for dest %0d", dest, h.dest));
    if (h.length != p.payload_len - BRU_HDR_BYTES)
      bru_log::error($sformatf(
                     "server %0d: header length %0d, UDP carries %0d",
                     dest,
                     h.length,
                     p.payload_len - BRU_HDR_BYTES
                     ));
    if (h.reserved != 0)
      bru_log::error($sformatf("server %0d: reserved word %08h", dest, h.reserved));
    if (h.retries != 0 && !h.flags[BRU_FLAG_RETX])
      bru_log::error($sformatf(
                     "server %0d: retries %0d without RETX: %s", dest, h.retries, h.sprint()));
    // base is at most the server's cumulative point and within the window
    // only a retransmission may lag base, when its ack came during its read
    if (bru_seq_lt(h.seq, h.base) && !h.flags[BRU_FLAG_RETX] && !cfg.dests[dest].replay_first)
      bru_log::error($sformatf("server %0d: seq before base: %s", dest, h.sprint()));
    if (bru_seq_lt(cum, h.base)) begin
      bru_log::error($sformatf(
                     "server %0d: base %0h beyond the cumulative point %0h", dest, h.base, cum));
      // everything below base counts as received
      while (cum != h.base && (h.base - cum) < 65536) begin
        if (pending.exists(cum)) release_ready();
        else begin
          skipped++;
          cum++;
        end
      end
      release_ready();
    end
    if (window_check && !bru_seq_lt(h.seq, h.base) && (h.seq - h.base) >= cfg.dests[dest].window)
      bru_log::error($sformatf(
                     "server %0d: seq %0h base %0h exceeds the window %0d",
                     dest,
                     h.seq,
                     h.base,
                     cfg.dests[dest].window
                     ));
    if (window_check && !bru_seq_lt(h.seq, cum) && (h.seq - cum) >= cfg.dests[dest].window)
      bru_log::error($sformatf(
                     "server %0d: seq %0h beyond cum %0h by more than the window", dest, h.seq, cum
                     ));

    dup = received(h.seq);
    if (dup) begin
      dups++;
      if (pending.exists(h.seq)) begin
        if (signature(pending[h.seq].hdr) != signature(h))
          bru_log::error($sformatf(
                         "server %0d: two frames share seq %0h: %s / %s",
                         dest,
                         h.seq,
                         pending[h.seq].hdr.sprint(),
                         h.sprint()
                         ));
      end else if (sig.exists(h.seq) && sig[h.seq] != signature(h))
        bru_log::error(
            $sformatf(
            "server %0d: copy of seq %0h differs from the first: %s", dest, h.seq, h.sprint()));
    end
    if (sink != null) sink.frame_copy(dest, h, f, dup);
    if (!dup) begin
      bru_rx_frame r = new();
      r.hdr = h;
      r.f = f;
      pending[h.seq] = r;
      if (bru_seq_lt(highest, h.seq)) highest = h.seq;
      release_ready();
    end
    since_ack++;
    if (!muted() && (since_ack >= ack_every || dup || pending.size() != 0)) begin
      since_ack = 0;
      send_ack(h, p, from);
    end
  endfunction

  function bru_ack make_ack(bru_data_hdr h);
    bru_ack a = new();
    a.version = BRU_VERSION;
    a.ftype   = BRU_TYPE_ACK;
    a.flags   = 0;
    a.dest    = 8'(dest);
    a.epoch   = h.epoch;
    a.cum     = cum;
    a.trigger = h.seq;
    a.echo    = h.time_us;
    for (int i = 0; i < 64; i++) a.bitmap[i] = received(h.seq - i);
    return a;
  endfunction

  // The ack answers the port the frame came from
  function void send_ack(bru_data_hdr h, bru_pkt p, bru_network from);
    bru_ack a = make_ack(h);
    bytes_t pl;
    bytes_t f;
    int extra;
    bru_network n = from != null ? from : net;
    if (bru_chance(ack_loss_ppm)) return;
    a.pack(pl);
    f = bru_build_udp(p.eth_src, mac, ip, p.ip_src, ip_id++, udp, p.udp_src, pl);
    acks++;
    last_ack = f;
    extra = bru_urange(ack_delay_min, ack_delay_max);
    if (ack_at_deadline_us >= 0) begin
      longint due = cfg.time_origin + (longint'(h.time_us) + ack_at_deadline_us) * cfg.cycles_per_us;
      longint at = due - ack_at_deadline_lead + longint'(bru_urange(0, 2 * ack_at_deadline_jitter)) - ack_at_deadline_jitter;
      extra = at > bru_cycle() ? int'(at - bru_cycle()) : 0;
    end
    n.send_reverse(f, extra);
  endfunction
endclass
