// ARP table of the server and standby addresses of every destination, with its timer walk.
module bru_arp_table #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    s_time_us,
    cfg_port_enable,
    cfg_arp_retry_us,
    cfg_arp_refresh_ms,
    cfg_arp_attempts,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_port,
    cfg_dest_server_ip,
    cfg_dest_server_mac,
    cfg_dest_standby_ip,
    cfg_dest_standby_mac,
    cfg_dest_standby_valid,
    s_reply_valid,
    s_reply_port,
    s_reply_ip,
    s_reply_mac,
    m_reply_room,
    s_request_busy,
    m_request_valid,
    m_request_ip,
    m_mac_update_valid,
    m_mac_update_dest,
    m_mac_update_ip,
    m_mac_update_mac,
    m_dest_resolved,
    m_stat_request,
    m_stat_reply,
    m_err_arp_fail,
    m_err_arp_fail_dest
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 4;
  localparam MAC_ADDR_W = 48;
  localparam IP_W = 32;
  localparam DEST_INDEX_W = $clog2(NUM_DESTS);
  localparam ENTRIES = 2 * NUM_DESTS;  // entries 2 d and 2 d + 1 hold the two addresses of d
  localparam ENTRY_W = DEST_INDEX_W + 1;
  localparam STATE_W = 3;
  localparam ATTEMPT_W = 4;
  localparam CONFIG_W = 16;
  localparam REFRESH_US_W = CONFIG_W + 10;
  localparam TIMER_W = ATTEMPT_W + BRU_TIME_W;
  localparam PAIR_IP_W = 2 * IP_W;
  localparam SLOTS = 64;
  localparam SLOT_W = 6;

  // ENTRY STATES
  localparam [STATE_W-1:0] STATE_OFF = 3'd0;  // disabled, or a static address
  localparam [STATE_W-1:0] STATE_START = 3'd1;  // first request goes out at the next visit
  localparam [STATE_W-1:0] STATE_PROBE = 3'd2;  // request sent, retry deadline
  localparam [STATE_W-1:0] STATE_RESOLVED = 3'd3;  // refresh deadline
  localparam [STATE_W-1:0] STATE_HOLD = 3'd4;  // attempts failed, next round at the deadline

  localparam [ATTEMPT_W-1:0] ATTEMPT_ONE = 4'd1;
  localparam [ATTEMPT_W-1:0] ATTEMPT_ZERO = 4'd0;
  localparam [CONFIG_W-1:0] CONFIG_ZERO = 16'd0;
  localparam [CONFIG_W-1:0] CONFIG_ONE = 16'd1;
  localparam [ENTRY_W-1:0] ENTRY_ONE = 1;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam [MAC_ADDR_W-1:0] MAC_ZERO = 48'd0;

  input wire clk;
  input wire rst;
  input wire [BRU_TIME_W-1:0] s_time_us;
  input wire [PORTS-1:0] cfg_port_enable;
  input wire [CONFIG_W-1:0] cfg_arp_retry_us;
  input wire [CONFIG_W-1:0] cfg_arp_refresh_ms;
  input wire [ATTEMPT_W-1:0] cfg_arp_attempts;
  input wire cfg_dest_we;
  // Indices from NUM_DESTS up are refused at the register commit, so the bits above
  // DEST_INDEX_W are zero and not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cfg_dest_enable;
  input wire [BRU_PORT_W-1:0] cfg_dest_port;
  input wire [IP_W-1:0] cfg_dest_server_ip;
  input wire [MAC_ADDR_W-1:0] cfg_dest_server_mac;
  input wire [IP_W-1:0] cfg_dest_standby_ip;
  input wire [MAC_ADDR_W-1:0] cfg_dest_standby_mac;
  input wire cfg_dest_standby_valid;
  input wire s_reply_valid;
  input wire [BRU_PORT_W-1:0] s_reply_port;
  input wire [IP_W-1:0] s_reply_ip;
  input wire [MAC_ADDR_W-1:0] s_reply_mac;
  output wire m_reply_room;  // a reply may be let in now
  input wire [PORTS-1:0] s_request_busy;
  output wire [PORTS-1:0] m_request_valid;
  output wire [IP_W-1:0] m_request_ip;
  output wire m_mac_update_valid;
  output wire [BRU_DEST_W-1:0] m_mac_update_dest;
  output wire [IP_W-1:0] m_mac_update_ip;
  output wire [MAC_ADDR_W-1:0] m_mac_update_mac;
  output wire [NUM_DESTS-1:0] m_dest_resolved;
  output wire m_stat_request;
  output wire m_stat_reply;
  output wire m_err_arp_fail;
  output wire [BRU_DEST_W-1:0] m_err_arp_fail_dest;

  // TIME BASE
  // Every deadline is in microseconds, so a refresh restarted at a later walk visit still falls
  // within the millisecond of its reply. An entry is due once the time has passed its deadline.
  reg [CONFIG_W-1:0] refresh_ms_reg;
  reg [REFRESH_US_W-1:0] refresh_kilo_reg;  // 1,008 x REFRESH_MS
  reg [REFRESH_US_W-1:0] refresh_eighth_reg;  // 8 x REFRESH_MS
  reg [REFRESH_US_W-1:0] refresh_us_reg;
  reg [BRU_TIME_W-1:0] retry_deadline_reg;
  reg [BRU_TIME_W-1:0] refresh_deadline_reg;
  reg [ATTEMPT_W-1:0] attempts_reg;

  wire [CONFIG_W-1:0] retry_us = cfg_arp_retry_us == CONFIG_ZERO ? CONFIG_ONE : cfg_arp_retry_us;
  wire [REFRESH_US_W-1:0] refresh_ms_wide = {{(REFRESH_US_W - CONFIG_W) {1'b0}}, refresh_ms_reg};

  always @(posedge clk) begin
    refresh_ms_reg <= cfg_arp_refresh_ms == CONFIG_ZERO ? CONFIG_ONE : cfg_arp_refresh_ms;
    refresh_kilo_reg <= (refresh_ms_wide << 10) - (refresh_ms_wide << 4);
    refresh_eighth_reg <= refresh_ms_wide << 3;
    refresh_us_reg <= refresh_kilo_reg - refresh_eighth_reg;
    retry_deadline_reg <= s_time_us + {{(BRU_TIME_W - CONFIG_W) {1'b0}}, retry_us};
    refresh_deadline_reg <= s_time_us + {{(BRU_TIME_W - REFRESH_US_W) {1'b0}}, refresh_us_reg};
    attempts_reg <= cfg_arp_attempts == ATTEMPT_ZERO ? ATTEMPT_ONE : cfg_arp_attempts;
  end

  // ENTRIES
  // Only what a reply compare or a row write needs at once is kept in flops. Timers, attempt
  // counts and MACs are in RAM and are changed by the walk alone, except a static MAC that a
  // row write stores directly.
  reg [STATE_W-1:0] state_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] known_reg;
  reg [ENTRIES-1:0] static_reg;
  reg [ENTRIES-1:0] learn_reg;  // a reply MAC waits in reply slot learn_slot_reg
  reg [ENTRIES-1:0] restart_reg;  // the refresh timer restarts at the next visit
  reg [SLOT_W-1:0] learn_slot_reg[0:ENTRIES-1];
  reg [IP_W-1:0] ip_reg[0:ENTRIES-1];
  reg [BRU_PORT_W-1:0] port_reg[0:NUM_DESTS-1];
  reg [NUM_DESTS-1:0] flip_reg;  // the server of d is entry 2 d + 1
  reg [ENTRIES-1:0] pending_reg;  // an update of the entry's MAC is to be sent
  reg [NUM_DESTS-1:0] stale_reg;  // the server MAC became known and is not yet sent

  // ROW WRITE
  // The row is registered twice. The old pair addresses are read from RAM in between, and the
  // old entries are replaced in the second cycle.
  reg commit_valid_reg;
  reg [DEST_INDEX_W-1:0] commit_dest_reg;
  reg commit_enable_reg;
  reg [BRU_PORT_W-1:0] commit_port_reg;
  reg [IP_W-1:0] commit_server_ip_reg;
  reg [MAC_ADDR_W-1:0] commit_server_mac_reg;
  reg [IP_W-1:0] commit_standby_ip_reg;
  reg [MAC_ADDR_W-1:0] commit_standby_mac_reg;
  reg commit_standby_valid_reg;
  reg row_valid_reg;
  reg [DEST_INDEX_W-1:0] row_dest_reg;
  reg row_enable_reg;
  reg [BRU_PORT_W-1:0] row_port_reg;
  reg [IP_W-1:0] row_server_ip_reg;
  reg [MAC_ADDR_W-1:0] row_server_mac_reg;
  reg [IP_W-1:0] row_standby_ip_reg;
  reg [MAC_ADDR_W-1:0] row_standby_mac_reg;
  reg row_standby_valid_reg;
  reg row_done_valid_reg;
  reg [DEST_INDEX_W-1:0] row_done_dest_reg;

  always @(posedge clk) begin
    if (rst) begin
      commit_valid_reg <= 1'b0;
      row_valid_reg <= 1'b0;
      row_done_valid_reg <= 1'b0;
    end else begin
      commit_valid_reg <= cfg_dest_we;
      row_valid_reg <= commit_valid_reg;
      row_done_valid_reg <= row_valid_reg;
    end
    commit_dest_reg <= cfg_dest_index[DEST_INDEX_W-1:0];
    commit_enable_reg <= cfg_dest_enable;
    commit_port_reg <= cfg_dest_port;
    commit_server_ip_reg <= cfg_dest_server_ip;
    commit_server_mac_reg <= cfg_dest_server_mac;
    commit_standby_ip_reg <= cfg_dest_standby_ip;
    commit_standby_mac_reg <= cfg_dest_standby_mac;
    commit_standby_valid_reg <= cfg_dest_standby_valid;
    row_dest_reg <= commit_dest_reg;
    row_enable_reg <= commit_enable_reg;
    row_port_reg <= commit_port_reg;
    row_server_ip_reg <= commit_server_ip_reg;
    row_server_mac_reg <= commit_server_mac_reg;
    row_standby_ip_reg <= commit_standby_ip_reg;
    row_standby_mac_reg <= commit_standby_mac_reg;
    row_standby_valid_reg <= commit_standby_valid_reg;
    row_done_dest_reg <= row_dest_reg;
  end

  // A row write to the same destination in the read cycle is forwarded, because the RAM
  // returns the old word then.
  reg row_bypass_reg;
  reg [PAIR_IP_W-1:0] row_bypass_ip_reg;
  wire [PAIR_IP_W-1:0] row_ram_ip;
  wire [PAIR_IP_W-1:0] pair_ip_write;

  always @(posedge clk) begin
    row_bypass_reg <= row_valid_reg && row_dest_reg == commit_dest_reg;
    row_bypass_ip_reg <= pair_ip_write;
  end

  wire [PAIR_IP_W-1:0] row_old_ip = row_bypass_reg ? row_bypass_ip_reg : row_ram_ip;
  wire row_port_same = row_port_reg == port_reg[row_dest_reg];

  // A failover commit moves the server role to the standby entry instead of copying its MAC,
  // and the old server entry takes the new standby address.
  wire row_flip = flip_reg[row_dest_reg];
  wire [ENTRY_W-1:0] row_server = {row_dest_reg, row_flip};
  wire [ENTRY_W-1:0] row_standby = {row_dest_reg, !row_flip};
  wire server_known = known_reg[row_server];
  wire standby_known = known_reg[row_standby];
  wire server_static = row_server_mac_reg != MAC_ZERO;
  wire standby_static = row_standby_mac_reg != MAC_ZERO;
  wire [1:0] server_ip_match = {
    row_server_ip_reg == row_old_ip[IP_W+:IP_W], row_server_ip_reg == row_old_ip[0+:IP_W]
  };
  wire [1:0] standby_ip_match = {
    row_standby_ip_reg == row_old_ip[IP_W+:IP_W], row_standby_ip_reg == row_old_ip[0+:IP_W]
  };
  wire server_same = server_ip_match[row_flip] && row_port_same && !static_reg[row_server];
  wire server_swap = !server_static && !server_same && server_ip_match[!row_flip] &&
      row_port_same && standby_known;
  wire row_next_flip = row_flip ^ server_swap;
  wire [ENTRY_W-1:0] new_standby = {row_dest_reg, !row_next_flip};
  wire standby_same = standby_ip_match[!row_next_flip] && row_port_same && !static_reg[new_standby];
  wire standby_write_mac = row_standby_valid_reg && standby_static;
  wire [STATE_W-1:0] server_kept_state = !row_enable_reg ? STATE_OFF :
      (state_reg[row_server] == STATE_OFF ? STATE_START : state_reg[row_server]);
  wire [STATE_W-1:0] standby_kept_state = !row_enable_reg ? STATE_OFF :
      (state_reg[new_standby] == STATE_OFF ? STATE_START : state_reg[new_standby]);
  wire [STATE_W-1:0] fresh_state = row_enable_reg ? STATE_START : STATE_OFF;
  wire [STATE_W-1:0] swap_state = row_enable_reg ? STATE_RESOLVED : STATE_OFF;

  reg server_next_known;
  reg server_next_static;
  reg server_next_learn;
  reg server_next_restart;
  reg [STATE_W-1:0] server_next_state;
  reg server_next_stale;
  reg standby_next_known;
  reg standby_next_static;
  reg standby_next_learn;
  reg standby_next_restart;
  reg [STATE_W-1:0] standby_next_state;

  always @* begin
    server_next_static  = 1'b0;
    server_next_learn   = 1'b0;
    server_next_restart = 1'b0;
    server_next_stale   = 1'b0;
    if (server_static) begin
      server_next_known  = 1'b1;
      server_next_static = 1'b1;
      server_next_state  = STATE_OFF;
      server_next_stale  = !server_known || stale_reg[row_dest_reg];
    end else if (server_same) begin
      server_next_known   = server_known;
      server_next_learn   = learn_reg[row_server];
      server_next_restart = restart_reg[row_server];
      server_next_state   = server_kept_state;
      server_next_stale   = stale_reg[row_dest_reg];
    end else if (server_swap) begin
      server_next_known   = 1'b1;
      server_next_learn   = learn_reg[row_standby];
      server_next_restart = 1'b1;
      server_next_state   = swap_state;
      server_next_stale   = !server_known || stale_reg[row_dest_reg];
    end else begin
      server_next_known = 1'b0;
      server_next_state = fresh_state;
    end

    standby_next_static  = 1'b0;
    standby_next_learn   = 1'b0;
    standby_next_restart = 1'b0;
    if (!row_standby_valid_reg) begin
      standby_next_known = 1'b0;
      standby_next_state = STATE_OFF;
    end else if (standby_static) begin
      standby_next_known  = 1'b1;
      standby_next_static = 1'b1;
      standby_next_state  = STATE_OFF;
    end else if (standby_same) begin
      standby_next_known   = known_reg[new_standby];
      standby_next_learn   = learn_reg[new_standby];
      standby_next_restart = restart_reg[new_standby];
      standby_next_state   = standby_kept_state;
    end else begin
      standby_next_known = 1'b0;
      standby_next_state = fresh_state;
    end
  end

  // Static MACs go straight to the MAC RAM of their entry, ahead of the walk.
  reg [1:0] row_mac_write;
  reg [MAC_ADDR_W-1:0] row_mac_data[0:1];
  integer side;

  always @* begin
    for (side = 0; side < 2; side = side + 1) begin
      if (row_next_flip == side[0]) begin
        row_mac_write[side] = row_valid_reg && server_static;
        row_mac_data[side]  = row_server_mac_reg;
      end else begin
        row_mac_write[side] = row_valid_reg && standby_write_mac;
        row_mac_data[side]  = row_standby_mac_reg;
      end
    end
  end

  // REPLY MATCH
  // Every live entry compares its address with the reply, and the matches are applied in the
  // next cycle. Entries of a row written in either cycle are left alone, because the match
  // may have used the old address. The MAC is parked in a reply slot, and each matching entry
  // takes it from there at its next visit.
  reg reply_apply_reg;
  reg [ENTRIES-1:0] reply_match_reg;
  reg [MAC_ADDR_W-1:0] reply_mac_reg;
  reg [SLOT_W-1:0] reply_slot_reg;
  reg [ENTRIES-1:0] reply_match;
  reg [ENTRIES-1:0] row_mask;
  integer match_entry;

  always @* begin
    for (match_entry = 0; match_entry < ENTRIES; match_entry = match_entry + 1) begin
      reply_match[match_entry] = state_reg[match_entry] != STATE_OFF &&
          ip_reg[match_entry] == s_reply_ip && port_reg[match_entry>>1] == s_reply_port;
      row_mask[match_entry] = (row_valid_reg && row_dest_reg == match_entry[ENTRY_W-1:1]) ||
          (row_done_valid_reg && row_done_dest_reg == match_entry[ENTRY_W-1:1]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reply_apply_reg <= 1'b0;
    end else begin
      reply_apply_reg <= s_reply_valid;
    end
    reply_match_reg <= reply_match;
    reply_mac_reg   <= s_reply_mac;
  end

  wire [ENTRIES-1:0] reply_hit = reply_apply_reg ? (reply_match_reg & ~row_mask) : {ENTRIES{1'b0}};
  wire reply_learn = |reply_hit;

  // Slots are taken in turn.
  always @(posedge clk) begin
    if (rst) begin
      reply_slot_reg <= {SLOT_W{1'b0}};
    end else if (reply_learn) begin
      reply_slot_reg <= reply_slot_reg + SLOT_ONE;
    end
  end

  // REPLY ROOM
  // A walk visit can be put off by a round or more, so a slot may still be waiting for its
  // entries when its turn comes again. Room is given only while no entry points to the next
  // slot and no reply is on its way here or being applied. The caller adds the reply in its
  // own stage, so one reply is in flight at a time and it always finds its slot free.
  reg [ENTRIES-1:0] slot_taken;
  reg reply_room_reg;

  always @* begin
    for (match_entry = 0; match_entry < ENTRIES; match_entry = match_entry + 1) begin
      slot_taken[match_entry] = learn_reg[match_entry] &&
          learn_slot_reg[match_entry] == reply_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reply_room_reg <= 1'b0;
    end else begin
      reply_room_reg <= !(|slot_taken) && !s_reply_valid && !reply_apply_reg;
    end
  end

  assign m_reply_room = reply_room_reg && !rst;

  // WALK
  // The pointer visits one entry per cycle: timer read, deadline compare with the MAC and slot
  // reads, then action. A row write or a reply that touches the entry after its timer read
  // cancels the action, and the entry is looked at again 2 x NUM_DESTS cycles later.
  reg [ENTRY_W-1:0] walk_pointer_reg;
  reg walk1_valid_reg;
  reg [ENTRY_W-1:0] walk1_entry_reg;
  reg walk2_valid_reg;
  reg walk2_cancel_reg;
  reg walk2_due_reg;
  reg [ENTRY_W-1:0] walk2_entry_reg;
  reg [ATTEMPT_W-1:0] walk2_attempt_reg;
  wire [TIMER_W-1:0] timer_read_data;
  wire [MAC_ADDR_W-1:0] mac_read_data[0:1];
  wire [MAC_ADDR_W-1:0] slot_read_data;

  wire [ENTRIES-1:0] row_touch = row_valid_reg ?
      ({{(ENTRIES - 2) {1'b0}}, 2'b11} << {row_dest_reg, 1'b0}) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] touched = row_touch | reply_hit;

  wire [ATTEMPT_W-1:0] walk1_attempt = timer_read_data[TIMER_W-1-:ATTEMPT_W];
  wire [BRU_TIME_W-1:0] walk1_deadline = timer_read_data[BRU_TIME_W-1:0];
  wire [BRU_TIME_W-1:0] walk1_left = walk1_deadline - s_time_us;

  always @(posedge clk) begin
    if (rst) begin
      walk_pointer_reg <= {ENTRY_W{1'b0}};
      walk1_valid_reg  <= 1'b0;
      walk2_valid_reg  <= 1'b0;
    end else begin
      walk_pointer_reg <= walk_pointer_reg + ENTRY_ONE;
      walk1_valid_reg  <= 1'b1;
      walk2_valid_reg  <= walk1_valid_reg;
    end
    walk1_entry_reg <= walk_pointer_reg;
    walk2_cancel_reg <= touched[walk1_entry_reg];
    walk2_due_reg <= walk1_left[BRU_TIME_W-1];
    walk2_entry_reg <= walk1_entry_reg;
    walk2_attempt_reg <= walk1_attempt;
  end

  // WALK ACTION
  // A pending reply MAC or timer restart is applied first and sends nothing. Its MAC write
  // yields to a static MAC of a row write in the same RAM, and the entry waits a round.
  wire [DEST_INDEX_W-1:0] walk_dest = walk2_entry_reg[ENTRY_W-1:1];
  wire walk_side = walk2_entry_reg[0];
  wire walk_live = walk2_valid_reg && !walk2_cancel_reg && !touched[walk2_entry_reg];
  wire walk_learn = learn_reg[walk2_entry_reg];
  wire walk_restart = restart_reg[walk2_entry_reg];
  wire walk_blocked = walk_learn && row_mac_write[walk_side];
  wire walk_apply = walk_live && (walk_learn || walk_restart) && !walk_blocked;
  wire walk_server = walk_side == flip_reg[walk_dest];
  wire [MAC_ADDR_W-1:0] walk_mac = walk_learn ? slot_read_data : mac_read_data[walk_side];

  wire scan_live = walk_live && !walk_learn && !walk_restart;
  wire [STATE_W-1:0] scan_state = state_reg[walk2_entry_reg];
  wire [BRU_PORT_W-1:0] scan_port = port_reg[walk_dest];
  wire scan_port_enabled = cfg_port_enable[scan_port];
  wire scan_slot_free = !s_request_busy[scan_port];
  wire scan_off = scan_state == STATE_OFF;
  wire scan_start = scan_state == STATE_START;
  wire scan_probe = scan_state == STATE_PROBE;
  wire scan_exhausted = walk2_attempt_reg >= attempts_reg;
  wire scan_pause = scan_live && !scan_off && !scan_start && !scan_port_enabled;
  wire scan_fail = scan_live && scan_port_enabled && scan_probe && walk2_due_reg && scan_exhausted;
  wire scan_send = scan_live && scan_port_enabled && scan_slot_free &&
      (scan_start || (walk2_due_reg && !scan_off && !(scan_probe && scan_exhausted)));
  wire [ATTEMPT_W-1:0] scan_next_attempt = scan_probe ? walk2_attempt_reg + ATTEMPT_ONE :
      ATTEMPT_ONE;
  wire walk_update = walk_live && !walk_blocked && pending_reg[walk2_entry_reg] && !scan_fail;

  // TIMER RAM
  reg timer_write;
  reg [TIMER_W-1:0] timer_write_data;

  always @* begin
    timer_write = 1'b1;
    timer_write_data = {walk2_attempt_reg, refresh_deadline_reg};
    if (walk_apply || scan_fail) begin
      timer_write_data = {walk_apply ? walk2_attempt_reg : ATTEMPT_ZERO, refresh_deadline_reg};
    end else if (scan_send) begin
      timer_write_data = {scan_next_attempt, retry_deadline_reg};
    end else begin
      timer_write = 1'b0;
    end
  end

  bru_ram_1r1w #(
      .WIDTH      (TIMER_W),
      .DEPTH      (ENTRIES),
      .FORCE_MACRO(1)
  ) timer_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (timer_write),
      .write_address(walk2_entry_reg),
      .write_data   (timer_write_data),
      .read_enable  (1'b1),
      .read_address (walk_pointer_reg),
      .read_data    (timer_read_data)
  );

  // MAC RAMS
  // One RAM per side of the entry pair, so a row write stores both static MACs in one cycle.
  wire [1:0] mac_write;
  wire [MAC_ADDR_W-1:0] mac_write_data[0:1];
  wire walk_mac_write = walk_apply && walk_learn;

  genvar ram_side;
  generate
    for (ram_side = 0; ram_side < 2; ram_side = ram_side + 1) begin : mac_side
      localparam [0:0] SIDE = ram_side;

      assign mac_write[ram_side] = row_mac_write[ram_side] || (walk_mac_write && walk_side == SIDE);
      assign mac_write_data[ram_side] = row_mac_write[ram_side] ? row_mac_data[ram_side] :
          slot_read_data;

      bru_ram_1r1w #(
          .WIDTH      (MAC_ADDR_W),
          .DEPTH      (NUM_DESTS),
          .FORCE_MACRO(1)
      ) mac_ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (mac_write[ram_side]),
          .write_address(row_mac_write[ram_side] ? row_dest_reg : walk_dest),
          .write_data   (mac_write_data[ram_side]),
          .read_enable  (1'b1),
          .read_address (walk1_entry_reg[ENTRY_W-1:1]),
          .read_data    (mac_read_data[ram_side])
      );
    end
  endgenerate

  // REPLY SLOT RAM
  bru_ram_1r1w #(
      .WIDTH      (MAC_ADDR_W),
      .DEPTH      (SLOTS),
      .FORCE_MACRO(1)
  ) slot_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (reply_learn),
      .write_address(reply_slot_reg),
      .write_data   (reply_mac_reg),
      .read_enable  (1'b1),
      .read_address (learn_slot_reg[walk1_entry_reg]),
      .read_data    (slot_read_data)
  );

  // IP RAMS
  // Two copies of the pair addresses, one read by row writes and one by the walk for requests.
  wire [PAIR_IP_W-1:0] walk_ip;
  wire [IP_W-1:0] walk_entry_ip = walk_side ? walk_ip[IP_W+:IP_W] : walk_ip[0+:IP_W];

  assign pair_ip_write = row_next_flip ? {row_server_ip_reg, row_standby_ip_reg} :
      {row_standby_ip_reg, row_server_ip_reg};

  bru_ram_1r1w #(
      .WIDTH      (PAIR_IP_W),
      .DEPTH      (NUM_DESTS),
      .FORCE_MACRO(1)
  ) row_ip_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (row_valid_reg),
      .write_address(row_dest_reg),
      .write_data   (pair_ip_write),
      .read_enable  (1'b1),
      .read_address (commit_dest_reg),
      .read_data    (row_ram_ip)
  );

  bru_ram_1r1w #(
      .WIDTH      (PAIR_IP_W),
      .DEPTH      (NUM_DESTS),
      .FORCE_MACRO(1)
  ) walk_ip_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (row_valid_reg),
      .write_address(row_dest_reg),
      .write_data   (pair_ip_write),
      .read_enable  (1'b1),
      .read_address (walk1_entry_reg[ENTRY_W-1:1]),
      .read_data    (walk_ip)
  );

  // ENTRY UPDATE
  // A row write goes before a reply, and a reply before the walk.
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (rst) begin
        state_reg[entry]   <= STATE_OFF;
        known_reg[entry]   <= 1'b0;
        static_reg[entry]  <= 1'b0;
        learn_reg[entry]   <= 1'b0;
        restart_reg[entry] <= 1'b0;
        pending_reg[entry] <= 1'b0;
      end else if (row_touch[entry]) begin
        if (entry[0] == row_next_flip) begin
          state_reg[entry]   <= server_next_state;
          known_reg[entry]   <= server_next_known;
          static_reg[entry]  <= server_next_static;
          learn_reg[entry]   <= server_next_learn;
          restart_reg[entry] <= server_next_restart;
          pending_reg[entry] <= server_next_known;
        end else begin
          state_reg[entry]   <= standby_next_state;
          known_reg[entry]   <= standby_next_known;
          static_reg[entry]  <= standby_next_static;
          learn_reg[entry]   <= standby_next_learn;
          restart_reg[entry] <= standby_next_restart;
          pending_reg[entry] <= standby_next_known;
        end
      end else if (reply_hit[entry]) begin
        state_reg[entry]   <= STATE_RESOLVED;
        known_reg[entry]   <= 1'b1;
        learn_reg[entry]   <= 1'b1;
        pending_reg[entry] <= 1'b1;
      end else if (walk2_entry_reg == entry[ENTRY_W-1:0]) begin
        if (walk_update || scan_fail) begin
          pending_reg[entry] <= 1'b0;
        end
        if (walk_apply) begin
          learn_reg[entry]   <= 1'b0;
          restart_reg[entry] <= 1'b0;
        end else if (scan_pause) begin
          state_reg[entry] <= STATE_START;
        end else if (scan_fail) begin
          state_reg[entry] <= STATE_HOLD;
          known_reg[entry] <= 1'b0;
        end else if (scan_send) begin
          state_reg[entry] <= STATE_PROBE;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (row_touch[entry]) begin
        if (entry[0] == row_next_flip) begin
          ip_reg[entry] <= row_server_ip_reg;
        end else begin
          ip_reg[entry] <= row_standby_ip_reg;
        end
      end
      if (reply_hit[entry]) begin
        learn_slot_reg[entry] <= reply_slot_reg;
      end
    end
  end

  // MAC UPDATES
  // Every known entry of a written row and every entry a reply sets is marked pending, and the
  // walk sends the update at its next visit, with the MAC it read or the one it takes from a
  // reply slot. The row is resent even when its MACs are kept, because a session start or a
  // restart can move the server address to the other builder entry. Resolved follows the
  // server entry alone and is held low until a newly known server MAC is sent.
  reg update_valid_reg;
  reg [DEST_INDEX_W-1:0] update_dest_reg;
  reg [IP_W-1:0] update_ip_reg;
  reg [MAC_ADDR_W-1:0] update_mac_reg;
  reg [NUM_DESTS-1:0] resolved_reg;
  reg [NUM_DESTS-1:0] stale_set;
  reg [NUM_DESTS-1:0] stale_clear;
  integer dest;

  always @* begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      stale_set[dest]   = reply_hit[2*dest+flip_reg[dest]] && !known_reg[2*dest+flip_reg[dest]];
      stale_clear[dest] = walk_update && walk_server && walk_dest == dest[DEST_INDEX_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      if (rst) begin
        flip_reg[dest]  <= 1'b0;
        stale_reg[dest] <= 1'b0;
      end else if (row_valid_reg && row_dest_reg == dest[DEST_INDEX_W-1:0]) begin
        flip_reg[dest]  <= row_next_flip;
        port_reg[dest]  <= row_port_reg;
        stale_reg[dest] <= server_next_stale;
      end else if (stale_set[dest]) begin
        stale_reg[dest] <= 1'b1;
      end else if (stale_clear[dest]) begin
        stale_reg[dest] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= walk_update;
    end
    update_dest_reg <= walk_dest;
    update_ip_reg   <= walk_entry_ip;
    update_mac_reg  <= walk_mac;
  end

  always @(posedge clk) begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      if (rst) begin
        resolved_reg[dest] <= 1'b0;
      end else begin
        resolved_reg[dest] <= known_reg[2*dest+flip_reg[dest]] && !stale_reg[dest];
      end
    end
  end

  // REQUESTS AND FAILURES
  // The request goes to the sender slot in the cycle of the action, so the slot is seen busy
  // by the next entry of the same port.
  reg request_stat_reg;
  reg reply_stat_reg;
  reg fail_valid_reg;
  reg [DEST_INDEX_W-1:0] fail_dest_reg;

  always @(posedge clk) begin
    if (rst) begin
      request_stat_reg <= 1'b0;
      reply_stat_reg   <= 1'b0;
      fail_valid_reg   <= 1'b0;
    end else begin
      request_stat_reg <= scan_send;
      reply_stat_reg   <= reply_learn;
      fail_valid_reg   <= scan_fail;
    end
    fail_dest_reg <= walk_dest;
  end

  assign m_request_valid = scan_send ? ({{(PORTS - 1) {1'b0}}, 1'b1} << scan_port) : {PORTS{1'b0}};
  assign m_request_ip = walk_entry_ip;
  assign m_mac_update_valid = update_valid_reg;
  assign m_mac_update_dest = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, update_dest_reg};
  assign m_mac_update_ip = update_ip_reg;
  assign m_mac_update_mac = update_mac_reg;
  assign m_dest_resolved = resolved_reg;
  assign m_stat_request = request_stat_reg;
  assign m_stat_reply = reply_stat_reg;
  assign m_err_arp_fail = fail_valid_reg;
  assign m_err_arp_fail_dest = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, fail_dest_reg};

endmodule
