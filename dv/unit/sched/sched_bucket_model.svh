// Intake and retransmit bucket model of the pop gating, with its check of m_dest_pop_allow.

// PARAMETERS
localparam int RETX_DEPTH = 8940 + 98;  // one maximum frame
localparam int LEVEL_FLOOR = -(1 << 17);
localparam int SETTLE_CYCLES = 64;  // a bucket state must hold this long to be checked
localparam int LEVEL_MARGIN = 64;
localparam int TURN_MAX = 7;

// ROWS AND LEVELS
// The retransmit rate of each row and the effective intake rate of each destination are
// set by the test; the effective rate follows the row unless an override is set.
int retx_rate_row[NUM_DESTS];
int intake_override[NUM_DESTS];  // negative: the row's rate
bit bucket_enable[NUM_DESTS];
int bucket_port[NUM_DESTS];
int bucket_burst[NUM_DESTS];
int bucket_retx_rate[NUM_DESTS];
longint intake_level[NUM_DESTS];
longint retx_level[NUM_DESTS];
int owed_cuts[NUM_DESTS];  // cuts owed before the next pop, up to TURN_MAX
int allow_class[NUM_DESTS];  // 1 allowed, 0 held, 2 too close to call
int class_cycles[NUM_DESTS];
int last_pop_cycle[NUM_DESTS];
bit cut_valid_seen = 1'b0;

// RECORDS
typedef struct {
  int cycle;
  int dest;
  int wire_bytes;
} pop_event_t;

pop_event_t pop_log[$];
int rise_log[NUM_DESTS][$];  // cycles in which a cut request of the destination rose
int allow_checks_high = 0;
int allow_checks_low = 0;
int allow_errors = 0;

assign cfg_dest_retx_rate = retx_rate_row[cfg_dest_index];

always @(posedge clk) begin
  for (int dest = 0; dest < NUM_DESTS; dest++) begin
    s_dest_intake_rate[dest*16+:16] <=
          (intake_override[dest] >= 0) ? intake_override[dest] : cfg_rate[dest];
  end
end

function automatic void reset_buckets();
  foreach (bucket_enable[dest]) begin
    bucket_enable[dest] = 1'b0;
    bucket_port[dest] = 0;
    bucket_burst[dest] = 16384;
    bucket_retx_rate[dest] = 3125;
    intake_level[dest] = 0;
    retx_level[dest] = 0;
    owed_cuts[dest] = 0;
    allow_class[dest] = 0;
    class_cycles[dest] = 0;
    last_pop_cycle[dest] = -100;
  end
  cut_valid_seen = 1'b0;
endfunction

function automatic bit bucket_wants(int dest);
  return s_dest_ready[dest] && s_dest_window_room[dest] && s_dest_quota_room[dest] &&
        s_dest_resolved[dest] && !s_dest_halted[dest] && bucket_enable[dest] &&
        bucket_port[dest] == PORT;
endfunction

function automatic longint take(longint level, int bytes);
  return (level - bytes < LEVEL_FLOOR) ? LEVEL_FLOOR : level - bytes;
endfunction

initial begin
  foreach (retx_rate_row[dest]) begin
    retx_rate_row[dest]   = RATE_25G;
    intake_override[dest] = -1;
  end
  reset_buckets();
end

// MODEL
// Reads the values of the cycle that just ended. A row applies at the edge that ends its
// write, a pop and a cut request count in their own cycle, and a pop in the cycle in
// which its destination's cut request rises counts as after that cut.
always @(posedge clk) begin
  if (rst) begin
    reset_buckets();
  end else begin
    if (cfg_dest_we && cfg_dest_index < NUM_DESTS) begin
      automatic int dest = cfg_dest_index;
      if (cfg_dest_enable && !bucket_enable[dest]) begin
        intake_level[dest] = cfg_dest_intake_burst;
        retx_level[dest] = RETX_DEPTH;
        owed_cuts[dest] = 0;
      end
      bucket_enable[dest] = cfg_dest_enable;
      bucket_port[dest]   = cfg_dest_port;
      bucket_burst[dest]  = cfg_dest_intake_burst;
      // a lower burst cuts a fuller bucket back at once
      if (intake_level[dest] > bucket_burst[dest]) intake_level[dest] = bucket_burst[dest];
      bucket_retx_rate[dest] = cfg_dest_retx_rate;
    end

    if (s_tick) begin
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        automatic int rate = s_dest_intake_rate[dest*16+:16];
        intake_level[dest] += rate;
        if (intake_level[dest] > bucket_burst[dest]) intake_level[dest] = bucket_burst[dest];
        retx_level[dest] += bucket_retx_rate[dest];
        if (retx_level[dest] > RETX_DEPTH || bucket_retx_rate[dest] == 0)
          retx_level[dest] = RETX_DEPTH;
      end
    end

    if (s_cut_done_valid && s_cut_done_ok && s_cut_done_dest < NUM_DESTS) begin
      intake_level[s_cut_done_dest] =
          take(intake_level[s_cut_done_dest], s_cut_done_length + OVERHEAD);
    end

    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      if (!bucket_wants(dest)) owed_cuts[dest] = 0;
    end

    if (m_cut_valid && !cut_valid_seen && m_cut_dest < NUM_DESTS) begin
      if (owed_cuts[m_cut_dest] > 0) owed_cuts[m_cut_dest]--;
      rise_log[m_cut_dest].push_back(cycle);
    end
    cut_valid_seen = m_cut_valid;

    if (s_pop_valid && s_pop_dest < NUM_DESTS && bucket_port[s_pop_dest] == PORT) begin
      automatic int dest = s_pop_dest;
      automatic int wire_bytes = s_pop_length + OVERHEAD;
      intake_level[dest] = take(intake_level[dest], wire_bytes);
      if (bucket_retx_rate[dest] != 0) retx_level[dest] = take(retx_level[dest], wire_bytes);
      if (bucket_wants(dest) && owed_cuts[dest] < TURN_MAX) owed_cuts[dest]++;
      last_pop_cycle[dest] = cycle;
    end
    if (s_pop_valid) pop_log.push_back('{cycle, s_pop_dest, s_pop_length + OVERHEAD});

    // A refill of this port's destination fills its intake bucket after any pop of its cycle.
    if (s_refill_valid && s_refill_dest < NUM_DESTS && bucket_port[s_refill_dest] == PORT)
      intake_level[s_refill_dest] = bucket_burst[s_refill_dest];

    // CHECK
    // A destination whose buckets have been clearly on one side of zero, and whose turn
    // and row have not changed, for SETTLE_CYCLES must show that state on the output.
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      automatic int rate = s_dest_intake_rate[dest*16+:16];
      automatic int intake_margin = ((rate < RETX_DEPTH) ? rate : RETX_DEPTH) + LEVEL_MARGIN;
      automatic
      int
      retx_margin = ((bucket_retx_rate[dest] < RETX_DEPTH) ?
            bucket_retx_rate[dest] : RETX_DEPTH) + LEVEL_MARGIN;
      automatic bit limited = bucket_retx_rate[dest] != 0;
      automatic
      bit
      held = !bucket_enable[dest] || bucket_port[dest] != PORT ||
            owed_cuts[dest] != 0 || intake_level[dest] < -intake_margin ||
            (limited && retx_level[dest] < -retx_margin);
      automatic
      bit
      open = bucket_enable[dest] && bucket_port[dest] == PORT &&
            owed_cuts[dest] == 0 && intake_level[dest] >= intake_margin &&
            (!limited || retx_level[dest] >= retx_margin);
      automatic int state = open ? 1 : (held ? 0 : 2);
      if (state == allow_class[dest]) class_cycles[dest]++;
      else class_cycles[dest] = 0;
      allow_class[dest] = state;
      if (class_cycles[dest] >= SETTLE_CYCLES && state != 2 &&
            cycle - last_pop_cycle[dest] > 2) begin
        if (state == 1) allow_checks_high++;
        else allow_checks_low++;
        if (m_dest_pop_allow[dest] != (state == 1)) begin
          allow_errors++;
          if (allow_errors <= 5) begin
            fail($sformatf(
                 "pop allow of destination %0d is %0b, buckets %0d and %0d, %0d cuts owed",
                 dest,
                 m_dest_pop_allow[dest],
                 intake_level[dest],
                 retx_level[dest],
                 owed_cuts[dest]
                 ));
          end
        end
      end
    end
  end
end

// Wire bytes of a destination's pops in [from, to).
function automatic longint pop_bytes(int dest, int from, int to);
  longint bytes = 0;
  foreach (pop_log[index]) begin
    if (pop_log[index].dest == dest && pop_log[index].cycle >= from && pop_log[index].cycle < to)
      bytes += pop_log[index].wire_bytes;
  end
  return bytes;
endfunction

// Wire bytes of a destination's cut frames granted in [from, to).
function automatic longint cut_bytes(int dest, int from, int to);
  longint bytes = 0;
  foreach (grants[index]) begin
    if (grants[index].dest == dest && grants[index].ok && grants[index].cycle >= from &&
          grants[index].cycle < to)
      bytes += grants[index].wire_bytes;
  end
  return bytes;
endfunction
