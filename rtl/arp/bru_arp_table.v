// ARP table of the server and standby addresses of every destination, with its timer scan.
module bru_arp_table #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    s_tick,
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
    s_request_busy,
    m_request_valid,
    m_request_ip,
    m_mac_update_valid,
    m_mac_update_dest,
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
  localparam ENTRIES = 2 * NUM_DESTS;  // entry 2 d is the server of d, 2 d + 1 its standby
  localparam ENTRY_W = DEST_INDEX_W + 1;
  localparam STATE_W = 3;
  localparam ATTEMPT_W = 4;
  localparam MS_TICK_W = 10;
  localparam CONFIG_W = 16;

  // ENTRY STATES
  localparam [STATE_W-1:0] STATE_OFF = 3'd0;  // disabled, or a static address
  localparam [STATE_W-1:0] STATE_START = 3'd1;  // first request goes out at the next visit
  localparam [STATE_W-1:0] STATE_PROBE = 3'd2;  // request sent, deadline in microseconds
  localparam [STATE_W-1:0] STATE_RESOLVED = 3'd3;  // refresh deadline in milliseconds
  localparam [STATE_W-1:0] STATE_HOLD = 3'd4;  // attempts failed, next round in milliseconds

  localparam [ATTEMPT_W-1:0] ATTEMPT_ONE = 4'd1;
  localparam [ATTEMPT_W-1:0] ATTEMPT_ZERO = 4'd0;
  localparam [CONFIG_W-1:0] CONFIG_ZERO = 16'd0;
  localparam [CONFIG_W-1:0] CONFIG_ONE = 16'd1;
  localparam [MS_TICK_W-1:0] MS_TICK_LAST = 10'd999;
  localparam [MS_TICK_W-1:0] MS_TICK_ZERO = 10'd0;
  localparam [MS_TICK_W-1:0] MS_TICK_ONE = 10'd1;
  localparam [BRU_TIME_W-1:0] TIME_ONE = 1;
  localparam [ENTRY_W-1:0] ENTRY_ONE = 1;
  localparam [DEST_INDEX_W-1:0] DEST_ONE = 1;
  localparam [MAC_ADDR_W-1:0] MAC_ZERO = 48'd0;

  input wire clk;
  input wire rst;
  input wire s_tick;
  input wire [BRU_TIME_W-1:0] s_time_us;
  input wire [PORTS-1:0] cfg_port_enable;
  input wire [CONFIG_W-1:0] cfg_arp_retry_us;
  input wire [CONFIG_W-1:0] cfg_arp_refresh_ms;
  input wire [ATTEMPT_W-1:0] cfg_arp_attempts;
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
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
  input wire [PORTS-1:0] s_request_busy;
  output wire [PORTS-1:0] m_request_valid;
  output wire [IP_W-1:0] m_request_ip;
  output wire m_mac_update_valid;
  output wire [BRU_DEST_W-1:0] m_mac_update_dest;
  output wire [MAC_ADDR_W-1:0] m_mac_update_mac;
  output wire [NUM_DESTS-1:0] m_dest_resolved;
  output wire m_stat_request;
  output wire m_stat_reply;
  output wire m_err_arp_fail;
  output wire [BRU_DEST_W-1:0] m_err_arp_fail_dest;

  // TIME BASES
  // Deadlines are formed a cycle ahead from the current time, and an entry is due once the
  // time has passed its deadline, so a wait is never shorter than its setting.
  reg [MS_TICK_W-1:0] ms_tick_reg;
  reg [BRU_TIME_W-1:0] time_ms_reg;
  reg [BRU_TIME_W-1:0] retry_deadline_reg;
  reg [BRU_TIME_W-1:0] refresh_deadline_reg;
  reg [ATTEMPT_W-1:0] attempts_reg;

  wire [CONFIG_W-1:0] retry_us = cfg_arp_retry_us == CONFIG_ZERO ? CONFIG_ONE : cfg_arp_retry_us;
  wire [CONFIG_W-1:0] refresh_ms = cfg_arp_refresh_ms == CONFIG_ZERO ? CONFIG_ONE :
      cfg_arp_refresh_ms;

  always @(posedge clk) begin
    if (rst) begin
      ms_tick_reg <= MS_TICK_ZERO;
      time_ms_reg <= {BRU_TIME_W{1'b0}};
    end else if (s_tick) begin
      if (ms_tick_reg == MS_TICK_LAST) begin
        ms_tick_reg <= MS_TICK_ZERO;
        time_ms_reg <= time_ms_reg + TIME_ONE;
      end else begin
        ms_tick_reg <= ms_tick_reg + MS_TICK_ONE;
      end
    end
  end

  always @(posedge clk) begin
    retry_deadline_reg <= s_time_us + {{(BRU_TIME_W - CONFIG_W) {1'b0}}, retry_us};
    refresh_deadline_reg <= time_ms_reg + {{(BRU_TIME_W - CONFIG_W) {1'b0}}, refresh_ms};
    attempts_reg <= cfg_arp_attempts == ATTEMPT_ZERO ? ATTEMPT_ONE : cfg_arp_attempts;
  end

  // ENTRIES
  reg [STATE_W-1:0] state_reg[0:ENTRIES-1];
  reg known_reg[0:ENTRIES-1];
  reg static_reg[0:ENTRIES-1];
  reg [ATTEMPT_W-1:0] attempt_reg[0:ENTRIES-1];
  reg [BRU_TIME_W-1:0] deadline_reg[0:ENTRIES-1];
  reg [BRU_PORT_W-1:0] port_reg[0:ENTRIES-1];
  reg [IP_W-1:0] ip_reg[0:ENTRIES-1];
  reg [MAC_ADDR_W-1:0] mac_reg[0:ENTRIES-1];
  reg [NUM_DESTS-1:0] pending_reg;  // an update of the server MAC is to be sent
  reg [NUM_DESTS-1:0] stale_reg;  // the server MAC became known and is not yet sent

  // ROW WRITE
  // The row is registered first, and the old entries are read and replaced in the next cycle.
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
      row_valid_reg <= 1'b0;
      row_done_valid_reg <= 1'b0;
    end else begin
      row_valid_reg <= cfg_dest_we;
      row_done_valid_reg <= row_valid_reg;
    end
    row_dest_reg <= cfg_dest_index[DEST_INDEX_W-1:0];
    row_enable_reg <= cfg_dest_enable;
    row_port_reg <= cfg_dest_port;
    row_server_ip_reg <= cfg_dest_server_ip;
    row_server_mac_reg <= cfg_dest_server_mac;
    row_standby_ip_reg <= cfg_dest_standby_ip;
    row_standby_mac_reg <= cfg_dest_standby_mac;
    row_standby_valid_reg <= cfg_dest_standby_valid;
    row_done_dest_reg <= row_dest_reg;
  end

  wire [ENTRY_W-1:0] row_server = {row_dest_reg, 1'b0};
  wire [ENTRY_W-1:0] row_standby = {row_dest_reg, 1'b1};
  wire server_known = known_reg[row_server];
  wire standby_known = known_reg[row_standby];
  wire [MAC_ADDR_W-1:0] standby_mac = mac_reg[row_standby];
  wire server_static = row_server_mac_reg != MAC_ZERO;
  wire standby_static = row_standby_mac_reg != MAC_ZERO;
  wire server_same = row_server_ip_reg == ip_reg[row_server] &&
      row_port_reg == port_reg[row_server] && !static_reg[row_server];
  // A failover writes the standby address as the server address, and the standby MAC is kept.
  wire server_swap = row_server_ip_reg == ip_reg[row_standby] &&
      row_port_reg == port_reg[row_standby] && standby_known;
  wire standby_same = row_standby_ip_reg == ip_reg[row_standby] &&
      row_port_reg == port_reg[row_standby] && !static_reg[row_standby];
  wire [STATE_W-1:0] server_kept_state = !row_enable_reg ? STATE_OFF :
      (state_reg[row_server] == STATE_OFF ? STATE_START : state_reg[row_server]);
  wire [STATE_W-1:0] standby_kept_state = !row_enable_reg ? STATE_OFF :
      (state_reg[row_standby] == STATE_OFF ? STATE_START : state_reg[row_standby]);
  wire [STATE_W-1:0] fresh_state = row_enable_reg ? STATE_START : STATE_OFF;
  wire [STATE_W-1:0] swap_state = row_enable_reg ? STATE_RESOLVED : STATE_OFF;

  reg server_next_known;
  reg server_next_static;
  reg server_write_mac;
  reg [MAC_ADDR_W-1:0] server_next_mac;
  reg [STATE_W-1:0] server_next_state;
  reg server_next_pending;
  reg server_next_stale;
  reg standby_next_known;
  reg standby_next_static;
  reg [STATE_W-1:0] standby_next_state;

  always @* begin
    server_write_mac = 1'b0;
    server_next_mac = row_server_mac_reg;
    server_next_static = 1'b0;
    server_next_pending = 1'b0;
    server_next_stale = 1'b0;
    if (server_static) begin
      server_next_known = 1'b1;
      server_next_static = 1'b1;
      server_write_mac = 1'b1;
      server_next_state = STATE_OFF;
      server_next_pending = 1'b1;
      server_next_stale = !server_known || stale_reg[row_dest_reg];
    end else if (server_same) begin
      server_next_known   = server_known;
      server_next_state   = server_kept_state;
      server_next_pending = pending_reg[row_dest_reg];
      server_next_stale   = stale_reg[row_dest_reg];
    end else if (server_swap) begin
      server_next_known = 1'b1;
      server_write_mac = 1'b1;
      server_next_mac = standby_mac;
      server_next_state = swap_state;
      server_next_pending = 1'b1;
      server_next_stale = !server_known || stale_reg[row_dest_reg];
    end else begin
      server_next_known = 1'b0;
      server_next_state = fresh_state;
    end

    standby_next_static = 1'b0;
    if (!row_standby_valid_reg) begin
      standby_next_known = 1'b0;
      standby_next_state = STATE_OFF;
    end else if (standby_static) begin
      standby_next_known  = 1'b1;
      standby_next_static = 1'b1;
      standby_next_state  = STATE_OFF;
    end else if (standby_same) begin
      standby_next_known = standby_known;
      standby_next_state = standby_kept_state;
    end else begin
      standby_next_known = 1'b0;
      standby_next_state = fresh_state;
    end
  end

  // REPLY MATCH
  // Every live entry compares its address with the reply, and the matches are applied in the
  // next cycle. Entries of a row written in either cycle are left alone, because the match
  // may have used the old address.
  reg reply_apply_reg;
  reg [ENTRIES-1:0] reply_match_reg;
  reg [MAC_ADDR_W-1:0] reply_mac_reg;
  reg [ENTRIES-1:0] reply_match;
  reg [ENTRIES-1:0] row_mask;
  integer match_entry;

  always @* begin
    for (match_entry = 0; match_entry < ENTRIES; match_entry = match_entry + 1) begin
      reply_match[match_entry] = state_reg[match_entry] != STATE_OFF &&
          ip_reg[match_entry] == s_reply_ip && port_reg[match_entry] == s_reply_port;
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

  // SCAN
  // The pointer visits one entry per cycle: read, deadline compare, then action. A row write or
  // a reply that touches the entry on its way through cancels the action, and the entry is
  // looked at again on the next round, 2 x NUM_DESTS cycles later.
  reg [ENTRY_W-1:0] scan_pointer_reg;
  reg scan1_valid_reg;
  reg scan1_cancel_reg;
  reg [ENTRY_W-1:0] scan1_entry_reg;
  reg [STATE_W-1:0] scan1_state_reg;
  reg [ATTEMPT_W-1:0] scan1_attempt_reg;
  reg [BRU_TIME_W-1:0] scan1_deadline_reg;
  reg [BRU_PORT_W-1:0] scan1_port_reg;
  reg [IP_W-1:0] scan1_ip_reg;
  reg scan2_valid_reg;
  reg scan2_cancel_reg;
  reg scan2_due_reg;
  reg [ENTRY_W-1:0] scan2_entry_reg;
  reg [STATE_W-1:0] scan2_state_reg;
  reg [ATTEMPT_W-1:0] scan2_attempt_reg;
  reg [BRU_PORT_W-1:0] scan2_port_reg;
  reg [IP_W-1:0] scan2_ip_reg;

  wire [BRU_TIME_W-1:0] scan1_now = scan1_state_reg == STATE_PROBE ? s_time_us : time_ms_reg;
  wire [BRU_TIME_W-1:0] scan1_left = scan1_deadline_reg - scan1_now;
  wire scan1_due = scan1_left[BRU_TIME_W-1];

  wire [ENTRIES-1:0] row_touch = row_valid_reg ?
      ({{(ENTRIES - 2) {1'b0}}, 2'b11} << row_server) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] touched = row_touch | reply_hit;

  always @(posedge clk) begin
    if (rst) begin
      scan_pointer_reg <= {ENTRY_W{1'b0}};
      scan1_valid_reg  <= 1'b0;
      scan2_valid_reg  <= 1'b0;
    end else begin
      scan_pointer_reg <= scan_pointer_reg + ENTRY_ONE;
      scan1_valid_reg  <= 1'b1;
      scan2_valid_reg  <= scan1_valid_reg;
    end
    scan1_cancel_reg <= touched[scan_pointer_reg];
    scan1_entry_reg <= scan_pointer_reg;
    scan1_state_reg <= state_reg[scan_pointer_reg];
    scan1_attempt_reg <= attempt_reg[scan_pointer_reg];
    scan1_deadline_reg <= deadline_reg[scan_pointer_reg];
    scan1_port_reg <= port_reg[scan_pointer_reg];
    scan1_ip_reg <= ip_reg[scan_pointer_reg];

    scan2_cancel_reg <= scan1_cancel_reg || touched[scan1_entry_reg];
    scan2_due_reg <= scan1_due;
    scan2_entry_reg <= scan1_entry_reg;
    scan2_state_reg <= scan1_state_reg;
    scan2_attempt_reg <= scan1_attempt_reg;
    scan2_port_reg <= scan1_port_reg;
    scan2_ip_reg <= scan1_ip_reg;
  end

  // SCAN ACTION
  wire scan_live = scan2_valid_reg && !scan2_cancel_reg && !touched[scan2_entry_reg];
  wire scan_port_enabled = cfg_port_enable[scan2_port_reg];
  wire scan_slot_free = !s_request_busy[scan2_port_reg];
  wire scan_off = scan2_state_reg == STATE_OFF;
  wire scan_start = scan2_state_reg == STATE_START;
  wire scan_probe = scan2_state_reg == STATE_PROBE;
  wire scan_exhausted = scan2_attempt_reg >= attempts_reg;
  wire scan_pause = scan_live && !scan_off && !scan_start && !scan_port_enabled;
  wire scan_fail = scan_live && scan_port_enabled && scan_probe && scan2_due_reg && scan_exhausted;
  wire scan_send = scan_live && scan_port_enabled && scan_slot_free &&
      (scan_start || (scan2_due_reg && !scan_off && !(scan_probe && scan_exhausted)));
  wire [ATTEMPT_W-1:0] scan_next_attempt = scan_probe ? scan2_attempt_reg + ATTEMPT_ONE :
      ATTEMPT_ONE;
  wire [DEST_INDEX_W-1:0] scan_dest = scan2_entry_reg[ENTRY_W-1:1];

  // ENTRY UPDATE
  // A row write goes before a reply, and a reply before the scan.
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (rst) begin
        state_reg[entry]   <= STATE_OFF;
        known_reg[entry]   <= 1'b0;
        static_reg[entry]  <= 1'b0;
        attempt_reg[entry] <= ATTEMPT_ZERO;
      end else if (row_touch[entry]) begin
        if (entry[0]) begin
          state_reg[entry]  <= standby_next_state;
          known_reg[entry]  <= standby_next_known;
          static_reg[entry] <= standby_next_static;
        end else begin
          state_reg[entry]  <= server_next_state;
          known_reg[entry]  <= server_next_known;
          static_reg[entry] <= server_next_static;
        end
      end else if (reply_hit[entry]) begin
        state_reg[entry] <= STATE_RESOLVED;
        known_reg[entry] <= 1'b1;
      end else if (scan2_entry_reg == entry[ENTRY_W-1:0]) begin
        if (scan_pause) begin
          state_reg[entry] <= STATE_START;
        end else if (scan_fail) begin
          state_reg[entry]   <= STATE_HOLD;
          known_reg[entry]   <= 1'b0;
          attempt_reg[entry] <= ATTEMPT_ZERO;
        end else if (scan_send) begin
          state_reg[entry]   <= STATE_PROBE;
          attempt_reg[entry] <= scan_next_attempt;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (row_touch[entry]) begin
        if (entry[0]) begin
          ip_reg[entry] <= row_standby_ip_reg;
          if (standby_static) begin
            mac_reg[entry] <= row_standby_mac_reg;
          end
        end else begin
          ip_reg[entry] <= row_server_ip_reg;
          if (server_write_mac) begin
            mac_reg[entry] <= server_next_mac;
          end
          if (server_swap) begin
            deadline_reg[entry] <= refresh_deadline_reg;
          end
        end
        port_reg[entry] <= row_port_reg;
      end else if (reply_hit[entry]) begin
        mac_reg[entry] <= reply_mac_reg;
        deadline_reg[entry] <= refresh_deadline_reg;
      end else if (scan2_entry_reg == entry[ENTRY_W-1:0]) begin
        if (scan_fail) begin
          deadline_reg[entry] <= refresh_deadline_reg;
        end else if (scan_send) begin
          deadline_reg[entry] <= retry_deadline_reg;
        end
      end
    end
  end

  // SERVER MAC UPDATES
  // A rotating pointer sends one pending update per cycle. The MAC is read when it is sent,
  // and a change in that cycle leaves the update pending, so the last MAC always goes out.
  // Resolved is held low until a newly known MAC has been sent.
  reg [DEST_INDEX_W-1:0] update_pointer_reg;
  reg update_valid_reg;
  reg [DEST_INDEX_W-1:0] update_dest_reg;
  reg [MAC_ADDR_W-1:0] update_mac_reg;
  reg [NUM_DESTS-1:0] resolved_reg;
  reg [NUM_DESTS-1:0] pending_set;
  reg [NUM_DESTS-1:0] stale_set;
  reg [NUM_DESTS-1:0] update_clear;
  integer dest;

  wire update_send = pending_reg[update_pointer_reg];

  always @* begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      pending_set[dest] = reply_hit[2*dest];
      stale_set[dest] = reply_hit[2*dest] && !known_reg[2*dest];
      update_clear[dest] = update_send && update_pointer_reg == dest[DEST_INDEX_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      if (rst) begin
        pending_reg[dest] <= 1'b0;
        stale_reg[dest]   <= 1'b0;
      end else if (row_touch[2*dest]) begin
        pending_reg[dest] <= server_next_pending && !(update_clear[dest] && server_same);
        stale_reg[dest]   <= server_next_stale && !(update_clear[dest] && server_same);
      end else if (pending_set[dest]) begin
        pending_reg[dest] <= 1'b1;
        stale_reg[dest]   <= stale_reg[dest] || stale_set[dest];
      end else if (update_clear[dest]) begin
        pending_reg[dest] <= 1'b0;
        stale_reg[dest]   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      update_pointer_reg <= {DEST_INDEX_W{1'b0}};
      update_valid_reg   <= 1'b0;
    end else begin
      update_pointer_reg <= update_pointer_reg + DEST_ONE;
      update_valid_reg   <= update_send;
    end
    update_dest_reg <= update_pointer_reg;
    update_mac_reg  <= mac_reg[{update_pointer_reg, 1'b0}];
  end

  always @(posedge clk) begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      if (rst) begin
        resolved_reg[dest] <= 1'b0;
      end else begin
        resolved_reg[dest] <= known_reg[2*dest] && !stale_reg[dest];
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
      reply_stat_reg   <= |reply_hit;
      fail_valid_reg   <= scan_fail;
    end
    fail_dest_reg <= scan_dest;
  end

  assign m_request_valid = scan_send ? ({{(PORTS - 1) {1'b0}}, 1'b1} << scan2_port_reg) :
      {PORTS{1'b0}};
  assign m_request_ip = scan2_ip_reg;
  assign m_mac_update_valid = update_valid_reg;
  assign m_mac_update_dest = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, update_dest_reg};
  assign m_mac_update_mac = update_mac_reg;
  assign m_dest_resolved = resolved_reg;
  assign m_stat_request = request_stat_reg;
  assign m_stat_reply = reply_stat_reg;
  assign m_err_arp_fail = fail_valid_reg;
  assign m_err_arp_fail_dest = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, fail_dest_reg};

endmodule
