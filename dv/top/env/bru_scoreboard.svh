// SCOREBOARD
// Checks every transmitted frame's headers at the MAC, every frame a server
// releases against the reference model (bytes exactly once, per-stream
// order), and, through the DRAM address map, slot use: no slot is written
// while its frame is unacknowledged or read, no slot is read before its write
// completed, no destination holds more slots than its quota or sends beyond
// its window. Acks count from the cycle the block took them in whole.
class bru_slot_st;
  bit        has_frame;
  int        dest;
  bit [31:0] seq;
  bit [ 7:0] epoch;
  int        session;
  int        length;
  int        stream;
  bit [31:0] event_no;
  bit [31:0] offset;
  bit [ 7:0] flags;
  bit [15:0] csum;
  bit        ok[int];
  bit        ok_after[int];
  bit        complete;
  bit        failed;
  int        reads_out;
endclass

// One frame a server released, kept until base passes it so that a failover
// can take back what the dead server received beyond the new base
class bru_rel_rec;
  bit [31:0] seq;
  bru_exp    e;
  int        offset;
  int        length;
  int        port;
  bit        set_started;
  bit        set_done;
  int        prev_psize;
  bit        had_last;
  bit [31:0] prev_last;
endclass

// First transmission of a frame, against which its retransmissions are checked
class bru_tx_rec;
  bit [63:0] sig;
  bit [15:0] sum;
  bit [31:0] time_us;
  int        retries;
  bit [ 7:0] epoch;
endclass

// Probe records for the figure tests: one data frame on m_mac_tx, one read
// burst at the DRAM port
class bru_tx_probe;
  longint    start;  // first beat
  longint    stop;  // last beat
  int        dest;
  bit [31:0] seq;
  bit [31:0] base;
  bit        retx;
  int        retries;
  bit [31:0] time_us;
  int        length;
  int        bytes;  // Ethernet frame without FCS
endclass

class bru_rd_probe;
  longint    ar;
  longint    rlast = -1;
  int        slot;
  int        dest = -1;
  bit [31:0] seq;
  int        beats;
endclass

virtual class bru_failover_hook;
  pure virtual function void failover(int d, bit [31:0] base);
endclass

class bru_scoreboard extends bru_delivery_sink;
  bru_cfg cfg;
  bru_ref_model ref_model;
  bru_dram_model dram;
  bru_mac_model macs[4];

  // KNOBS
  bit check_time = 1;
  int time_slack_us = 3;
  longint time_origin = 0;  // cycle the microsecond counter started
  int cycles_per_us = 533;
  bit check_slots = 1;
  bit log_grants = 0;  // keep the destination and wire bytes of every data frame
  bit measure_latency = 0;  // deadline to first beat of each retransmission
  bit log_tx_times = 0;  // time field of every transmission of every frame
  bit log_ack_times = 0;  // cycles at which acks covering each frame entered
  bit probe = 0;  // keep tx_probe and rd_probe records
  bru_failover_hook hook;
  bru_server srv[32];  // current server of each destination
  bit excused[32];  // destination halted on purpose, its events need not arrive
  bit log_cuts = 0;  // keep the epoch at the cut of every fragment, from its metadata
  bit stale_first_ok = 0;  // first copies of an ended session may leave under its epoch
  bit resume_ok = 0;  // an event cut partly in an ended session goes on in a later one
  bit stale_cut_ok = 0;  // the same for any ended session, under the epoch of the cut

  // PORT STATE
  bit [15:0] ip_id_last[4];
  bit ip_id_valid[4];
  longint tx_frames[4];
  longint tx_data[4];
  longint tx_data_bytes[4];
  longint tx_retx[4];
  longint tx_payload[4];
  longint tx_arp[4];
  longint rel_frames[4];
  longint rel_bytes[4];
  longint acks_in[4];
  longint acks_stale[32];  // current-epoch acks with their trigger before base
  bit port_enabled[4];  // a disabled port drops what it receives
  longint tx_spurious[4];  // retransmissions of frames the server already held
  int grant_dest[4][$];
  int grant_bytes[4][$];
  longint grant_cycle[4][$];
  real retx_lat_ns[4][$];
  int retx_lat_dest[4][$];
  bit [31:0] retx_lat_seq[4][$];
  longint retx_lat_deadline[4][$];  // cycle of the deadline tick
  longint retx_lat_start[4][$];  // first and last beat on m_mac_tx
  longint retx_lat_stop[4][$];
  bru_tx_probe tx_probe[4][$];

  // DESTINATION STATE
  bit cum_valid[32];
  bit [31:0] cum[32];
  bit sacked[32][bit [31:0]];
  int session[32];
  int unacked[32][bit [31:0]];  // seq to slot
  int max_occupancy[32];
  longint dest_bytes[32];
  longint dest_frames[32];
  int open_scan[64];
  bit [31:0] last_started[int];  // stream * 32 + dest
  bru_rel_rec rel_log[32][$];
  bru_tx_rec tx_first[32][bit [31:0]];
  bit [31:0] tx_order[32][$];  // first transmissions in sequence order
  longint dest_tx[32];
  longint dest_tx_new_bytes[32];
  longint dest_retx[32];
  longint rx_new_bytes[32];  // payload of the first copy of each frame a server received
  longint max_tx_count[32];
  int tx_count[32][bit [31:0]];
  bit [31:0] tx_times[32][bit [31:0]][$];
  longint sack_at[32][bit [31:0]];  // first selective ack of the frame
  longint cum_at[32][bit [31:0]];  // cumulative ack that passed it
  longint arp_last_us[bit [63:0]];  // {port, target IP} to the time of its last request
  bru_pkt arp_out[4][$];  // ARP frames the block sent
  longint arp_requests[4];
  longint arp_replies[4];
  longint ack_during_read = 0;  // acks covering a frame whose slot had a read out
  longint failovers = 0;
  longint retx_bad = 0;
  bit [7:0] session_epoch[32];  // epoch at the start of the current session
  bit ended_valid[32];
  bit [7:0] ended_epoch[32];  // epoch of the session ended last
  longint ended_at[32];
  longint tx_stale[32];  // first copies sent under the ended session's epoch
  bit [7:0] cut_epoch[bit [71:0]];  // {stream, event, offset} to its epoch at the cut
  bit [15:0] cut_pending[bit [71:0]];  // frames sent before their metadata was seen

  bru_slot_st slots[int];
  bru_rd_probe rd_probe[$];
  bru_rd_probe rd_open[longint];  // by burst address
  longint slot_frames = 0;
  longint slot_checked = 0;

  function new(bru_cfg cfg, bru_ref_model ref_model, bru_dram_model dram);
    this.cfg = cfg;
    this.ref_model = ref_model;
    this.dram = dram;
    clear();
  endfunction

  // Reset of the block ends every session and frees every slot
  function void clear();
    foreach (ip_id_valid[p]) begin
      ip_id_valid[p] = 1;  // the first identification after reset is 0
      ip_id_last[p] = 16'hffff;
      tx_frames[p] = 0;
      tx_data[p] = 0;
      tx_data_bytes[p] = 0;
      tx_retx[p] = 0;
      tx_payload[p] = 0;
      tx_arp[p] = 0;
      rel_frames[p] = 0;
      rel_bytes[p] = 0;
      acks_in[p] = 0;
      port_enabled[p] = 0;
      tx_spurious[p] = 0;
      arp_out[p].delete();
      arp_requests[p] = 0;
      arp_replies[p] = 0;
      grant_dest[p].delete();
      grant_bytes[p].delete();
      grant_cycle[p].delete();
      retx_lat_ns[p].delete();
      retx_lat_dest[p].delete();
      retx_lat_seq[p].delete();
      retx_lat_deadline[p].delete();
      retx_lat_start[p].delete();
      retx_lat_stop[p].delete();
      tx_probe[p].delete();
    end
    foreach (cum_valid[d]) begin
      cum_valid[d] = 0;
      ended_valid[d] = 0;
      tx_stale[d] = 0;
      acks_stale[d] = 0;
      sacked[d].delete();
      unacked[d].delete();
      session[d]++;
      max_occupancy[d] = 0;
      dest_bytes[d] = 0;
      dest_frames[d] = 0;
      rel_log[d].delete();
      tx_first[d].delete();
      tx_order[d].delete();
      tx_count[d].delete();
      dest_tx[d] = 0;
      dest_tx_new_bytes[d] = 0;
      dest_retx[d] = 0;
      rx_new_bytes[d] = 0;
      max_tx_count[d] = 0;
    end
    foreach (open_scan[s]) open_scan[s] = 0;
    last_started.delete();
    arp_last_us.delete();
    foreach (tx_times[d]) tx_times[d].delete();
    foreach (sack_at[d]) sack_at[d].delete();
    foreach (cum_at[d]) cum_at[d].delete();
    slots.delete();
    rd_probe.delete();
    rd_open.delete();
    cut_epoch.delete();
    cut_pending.delete();
  endfunction

  // A destination's session starts: the server's cumulative point is known
  function void start_session(int d);
    session[d]++;
    session_epoch[d] = cfg.dests[d].epoch;
    cum_valid[d] = 1;
    cum[d] = cfg.dests[d].init_seq;
    sacked[d].delete();
    unacked[d].delete();
    rel_log[d].delete();
    tx_first[d].delete();
    tx_order[d].delete();
    tx_count[d].delete();
    sack_at[d].delete();
    cum_at[d].delete();
  endfunction

  // FAILOVER
  // The block has switched destination d to its standby with a new epoch
  // and base. Frames the old server released from base on are taken back,
  // because the standby receives them again, and every slot of the
  // destination from base on is unacknowledged again.
  function void failover(int d, bit [31:0] base);
    failovers++;
    while (rel_log[d].size() != 0 && !bru_seq_lt(rel_log[d][$].seq, base)) begin
      bru_rel_rec r = rel_log[d].pop_back();
      bru_exp e = r.e;
      int key = e.ev.stream * 32 + d;
      e.next_off = r.offset;
      e.frames--;
      if (r.set_done) begin
        e.done = 0;
        e.truncated = 0;
      end
      e.psize = r.prev_psize;
      if (r.set_started) begin
        e.started  = 0;
        e.got_dest = -1;
        if (r.had_last) last_started[key] = r.prev_last;
        else if (last_started.exists(key)) last_started.delete(key);
      end
      rel_frames[r.port]--;
      rel_bytes[r.port] -= r.length;
      dest_bytes[d] -= r.length;
      dest_frames[d]--;
    end
    rel_log[d].delete();
    // events taken back are open again, so the order scan starts over
    foreach (open_scan[s]) open_scan[s] = 0;
    if (!cum_valid[d] || bru_seq_lt(base, cum[d])) cum[d] = base;
    cum_valid[d] = 1;
    sacked[d].delete();
    unacked[d].delete();
    foreach (slots[n]) begin
      bru_slot_st st = slots[n];
      if (st.has_frame && st.dest == d && st.session == session[d] && !bru_seq_lt(st.seq, base) &&
          (st.seq - base) < 65536)
        unacked[d][st.seq] = n;
    end
    foreach (tx_first[d][s]) tx_first[d][s].retries = -1;
  endfunction

  // A disabled destination releases its frames without acks
  function void end_session(int d);
    session[d]++;
    ended_valid[d] = 1;
    ended_epoch[d] = cfg.dests[d].epoch;
    ended_at[d] = bru_cycle();
    cum_valid[d] = 0;
    sacked[d].delete();
    unacked[d].delete();
  endfunction

  function bit acked(int d, bit [31:0] seq, int sess);
    if (sess != session[d]) return 1;
    if (cum_valid[d] && bru_seq_lt(seq, cum[d])) return 1;
    return sacked[d].exists(seq);
  endfunction

  // TRANSMIT SIDE
  function void frame_tx(int port, ref bytes_t f);
    bru_pkt p = new();
    bru_data_hdr h = new();
    string who = $sformatf("port %0d TX", port);
    int d;
    bit stale;
    tx_frames[port]++;
    if (!p.parse(f)) begin
      bru_log::error($sformatf("%s: %s", who, p.error));
      return;
    end
    if (p.eth_src != cfg.ports[port].mac)
      bru_log::error($sformatf(
                     "%s: source MAC %012h, port MAC %012h", who, p.eth_src, cfg.ports[port].mac));
    if (p.is_arp) begin
      tx_arp[port]++;
      if (f.size() != 60) bru_log::error($sformatf("%s: ARP frame of %0d bytes", who, f.size()));
      if (p.arp_sha != cfg.ports[port].mac || p.arp_spa != cfg.ports[port].ip)
        bru_log::error($sformatf("%s: ARP sender %012h %s", who, p.arp_sha, bru_ip_str(p.arp_spa)));
      arp_out[port].push_back(p);
      for (int i = 42; i < f.size(); i++)
        if (f[i] != 0) begin
          bru_log::error($sformatf("%s: ARP padding byte %0d is %02h", who, i, f[i]));
          break;
        end
      if (p.arp_op == 1) begin
        longint start = macs[port] != null ? macs[port].frame_start : bru_cycle();
        longint now_us = (start - time_origin) / cycles_per_us;
        bit [63:0] key = {32'(port), p.arp_tpa};
        arp_requests[port]++;
        if (p.eth_dst != MAC_BROADCAST || p.arp_tha != 0)
          bru_log::error($sformatf("%s: ARP request to %012h, target MAC %012h", who, p.eth_dst, p.arp_tha));
        if (arp_last_us.exists(key) && now_us - arp_last_us[key] < cfg.arp_retry_us - 1)
          bru_log::error($sformatf("%s: ARP requests for %s %0d us apart, ARP_TIMING.RETRY_US %0d",
                                   who, bru_ip_str(p.arp_tpa), now_us - arp_last_us[key], cfg.arp_retry_us));
        arp_last_us[key] = now_us;
      end else if (p.arp_op == 2) begin
        arp_replies[port]++;
        if (p.eth_dst != p.arp_tha)
          bru_log::error($sformatf("%s: ARP reply to %012h for %012h", who, p.eth_dst, p.arp_tha));
      end else bru_log::error($sformatf("%s: ARP operation %0d", who, p.arp_op));
      return;
    end
    if (ip_id_valid[port] && p.ip_id != 16'(ip_id_last[port] + 1))
      bru_log::error($sformatf(
                     "%s: IPv4 identification %04h after %04h", who, p.ip_id, ip_id_last[port]));
    ip_id_valid[port] = 1;
    ip_id_last[port]  = p.ip_id;
    if (!p.ip_csum_ok)
      bru_log::error($sformatf("%s: bad IPv4 header checksum %04h", who, p.ip_csum));
    if (p.ip_tos != 0 || p.ip_flags != 3'b010 || p.ip_frag != 0 || p.ip_ttl != 64 || p.ip_proto != 17)
      bru_log::error($sformatf(
                     "%s: IPv4 tos %02h flags %0b offset %0d ttl %0d protocol %0d",
                     who,
                     p.ip_tos,
                     p.ip_flags,
                     p.ip_frag,
                     p.ip_ttl,
                     p.ip_proto
                     ));
    if (p.ip_src != cfg.ports[port].ip)
      bru_log::error($sformatf("%s: source IP %s", who, bru_ip_str(p.ip_src)));
    if (!p.is_udp) return;
    if (!p.udp_csum_ok) bru_log::error($sformatf("%s: bad UDP checksum %04h", who, p.udp_csum));
    if (p.udp_src != cfg.local_udp)
      bru_log::error($sformatf("%s: UDP source port %0d", who, p.udp_src));
    if (p.payload_len < BRU_HDR_BYTES) begin
      bru_log::error($sformatf("%s: UDP payload of %0d bytes", who, p.payload_len));
      return;
    end
    h.unpack(f, PAYLOAD_OFF);
    d = h.dest;
    if (h.version != BRU_VERSION || h.ftype != BRU_TYPE_DATA)
      bru_log::error($sformatf("%s: header version %0d type %0d", who, h.version, h.ftype));
    if (d >= cfg.num_dests) begin
      bru_log::error($sformatf("%s: destination %0d", who, d));
      return;
    end
    // the epoch changes a few cycles before the address, so the first frame
    // of the new epoch may still go to the old server
    if ((cfg.dests[d].standby_valid || cfg.dests[d].restart_armed || cfg.dests[d].restart_same) &&
        hook != null &&
        h.epoch == 8'(cfg.dests[d].epoch + 1))
      hook.failover(d, h.base);
    stale = stale_first_ok && ended_valid[d] && h.epoch == ended_epoch[d] &&
        h.epoch != cfg.dests[d].epoch && !h.flags[BRU_FLAG_RETX];
    if (stale_cut_ok && !stale) stale = stale_cut(d, h);
    if (log_cuts) check_cut_session(port, d, h);
    if (cfg.dests[d].port_moving && port == cfg.dests[d].port) cfg.dests[d].port_moving = 0;
    if (cfg.dests[d].port != port && !(cfg.dests[d].port_moving && cfg.dests[d].prev_port == port))
      bru_log::error($sformatf(
                     "%s: frame of destination %0d, which is on port %0d", who, d, cfg.dests[d].port
                     ));
    if (h.epoch != cfg.dests[d].epoch && !stale)
      bru_log::error($sformatf(
                     "%s: %s under epoch %0d, the current epoch is %0d",
                     who,
                     h.sprint(),
                     h.epoch,
                     cfg.dests[d].epoch
                     ));
    if ((p.eth_dst != cfg.dests[d].wire_mac() || p.ip_dst != cfg.dests[d].server_ip ||
         p.udp_dst != cfg.dests[d].server_udp) &&
        !((bru_cycle() < cfg.dests[d].prev_until || cfg.dests[d].prev_open) &&
          p.eth_dst == cfg.dests[d].prev_mac && p.ip_dst == cfg.dests[d].prev_ip))
      bru_log::error($sformatf(
                     "%s: destination %0d sent to %012h %s:%0d",
                     who,
                     d,
                     p.eth_dst,
                     bru_ip_str(
                         p.ip_dst
                     ),
                     p.udp_dst
                     ));
    if (cfg.dests[d].prev_open && p.ip_dst == cfg.dests[d].server_ip &&
        p.eth_dst == cfg.dests[d].wire_mac())
      cfg.dests[d].prev_open = 0;
    // the address and the epoch must change in one cycle
    if (cfg.dests[d].prev_open && p.ip_dst == cfg.dests[d].prev_ip && p.eth_dst == cfg.dests[d].prev_mac)
      bru_log::error($sformatf("%s: %s sent to the old server %s under the new epoch", who, h.sprint(),
                               bru_ip_str(p.ip_dst)));
    if (h.length != p.payload_len - BRU_HDR_BYTES)
      bru_log::error($sformatf(
                     "%s: header length %0d, UDP payload %0d", who, h.length, p.payload_len));
    if (h.stream >= 64) bru_log::error($sformatf("%s: stream %0d", who, h.stream));
    // a retransmission read before its ack arrived is still sent, behind base
    if (!((h.flags[BRU_FLAG_RETX] || cfg.dests[d].replay_first) && bru_seq_lt(h.seq, h.base)) &&
        (h.seq - h.base) >= cfg.dests[d].window)
      bru_log::error($sformatf("%s: %s outside the window %0d", who, h.sprint(), cfg.dests[d].window
                     ));
    if (!stale && cum_valid[d] && bru_seq_lt(cum[d], h.base))
      bru_log::error($sformatf("%s: base %0h beyond the acknowledged point %0h", who, h.base, cum[d]
                     ));
    if (check_time) begin
      longint start = macs[port] != null ? macs[port].frame_start : bru_cycle();
      longint now_us = (start - time_origin) / cycles_per_us;
      longint dt = now_us - longint'(h.time_us);
      if (dt < -1 || dt > time_slack_us)
        bru_log::error(
            $sformatf("%s: time stamp %0d us, block time is about %0d us", who, h.time_us, now_us));
    end
    tx_data[port]++;
    tx_data_bytes[port] += f.size();
    tx_payload[port] += h.length;
    if (h.flags[BRU_FLAG_RETX]) tx_retx[port]++;
    dest_tx[d]++;
    if (log_grants) begin
      grant_dest[port].push_back(d);
      grant_bytes[port].push_back(h.length + 98);
      grant_cycle[port].push_back(macs[port] != null ? macs[port].frame_start : bru_cycle());
    end
    if (probe) begin
      bru_tx_probe t = new();
      t.start = macs[port] != null ? macs[port].frame_start : bru_cycle();
      t.stop = bru_cycle();
      t.dest = d;
      t.seq = h.seq;
      t.base = h.base;
      t.retx = h.flags[BRU_FLAG_RETX];
      t.retries = h.retries;
      t.time_us = h.time_us;
      t.length = h.length;
      t.bytes = f.size();
      tx_probe[port].push_back(t);
    end
    // a frame of the ended session has no place in the new one
    if (stale) begin
      tx_stale[d]++;
      return;
    end
    track_retx(port, d, h, f);
    while (rel_log[d].size() != 0 && bru_seq_lt(rel_log[d][0].seq, h.base)) void'(rel_log[d].pop_front());
    while (tx_order[d].size() != 0 && bru_seq_lt(tx_order[d][0], h.base)) begin
      bit [31:0] s = tx_order[d].pop_front();
      if (tx_first[d].exists(s)) tx_first[d].delete(s);
      if (tx_count[d].exists(s)) tx_count[d].delete(s);
    end
  endfunction

  // Cycle of the TIME_US tick of the retransmission deadline of a
  // transmission with the given time field and timeout, the end of its
  // timeout, and of the tick READ_AHEAD_US earlier at which its timer fires
  function longint retx_deadline(bit [31:0] time_us, int rto_us);
    return time_origin + (longint'(time_us) + rto_us) * cycles_per_us;
  endfunction

  function longint firing_tick(bit [31:0] time_us, int rto_us);
    return retx_deadline(time_us, rto_us) - longint'(cfg.read_ahead_us) * cycles_per_us;
  endfunction

  // RETRANSMISSIONS
  // A retransmission carries the fields and payload of the first
  // transmission. It is spurious when the current server already holds the
  // frame. With RTO.MIN equal to RTO.MAX the deadline of each transmission is
  // its time field plus RTO, so the delay from the deadline to the first beat
  // of the retransmission is measured exactly.
  function void track_retx(int port, int d, bru_data_hdr h, ref bytes_t f);
    bru_tx_rec r;
    bit [63:0] sig = {h.stream, h.event_no[23:0], h.offset[23:0], h.flags & 8'hef};
    bit [15:0] sum = bru_fold(bru_sum16(f, PAYLOAD_OFF + BRU_HDR_BYTES, h.length, 32'(h.length)));
    if (log_tx_times) tx_times[d][h.seq].push_back(h.time_us);
    if (!tx_count[d].exists(h.seq)) tx_count[d][h.seq] = 0;
    tx_count[d][h.seq]++;
    if (tx_count[d][h.seq] > max_tx_count[d]) max_tx_count[d] = tx_count[d][h.seq];
    if (!h.flags[BRU_FLAG_RETX]) begin
      if (h.retries != 0) bru_log::error($sformatf("port %0d TX: first copy with retries: %s", port, h.sprint()));
      if (tx_first[d].exists(h.seq))
        bru_log::error($sformatf("port %0d TX: sequence number sent twice as new: %s", port, h.sprint()));
      r = new();
      r.sig = sig;
      r.sum = sum;
      r.time_us = h.time_us;
      r.retries = 0;
      r.epoch = h.epoch;
      tx_first[d][h.seq] = r;
      tx_order[d].push_back(h.seq);
      dest_tx_new_bytes[d] += h.length;
      return;
    end
    dest_retx[d]++;
    if (srv[d] != null && srv[d].epoch_seen && srv[d].epoch == h.epoch && srv[d].received(h.seq))
      tx_spurious[port]++;
    if (!tx_first[d].exists(h.seq)) begin
      if (cum_valid[d] && !bru_seq_lt(h.seq, cum[d]) && !cfg.dests[d].replay_first)
        bru_log::error($sformatf("port %0d TX: retransmission of a frame never sent: %s", port, h.sprint()));
      return;
    end
    r = tx_first[d][h.seq];
    if (r.sig != sig || r.sum != sum) begin
      retx_bad++;
      bru_log::error($sformatf("port %0d TX: retransmission differs from the first copy: %s", port, h.sprint()));
    end
    if (measure_latency && r.retries >= 0 && h.epoch == r.epoch && h.retries == r.retries + 1 &&
        cfg.dests[d].rto_min_us == cfg.dests[d].rto_max_us) begin
      longint deadline = retx_deadline(r.time_us, cfg.dests[d].rto_max_us);
      longint start = macs[port] != null ? macs[port].frame_start : bru_cycle();
      retx_lat_ns[port].push_back(real'(start - deadline) * real'(BRU_CLK_PS) / 1000.0);
      retx_lat_dest[port].push_back(d);
      retx_lat_seq[port].push_back(h.seq);
      retx_lat_deadline[port].push_back(deadline);
      retx_lat_start[port].push_back(start);
      retx_lat_stop[port].push_back(bru_cycle());
    end
    r.time_us = h.time_us;
    r.retries = h.retries;
    r.epoch = h.epoch;
  endfunction

  // Acks the block took in whole. acks_in counts those that pass the receive
  // checks and so reach the ack FIFO; only acks of the current session whose
  // trigger is not behind the acknowledged point move it.
  function void frame_rx(int port, ref bytes_t f, input bit bad);
    bru_pkt p = new();
    bru_ack a = new();
    int d;
    if (!port_enabled[port] || bad || !p.parse(f) || !p.is_udp || !p.ip_csum_ok) return;
    if (!p.udp_csum_ok && p.udp_csum != 0) return;  // zero is not computed
    if (p.eth_dst != cfg.ports[port].mac || p.ip_dst != cfg.ports[port].ip) return;
    if (p.ip_flags[0] || p.ip_frag != 0) return;
    if (p.udp_dst != cfg.local_udp || p.payload_len != BRU_ACK_BYTES) return;
    if (f[PAYLOAD_OFF] != {BRU_VERSION, BRU_TYPE_ACK}) return;
    a.unpack(f, PAYLOAD_OFF);
    d = a.dest;
    if (d >= cfg.num_dests) return;
    if (cfg.dests[d].port != port && !(cfg.dests[d].port_moving && cfg.dests[d].prev_port == port))
      return;
    if ((p.ip_src != cfg.dests[d].server_ip || p.udp_src != cfg.dests[d].server_udp) &&
        !(bru_cycle() < cfg.dests[d].prev_until && p.ip_src == cfg.dests[d].prev_ip))
      return;
    acks_in[port]++;
    if (!cum_valid[d] || a.epoch != cfg.dests[d].epoch) return;
    // The block ignores an ack whose trigger lies before its base (the answer to a late
    // duplicate), even when its cum is ahead, so base waits for a later ack.
    if (bru_seq_lt(a.trigger, cum[d])) begin
      acks_stale[d]++;
      return;
    end
    if (bru_seq_lt(cum[d], a.cum)) begin
      bit [31:0] s = cum[d];
      while (s != a.cum && s - cum[d] < 65536) begin
        if (sacked[d].exists(s)) sacked[d].delete(s);
        if (unacked[d].exists(s)) ack_slot(d, s);
        if (log_ack_times) cum_at[d][s] = bru_cycle();
        s++;
      end
      cum[d] = a.cum;
    end
    for (int i = 0; i < 64; i++)
    if (a.bitmap[i]) begin
      bit [31:0] s = a.trigger - i;
      if (!bru_seq_lt(s, cum[d])) begin
        sacked[d][s] = 1;
        if (unacked[d].exists(s)) ack_slot(d, s);
        if (log_ack_times && !sack_at[d].exists(s)) sack_at[d][s] = bru_cycle();
      end
    end
  endfunction

  function void ack_slot(int d, bit [31:0] s);
    int n = unacked[d][s];
    if (slots.exists(n) && slots[n].reads_out > 0) ack_during_read++;
    unacked[d].delete(s);
  endfunction

  // RELEASED FRAMES
  function bit check_payload(bru_exp e, bru_data_hdr h, ref bytes_t f, input string who);
    int at = PAYLOAD_OFF + BRU_HDR_BYTES;
    for (int i = 0; i < h.length; i++) begin
      int k = h.offset + i;
      if (k >= e.ev.length) begin
        bru_log::error($sformatf("%s: payload runs past the event end at byte %0d", who, k));
        return 0;
      end
      if (f[at+i] != e.ev.data(k)) begin
        bru_log::error($sformatf(
                       "%s: payload byte %0d of the event is %02h, expected %02h",
                       who,
                       k,
                       f[at+i],
                       e.ev.data(
                           k
                       )
                       ));
        return 0;
      end
    end
    return 1;
  endfunction

  // An event whose cut was cut short by a session end goes on in a later
  // session, from the fragment after the last one cut. A frame may skip to
  // that fragment only when every fragment it skips was cut under another
  // epoch (from the metadata words, so log_cuts must be set), and then the
  // event goes on from its offset.
  function bit resumes(bru_exp e, bru_data_hdr h);
    int from = e.started ? e.next_off : 0;
    bit ok = 0;
    if (!resume_ok || !log_cuts || h.offset <= from) return 0;
    foreach (e.psizes[i]) begin
      int p = e.psize != 0 ? e.psize : e.psizes[i];
      bit all = (h.offset - from) % p == 0;
      for (int o = from; all && o < h.offset; o += p) begin
        bit [71:0] key = cut_key(e.ev.stream, e.event_no, o);
        if (!cut_epoch.exists(key) || cut_epoch[key] == h.epoch) all = 0;
      end
      if (all) ok = 1;
    end
    if (ok) e.next_off = h.offset;
    return ok;
  endfunction

  function bit has_value(ref int q[$], input int v);
    foreach (q[i]) if (q[i] == v) return 1;
    return 0;
  endfunction

  function void start_event(int d, bru_exp e, string who);
    int s = e.ev.stream;
    int key = s * 32 + d;
    e.started  = 1;
    e.got_dest = d;
    if (!has_value(e.dests, d))
      bru_log::error($sformatf(
                     "%s: %s reached destination %0d, expected %p", who, e.sprint(), d, e.dests));
    if (last_started.exists(key) && !bru_seq_lt(last_started[key], e.event_no))
      bru_log::error(
          $sformatf(
          "%s: event %0d after event %0d of the same stream", who, e.event_no, last_started[key]));
    last_started[key] = e.event_no;
    // earlier events that could only go to this destination must be in
    while (open_scan[s] < ref_model.order[s].size() && ref_model.order[s][open_scan[s]].done)
    open_scan[s]++;
    for (int i = open_scan[s]; i < ref_model.order[s].size(); i++) begin
      bru_exp o = ref_model.order[s][i];
      if (o == e) break;
      if (!o.started && o.dests.size() == 1 && o.dests[0] == d && !o.may_trunc && !o.may_lose)
        bru_log::error(
            $sformatf(
            "%s: %s delivered before event %0d of the same stream", who, e.sprint(), o.event_no));
    end
  endfunction

  virtual function void frame_copy(int dest, bru_data_hdr hdr, ref bytes_t f, input bit dup);
    bru_exp e;
    if (!dup) begin
      rx_new_bytes[dest] += hdr.length;
      return;
    end
    e = ref_model.lookup(hdr.stream, hdr.event_no);
    if (e == null) begin
      bru_log::error($sformatf("server %0d: duplicate of an unknown event: %s", dest, hdr.sprint()
                     ));
      return;
    end
    void'(check_payload(e, hdr, f, $sformatf("server %0d duplicate %s", dest, hdr.sprint())));
  endfunction

  virtual function void frame_release(int d, bru_data_hdr h, ref bytes_t f);
    bru_exp e;
    string who = $sformatf("server %0d seq %0h", d, h.seq);
    int len = h.length;
    int rem;
    int port = cfg.dests[d].port;
    bit first = h.flags[BRU_FLAG_FIRST];
    bit last = h.flags[BRU_FLAG_LAST];
    bit trunc = h.flags[BRU_FLAG_TRUNC];
    bit err = h.flags[BRU_FLAG_ERROR];
    bru_rel_rec rec;
    rel_frames[port]++;
    rel_bytes[port] += len;
    dest_bytes[d] += len;
    dest_frames[d]++;
    e = ref_model.lookup(h.stream, h.event_no);
    if (e == null) begin
      bru_log::error($sformatf("%s: frame of an event never sent: %s", who, h.sprint()));
      return;
    end
    if (e.done) begin
      bru_log::error($sformatf("%s: %s already complete, got %s", who, e.sprint(), h.sprint()));
      return;
    end
    rec = new();
    rec.seq = h.seq;
    rec.e = e;
    rec.offset = e.next_off;
    rec.length = len;
    rec.port = port;
    rec.prev_psize = e.psize;
    if (!e.started) begin
      int key = e.ev.stream * 32 + d;
      if (h.offset != 0 && !resumes(e, h)) begin
        bru_log::error($sformatf("%s: %s starts at offset %0d", who, e.sprint(), h.offset));
        return;
      end
      rec.set_started = 1;
      rec.had_last = last_started.exists(key);
      if (rec.had_last) rec.prev_last = last_started[key];
      start_event(d, e, who);
    end else begin
      if (d != e.got_dest)
        bru_log::error($sformatf(
                       "%s: %s split over destinations %0d and %0d", who, e.sprint(), e.got_dest, d
                       ));
      if (h.offset != e.next_off && !resumes(e, h)) begin
        bru_log::error(
            $sformatf(
            "%s: %s fragment at offset %0d, expected %0d", who, e.sprint(), h.offset, e.next_off));
        return;
      end
    end
    rem = e.ev.length - h.offset;
    if (first != (h.offset == 0))
      bru_log::error($sformatf("%s: FIRST flag %0d at offset %0d", who, first, h.offset));
    if (trunc && !e.may_trunc)
      bru_log::error($sformatf("%s: %s truncated, its source honoured XOFF", who, e.sprint()));
    if (!last) begin
      if (e.psize == 0) begin
        if (!has_value(e.psizes, len))
          bru_log::error(
              $sformatf(
              "%s: %s fragment of %0d bytes, payload size %p", who, e.sprint(), len, e.psizes));
        e.psize = len;
      end else if (len != e.psize)
        bru_log::error(
            $sformatf(
            "%s: %s fragment of %0d bytes, payload size %0d", who, e.sprint(), len, e.psize));
      if (len >= rem)
        bru_log::error(
            $sformatf(
            "%s: %s fragment at %0d holds the rest but is not LAST", who, e.sprint(), h.offset));
    end else begin
      if (trunc ? len > rem : len != rem)
        bru_log::error(
            $sformatf(
            "%s: %s last fragment of %0d bytes at offset %0d", who, e.sprint(), len, h.offset));
      if (e.psize == 0) begin
        bit fits = 0;
        foreach (e.psizes[i]) if (len <= e.psizes[i]) fits = 1;
        if (!fits)
          bru_log::error($sformatf("%s: %s single fragment of %0d bytes", who, e.sprint(), len));
      end else if (len > e.psize)
        bru_log::error($sformatf(
                       "%s: %s last fragment longer than the payload size", who, e.sprint()));
    end
    if (!trunc && err != (last && e.ev.tuser_error))
      bru_log::error($sformatf("%s: %s ERROR flag %0d on %s", who, e.sprint(), err, h.sprint()));
    void'(check_payload(e, h, f, who));
    e.next_off += len;
    e.frames++;
    if (last) begin
      e.done = 1;
      e.truncated = trunc;
      rec.set_done = 1;
    end
    rel_log[d].push_back(rec);
  endfunction

  // DRAM SLOTS
  function int slot_of(longint addr);
    if (addr < cfg.dram_base || addr >= cfg.slots_end()) return -1;
    return int'((addr - cfg.dram_base) >> cfg.slot_log2);
  endfunction

  function bru_slot_st slot_state(int n);
    if (!slots.exists(n)) slots[n] = new();
    return slots[n];
  endfunction

  function void aw_issue(longint addr, int len, int id);
    int n = slot_of(addr);
    bru_slot_st st;
    if (n < 0 || !check_slots) return;
    st = slot_state(n);
    if (st.reads_out > 0)
      bru_log::error($sformatf(
                     "DRAM slot %0d written while %0d reads of it are outstanding", n, st.reads_out
                     ));
    if (st.has_frame && st.complete && !st.failed && !acked(st.dest, st.seq, st.session))
      bru_log::error($sformatf(
                     "DRAM slot %0d written while its frame (dest %0d seq %0h) is unacknowledged",
                     n,
                     st.dest,
                     st.seq
                     ));
  endfunction

  function void write_done(longint addr, int len, int id, ref bit [255:0] data[$],
                           ref bit [31:0] strb[$], input bit [1:0] resp, input longint t_aw);
    int n = slot_of(addr);
    int w0;
    bru_slot_st st;
    if (id != 0) bru_log::error($sformatf("DRAM write with AWID %0d", id));
    foreach (strb[i])
    if (strb[i] != '1)
      bru_log::error($sformatf("DRAM write beat %0d at %0h with strobes %08h", i, addr, strb[i]));
    if (n < 0 || !check_slots) return;
    st = slot_state(n);
    w0 = int'((addr - cfg.slot_addr(n)) >> 5);
    if (resp != 2'b00) begin
      st.failed = 1;
      for (int i = 0; i <= len; i++) begin
        if (st.ok.exists(w0 + i)) st.ok.delete(w0 + i);
        if (st.ok_after.exists(w0 + i)) st.ok_after.delete(w0 + i);
      end
      if (st.complete) st.complete = 0;
      return;
    end
    for (int i = 0; i <= len; i++)
    if (st.complete) st.ok_after[w0+i] = 1;
    else st.ok[w0+i] = 1;
    if (w0 == 0) new_meta(n, st, data[0], len);
    try_complete(n, st);
  endfunction

  function void new_meta(int n, bru_slot_st st, bit [255:0] m, int len);
    bit [31:0] seq = m[BRU_META_SEQ_LSB+:32];
    bit [7:0] epoch = m[BRU_META_EPOCH_LSB+:8];
    int d = m[BRU_META_DEST_LSB+:BRU_DEST_W];
    bit same = st.has_frame && st.dest == d && st.seq == seq && st.epoch == epoch && st.session == session[d];
    if (m[BRU_META_SLOT_LSB+:BRU_SLOT_W] != n[BRU_SLOT_W-1:0])
      bru_log::error($sformatf(
                     "DRAM slot %0d metadata names slot %0d", n, m[BRU_META_SLOT_LSB+:BRU_SLOT_W]));
    if (d < cfg.num_dests && m[BRU_META_POS_LSB+:BRU_POS_W] != 14'(cfg.dests[d].region_base + (seq & ((1 << cfg.dests[d].region_log2) - 1))))
      bru_log::error($sformatf(
                     "DRAM slot %0d metadata position %0d for dest %0d seq %0h",
                     n,
                     m[BRU_META_POS_LSB+:BRU_POS_W],
                     d,
                     seq
                     ));
    if (m[BRU_META_FLAGS_LSB+BRU_FLAG_RETX])
      bru_log::error($sformatf("DRAM slot %0d metadata with RETX set", n));
    if (m[BRU_META_RETRIES_LSB+:8] != 0 || m[255:200] != 0 || m[191:190] != 0 || m[175:174] != 0 || m[BRU_META_DEST_LSB+5+:3] != 0 ||
        m[BRU_META_STREAM_LSB+6+:2] != 0 || m[BRU_META_LENGTH_LSB+14+:2] != 0)
      bru_log::error($sformatf("DRAM slot %0d metadata has bits set outside its fields: %064h", n, m
                     ));
    if (!same) begin
      if (st.has_frame && st.complete) st.ok = st.ok_after;
      else begin
        st.ok.delete();
        for (int i = 0; i <= len; i++) st.ok[i] = 1;
      end
      st.ok_after.delete();
      st.has_frame = 1;
      st.complete = 0;
      st.dest = d;
      st.seq = seq;
      st.epoch = epoch;
      st.session = session[d];
      st.stream = m[BRU_META_STREAM_LSB+:BRU_STREAM_W];
      st.flags = m[BRU_META_FLAGS_LSB+:8];
      st.length = m[BRU_META_LENGTH_LSB+:BRU_LEN_W];
      st.csum = m[BRU_META_CSUM_LSB+:16];
      st.event_no = m[BRU_META_EVENT_LSB+:32];
      st.offset = m[BRU_META_OFFSET_LSB+:32];
      slot_frames++;
      if (log_cuts) note_cut(d, st);
      if (d < cfg.num_dests) begin
        // the write of a frame cut just before the session ended may follow it
        if (!cfg.dests[d].enable &&
            !(ended_valid[d] && epoch == ended_epoch[d] && bru_cycle() - ended_at[d] < 2000))
          bru_log::error($sformatf("DRAM slot %0d holds a frame of disabled destination %0d", n, d
                         ));
        if (cum_valid[d] && (seq - cum[d]) >= cfg.dests[d].window && !bru_seq_lt(seq, cum[d]))
          bru_log::error(
              $sformatf(
              "DRAM slot %0d: dest %0d seq %0h beyond the window from %0h", n, d, seq, cum[d]));
        if (!acked(d, seq, st.session)) unacked[d][seq] = n;
        if (unacked[d].size() > max_occupancy[d]) max_occupancy[d] = unacked[d].size();
        if (unacked[d].size() > cfg.dests[d].quota)
          bru_log::error($sformatf(
                         "destination %0d holds %0d unacknowledged slots, quota %0d",
                         d,
                         unacked[d].size(),
                         cfg.dests[d].quota
                         ));
      end else bru_log::error($sformatf("DRAM slot %0d metadata destination %0d", n, d));
    end
  endfunction

  // SESSIONS
  // The epoch at the cut of each fragment comes from its metadata word. A
  // frame sent under an epoch of the current session must have been cut in
  // that session, so its cut epoch lies between the session's first epoch
  // and the epoch it is sent under.
  function bit [71:0] cut_key(int stream, bit [31:0] event_no, bit [31:0] offset);
    return {8'(stream), event_no, offset};
  endfunction

  function void cut_check(int d, bit [7:0] sent, bit [7:0] start, bit [7:0] cut, string what);
    if (8'(cut - start) > 8'(sent - start) && 8'(cut - start) <= 8'(cfg.dests[d].epoch - start))
      bru_log::error($sformatf("%s: cut under epoch %0d and sent under the older epoch %0d", what,
                               cut, sent));
    else if (8'(cut - start) > 8'(sent - start))
      bru_log::error($sformatf(
                     "%s: a frame of the ended session of epoch %0d sent under epoch %0d of the session started after it",
                     what, cut, sent));
  endfunction

  function void check_cut_session(int port, int d, bru_data_hdr h);
    bit [71:0] key = cut_key(h.stream, h.event_no, h.offset);
    string what = $sformatf("port %0d TX: %s", port, h.sprint());
    if (cut_epoch.exists(key)) cut_check(d, h.epoch, session_epoch[d], cut_epoch[key], what);
    else cut_pending[key] = {h.epoch, session_epoch[d]};
  endfunction

  function void note_cut(int d, bru_slot_st st);
    bit [71:0] key = cut_key(st.stream, st.event_no, st.offset);
    cut_epoch[key] = st.epoch;
    if (cut_pending.exists(key)) begin
      cut_check(d, cut_pending[key][15:8], cut_pending[key][7:0], st.epoch,
                $sformatf("dest %0d stream %0d event %0d offset %0d", d, st.stream, st.event_no,
                          st.offset));
      cut_pending.delete(key);
    end
  endfunction

  // A first copy that leaves after its session ended, under the epoch it
  // was cut in, which is no longer current. Needs log_cuts.
  function bit stale_cut(int d, bru_data_hdr h);
    bit [71:0] key = cut_key(h.stream, h.event_no, h.offset);
    if (!ended_valid[d] || h.epoch == cfg.dests[d].epoch || h.flags[BRU_FLAG_RETX]) return 0;
    return cut_epoch.exists(key) && cut_epoch[key] == h.epoch;
  endfunction

  // Events with a fragment cut in the ended session of destination d that
  // have not arrived may be lost with it; returns how many
  function int lose_ended_session(int d);
    int n = 0;
    foreach (cut_epoch[key]) begin
      bru_exp e;
      if (!ended_valid[d] || cut_epoch[key] != ended_epoch[d]) continue;
      e = ref_model.lookup(int'(key[71:64]), key[63:32]);
      if (e == null || e.done || e.may_lose || !has_value(e.dests, d)) continue;
      e.may_lose = 1;
      n++;
    end
    return n;
  endfunction

  function void try_complete(int n, bru_slot_st st);
    int words;
    if (!st.has_frame || st.complete) return;
    words = 1 + (st.length + 31) / 32;
    for (int w = 0; w < words; w++) if (!st.ok.exists(w)) return;
    st.complete = 1;
    st.failed   = 0;
    st.ok_after.delete();
    verify_copy(n, st);
  endfunction

  // The stored frame against the event it came from
  function void verify_copy(int n, bru_slot_st st);
    bru_exp e = ref_model.lookup(st.stream, st.event_no);
    longint base = cfg.slot_addr(n) + 32;
    bit [31:0] sum = 0;
    bit [255:0] w;
    slot_checked++;
    if (e == null) begin
      bru_log::error($sformatf(
                     "DRAM slot %0d: frame of an event never sent (stream %0d event %0d)",
                     n,
                     st.stream,
                     st.event_no
                     ));
      return;
    end
    if (st.offset + st.length > e.ev.length) begin
      bru_log::error(
          $sformatf(
          "DRAM slot %0d: %0d bytes at offset %0d of %s", n, st.length, st.offset, e.sprint()));
      return;
    end
    for (int k = 0; k < st.length; k++) begin
      byte unsigned b;
      if (k % 32 == 0) w = dram.read_word(base + k);
      b = w[8*(k%32)+:8];
      if (b != e.ev.data(st.offset + k)) begin
        bru_log::error($sformatf(
                       "DRAM slot %0d: byte %0d of %s is %02h, expected %02h",
                       n,
                       st.offset + k,
                       e.sprint(),
                       b,
                       e.ev.data(
                           st.offset + k
                       )
                       ));
        return;
      end
      sum += k[0] ? {24'd0, b} : {16'd0, b, 8'd0};
    end
    if (st.length % 32 != 0) begin
      w = dram.read_word(base + (st.length & ~31));
      for (int k = st.length % 32; k < 32; k++)
      if (w[8*k+:8] != 0) begin
        bru_log::error($sformatf("DRAM slot %0d: byte %0d past the payload is not zero", n, k));
        break;
      end
    end
    if (bru_fold(sum) != st.csum)
      bru_log::error($sformatf(
                     "DRAM slot %0d: payload sum %04h, metadata %04h", n, bru_fold(sum), st.csum));
  endfunction

  function void ar_issue(longint addr, int len, int id);
    int n = slot_of(addr);
    bru_slot_st st;
    if (probe) begin
      bru_rd_probe r = new();
      r.ar = bru_cycle();
      r.slot = n;
      r.beats = len + 1;
      if (n >= 0 && slots.exists(n) && slots[n].has_frame) begin
        r.dest = slots[n].dest;
        r.seq  = slots[n].seq;
      end
      rd_probe.push_back(r);
      rd_open[addr] = r;
    end
    if (n < 0 || !check_slots) return;
    st = slot_state(n);
    if (!st.complete)
      bru_log::error($sformatf("DRAM slot %0d read before its frame was written", n));
    st.reads_out++;
  endfunction

  function void read_done(longint addr, int len, int id, bit [1:0] resp);
    int n = slot_of(addr);
    bru_slot_st st;
    if (rd_open.exists(addr)) begin
      rd_open[addr].rlast = bru_cycle();
      rd_open.delete(addr);
    end
    if (n < 0 || !check_slots) return;
    st = slot_state(n);
    st.reads_out--;
  endfunction

  // END OF TEST
  function int unacked_total();
    int t = 0;
    foreach (unacked[d]) t += unacked[d].size();
    return t;
  endfunction

  function void print_unacked();
    foreach (unacked[d])
    if (unacked[d].size() != 0) begin
      bit [31:0] first;
      void'(unacked[d].first(first));
      $display("destination %0d: %0d frames unacknowledged from seq %0h, acknowledged up to %0h",
               d, unacked[d].size(), first, cum[d]);
    end
  endfunction

  function bit excused_exp(bru_exp e);
    foreach (e.dests[i]) if (!excused[e.dests[i]]) return 0;
    return 1;
  endfunction

  function int unacked_live();
    int t = 0;
    foreach (unacked[d]) if (!excused[d]) t += unacked[d].size();
    return t;
  endfunction

  function bit all_delivered();
    foreach (ref_model.order[s])
    foreach (ref_model.order[s][i]) begin
      bru_exp e = ref_model.order[s][i];
      if (e.ev.complete && !e.dropped && !e.done && !(e.may_trunc && !e.started) && !e.may_lose &&
          !excused_exp(e))
        return 0;
    end
    return 1;
  endfunction

  function void final_check();
    int missing = 0;
    foreach (ref_model.order[s])
    foreach (ref_model.order[s][i]) begin
      bru_exp e = ref_model.order[s][i];
      if (e.dropped || e.done) continue;
      if (e.ev.aborted) continue;
      if (e.may_trunc && !e.started) continue;
      if (e.may_lose) continue;
      if (excused_exp(e)) continue;
      missing++;
      if (missing <= 5)
        bru_log::error(
            $sformatf(
            "%s not delivered (%0d of %0d bytes seen)", e.sprint(), e.next_off, e.ev.length));
    end
    if (missing > 5) bru_log::error($sformatf("%0d events not delivered in all", missing));
  endfunction
endclass

// Adapters from the MAC and DRAM models to the scoreboard
class bru_sb_mac_tap extends bru_frame_sink;
  bru_scoreboard sb;
  function new(bru_scoreboard sb);
    this.sb = sb;
  endfunction
  virtual function void frame_tx(int port, ref bytes_t f);
    sb.frame_tx(port, f);
  endfunction
  virtual function void frame_rx(int port, ref bytes_t f, input bit bad);
    sb.frame_rx(port, f, bad);
  endfunction
endclass

class bru_sb_dram_tap extends bru_dram_observer;
  bru_scoreboard sb;
  function new(bru_scoreboard sb);
    this.sb = sb;
  endfunction
  virtual function void aw_issue(longint addr, int len, int id);
    sb.aw_issue(addr, len, id);
  endfunction
  virtual function void write_done(longint addr, int len, int id, ref bit [255:0] data[$],
                                   ref bit [31:0] strb[$], input bit [1:0] resp,
                                   input longint t_aw);
    sb.write_done(addr, len, id, data, strb, resp, t_aw);
  endfunction
  virtual function void ar_issue(longint addr, int len, int id);
    sb.ar_issue(addr, len, id);
  endfunction
  virtual function void read_done(longint addr, int len, int id, bit [1:0] resp);
    sb.read_done(addr, len, id, resp);
  endfunction
endclass
