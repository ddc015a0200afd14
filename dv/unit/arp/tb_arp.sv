// Unit test of the ARP unit against host models and a model of the resolution rules.
`timescale 1ns / 1ps

module tb_arp;

  localparam int NUM_DESTS = 32;
  localparam int PORTS = 4;
  localparam int TICK_CYCLES = 8;  // clock cycles per microsecond in this test
  localparam int RETRY_US = 20;
  localparam int REFRESH_MS = 1;
  localparam int ATTEMPTS = 3;
  localparam int RATE = 4;
  localparam int SCAN_CYCLES = 2 * NUM_DESTS;
  localparam int SETTLE = 8;  // cycles a row write may take to show
  localparam int LATE_CYCLES = 2 * NUM_DESTS + 4;  // a request or failure may come this much late
  // a failure is due ATTEMPTS retry times after the first request, each up to 1 us and
  // LATE_CYCLES late
  localparam int FAIL_CYCLES = ATTEMPTS * (RETRY_US + 1) * TICK_CYCLES +
      (ATTEMPTS + 1) * LATE_CYCLES + SETTLE;
  localparam int COMMIT_CYCLES = 2 * SCAN_CYCLES + 2 * SETTLE;  // a commit's updates come this soon
  localparam int WATCHDOG_CYCLES = 600000;
  localparam bit [47:0] RESET_REQUESTER = 48'h0200_00fa_0000;

  typedef byte unsigned bytes_t[$];
  typedef longint unsigned key_t;  // port in bits 33:32, IPv4 address in bits 31:0

  bit clk = 0;
  bit rst = 1;
  always #1 clk = ~clk;

  // DUT
  logic s_tick = 0;
  logic [31:0] s_time_us = 0;
  logic [3:0] cfg_port_enable = 4'hf;
  logic [4*48-1:0] cfg_port_mac;
  logic [4*32-1:0] cfg_port_ip;
  logic [15:0] cfg_arp_rate = 16'(RATE);
  logic [15:0] cfg_arp_retry_us = 16'(RETRY_US);
  logic [15:0] cfg_arp_refresh_ms = 16'(REFRESH_MS);
  logic [3:0] cfg_arp_attempts = 4'(ATTEMPTS);
  logic cfg_dest_we = 0;
  logic [4:0] cfg_dest_index = 0;
  logic cfg_dest_enable = 0;
  logic [1:0] cfg_dest_port = 0;
  logic [31:0] cfg_dest_server_ip = 0;
  logic [47:0] cfg_dest_server_mac = 0;
  logic [31:0] cfg_dest_standby_ip = 0;
  logic [47:0] cfg_dest_standby_mac = 0;
  logic cfg_dest_standby_valid = 0;
  logic [3:0] s_arp_valid = 0;
  logic [3:0] s_arp_ready;
  logic [4*512-1:0] s_arp_frame = '0;
  logic [4*7-1:0] s_arp_length = '0;
  logic [3:0] m_ctl_tvalid;
  logic [3:0] m_ctl_tready = 4'hf;
  logic [4*64-1:0] m_ctl_tdata;
  logic [4*8-1:0] m_ctl_tkeep;
  logic [3:0] m_ctl_tlast;
  logic m_mac_update_valid;
  logic [4:0] m_mac_update_dest;
  logic [31:0] m_mac_update_ip;
  logic [47:0] m_mac_update_mac;
  logic [NUM_DESTS-1:0] m_dest_resolved;
  logic m_stat_request, m_stat_reply, m_stat_answered, m_stat_limited;
  logic m_err_arp_fail;
  logic [4:0] m_err_arp_fail_dest;

  bru_arp #(
      .NUM_DESTS(NUM_DESTS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_tick(s_tick),
      .s_time_us(s_time_us),
      .cfg_port_enable(cfg_port_enable),
      .cfg_port_mac(cfg_port_mac),
      .cfg_port_ip(cfg_port_ip),
      .cfg_arp_rate(cfg_arp_rate),
      .cfg_arp_retry_us(cfg_arp_retry_us),
      .cfg_arp_refresh_ms(cfg_arp_refresh_ms),
      .cfg_arp_attempts(cfg_arp_attempts),
      .cfg_dest_we(cfg_dest_we),
      .cfg_dest_index(cfg_dest_index),
      .cfg_dest_enable(cfg_dest_enable),
      .cfg_dest_port(cfg_dest_port),
      .cfg_dest_server_ip(cfg_dest_server_ip),
      .cfg_dest_server_mac(cfg_dest_server_mac),
      .cfg_dest_standby_ip(cfg_dest_standby_ip),
      .cfg_dest_standby_mac(cfg_dest_standby_mac),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .s_arp_valid(s_arp_valid),
      .s_arp_ready(s_arp_ready),
      .s_arp_frame(s_arp_frame),
      .s_arp_length(s_arp_length),
      .m_ctl_tvalid(m_ctl_tvalid),
      .m_ctl_tready(m_ctl_tready),
      .m_ctl_tdata(m_ctl_tdata),
      .m_ctl_tkeep(m_ctl_tkeep),
      .m_ctl_tlast(m_ctl_tlast),
      .m_mac_update_valid(m_mac_update_valid),
      .m_mac_update_dest(m_mac_update_dest),
      .m_mac_update_ip(m_mac_update_ip),
      .m_mac_update_mac(m_mac_update_mac),
      .m_dest_resolved(m_dest_resolved),
      .m_stat_request(m_stat_request),
      .m_stat_reply(m_stat_reply),
      .m_stat_answered(m_stat_answered),
      .m_stat_limited(m_stat_limited),
      .m_err_arp_fail(m_err_arp_fail),
      .m_err_arp_fail_dest(m_err_arp_fail_dest)
  );

  // MODEL STATE
  // Rows as last written, hosts on the networks and the replies they gave.
  typedef struct {
    bit enable;
    bit [1:0] port;
    bit [31:0] server_ip;
    bit [47:0] server_mac;
    bit [31:0] standby_ip;
    bit [47:0] standby_mac;
    bit standby_valid;
  } row_t;

  // The MAC each address of a row holds by the rules: a static MAC, or the last reply taken
  // while the row was enabled, carried along by commits that keep the address or move the
  // standby into the server fields. The one before stays valid for a while, and for good when
  // the change met a commit, since the unit may have taken the reply before or after it.
  typedef struct {
    bit valid;
    bit [47:0] mac;
    bit old_valid;
    bit [47:0] old;
    longint changed_at;
    bit sticky;
  } learned_t;

  localparam int SERVER = 0;
  localparam int STANDBY = 1;

  row_t row[NUM_DESTS];
  row_t previous_row[NUM_DESTS];
  learned_t learned[NUM_DESTS][2];
  learned_t previous_learned[NUM_DESTS][2];
  longint row_written_at[NUM_DESTS];
  bit [47:0] host_mac[key_t];
  int host_drop[key_t];  // requests still to be ignored
  bit host_silent[key_t];
  bit [47:0] replied_mac[key_t];  // MAC of the last reply injected for the address
  bit replied_any[key_t][bit [47:0]];  // every MAC replied for the address
  bit [47:0] replied_before[key_t];  // and the one before, while replies of both may be queued
  longint replied_changed_at[key_t];
  longint request_times[key_t][$];
  longint unwanted_since[key_t];
  bit [47:0] update_mac[NUM_DESTS];  // last update with the server address of the row
  int update_count[NUM_DESTS];
  bit [47:0] sent_mac[key_t];  // last update per destination (bits 36:32) and IPv4 address
  int sent_count[key_t];
  int fail_count[NUM_DESTS];
  longint fail_time[NUM_DESTS];
  bit [79:0] expected_answers[PORTS][$];  // requester MAC and IPv4 address
  int answers_seen[PORTS];
  int requests_seen[PORTS];
  int stat_request, stat_reply, stat_answered, stat_limited;
  int host_replies = 0;  // well-formed replies injected, gratuitous ones too
  longint last_reply_at = -1000;
  longint cycle = 0;
  int reply_delay = 30;
  bit loose_answers = 0;  // back-to-back flood, where any of the requests may be answered
  int ready_percent = 70;
  int errors = 0;
  int seed = 1;
  bit trace = 0;
  string failure = "";

  task automatic fail(string message);
    if (errors == 0) failure = message;
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endtask

  function automatic key_t key_of(int port, bit [31:0] ip);
    return (key_t'(port) << 32) | key_t'(ip);
  endfunction

  function automatic bit [47:0] port_mac(int port);
    return cfg_port_mac[48*port+:48];
  endfunction

  function automatic bit [31:0] port_ip(int port);
    return cfg_port_ip[32*port+:32];
  endfunction

  function automatic bit [47:0] expected_mac(int dest);
    key_t key = key_of(row[dest].port, row[dest].server_ip);
    if (row[dest].server_mac != 0) return row[dest].server_mac;
    if (replied_mac.exists(key)) return replied_mac[key];
    return 48'hdead_dead_dead;
  endfunction

  function automatic bit wanted(key_t key);
    for (int d = 0; d < NUM_DESTS; d++) begin
      if (!row[d].enable) continue;
      if (key_of(row[d].port, row[d].server_ip) == key && row[d].server_mac == 0) return 1;
      if (row[d].standby_valid && row[d].standby_mac == 0 &&
          key_of(row[d].port, row[d].standby_ip) == key)
        return 1;
    end
    return 0;
  endfunction

  function automatic key_t sent_key(int dest, bit [31:0] ip);
    return (key_t'(dest) << 32) | key_t'(ip);
  endfunction

  function automatic bit role_active(row_t value, int role);
    return role == SERVER || value.standby_valid;
  endfunction

  function automatic bit [31:0] role_ip(row_t value, int role);
    return role == SERVER ? value.server_ip : value.standby_ip;
  endfunction

  function automatic bit [47:0] role_static(row_t value, int role);
    return role == SERVER ? value.server_mac : value.standby_mac;
  endfunction

  // The MAC that the rules give the standby address once its host has answered.
  function automatic bit [47:0] expected_standby_mac(int dest);
    key_t key = key_of(row[dest].port, row[dest].standby_ip);
    if (row[dest].standby_mac != 0) return row[dest].standby_mac;
    if (replied_mac.exists(key)) return replied_mac[key];
    return 48'hdead_dead_dead;
  endfunction

  function automatic bit [47:0] sent_for(int dest, bit [31:0] ip);
    key_t key = sent_key(dest, ip);
    return sent_mac.exists(key) ? sent_mac[key] : 48'd0;
  endfunction

  function automatic int sent_number(int dest, bit [31:0] ip);
    key_t key = sent_key(dest, ip);
    return sent_count.exists(key) ? sent_count[key] : 0;
  endfunction

  // A MAC the unit may send for one address of a row. A reply just injected may reach the unit
  // after a commit, so the latest reply for a learned address is always accepted.
  function automatic bit role_ok(row_t value, learned_t record, int role, bit [47:0] mac);
    key_t key = key_of(value.port, role_ip(value, role));
    if (record.valid && mac == record.mac) return 1;
    if (record.old_valid && (record.sticky || cycle - record.changed_at < 200) && mac == record.old)
      return 1;
    if (role_static(value, role) != 0) return 0;
    if (replied_mac.exists(key) && mac == replied_mac[key]) return 1;
    return replied_changed_at.exists(key) && cycle - replied_changed_at[key] < 200 &&
        mac == replied_before[key];
  endfunction

  // An update names an address of the row, or of the row before while a commit settles, and
  // carries a MAC that address may hold.
  function automatic bit update_ok(int dest, bit [31:0] ip, bit [47:0] mac);
    for (int role = 0; role < 2; role++) begin
      if (role_active(row[dest], role) && role_ip(row[dest], role) == ip &&
          role_ok(row[dest], learned[dest][role], role, mac))
        return 1;
      if (cycle - row_written_at[dest] < SETTLE && role_active(previous_row[dest], role) &&
          role_ip(previous_row[dest], role) == ip &&
          role_ok(previous_row[dest], previous_learned[dest][role], role, mac))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit update_ip_ok(int dest, bit [31:0] ip);
    for (int role = 0; role < 2; role++) begin
      if (role_active(row[dest], role) && role_ip(row[dest], role) == ip) return 1;
      if (cycle - row_written_at[dest] < SETTLE && role_active(previous_row[dest], role) &&
          role_ip(previous_row[dest], role) == ip)
        return 1;
    end
    return 0;
  endfunction

  function automatic void learn(int dest, int role, bit [47:0] mac);
    if (learned[dest][role].valid && learned[dest][role].mac != mac) begin
      learned[dest][role].old_valid = 1;
      learned[dest][role].old = learned[dest][role].mac;
      learned[dest][role].sticky = 0;
    end
    if (!learned[dest][role].valid || learned[dest][role].mac != mac)
      learned[dest][role].changed_at = cycle;
    learned[dest][role].valid = 1;
    learned[dest][role].mac = mac;
  endfunction

  // CLOCK AND TIME
  int tick_count = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tick_count == TICK_CYCLES - 1) begin
      tick_count <= 0;
      s_tick <= 1;
      s_time_us <= s_time_us + 1;
    end else begin
      tick_count <= tick_count + 1;
      s_tick <= 0;
    end
  end

  // ROW WRITES
  // A driver process puts the writes on the bus, one per cycle, back to back when queued so.
  bit [5+1+2+32+48+32+48+1-1:0] row_queue[$];

  bit row_hold = 0;  // a scenario drives the bus itself

  always @(posedge clk) begin
    if (row_hold) begin
    end else if (row_queue.size() != 0) begin
      cfg_dest_we <= 1;
      {cfg_dest_index, cfg_dest_enable, cfg_dest_port, cfg_dest_server_ip, cfg_dest_server_mac,
       cfg_dest_standby_ip, cfg_dest_standby_mac, cfg_dest_standby_valid} <= row_queue.pop_front();
    end else begin
      cfg_dest_we <= 0;
    end
  end

  function automatic bit same_row(row_t a, row_t b);
    return a.enable == b.enable && a.port == b.port && a.server_ip == b.server_ip &&
        a.server_mac == b.server_mac && a.standby_valid == b.standby_valid &&
        a.standby_ip == b.standby_ip && a.standby_mac == b.standby_mac;
  endfunction

  function automatic learned_t static_record(bit [47:0] mac);
    learned_t record;
    record.valid = 1;
    record.mac = mac;
    record.changed_at = cycle;
    return record;
  endfunction

  // A commit keeps the MAC of an address it keeps, and a failover commit moves the standby's
  // into the server fields when the standby is known. Whether it was known is not modelled, so
  // the standby record that the other outcome would give stays valid as well.
  function automatic void commit_learned(int dest, row_t value);
    row_t old = row[dest];
    learned_t none;
    learned_t server_record;
    learned_t standby_record;
    learned_t kept_swap;
    learned_t kept_plain;
    bit same_port = value.port == old.port;
    bit swap_candidate = 0;
    for (int role = 0; role < 2; role++)
      if (cycle - learned[dest][role].changed_at < 200) learned[dest][role].sticky = 1;
    if (value.server_mac != 0) begin
      server_record = static_record(value.server_mac);
    end else if (same_port && value.server_ip == old.server_ip && old.server_mac == 0) begin
      server_record = learned[dest][SERVER];
    end else if (same_port && old.standby_valid && value.server_ip == old.standby_ip) begin
      server_record = learned[dest][STANDBY];
      swap_candidate = 1;
    end else begin
      server_record = none;
    end
    kept_swap = none;
    kept_plain = none;
    if (same_port && value.standby_ip == old.server_ip && old.server_mac == 0)
      kept_swap = learned[dest][SERVER];
    if (same_port && old.standby_valid && value.standby_ip == old.standby_ip && old.standby_mac == 0)
      kept_plain = learned[dest][STANDBY];
    if (!value.standby_valid) begin
      standby_record = none;
    end else if (value.standby_mac != 0) begin
      standby_record = static_record(value.standby_mac);
    end else if (swap_candidate) begin
      standby_record = kept_swap;
      if (kept_plain.valid) begin
        standby_record.old_valid = 1;
        standby_record.old = kept_plain.mac;
        standby_record.sticky = 1;
      end
    end else begin
      standby_record = kept_plain;
    end
    previous_row[dest] = old;
    previous_learned[dest] = learned[dest];
    learned[dest][SERVER] = server_record;
    learned[dest][STANDBY] = standby_record;
  endfunction

  task automatic write_row(int dest, row_t value);
    // a repeated commit changes nothing the model tracks
    if (same_row(value, row[dest])) begin
      for (int role = 0; role < 2; role++)
        if (cycle - learned[dest][role].changed_at < 200) learned[dest][role].sticky = 1;
      row_queue.push_back({5'(dest), value.enable, value.port, value.server_ip, value.server_mac,
                           value.standby_ip, value.standby_mac, value.standby_valid});
      @(posedge clk);
      return;
    end
    if (trace)
      $display("[%0d] row %0d enable %0d port %0d server %h %h standby %0d %h %h", cycle, dest,
               value.enable, value.port, value.server_ip, value.server_mac, value.standby_valid,
               value.standby_ip, value.standby_mac);
    commit_learned(dest, value);
    for (int k = 0; k < 2; k++) begin
      key_t old_key = k == 0 ? key_of(row[dest].port, row[dest].server_ip) :
          key_of(row[dest].port, row[dest].standby_ip);
      unwanted_since[old_key] = cycle;
    end
    row[dest] = value;
    row_written_at[dest] = cycle;
    row_queue.push_back({5'(dest), value.enable, value.port, value.server_ip, value.server_mac,
                         value.standby_ip, value.standby_mac, value.standby_valid});
    @(posedge clk);
  endtask

  function automatic row_t make_row(bit enable, int port, bit [31:0] server_ip,
                                    bit [47:0] server_mac = 0, bit standby_valid = 0,
                                    bit [31:0] standby_ip = 0, bit [47:0] standby_mac = 0);
    row_t value;
    value.enable = enable;
    value.port = 2'(port);
    value.server_ip = server_ip;
    value.server_mac = server_mac;
    value.standby_valid = standby_valid;
    value.standby_ip = standby_ip;
    value.standby_mac = standby_mac;
    return value;
  endfunction

  task automatic add_host(int port, bit [31:0] ip, bit [47:0] mac, int drop = 0, bit silent = 0);
    key_t key = key_of(port, ip);
    host_mac[key] = mac;
    host_drop[key] = drop;
    host_silent[key] = silent;
  endtask

  // RECEIVED FRAMES
  // Frames reach the unit as the parser hands them over: the first 64 bytes, byte n in bits
  // 8 n + 7 to 8 n, and bytes past the frame are left over from an earlier frame.
  bit [511:0] rx_queue[PORTS][$];
  int rx_length[PORTS][$];
  int rx_wait[PORTS];

  function automatic bit [511:0] arp_frame(bit [47:0] eth_destination, bit [47:0] eth_source,
                                           int opcode, bit [47:0] sender_mac,
                                           bit [31:0] sender_ip, bit [47:0] target_mac,
                                           bit [31:0] target_ip);
    bytes_t b;
    bit [511:0] frame;
    for (int i = 5; i >= 0; i--) b.push_back(eth_destination[8*i+:8]);
    for (int i = 5; i >= 0; i--) b.push_back(eth_source[8*i+:8]);
    b.push_back(8'h08);
    b.push_back(8'h06);
    b.push_back(8'h00);
    b.push_back(8'h01);
    b.push_back(8'h08);
    b.push_back(8'h00);
    b.push_back(8'h06);
    b.push_back(8'h04);
    b.push_back(8'h00);
    b.push_back(8'(opcode));
    for (int i = 5; i >= 0; i--) b.push_back(sender_mac[8*i+:8]);
    for (int i = 3; i >= 0; i--) b.push_back(sender_ip[8*i+:8]);
    for (int i = 5; i >= 0; i--) b.push_back(target_mac[8*i+:8]);
    for (int i = 3; i >= 0; i--) b.push_back(target_ip[8*i+:8]);
    for (int i = 0; i < 64; i++) frame[8*i+:8] = i < b.size() ? b[i] : (i < 60 ? 8'h00 : 8'($urandom));
    return frame;
  endfunction

  task automatic inject(int port, bit [511:0] frame, int length = 60);
    rx_queue[port].push_back(frame);
    rx_length[port].push_back(length);
  endtask

  task automatic inject_reply(int port, bit [31:0] ip, bit [47:0] mac, bit gratuitous = 0);
    key_t key = key_of(port, ip);
    if (replied_mac.exists(key) && replied_mac[key] != mac) begin
      replied_before[key] = replied_mac[key];
      replied_changed_at[key] = cycle;
    end
    replied_mac[key] = mac;
    replied_any[key][mac] = 1;
    host_replies++;
    last_reply_at = cycle;
    if (cfg_port_enable[port]) begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (!row[d].enable || row[d].port != 2'(port)) continue;
        for (int role = 0; role < 2; role++)
          if (role_active(row[d], role) && role_static(row[d], role) == 0 &&
              role_ip(row[d], role) == ip)
            learn(d, role, mac);
      end
    end
    inject(port, arp_frame(gratuitous ? 48'hffff_ffff_ffff : port_mac(port), mac, 2, mac, ip,
                           gratuitous ? 48'hffff_ffff_ffff : port_mac(port),
                           gratuitous ? ip : port_ip(port)));
  endtask

  task automatic inject_request(int port, bit [47:0] mac, bit [31:0] ip, bit [31:0] target,
                                bit expect_answer);
    inject(port, arp_frame(48'hffff_ffff_ffff, mac, 1, mac, ip, 48'd0, target));
    if (expect_answer) expected_answers[port].push_back({mac, ip});
  endtask

  // The source holds a frame until it is taken, also across a reset, so a frame waits in the
  // first cycle after a reset ends. Frames follow each other back to back. The unit must take
  // a frame within 4 cycles, unless the frame taken before it on the port was a reply, which
  // may wait for a free reply slot.
  bit after_reply[PORTS];
  longint handoff_at[PORTS];
  int handoff_gap_min[PORTS];
  int handoffs_fast = 0;  // hand-overs less than 8 cycles after the one before on the port

  for (genvar gp = 0; gp < PORTS; gp++) begin : driver
    always @(posedge clk) begin
      if (s_arp_valid[gp] && s_arp_ready[gp]) begin
        s_arp_valid[gp] <= 0;
        rx_wait[gp] <= 0;
        after_reply[gp] <= s_arp_frame[512*gp+21*8+:8] == 8'd2;
        if (cycle - handoff_at[gp] < 8) handoffs_fast++;
        if (cycle - handoff_at[gp] < handoff_gap_min[gp]) handoff_gap_min[gp] = int'(cycle - handoff_at[gp]);
        handoff_at[gp] <= cycle;
      end else if (s_arp_valid[gp]) begin
        if (!rst) rx_wait[gp] <= rx_wait[gp] + 1;
        if (rx_wait[gp] > 4 && !after_reply[gp])
          fail($sformatf("port %0d: an ARP frame waited %0d cycles", gp, rx_wait[gp]));
      end
      if ((!s_arp_valid[gp] || s_arp_ready[gp]) && rx_queue[gp].size() != 0) begin
        s_arp_valid[gp] <= 1;
        s_arp_frame[512*gp+:512] <= rx_queue[gp].pop_front();
        s_arp_length[7*gp+:7] <= 7'(rx_length[gp].pop_front());
      end
    end
  end

  // TRANSMITTED FRAMES
  bytes_t tx_bytes[PORTS];
  int tx_beats[PORTS];

  task automatic host_answer(int port, bit [31:0] ip);
    key_t key = key_of(port, ip);
    if (!host_mac.exists(key) || host_silent[key]) return;
    if (host_drop[key] > 0) begin
      host_drop[key]--;
      return;
    end
    fork
      begin
        repeat (reply_delay) @(posedge clk);
        inject_reply(port, ip, host_mac[key]);
      end
    join_none
  endtask

  function automatic bit [47:0] get48(bytes_t b, int at);
    return {b[at], b[at+1], b[at+2], b[at+3], b[at+4], b[at+5]};
  endfunction

  function automatic bit [31:0] get32(bytes_t b, int at);
    return {b[at], b[at+1], b[at+2], b[at+3]};
  endfunction

  task automatic check_frame(int port, bytes_t b);
    string where = $sformatf("port %0d frame", port);
    bit [47:0] destination = get48(b, 0);
    bit [15:0] opcode = {b[20], b[21]};
    bit [47:0] target_mac = get48(b, 32);
    bit [31:0] target_ip = get32(b, 38);
    if (b.size() != 60) begin
      fail($sformatf("%s: %0d bytes, not 60", where, b.size()));
      return;
    end
    if (get48(b, 6) != port_mac(port)) fail($sformatf("%s: Ethernet source %h", where, get48(b, 6)));
    if ({b[12], b[13]} != 16'h0806) fail($sformatf("%s: EtherType %h", where, {b[12], b[13]}));
    if ({b[14], b[15], b[16], b[17], b[18], b[19]} != 48'h0001_0800_0604)
      fail($sformatf("%s: hardware and protocol fields %h", where, get48(b, 14)));
    if (get48(b, 22) != port_mac(port)) fail($sformatf("%s: sender MAC %h", where, get48(b, 22)));
    if (get32(b, 28) != port_ip(port)) fail($sformatf("%s: sender IP %h", where, get32(b, 28)));
    for (int i = 42; i < 60; i++) if (b[i] != 0) fail($sformatf("%s: pad byte %0d is %h", where, i, b[i]));
    if (trace) $display("[%0d] port %0d sends opcode %0d for %h", cycle, port, opcode, target_ip);
    if (opcode == 1) begin
      key_t key = key_of(port, target_ip);
      requests_seen[port]++;
      if (destination != 48'hffff_ffff_ffff) fail($sformatf("%s: request to %h", where, destination));
      if (target_mac != 0) fail($sformatf("%s: request target MAC %h", where, target_mac));
      if (!wanted(key) && !(unwanted_since.exists(key) && cycle - unwanted_since[key] < 300))
        fail($sformatf("%s: request for %h, which no row resolves", where, target_ip));
      request_times[key].push_back(cycle);
      host_answer(port, target_ip);
    end else if (opcode == 2) begin
      bit [79:0] expected;
      answers_seen[port]++;
      if (loose_answers && destination[47:8] == 40'h0200_00ef_00 && target_mac == destination &&
          target_ip == (32'h0a00_d000 | 32'(destination[7:0])))
        return;
      // a request sent just before the mid-traffic reset may be taken before or after it
      if (destination == RESET_REQUESTER && target_mac == destination && target_ip == 32'h0a00_fa00)
        return;
      if (expected_answers[port].size() == 0) begin
        fail($sformatf("%s: an answer that no request asked for", where));
        return;
      end
      expected = expected_answers[port].pop_front();
      if (destination != expected[79:32] || target_mac != expected[79:32] ||
          target_ip != expected[31:0])
        fail($sformatf("%s: answer to %h %h %h, expected %h", where, destination, target_mac,
                       target_ip, expected));
    end else begin
      fail($sformatf("%s: opcode %0d", where, opcode));
    end
  endtask

  for (genvar gp = 0; gp < PORTS; gp++) begin : collector
    always @(posedge clk) begin
      m_ctl_tready[gp] <= ($urandom % 100) < ready_percent;
      if (rst) begin
        tx_bytes[gp] = {};
        tx_beats[gp] = 0;
      end else if (m_ctl_tvalid[gp] && m_ctl_tready[gp]) begin
        bit [7:0] keep;
        keep = m_ctl_tkeep[8*gp+:8];
        tx_beats[gp]++;
        if (m_ctl_tlast[gp] ? keep != 8'h0f || tx_beats[gp] != 8 : keep != 8'hff)
          fail($sformatf("port %0d: beat %0d keep %h last %0d", gp, tx_beats[gp], keep,
                         m_ctl_tlast[gp]));
        for (int i = 0; i < 8; i++) if (keep[i]) tx_bytes[gp].push_back(m_ctl_tdata[64*gp+8*i+:8]);
        if (m_ctl_tlast[gp]) begin
          check_frame(gp, tx_bytes[gp]);
          tx_bytes[gp] = {};
          tx_beats[gp] = 0;
        end
      end
    end
  end

  // UPDATES, RESOLVED AND PULSES
  logic [NUM_DESTS-1:0] resolved_before = 0;

  always @(posedge clk) begin
    if (rst) begin
      resolved_before <= 0;
    end else begin
      if (m_mac_update_valid) begin
        int d;
        d = int'(m_mac_update_dest);
        sent_mac[sent_key(d, m_mac_update_ip)] = m_mac_update_mac;
        sent_count[sent_key(d, m_mac_update_ip)]++;
        if (m_mac_update_ip == row[d].server_ip) begin
          update_mac[d] = m_mac_update_mac;
          update_count[d]++;
        end
        if (trace)
          $display("[%0d] update dest %0d IP %h MAC %h", cycle, d, m_mac_update_ip, m_mac_update_mac);
        if (!update_ip_ok(d, m_mac_update_ip))
          fail($sformatf("dest %0d: update for IP %h, server %h standby %0d %h", d, m_mac_update_ip,
                         row[d].server_ip, row[d].standby_valid, row[d].standby_ip));
        else if (!update_ok(d, m_mac_update_ip, m_mac_update_mac))
          fail($sformatf("dest %0d: update for IP %h with MAC %h", d, m_mac_update_ip,
                         m_mac_update_mac));
      end
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (m_dest_resolved[d] && !resolved_before[d] &&
            !update_ok(d, row[d].server_ip, sent_for(d, row[d].server_ip)) &&
            !(cycle - row_written_at[d] < SETTLE &&
              update_ok(d, previous_row[d].server_ip, sent_for(d, previous_row[d].server_ip))))
          fail($sformatf("dest %0d: resolved before its MAC %h was sent (last sent %h)", d,
                         expected_mac(d), sent_for(d, row[d].server_ip)));
      end
      resolved_before <= m_dest_resolved;
      if (m_err_arp_fail) begin
        fail_count[m_err_arp_fail_dest]++;
        fail_time[m_err_arp_fail_dest] = cycle;
      end
      stat_request += m_stat_request;
      stat_reply += m_stat_reply;
      stat_answered += m_stat_answered;
      stat_limited += m_stat_limited;
    end
  end

  // FIRST CYCLE AFTER RESET
  bit rst_before = 1;
  bit first_cycle_row = 0;
  bit first_cycle_frame = 0;

  always @(posedge clk) begin
    rst_before <= rst;
    if (rst_before && !rst) begin
      first_cycle_row   <= cfg_dest_we;
      first_cycle_frame <= s_arp_valid[1] && s_arp_ready[1];
    end
  end

  // HELPERS
  task automatic wait_resolved(int dest, bit value, int limit, string name);
    int waited = 0;
    while (m_dest_resolved[dest] !== value) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail($sformatf("%s: dest %0d resolved not %0d after %0d cycles", name, dest, value, limit));
        return;
      end
    end
  endtask

  // No reply is on its way to the counter.
  task automatic replies_quiet();
    while (cycle - last_reply_at < 16 || rx_queue[0].size() + rx_queue[1].size() +
           rx_queue[2].size() + rx_queue[3].size() != 0 || s_arp_valid != 0)
      @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit [31:0] server_ip_of(int dest);
    return 32'h0a00_0000 | (32'(dest) << 8) | 32'd10;
  endfunction

  function automatic bit [47:0] server_mac_of(int dest, int version = 0);
    return 48'h0200_0000_0000 | (48'(version) << 16) | (48'(dest) << 8) | 48'h0a;
  endfunction

  function automatic bit [31:0] standby_ip_of(int dest);
    return 32'h0a00_0000 | (32'(dest) << 8) | 32'd20;
  endfunction

  function automatic bit [47:0] standby_mac_of(int dest, int version = 0);
    return 48'h0200_0000_0000 | (48'(version) << 16) | (48'(dest) << 8) | 48'h14;
  endfunction

  // More than count updates of the address have been seen, the last with the MAC. With hold
  // set, the destination must stay resolved meanwhile.
  task automatic wait_sent(int dest, bit [31:0] ip, bit [47:0] mac, int count, int limit,
                           bit hold, string name);
    int waited = 0;
    while (!(sent_number(dest, ip) > count && sent_for(dest, ip) == mac)) begin
      @(posedge clk);
      if (hold && !m_dest_resolved[dest]) begin
        fail($sformatf("%s: dest %0d resolved fell", name, dest));
        return;
      end
      if (++waited > limit) begin
        fail($sformatf("%s: dest %0d no update of %h with %h in %0d cycles (last %h)", name, dest,
                       ip, mac, limit, sent_for(dest, ip)));
        return;
      end
    end
  endtask

  // One request for the key has been seen at each of the given gaps, each at least the retry
  // time and at most one microsecond and a scan round longer.
  task automatic check_retry_gaps(key_t key, int first, int count, string name);
    for (int i = first + 1; i < first + count; i++) begin
      longint gap;
      if (request_times[key].size() <= i) begin
        fail($sformatf("%s: %0d requests, expected %0d", name, request_times[key].size(),
                       first + count));
        return;
      end
      gap = request_times[key][i] - request_times[key][i-1];
      if (gap < RETRY_US * TICK_CYCLES - 2 * TICK_CYCLES || gap > (RETRY_US + 2) * TICK_CYCLES + SCAN_CYCLES + 60)
        fail($sformatf("%s: retry gap %0d cycles", name, gap));
    end
  endtask

  // SCENARIOS
  task automatic reset_model();
    for (int d = 0; d < NUM_DESTS; d++) begin
      learned_t none;
      row[d] = make_row(0, 0, 0);
      previous_row[d] = row[d];
      learned[d][SERVER] = none;
      learned[d][STANDBY] = none;
      previous_learned[d] = learned[d];
      update_mac[d] = 0;
      row_written_at[d] = -1000;
    end
    sent_mac.delete();
    foreach (expected_answers[p]) expected_answers[p] = {};
  endtask

  // Eight dynamic rows over the four ports and one static row.
  task automatic start_resolution();
    for (int d = 0; d < 8; d++) begin
      add_host(d % 4, server_ip_of(d), server_mac_of(d));
      write_row(d, make_row(1, d % 4, server_ip_of(d)));
    end
    write_row(8, make_row(1, 1, server_ip_of(8), server_mac_of(8)));
    for (int d = 0; d <= 8; d++) wait_resolved(d, 1, 3000, "start_resolution");
    for (int d = 0; d <= 8; d++)
      if (update_mac[d] != expected_mac(d)) fail($sformatf("start_resolution: dest %0d MAC %h", d, update_mac[d]));
    if (request_times.exists(key_of(1, server_ip_of(8))))
      fail("start_resolution: a static row was resolved by ARP");
    $display("start_resolution: done");
  endtask

  task automatic lost_reply();
    key_t key = key_of(2, server_ip_of(9));
    add_host(2, server_ip_of(9), server_mac_of(9), 1);
    write_row(9, make_row(1, 2, server_ip_of(9)));
    wait_resolved(9, 1, 3000, "lost_reply");
    check_retry_gaps(key, 0, 2, "lost_reply");
    if (request_times[key].size() != 2) fail($sformatf("lost_reply: %0d requests", request_times[key].size()));
    $display("lost_reply: done");
  endtask

  task automatic resolution_failure();
    key_t key = key_of(3, server_ip_of(10));
    int fails = fail_count[10];
    longint round_end;
    add_host(3, server_ip_of(10), server_mac_of(10), 0, 1);
    write_row(10, make_row(1, 3, server_ip_of(10)));
    idle(FAIL_CYCLES);
    if (fail_count[10] != fails + 1) fail($sformatf("resolution_failure: %0d failures", fail_count[10] - fails));
    check_retry_gaps(key, 0, ATTEMPTS, "resolution_failure");
    if (request_times[key].size() != ATTEMPTS)
      fail($sformatf("resolution_failure: %0d requests", request_times[key].size()));
    if (m_dest_resolved[10]) fail("resolution_failure: resolved");
    round_end = request_times[key][ATTEMPTS-1];
    if (fail_time[10] - round_end < RETRY_US * TICK_CYCLES - TICK_CYCLES)
      fail("resolution_failure: failure reported before the last retry time");
    // attempts start again after the refresh time, and now the host answers
    host_silent[key] = 0;
    wait_resolved(10, 1, ((REFRESH_MS + 1) * 1000 + RETRY_US + 4) * TICK_CYCLES + 2 * SCAN_CYCLES,
                  "resolution_failure");
    if (request_times[key][ATTEMPTS] - fail_time[10] < REFRESH_MS * 1000 * TICK_CYCLES - 2 * TICK_CYCLES)
      fail("resolution_failure: next round before the refresh time");
    $display("resolution_failure: done");
  endtask

  // A gratuitous reply, then a change picked up by the refresh.
  task automatic mac_change();
    key_t key1 = key_of(1, server_ip_of(1));
    int count0 = update_count[0];
    int requests1 = request_times[key1].size();
    host_mac[key_of(0, server_ip_of(0))] = server_mac_of(0, 1);
    inject_reply(0, server_ip_of(0), server_mac_of(0, 1), 1);
    for (int i = 0; i < 100 && update_count[0] == count0; i++) @(posedge clk);
    if (update_mac[0] != server_mac_of(0, 1)) fail($sformatf("mac_change: gratuitous update %h", update_mac[0]));
    if (!m_dest_resolved[0]) fail("mac_change: unresolved by a gratuitous reply");
    host_mac[key1] = server_mac_of(1, 1);
    for (int i = 0; i < ((REFRESH_MS + 1) * 1000 + 50) * TICK_CYCLES && update_mac[1] != server_mac_of(1, 1); i++)
      @(posedge clk);
    if (update_mac[1] != server_mac_of(1, 1)) fail("mac_change: the refresh did not pick up the new MAC");
    if (request_times[key1].size() == requests1) fail("mac_change: no refresh request");
    $display("mac_change: done");
  endtask

  task automatic refresh_failure();
    key_t key = key_of(2, server_ip_of(2));
    int fails = fail_count[2];
    host_silent[key] = 1;
    wait_resolved(2, 0, (2 * REFRESH_MS * 1000 + (ATTEMPTS + 2) * RETRY_US) * TICK_CYCLES, "refresh_failure");
    idle(4);
    if (fail_count[2] != fails + 1) fail("refresh_failure: no failure pulse");
    host_silent[key] = 0;
    $display("refresh_failure: done");
  endtask

  task automatic static_rows();
    int count = update_count[8];
    // a new static MAC is sent at once and resolved never falls
    write_row(8, make_row(1, 1, server_ip_of(8), server_mac_of(8, 2)));
    for (int i = 0; i < 3 * NUM_DESTS; i++) begin
      @(posedge clk);
      if (!m_dest_resolved[8]) fail("static_rows: resolved fell");
    end
    if (update_count[8] == count || update_mac[8] != server_mac_of(8, 2)) fail("static_rows: no update");
    // the same address without a MAC is resolved by ARP
    add_host(1, server_ip_of(8), server_mac_of(8, 3));
    write_row(8, make_row(1, 1, server_ip_of(8)));
    wait_resolved(8, 0, 10, "static_rows");
    wait_resolved(8, 1, 2000, "static_rows");
    if (update_mac[8] != server_mac_of(8, 3)) fail("static_rows: ARP MAC not sent");
    // a static standby is never requested
    write_row(12, make_row(1, 2, server_ip_of(12), server_mac_of(12), 1, server_ip_of(13),
                           server_mac_of(13)));
    wait_resolved(12, 1, 200, "static_rows");
    idle(4 * SCAN_CYCLES);
    if (request_times.exists(key_of(2, server_ip_of(13)))) fail("static_rows: static standby requested");
    if (sent_for(12, server_ip_of(13)) != server_mac_of(13)) fail("static_rows: static standby MAC not sent");
    $display("static_rows: done");
  endtask

  // The standby is resolved ahead, and the failover row write keeps the destination resolved.
  task automatic standby_failover();
    key_t standby_key = key_of(2, server_ip_of(21));
    add_host(2, server_ip_of(11), server_mac_of(11));
    add_host(2, server_ip_of(21), server_mac_of(21));
    write_row(11, make_row(1, 2, server_ip_of(11), 0, 1, server_ip_of(21)));
    wait_resolved(11, 1, 3000, "standby_failover");
    for (int i = 0; i < 2000 && !request_times.exists(standby_key); i++) @(posedge clk);
    idle(reply_delay + 200);
    if (!request_times.exists(standby_key)) fail("standby_failover: standby not requested");
    if (sent_for(11, server_ip_of(21)) != server_mac_of(21)) fail("standby_failover: standby MAC not sent");
    write_row(11, make_row(1, 2, server_ip_of(21)));
    for (int i = 0; i < 3 * NUM_DESTS; i++) begin
      @(posedge clk);
      if (!m_dest_resolved[11]) fail("standby_failover: resolved fell at the failover");
    end
    if (update_mac[11] != server_mac_of(21)) fail($sformatf("standby_failover: update %h", update_mac[11]));
    // a failover to a standby that never answered leaves the destination unresolved
    add_host(3, server_ip_of(14), server_mac_of(14));
    add_host(3, server_ip_of(24), server_mac_of(24), 0, 1);
    write_row(14, make_row(1, 3, server_ip_of(14), 0, 1, server_ip_of(24)));
    wait_resolved(14, 1, 3000, "standby_failover");
    idle(FAIL_CYCLES);
    if (fail_count[14] != 1) fail($sformatf("standby_failover: %0d standby failures", fail_count[14]));
    if (!m_dest_resolved[14]) fail("standby_failover: the standby failure unresolved the destination");
    if (sent_number(14, server_ip_of(24)) != 0) fail("standby_failover: an unknown standby was sent");
    host_silent[key_of(3, server_ip_of(24))] = 0;
    write_row(14, make_row(1, 3, server_ip_of(24)));
    wait_resolved(14, 0, 10, "standby_failover");
    wait_resolved(14, 1, 3000, "standby_failover");
    $display("standby_failover: done");
  endtask

  // Standby MACs reach the builders with their own address, and resolved follows the server.
  task automatic standby_updates();
    key_t server_key = key_of(0, server_ip_of(13));
    key_t standby_key = key_of(0, standby_ip_of(13));
    int server_count;
    int standby_count;
    row_t plain = make_row(1, 0, server_ip_of(13), 0, 1, standby_ip_of(13));
    row_t swapped = make_row(1, 0, standby_ip_of(13), 0, 1, server_ip_of(13));
    row_t disabled = plain;
    row_t static_standby = make_row(1, 2, server_ip_of(12), server_mac_of(12), 1, server_ip_of(13),
                                    server_mac_of(13));
    disabled.enable = 0;

    // resolved standby, with the server answering only its third request
    add_host(0, server_ip_of(13), server_mac_of(13), 2);
    add_host(0, standby_ip_of(13), standby_mac_of(13));
    write_row(13, plain);
    wait_sent(13, standby_ip_of(13), standby_mac_of(13), 0, 2 * RETRY_US * TICK_CYCLES, 0,
              "standby_updates");
    if (m_dest_resolved[13] || sent_number(13, server_ip_of(13)) != 0)
      fail("standby_updates: resolved by the standby");
    wait_resolved(13, 1, 3000, "standby_updates");
    if (update_mac[13] != server_mac_of(13)) fail("standby_updates: server MAC not sent");

    // a gratuitous reply changes the standby MAC
    standby_count = sent_number(13, standby_ip_of(13));
    server_count = update_count[13];
    host_mac[standby_key] = standby_mac_of(13, 1);
    inject_reply(0, standby_ip_of(13), standby_mac_of(13, 1), 1);
    wait_sent(13, standby_ip_of(13), standby_mac_of(13, 1), standby_count,
              100 + 2 * SCAN_CYCLES, 1, "standby_updates");
    if (update_count[13] != server_count) fail("standby_updates: the standby reply updated the server");

    // a commit that keeps both addresses sends both again, also across a session stop
    server_count = sent_number(13, server_ip_of(13));
    standby_count = sent_number(13, standby_ip_of(13));
    write_row(13, disabled);
    write_row(13, plain);
    wait_sent(13, server_ip_of(13), server_mac_of(13), server_count, COMMIT_CYCLES, 1,
              "standby_updates");
    wait_sent(13, standby_ip_of(13), standby_mac_of(13, 1), standby_count, COMMIT_CYCLES, 1,
              "standby_updates");

    // the failover commit swaps the pair and keeps the destination resolved
    server_count = sent_number(13, server_ip_of(13));
    standby_count = sent_number(13, standby_ip_of(13));
    write_row(13, swapped);
    wait_sent(13, standby_ip_of(13), standby_mac_of(13, 1), standby_count, COMMIT_CYCLES, 1,
              "standby_updates");
    wait_sent(13, server_ip_of(13), server_mac_of(13), server_count, COMMIT_CYCLES, 1,
              "standby_updates");
    idle(SCAN_CYCLES);
    if (!m_dest_resolved[13]) fail("standby_updates: resolved fell at the swap");
    if (update_mac[13] != standby_mac_of(13, 1)) fail("standby_updates: swapped server MAC");

    // the old server, now the standby, changes its MAC
    server_count = update_count[13];
    standby_count = sent_number(13, server_ip_of(13));
    host_mac[server_key] = server_mac_of(13, 1);
    inject_reply(0, server_ip_of(13), server_mac_of(13, 1), 1);
    wait_sent(13, server_ip_of(13), server_mac_of(13, 1), standby_count, 100 + 2 * SCAN_CYCLES, 1,
              "standby_updates");
    if (update_count[13] != server_count) fail("standby_updates: the new standby updated the server");

    // a static standby is sent after every commit, also a repeated one
    standby_count = sent_number(12, server_ip_of(13));
    write_row(12, static_standby);
    wait_sent(12, server_ip_of(13), server_mac_of(13), standby_count, COMMIT_CYCLES, 1,
              "standby_updates");
    standby_count = sent_number(12, server_ip_of(13));
    static_standby.standby_mac = server_mac_of(13, 2);
    write_row(12, static_standby);
    wait_sent(12, server_ip_of(13), server_mac_of(13, 2), standby_count, COMMIT_CYCLES, 1,
              "standby_updates");
    if (update_mac[12] != server_mac_of(12)) fail("standby_updates: static server MAC");
    $display("standby_updates: done");
  endtask

  task automatic own_requests();
    int answered = stat_answered;
    int limited = stat_limited;
    // wait for a fresh rate window
    while (s_time_us[9:0] != 10'd1) @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      inject_request(p, 48'h0200_00aa_0000 | 48'(p), 32'h0a00_f000 | 32'(p), port_ip(p), 1);
      inject_request(p, 48'h0200_00bb_0000 | 48'(p), 32'h0a00_f100 | 32'(p), port_ip(p) + 1, 0);
    end
    idle(300);
    for (int p = 0; p < PORTS; p++)
      if (expected_answers[p].size() != 0) fail($sformatf("own_requests: port %0d not answered", p));
    if (stat_answered - answered != PORTS || stat_limited != limited)
      fail($sformatf("own_requests: answered %0d limited %0d", stat_answered - answered,
                     stat_limited - limited));
    // a disabled port answers nothing and sends no request
    cfg_port_enable <= 4'b0111;
    idle(2);
    inject_request(3, 48'h0200_00cc_0003, 32'h0a00_f203, port_ip(3), 0);
    add_host(3, server_ip_of(15), server_mac_of(15));
    write_row(15, make_row(1, 3, server_ip_of(15)));
    idle(RETRY_US * TICK_CYCLES * 2);
    if (request_times.exists(key_of(3, server_ip_of(15)))) fail("own_requests: request on a disabled port");
    if (m_dest_resolved[15]) fail("own_requests: resolved on a disabled port");
    cfg_port_enable <= 4'b1111;
    wait_resolved(15, 1, 2000, "own_requests");
    $display("own_requests: done");
  endtask

  // Spaced requests find the answer slot free, so only the rate limit drops them.
  task automatic flood();
    int answered = stat_answered;
    int limited = stat_limited;
    int answers0 = answers_seen[0];
    int answers1 = answers_seen[1];
    while (s_time_us[9:0] != 10'd1) @(posedge clk);
    for (int i = 0; i < 3 * RATE; i++) begin
      inject_request(0, 48'h0200_00dd_0000 | 48'(i), 32'h0a00_e000 | 32'(i), port_ip(0), i < RATE);
      if (i < 2) inject_request(1, 48'h0200_00de_0000 | 48'(i), 32'h0a00_e100 | 32'(i), port_ip(1), 1);
      idle(60);
    end
    idle(100);
    if (answers_seen[0] - answers0 != RATE || answers_seen[1] - answers1 != 2)
      fail($sformatf("flood: answers %0d and %0d", answers_seen[0] - answers0,
                     answers_seen[1] - answers1));
    if (stat_answered - answered != RATE + 2 || stat_limited - limited != 2 * RATE)
      fail($sformatf("flood: answered %0d limited %0d", stat_answered - answered, stat_limited - limited));
    // back to back in a new window: every request is answered or counted
    while (s_time_us[9:0] != 10'd1) @(posedge clk);
    answered = stat_answered;
    limited = stat_limited;
    ready_percent = 100;
    for (int i = 0; i < 20; i++)
      inject(0, arp_frame(48'hffff_ffff_ffff, 48'h0200_00ef_0000 | 48'(i), 1, 48'h0200_00ef_0000 | 48'(i),
                          32'h0a00_d000 | 32'(i), 0, port_ip(0)));
    loose_answers = 1;
    idle(300);
    if (stat_answered - answered + stat_limited - limited != 20)
      fail($sformatf("flood: back to back %0d answered %0d limited", stat_answered - answered,
                     stat_limited - limited));
    if (stat_answered - answered > RATE) fail("flood: rate exceeded back to back");
    loose_answers = 0;
    ready_percent = 70;
    $display("flood: done (%0d answered back to back)", stat_answered - answered);
  endtask

  // Two rows with one server address are resolved by the same replies, and broken replies
  // teach nothing.
  task automatic shared_and_malformed();
    bit [31:0] ip = server_ip_of(18);
    bit [511:0] frame;
    int replies;
    add_host(0, ip, server_mac_of(18));
    write_row(18, make_row(1, 0, ip));
    write_row(19, make_row(1, 0, ip));
    wait_resolved(18, 1, 3000, "shared_and_malformed");
    wait_resolved(19, 1, 3000, "shared_and_malformed");
    if (update_mac[19] != server_mac_of(18)) fail("shared_and_malformed: shared MAC not sent");
    add_host(1, server_ip_of(20), server_mac_of(20), 0, 1);
    write_row(20, make_row(1, 1, server_ip_of(20)));
    idle(200);
    // refresh replies of other rows go on, so the count is taken between them
    replies_quiet();
    replies = stat_reply - host_replies;
    // multicast and zero sender addresses
    inject(1, arp_frame(port_mac(1), 48'h0300_0000_0001, 2, 48'h0300_0000_0001, server_ip_of(20),
                        port_mac(1), port_ip(1)));
    inject(1, arp_frame(port_mac(1), 48'h0200_0000_0001, 2, 48'h0, server_ip_of(20), port_mac(1),
                        port_ip(1)));
    // short frame, wrong hardware length, wrong opcode, wrong port
    frame = arp_frame(port_mac(1), server_mac_of(20), 2, server_mac_of(20), server_ip_of(20),
                      port_mac(1), port_ip(1));
    inject(1, frame, 41);
    frame[8*18+:8] = 8'd8;
    inject(1, frame);
    frame[8*18+:8] = 8'd6;
    frame[8*21+:8] = 8'd3;
    inject(1, frame);
    frame[8*21+:8] = 8'd2;
    inject(2, frame);
    idle(100);
    if (m_dest_resolved[20] || update_count[20] != 0) fail("shared_and_malformed: learned from a broken reply");
    inject(1, frame);
    replied_mac[key_of(1, server_ip_of(20))] = server_mac_of(20);
    wait_resolved(20, 1, 200, "shared_and_malformed");
    replies_quiet();
    if (stat_reply - host_replies != replies + 1)
      fail($sformatf("shared_and_malformed: %0d replies counted, %0d expected",
                     stat_reply - replies, host_replies + 1));
    $display("shared_and_malformed: done");
  endtask

  task automatic mid_traffic_reset();
    // requests and answers in flight, then reset
    for (int p = 0; p < PORTS; p++) inject_request(p, RESET_REQUESTER, 32'h0a00_fa00, port_ip(p), 0);
    write_row(16, make_row(1, 0, server_ip_of(16)));
    add_host(0, server_ip_of(16), server_mac_of(16));
    idle(12);
    rst <= 1;
    idle(3);
    reset_model();
    // a row write and a received frame wait for the first cycle after reset
    inject_request(1, 48'h0200_00fb_0001, 32'h0a00_fb01, port_ip(1), 1);
    add_host(1, server_ip_of(17), server_mac_of(17));
    row_hold = 1;
    idle(2);
    cfg_dest_we <= 1;
    {cfg_dest_index, cfg_dest_enable, cfg_dest_port, cfg_dest_server_ip, cfg_dest_server_mac,
     cfg_dest_standby_valid} <= {5'd17, 1'b1, 2'd1, server_ip_of(17), 48'd0, 1'b0};
    row[17] = make_row(1, 1, server_ip_of(17));
    row_written_at[17] = cycle;
    rst <= 0;
    @(posedge clk);
    cfg_dest_we <= 0;
    row_hold = 0;
    idle(2);
    if (!first_cycle_row || !first_cycle_frame)
      fail($sformatf("mid_traffic_reset: first cycle row %0d frame %0d", first_cycle_row, first_cycle_frame));
    if (m_dest_resolved != 0) fail("mid_traffic_reset: resolved after reset");
    wait_resolved(17, 1, 2000, "mid_traffic_reset");
    idle(200);
    if (expected_answers[1].size() != 0) fail("mid_traffic_reset: first-cycle request not answered");
    if (m_dest_resolved != (32'd1 << 17)) fail($sformatf("mid_traffic_reset: resolved %h", m_dest_resolved));
    $display("mid_traffic_reset: done");
  endtask

  // REPLY RATE
  // Replies are handed over back to back on every port, one per cycle where the unit takes
  // them. The unit may hold replies back, but every MAC it sends must be the one its address
  // replied with, and every address ends with its own MAC. In the second part a stream of row
  // writes with static MACs keeps the walk from copying reply MACs, while 60 replies for every
  // address and 30 more for the servers arrive, more than the 64 reply slots.
  function automatic bit [31:0] rate_ip(int dest, int role);
    return 32'h0a60_0000 | (32'(dest % PORTS) << 8) | 32'(2 * dest + 1 + role);
  endfunction

  function automatic bit [47:0] rate_mac(int dest, int role);
    return 48'h0200_0060_0000 | 48'(2 * dest + 1 + role);
  endfunction

  task automatic rate_replies(int roles);
    for (int dest = 0; dest < RATE_DESTS; dest++)
      for (int role = 0; role < roles; role++)
        inject_reply(dest % PORTS, rate_ip(dest, role), rate_mac(dest, role));
  endtask

  task automatic rate_drain(string name);
    int waited = 0;
    while (rx_queue[0].size() + rx_queue[1].size() + rx_queue[2].size() + rx_queue[3].size() != 0
           || s_arp_valid != 0) begin
      @(posedge clk);
      if (++waited > 50000) begin
        fail($sformatf("%s: replies never taken", name));
        break;
      end
    end
    idle(4 * SCAN_CYCLES);
    for (int d = 0; d < RATE_DESTS; d++) begin
      if (!m_dest_resolved[d]) fail($sformatf("%s: dest %0d unresolved", name, d));
      for (int role = 0; role < 2; role++)
        if (sent_for(d, rate_ip(d, role)) != rate_mac(d, role))
          fail($sformatf("%s: dest %0d role %0d MAC %h, expected %h", name, d, role,
                         sent_for(d, rate_ip(d, role)), rate_mac(d, role)));
    end
    $display("%s: %0d replies in %0d cycles", name, stat_reply - rate_replies_before, waited);
  endtask

  localparam int RATE_DESTS = 30;
  int rate_replies_before;

  task automatic reply_rate();
    int fast_before;
    for (int d = 0; d < RATE_DESTS; d++) begin
      for (int role = 0; role < 2; role++) add_host(d % PORTS, rate_ip(d, role), rate_mac(d, role));
      write_row(d, make_row(1, d % PORTS, rate_ip(d, 0), 0, 1, rate_ip(d, 1)));
    end
    for (int d = 0; d < RATE_DESTS; d++) wait_resolved(d, 1, 20000, "reply_rate");
    idle(4 * SCAN_CYCLES);
    replies_quiet();
    fast_before = handoffs_fast;
    rate_replies_before = stat_reply;
    foreach (handoff_gap_min[p]) handoff_gap_min[p] = 1000;
    for (int round = 0; round < 4; round++) rate_replies(2);
    rate_drain("reply_rate");
    if (handoffs_fast - fast_before == 0) fail("reply_rate: no hand-over came within 8 cycles");
    $display("reply_rate: %0d hand-overs within 8 cycles, closest %0d %0d %0d %0d",
             handoffs_fast - fast_before, handoff_gap_min[0], handoff_gap_min[1],
             handoff_gap_min[2], handoff_gap_min[3]);

    // the walk held off while the slots wrap
    rate_replies_before = stat_reply;
    fork
      for (int n = 0; n < 300; n++)
        write_row(31, make_row(1, 3, 32'h0a60_ff01, 48'h0200_0060_ff00 | 48'(n % 2 + 1), 1,
                               32'h0a60_ff02, 48'h0200_0060_fe00 | 48'(n % 2 + 1)));
      begin
        idle(10);
        rate_replies(2);
        rate_replies(1);
      end
    join
    rate_drain("reply_rate_held_walk");
    write_row(31, make_row(0, 3, 32'h0a60_ff01));
    $display("reply_rate: done");
  endtask

  // RANDOM TRAFFIC
  // Rows of destinations 21 to 31 draw their addresses from a small pool per port, so rows
  // share addresses, swap in their standby and switch between static and dynamic. Hosts go
  // silent, come back and change their MAC. At the end every host answers, and every enabled
  // row must be resolved with the MAC of its server once a refresh time has passed.
  function automatic bit [31:0] pool_ip(int port, int k);
    return 32'h0a10_0000 | (32'(port) << 8) | 32'(k + 1);
  endfunction

  task automatic random_traffic(int operations);
    int version = 1;
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < 6; k++) add_host(p, pool_ip(p, k), 48'h0210_0000_0000 | 48'(pool_ip(p, k)));
    for (int n = 0; n < operations; n++) begin
      int choice = $urandom % 10;
      int d = 21 + $urandom % 11;
      int p = $urandom % PORTS;
      key_t key = key_of(p, pool_ip(p, $urandom % 6));
      if (choice < 4) begin
        row_t value = make_row($urandom % 5 != 0, p, pool_ip(p, $urandom % 6));
        if ($urandom % 4 == 0) value.server_mac = 48'h0230_0000_0000 | 48'($urandom);
        value.standby_valid = $urandom % 2;
        value.standby_ip = pool_ip(p, $urandom % 6);
        if ($urandom % 4 == 0) value.standby_mac = 48'h0240_0000_0000 | 48'($urandom);
        write_row(d, value);
        // the same commit again in the next cycle
        if ($urandom % 4 == 0) write_row(d, value);
      end else if (choice < 6) begin
        // the failover commit: the standby moves into the server fields
        row_t value = row[d];
        if (value.standby_valid) begin
          value.server_ip = value.standby_ip;
          value.server_mac = value.standby_mac;
          value.standby_valid = 0;
          value.standby_mac = 0;
          write_row(d, value);
        end
      end else if (choice < 8) begin
        host_silent[key] = !host_silent[key];
      end else begin
        host_mac[key] = 48'h0250_0000_0000 | (48'(version++) << 24) | 48'(key[31:0] & 32'hffff);
        if ($urandom % 2) inject_reply(int'(key >> 32), key[31:0], host_mac[key], 1);
      end
      idle($urandom % 120);
    end
    foreach (host_silent[k]) host_silent[k] = 0;
    foreach (host_drop[k]) host_drop[k] = 0;
    idle(((REFRESH_MS + 1) * 1000 + (ATTEMPTS + 2) * RETRY_US) * TICK_CYCLES + 4 * SCAN_CYCLES);
    for (int d = 21; d < NUM_DESTS; d++) begin
      bit shared;
      bit [47:0] mac;
      if (!row[d].enable) continue;
      if (!m_dest_resolved[d]) begin
        fail($sformatf("random_traffic: dest %0d unresolved at the end", d));
        continue;
      end
      shared = row[d].standby_valid && row[d].standby_ip == row[d].server_ip;
      mac = sent_for(d, row[d].server_ip);
      if (mac != expected_mac(d) && !(shared && mac == expected_standby_mac(d)))
        fail($sformatf("random_traffic: dest %0d MAC %h, expected %h", d, mac, expected_mac(d)));
      mac = sent_for(d, row[d].standby_ip);
      if (row[d].standby_valid && mac != expected_standby_mac(d) && !(shared && mac == expected_mac(d)))
        fail($sformatf("random_traffic: dest %0d standby MAC %h, expected %h", d, mac,
                       expected_standby_mac(d)));
    end
    $display("random_traffic: done");
  endtask

  // Other attempt counts, and a zero count that acts as one.
  task automatic attempt_counts();
    int settings[2] = '{5, 0};
    foreach (settings[i]) begin
      int dest = 26 + i;
      int attempts = settings[i] == 0 ? 1 : settings[i];
      int fails = fail_count[dest];
      key_t key = key_of(0, server_ip_of(dest));
      add_host(0, server_ip_of(dest), server_mac_of(dest), 0, 1);
      cfg_arp_attempts <= 4'(settings[i]);
      write_row(dest, make_row(1, 0, server_ip_of(dest)));
      idle(attempts * (RETRY_US + 1) * TICK_CYCLES + (attempts + 1) * LATE_CYCLES + SETTLE);
      if (fail_count[dest] != fails + 1)
        fail($sformatf("attempt_counts: %0d failures with count %0d", fail_count[dest] - fails,
                       settings[i]));
      if (!request_times.exists(key) || request_times[key].size() != attempts)
        fail($sformatf("attempt_counts: %0d requests with count %0d",
                       request_times.exists(key) ? request_times[key].size() : 0, settings[i]));
      write_row(dest, make_row(0, 0, server_ip_of(dest)));
    end
    cfg_arp_attempts <= 4'(ATTEMPTS);
    $display("attempt_counts: done");
  endtask

  task automatic check_counts();
    int requests = 0;
    foreach (requests_seen[p]) requests += requests_seen[p];
    if (stat_request < requests) fail($sformatf("counts: %0d requests counted, %0d sent", stat_request, requests));
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    process::self().srandom(seed);
    for (int p = 0; p < PORTS; p++) begin
      cfg_port_mac[48*p+:48] = 48'h0200_0000_0100 | 48'(p);
      cfg_port_ip[32*p+:32] = 32'h0a00_0001 + (32'(p) << 16);
    end
    // random start time, with a wrap of the microsecond count in some runs
    s_time_us = seed % 2 ? 32'hffff_ffff - 32'($urandom % 30000) : $urandom;
    reply_delay = 20 + $urandom % 40;
    reset_model();
    repeat (5) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    start_resolution();
    lost_reply();
    resolution_failure();
    mac_change();
    refresh_failure();
    static_rows();
    standby_failover();
    standby_updates();
    own_requests();
    flood();
    shared_and_malformed();
    random_traffic(1500);
    attempt_counts();
    check_counts();
    mid_traffic_reset();
    reply_rate();
    if (errors == 0) $display("TEST arp PASS");
    else $display("TEST arp FAIL %s", failure);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST arp FAIL watchdog");
    $finish;
  end

endmodule
