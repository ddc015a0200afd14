// TRANSMIT REFERENCE
// A transaction-level sender written from the frame, slot and ack rules: it
// cuts events into frames, gives each the next sequence number of its
// destination, writes the slot copy through an AXI4 manager, sends the frame
// on the MAC transmit side and retires frames from the acks on the MAC
// receive side. The model self-test runs it in place of the design, so the
// servers, network, DRAM model and scoreboard are checked against frames
// that follow the interface rules.
class bru_axi_wr;
  longint         addr;
  bit     [255:0] data [$];
  int             beat;
  bit     [  1:0] resp;
  bit             done;
  int             tries     = 0;
endclass

class bru_axi_rd;
  int             id;
  longint         addr;
  int             len;
  bit     [255:0] data        [$];
  bit     [  1:0] resp;
  bit             done;
  int             issue_order;
  int             done_order;
endclass

class bru_axi_master;
  virtual bru_axi_if vif;
  int                valid_ppm         = 700000;
  bru_axi_wr         aw_q        [ $];
  bru_axi_wr         w_q         [ $];
  bru_axi_wr         b_q         [ $];
  bru_axi_rd         ar_q        [ $];
  bru_axi_rd         busy        [16];
  int                issued            = 0;
  int                completed         = 0;
  int                out_of_order      = 0;
  int                interleaved       = 0;
  int                last_rid          = -1;
  int                bready_ppm        = 800000;
  int                retry_limit       = 0;  // writes with an error response issued again
  longint            retries           = 0;
  longint            gave_up           = 0;
  longint            unexpected        = 0;  // B or R with nothing outstanding
  bit                last_rlast        = 1;
  bit                in_reset          = 1;
  bit                aw_held;
  bit                w_held;
  bit                ar_held;

  function new(virtual bru_axi_if vif);
    this.vif = vif;
    foreach (busy[i]) busy[i] = null;
  endfunction

  function bru_axi_wr write(longint addr, bit [255:0] data[$]);
    bru_axi_wr w = new();
    w.addr = addr;
    w.data = data;
    aw_q.push_back(w);
    w_q.push_back(w);
    b_q.push_back(w);
    return w;
  endfunction

  function bru_axi_rd read(longint addr, int len);
    bru_axi_rd r = new();
    r.addr = addr;
    r.len  = len;
    ar_q.push_back(r);
    return r;
  endfunction

  function bit idle();
    if (aw_q.size() != 0 || w_q.size() != 0 || b_q.size() != 0 || ar_q.size() != 0) return 0;
    foreach (busy[i]) if (busy[i] != null) return 0;
    return 1;
  endfunction

  function int reads_out();
    int n = 0;
    foreach (busy[i]) if (busy[i] != null) n++;
    return n;
  endfunction

  function void sample ();
    aw_held = 0;
    w_held  = 0;
    ar_held = 0;
    if (!vif.rst) begin
      if (vif.awvalid && vif.awready) void'(aw_q.pop_front());
      else aw_held = vif.awvalid;
      if (vif.wvalid && vif.wready) begin
        w_q[0].beat++;
        if (w_q[0].beat == w_q[0].data.size()) void'(w_q.pop_front());
      end else w_held = vif.wvalid;
      if (vif.bvalid && vif.bready) begin
        if (b_q.size() == 0) unexpected++;
        else begin
          bru_axi_wr w = b_q.pop_front();
          w.resp = vif.bresp;
          if (w.resp != 0 && w.tries < retry_limit) begin
            w.tries++;
            retries++;
            w.beat = 0;
            aw_q.push_back(w);
            w_q.push_back(w);
            b_q.push_back(w);
          end else begin
            if (w.resp != 0 && retry_limit != 0) gave_up++;
            w.done = 1;
          end
        end
      end
      if (vif.arvalid && vif.arready) begin
        bru_axi_rd r = ar_q.pop_front();
        busy[r.id] = r;
        r.issue_order = issued++;
      end else ar_held = vif.arvalid;
      if (vif.rvalid && vif.rready) begin
        bru_axi_rd r = busy[vif.rid];
        if (r == null) unexpected++;
        else begin
          if (!last_rlast && last_rid != vif.rid) interleaved++;
          last_rid   = vif.rid;
          last_rlast = vif.rlast;
          r.data.push_back(vif.rdata);
          if (vif.rresp != 0) r.resp = vif.rresp;
          if (vif.rlast) begin
            if (r.data.size() != r.len + 1)
              bru_log::error(
                  $sformatf(
                  "self-test AXI manager: RLAST after %0d beats of %0d", r.data.size(), r.len + 1));
            r.done = 1;
            r.done_order = completed++;
            if (r.done_order < r.issue_order) out_of_order++;
            busy[vif.rid] = null;
          end
        end
      end
    end
    in_reset = vif.rst_next;
  endfunction

  function void drive();
    if (in_reset) begin
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.arvalid = 0;
      vif.bready  = 0;
      vif.rready  = 0;
      return;
    end
    vif.bready = bru_chance(bready_ppm);
    vif.rready = 1;
    if (!aw_held) begin
      vif.awvalid = aw_q.size() != 0 && bru_chance(valid_ppm);
      if (aw_q.size() != 0) begin
        vif.awid = 0;
        vif.awaddr = aw_q[0].addr;
        vif.awlen = 8'(aw_q[0].data.size() - 1);
        vif.awsize = 5;
        vif.awburst = 1;
      end
    end
    if (!w_held) begin
      vif.wvalid = w_q.size() != 0 && bru_chance(valid_ppm);
      if (w_q.size() != 0) begin
        vif.wdata = w_q[0].data[w_q[0].beat];
        vif.wstrb = '1;
        vif.wlast = w_q[0].beat == w_q[0].data.size() - 1;
      end
    end
    if (!ar_held) begin
      int id = -1;
      foreach (busy[i]) if (busy[i] == null && id < 0) id = i;
      vif.arvalid = 0;
      if (ar_q.size() != 0 && id >= 0 && bru_chance(valid_ppm)) begin
        ar_q[0].id = id;
        vif.arvalid = 1;
        vif.arid = 4'(id);
        vif.araddr = ar_q[0].addr;
        vif.arlen = 8'(ar_q[0].len);
        vif.arsize = 5;
        vif.arburst = 1;
      end
    end
  endfunction
endclass

class bru_ref_tx;
  bru_cfg cfg;
  bru_ref_model ref_model;
  bru_axi_master axi;
  virtual bru_mac_if vif[4];
  bit [31:0] next[32];
  bit [31:0] base[32];
  int rr_dest = 0;
  int rr_stream[32];
  bru_event evq[64][$];
  int ev_off[64];
  bit head_cut[64];
  bit [31:0] ev_no[64];
  int free_slots[$];
  int released[$];  // acknowledged, waiting for their writes
  bru_axi_wr slot_writes[int][$];
  int slot_of[32][bit [31:0]];
  bit acked[32][bit [31:0]];
  bytes_t txq[4][$];
  bytes_t cur[4];
  int pos[4];
  bit [15:0] ip_id[4];
  bit held[4];
  bytes_t rx[4];
  bit in_reset = 1;
  longint frames = 0;
  longint acks = 0;
  bit corrupt_next = 0;  // next frame gets one wrong payload byte
  bit rx_enable[4] = '{1, 1, 1, 1};
  longint acks_port[4] = '{0, 0, 0, 0};
  longint time_origin = 0;

  function new(bru_cfg cfg, bru_ref_model ref_model, bru_axi_master axi);
    this.cfg = cfg;
    this.ref_model = ref_model;
    this.axi = axi;
    for (int n = 0; n < 64; n++) free_slots.push_back(n);
    foreach (ip_id[p]) ip_id[p] = 0;
    foreach (rr_stream[d]) rr_stream[d] = 0;
    foreach (rx_count[p, c]) rx_count[p][c] = 0;
    foreach (ev_no[s]) begin
      ev_no[s] = 0;
      ev_off[s] = 0;
      head_cut[s] = 0;
    end
  endfunction

  function void start_session(int d);
    next[d] = cfg.dests[d].init_seq;
    base[d] = cfg.dests[d].init_seq;
  endfunction

  function void add_event(int s, int len, bit tuser);
    bru_event ev = new();
    ev.stream = s;
    ev.src_index = ev_no[s]++;
    ev.length = len;
    ev.seed = $urandom;
    ev.tuser_error = tuser;
    ev.t_first = bru_cycle();
    ev.t_last = bru_cycle();
    ev.complete = 1;
    ref_model.event_start(ev);
    evq[s].push_back(ev);
  endfunction

  function bit busy();
    foreach (evq[s]) if (evq[s].size() != 0) return 1;
    foreach (txq[p]) if (txq[p].size() != 0 || cur[p].size() != 0) return 1;
    foreach (cfg.dests[d]) if (cfg.dests[d].enable && next[d] != base[d]) return 1;
    if (released.size() != 0) return 1;
    return !axi.idle();
  endfunction

  // Next frame of destination d, round robin over its streams
  // An open event is ready with more than one payload of uncut bytes, a
  // closed one while it has uncut bytes or its only frame is not cut
  function bit ready(int s);
    bru_event ev = evq[s][0];
    int p = ev.bound_psize != 0 ? ev.bound_psize : cfg.payload_size;
    int uncut = ev.size() - ev_off[s];
    if (!ev.complete) return uncut > p;
    return uncut > 0 || !head_cut[s];
  endfunction

  function int pick_stream(int d);
    for (int k = 0; k < 64; k++) begin
      int s = (rr_stream[d] + k) % 64;
      if (evq[s].size() != 0 && ready(
              s
          ) && (evq[s][0].bound_dest >= 0 ? evq[s][0].bound_dest : cfg.streams[s].dest) == d) begin
        rr_stream[d] = s + 1;
        return s;
      end
    end
    return -1;
  endfunction

  function void cut();
    for (int i = released.size() - 1; i >= 0; i--) begin
      bit done = 1;
      foreach (slot_writes[released[i]][k]) if (!slot_writes[released[i]][k].done) done = 0;
      if (done) begin
        slot_writes.delete(released[i]);
        free_slots.push_back(released[i]);
        released.delete(i);
      end
    end
    for (int k = 0; k < 32; k++) begin
      int d = (rr_dest + k) % 32;
      int s;
      if (!cfg.dests[d].enable || next[d] - base[d] >= cfg.dests[d].window) continue;
      if (free_slots.size() == 0 || txq[cfg.dests[d].port].size() > 4) continue;
      s = pick_stream(d);
      if (s < 0) continue;
      rr_dest = d + 1;
      send_frame(d, s);
      return;
    end
  endfunction

  function void send_frame(int d, int s);
    bru_event ev = evq[s][0];
    int p = ev.bound_psize != 0 ? ev.bound_psize : cfg.payload_size;
    int off = ev_off[s];
    int len = ev.size() - off > p ? p : ev.size() - off;
    bit last = ev.complete && off + len == ev.size();
    int slot = free_slots.pop_front();
    int port = cfg.dests[d].port;
    bru_data_hdr h = new();
    bytes_t pl;
    bytes_t f;
    bit [31:0] sum = 0;
    bit [255:0] m = 0;
    bit [255:0] words[$];
    h.version = BRU_VERSION;
    h.ftype = BRU_TYPE_DATA;
    h.flags = 0;
    h.flags[BRU_FLAG_FIRST] = off == 0;
    h.flags[BRU_FLAG_LAST] = last;
    h.flags[BRU_FLAG_ERROR] = last && ev.tuser_error && !ev.truncated;
    h.flags[BRU_FLAG_TRUNC] = last && ev.truncated;
    h.dest = 8'(d);
    h.epoch = cfg.dests[d].epoch;
    h.stream = 8'(s);
    h.length = 16'(len);
    h.seq = next[d];
    h.base = base[d];
    h.event_no = ev.src_index;
    h.offset = off;
    h.time_us = 32'(bru_cycle() / 533);
    h.pack(pl);
    for (int i = 0; i < len; i++) begin
      byte unsigned b = ev.data(off + i);
      pl.push_back(b);
      sum += i[0] ? {24'd0, b} : {16'd0, b, 8'd0};
    end
    // slot copy, metadata word first
    m[BRU_META_SEQ_LSB+:32] = h.seq;
    m[BRU_META_EPOCH_LSB+:8] = h.epoch;
    m[BRU_META_DEST_LSB+:BRU_DEST_W] = d;
    m[BRU_META_STREAM_LSB+:BRU_STREAM_W] = s;
    m[BRU_META_FLAGS_LSB+:8] = h.flags;
    m[BRU_META_LENGTH_LSB+:BRU_LEN_W] = len;
    m[BRU_META_CSUM_LSB+:16] = bru_fold(sum);
    m[BRU_META_EVENT_LSB+:32] = h.event_no;
    m[BRU_META_OFFSET_LSB+:32] = off;
    m[BRU_META_SLOT_LSB+:BRU_SLOT_W] = slot;
    m[BRU_META_POS_LSB+:BRU_POS_W] = cfg.dests[d].region_base + (h.seq & ((1 << cfg.dests[d].region_log2) - 1));
    words.push_back(m);
    for (int i = 0; i < len; i += 32) begin
      bit [255:0] w = 0;
      for (int k = 0; k < 32 && i + k < len; k++) w[8*k+:8] = pl[BRU_HDR_BYTES+i+k];
      words.push_back(w);
    end
    write_split(cfg.slot_addr(slot), words);
    if (corrupt_next && len != 0) begin
      pl[BRU_HDR_BYTES] ^= 8'h01;
      corrupt_next = 0;
    end
    f = bru_build_udp(
        cfg.dests[d].server_mac,
        cfg.ports[port].mac,
        cfg.ports[port].ip,
        cfg.dests[d].server_ip,
        ip_id[port]++,
        cfg.local_udp,
        cfg.dests[d].server_udp,
        pl
    );
    txq[port].push_back(f);
    slot_of[d][h.seq] = slot;
    next[d]++;
    frames++;
    ev_off[s] += len;
    head_cut[s] = 1;
    if (last) begin
      void'(evq[s].pop_front());
      ev_off[s]   = 0;
      head_cut[s] = 0;
    end
  endfunction

  // Bursts never cross 4 KB
  function void write_split(longint addr, bit [255:0] words[$]);
    while (words.size() != 0) begin
      bit [255:0] burst[$];
      int room = (4096 - int'(addr % 4096)) / 32;
      while (words.size() != 0 && burst.size() < room) burst.push_back(words.pop_front());
      slot_writes[int'((addr-cfg.dram_base)>>cfg.slot_log2)].push_back(axi.write(addr, burst));
      addr += burst.size() * 32;
    end
  endfunction

  // RECEIVE CHECKS, in the order of the interface document
  localparam int RX_ACK = 0;
  localparam int RX_JUNK = 1;
  localparam int RX_BAD_CHECKSUM = 2;
  localparam int RX_FILTERED = 3;
  localparam int RX_IGNORED = 4;
  longint rx_count[4][5];

  function int classify(int port, ref bytes_t f, input bit tuser);
    bru_pkt p = new();
    bit ok = p.parse(f);
    int d;
    if (!rx_enable[port]) return RX_IGNORED;
    if (tuser) return RX_JUNK;
    if (f.size() >= ETH_HDR && bru_get16(f, 12) == ETHERTYPE_ARP) return RX_IGNORED;
    if (f.size() < ETH_HDR || bru_get48(
            f, 0
        ) != cfg.ports[port].mac || bru_get16(
            f, 12
        ) != ETHERTYPE_IPV4)
      return RX_JUNK;
    if (!ok || !p.is_ip || p.ip_flags[0] || p.ip_frag != 0 || p.ip_proto != 17 ||
        p.ip_dst != cfg.ports[port].ip)
      return RX_JUNK;
    if (!p.ip_csum_ok) return RX_BAD_CHECKSUM;
    if (!p.is_udp || p.udp_dst != cfg.local_udp) return RX_JUNK;
    if (!p.udp_csum_ok && p.udp_csum != 0) return RX_BAD_CHECKSUM;
    if (p.payload_len != BRU_ACK_BYTES || f[PAYLOAD_OFF] != {BRU_VERSION, BRU_TYPE_ACK})
      return RX_JUNK;
    d = f[PAYLOAD_OFF+BRU_ACK_DEST];
    if (d >= 32 || cfg.dests[d].port != port || p.ip_src != cfg.dests[d].server_ip ||
        p.udp_src != cfg.dests[d].server_udp)
      return RX_FILTERED;
    return RX_ACK;
  endfunction

  function void rx_frame(int port, ref bytes_t f, input bit tuser);
    int c = classify(port, f, tuser);
    rx_count[port][c]++;
    if (c == RX_ACK) begin
      acks_port[port]++;
      ack_in(f);
    end
  endfunction

  function void ack_in(ref bytes_t f);
    bru_ack a = new();
    int d;
    a.unpack(f, PAYLOAD_OFF);
    d = a.dest;
    acks++;
    if (!cfg.dests[d].enable || a.epoch != cfg.dests[d].epoch) return;
    if ((a.cum - base[d]) > (next[d] - base[d])) return;
    if ((a.trigger - base[d]) >= (next[d] - base[d])) return;
    for (int i = 0; i < 64; i++)
    if (a.bitmap[i] && (a.trigger - i - a.cum) < (next[d] - a.cum)) acked[d][a.trigger-i] = 1;
    while (base[d] != a.cum) begin
      acked[d][base[d]] = 1;
      base[d]++;
    end
    // free acknowledged slots
    foreach (slot_of[d][s])
    if (acked[d].exists(s)) begin
      released.push_back(slot_of[d][s]);
      slot_of[d].delete(s);
      acked[d].delete(s);
    end
  endfunction

  // The time field is taken at header insertion, as the frame starts
  function void restamp(ref bytes_t f);
    bru_pkt p = new();
    bit [31:0] s;
    bit [15:0] c;
    bit [31:0] old = bru_get32(f, PAYLOAD_OFF + BRU_HDR_TIME);
    if (!p.parse(f) || !p.is_udp || f[PAYLOAD_OFF] != {BRU_VERSION, BRU_TYPE_DATA}) return;
    if (old == 32'hffff_ffff) return;  // left as built on purpose
    bru_put32(f, PAYLOAD_OFF + BRU_HDR_TIME, 32'((bru_cycle() - time_origin) / 533));
    bru_put16(f, UDP_OFF + 6, 0);
    s = {16'd0, p.ip_src[31:16]} + {16'd0, p.ip_src[15:0]} + {16'd0, p.ip_dst[31:16]} +
        {16'd0, p.ip_dst[15:0]} + 32'd17 + {16'd0, p.udp_len};
    s = bru_sum16(f, UDP_OFF, p.udp_len, s);
    c = ~bru_fold(s);
    if (c == 0) c = 16'hffff;
    bru_put16(f, UDP_OFF + 6, c);
  endfunction

  function void sample ();
    for (int p = 0; p < 4; p++) begin
      held[p] = 0;
      if (vif[p].rst) continue;
      if (vif[p].tx_tvalid && vif[p].tx_tready) begin
        pos[p] += 8;
        if (pos[p] >= cur[p].size()) cur[p].delete();
      end else held[p] = vif[p].tx_tvalid;
      if (vif[p].rx_tvalid && vif[p].rx_tready) begin
        for (int i = 0; i < 8; i++)
        if (vif[p].rx_tkeep[i]) rx[p].push_back(vif[p].rx_tdata[8*i+:8]);
        if (vif[p].rx_tlast) begin
          rx_frame(p, rx[p], vif[p].rx_tuser);
          rx[p].delete();
        end
      end
    end
    in_reset = vif[0].rst_next;
  endfunction

  function void drive();
    cut();
    for (int p = 0; p < 4; p++) begin
      int n;
      bit [63:0] data = 0;
      vif[p].rx_tready = !in_reset;
      if (in_reset) begin
        vif[p].tx_tvalid = 0;
        continue;
      end
      if (held[p]) continue;
      if (cur[p].size() == 0) begin
        if (txq[p].size() == 0) begin
          vif[p].tx_tvalid = 0;
          continue;
        end
        cur[p] = txq[p].pop_front();
        pos[p] = 0;
        restamp(cur[p]);
      end
      n = cur[p].size() - pos[p] > 8 ? 8 : cur[p].size() - pos[p];
      for (int i = 0; i < n; i++) data[8*i+:8] = cur[p][pos[p]+i];
      vif[p].tx_tvalid = 1;
      vif[p].tx_tdata  = data;
      vif[p].tx_tkeep  = 8'((16'h1 << n) - 1);
      vif[p].tx_tlast  = pos[p] + n == cur[p].size();
    end
  endfunction
endclass
