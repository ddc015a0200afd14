// PORT, DESTINATION AND STREAM SETTINGS
class bru_port_cfg;
  bit [47:0] mac;
  bit [31:0] ip;
  int        rate_gbps = 25;
  int        retx_share = 26;  // RETX_SHARE, or -1 to leave the register as it is
  bit        enable = 0;  // enabled at bring-up even without a destination
endclass

class bru_dest_cfg;
  bit        enable       = 0;
  int        port         = 0;
  bit [47:0] server_mac;
  bit [31:0] server_ip;
  bit [15:0] server_udp;
  bit [47:0] standby_mac;
  bit [31:0] standby_ip;
  bit [15:0] standby_udp;
  int        window       = 1024;  // frames
  int        quota        = 1024;  // slots
  bit [31:0] init_seq     = 0;
  bit [ 7:0] epoch        = 0;
  int        weight       = 1;  // WEIGHT
  int        region_base  = 0;
  int        region_log2  = 9;
  bit        region_fixed = 0;  // region as set here, not sized from the window
  int        intake_mbps  = 0;  // zero is unpaced
  bit        standby_valid = 0;
  bit        restart_armed = 0;  // a halted row restarts at the standby fields' address
  bit        restart_same  = 0;  // a halted row restarts at its own SERVER address
  // after a failover or restart the replay may overtake a queued first copy
  bit        replay_first   = 0;
  int        retry_limit  = 8;
  int        backoff_cap  = 4;
  int        rto_min_us   = 200;
  int        rto_max_us   = 10000;
  int        loss_backoff = 32;
  int        loss_dead    = 128;
  int        intake_burst = 16384;
  int        retx_rate    = 3125;  // retransmit bucket, wire bytes per us, -1 leaves the field
  // a port change waits for the old port to empty, frames may use either
  bit        port_moving  = 0;
  int        prev_port    = 0;
  // a server address change applies from a frame boundary after the commit
  bit [47:0] prev_mac;
  bit [31:0] prev_ip;
  longint    prev_until   = -1;
  bit        prev_open    = 0;  // old address allowed until a frame uses the new one
  bit [47:0] resolved_mac;  // what ARP gives for a zero server MAC

  function bit [47:0] wire_mac();
    return server_mac != 0 ? server_mac : resolved_mac;
  endfunction

endclass

class bru_stream_cfg;
  bit enable = 0;
  int dest = 0;
  int quota_bytes = 3584;
endclass

class bru_cfg;
  bru_port_cfg          ports       [ 4];
  bru_dest_cfg          dests       [32];
  bru_stream_cfg        streams     [64];
  bit            [15:0] local_udp         = 16'd47000;
  longint               dram_base         = 64'h10_0000_0000;
  int                   slot_log2         = 11;
  int                   num_dests         = 32;
  int                   num_slots         = 16384;
  int                   frame_state_entries = 16384;
  int                   payload_size      = 1400;
  int                   arp_retry_us      = 1000;
  int                   arp_refresh_ms    = 1000;
  int                   clk_mhz           = 533;
  real                  clk_ns            = 1.876;
  longint               time_origin       = 0;  // cycle TIME_US started from zero
  int                   cycles_per_us     = 533;
  int                   read_ahead_us     = 0;  // ticks a timer fires before its deadline

  function new();
    foreach (ports[p]) begin
      ports[p]     = new();
      ports[p].mac = {40'h02_42_52_55_00, 8'(p)};
      ports[p].ip  = {8'd10, 8'(p), 16'h0001};
    end
    foreach (dests[d]) begin
      dests[d]             = new();
      dests[d].port        = d % 4;
      dests[d].server_mac  = {40'h02_53_56_00_00, 8'(d)};
      dests[d].server_ip   = {8'd10, 8'(d % 4), 8'd1, 8'(10 + d)};
      dests[d].server_udp  = 16'(50000 + d);
      dests[d].standby_mac = {40'h02_53_57_00_00, 8'(d)};
      dests[d].standby_ip  = {8'd10, 8'(d % 4), 8'd2, 8'(10 + d)};
      dests[d].standby_udp = 16'(51000 + d);
    end
    foreach (streams[s]) streams[s] = new();
  endfunction

  function longint slot_addr(int slot);
    return dram_base + (longint'(slot) << slot_log2);
  endfunction

  function longint slots_end();
    return dram_base + (longint'(num_slots) << slot_log2);
  endfunction

  // Line rate of a port in bytes per clock
  function real port_bytes_per_clk(int p);
    return real'(ports[p].rate_gbps) * clk_ns / 8.0;
  endfunction
endclass

// EVENTS
// Event bytes come from a hash of the event seed and the byte index, so
// neither the sources nor the reference model keep copies of the data.
function automatic bit [31:0] bru_mix32(bit [31:0] seed, bit [31:0] index);
  bit [31:0] x = seed ^ (index * 32'h9e37_79b1);
  x = x ^ (x >> 16);
  x = x * 32'h85eb_ca6b;
  x = x ^ (x >> 13);
  x = x * 32'hc2b2_ae35;
  x = x ^ (x >> 16);
  return x;
endfunction

class bru_event;
  int stream;  // {link, tdest}
  int src_index;  // order of the event in its stream
  int length;
  bit [31:0] seed;
  bit tuser_error;
  bit ignore_xoff;
  longint t_first = -1;  // cycle of the first accepted beat
  longint t_last = -1;  // cycle of the last accepted beat
  bit complete;
  bit aborted;  // cut short by a reset
  bit use_bytes = 0;  // bytes below instead of the hash
  bit truncated = 0;
  bytes_t bytes;
  int bound_dest = -1;  // settings latched at the first beat
  int bound_psize = 0;

  function byte unsigned data(int i);
    bit [31:0] w;
    if (use_bytes) return bytes[i];
    w = bru_mix32(seed, i >> 2);
    return w[8*(i&3)+:8];
  endfunction

  // Bytes known so far, all of them once the event is complete
  function int size();
    return use_bytes ? bytes.size() : length;
  endfunction

  function bit [63:0] beat(int at);
    bit [63:0] b;
    bit [31:0] w0 = bru_mix32(seed, at >> 2);
    bit [31:0] w1 = bru_mix32(seed, (at >> 2) + 1);
    b = {w1, w0};
    return b;
  endfunction

  function string sprint();
    string flag = "";
    if (tuser_error) flag = " tuser";
    return $sformatf("stream %0d event #%0d length %0d%s", stream, src_index, length, flag);
  endfunction
endclass

// Event size and timing plan of one stream
class bru_stream_gen;
  int count = 0;  // events still to produce
  int sizes[$];  // cycled when not empty
  int size_min = 2048;
  int size_max = 2048;
  int tuser_ppm = 0;
  int period = 0;  // cycles between event starts, zero is back to back
  int jitter = 0;
  bit ignore_xoff = 0;
  int next_size = 0;
  bit tusers[$];  // TUSER of each entry of sizes, when not empty
  bit last_tuser;

  function int pick_size();
    int s;
    if (sizes.size() != 0) begin
      s = sizes[next_size%sizes.size()];
      last_tuser = tusers.size() != 0 ? tusers[next_size%tusers.size()] : bru_chance(tuser_ppm);
      next_size++;
      return s;
    end
    last_tuser = bru_chance(tuser_ppm);
    return bru_urange(size_min, size_max);
  endfunction

  // Event list from a file of lines "<length> <tuser>"
  function bit load(string path);
    int fd = $fopen(path, "r");
    int len;
    int tuser;
    if (fd == 0) return 0;
    sizes.delete();
    tusers.delete();
    while ($fscanf(
        fd, "%d %d", len, tuser
    ) == 2) begin
      sizes.push_back(len);
      tusers.push_back(tuser != 0);
    end
    $fclose(fd);
    next_size = 0;
    return sizes.size() != 0;
  endfunction
endclass

// Reference model side of the link sources
virtual class bru_event_sink;
  pure virtual function void event_start(bru_event ev);
  pure virtual function void event_end(bru_event ev);
  pure virtual function void event_abort(bru_event ev);
endclass
