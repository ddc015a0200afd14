// Intake and retransmit bucket model of the pop gating, with its check of m_dest_pop_allow.

// PARAMETERS
localparam int FRAME_MAX = 8940 + 98;  // one maximum frame
localparam int LEVEL_FLOOR = -(1 << 17);
localparam int SETTLE_CYCLES = 64;  // a bucket state must hold this long to be checked
localparam int LEVEL_MARGIN = 64;

// ROWS AND LEVELS
// The retransmit rate of each row and the effective intake rate of each destination are
// set by the test; the effective rate follows the row unless an override is set. The part
// levels are in units of 1/V byte, V the weight sum of the port's enabled destinations, and
// the port's spare in 1/256 byte.
int retx_rate_row[NUM_DESTS];
int intake_override[NUM_DESTS];  // negative: the row's rate
bit bucket_enable[NUM_DESTS];
int bucket_port[NUM_DESTS];
int bucket_weight[NUM_DESTS];
int bucket_burst[NUM_DESTS];
int bucket_retx_rate[NUM_DESTS];
longint intake_level[NUM_DESTS];
longint rate_level[NUM_DESTS];
longint retx_level[NUM_DESTS];  // the part
longint spare_level;
bit replay_kind[NUM_DESTS];  // the last pop or refill was of a replay
bit expired_kind[NUM_DESTS];  // an expiry came after the last pop of an expired frame
int allow_class[NUM_DESTS];  // 1 allowed, 0 held, 2 too close to call
int class_cycles[NUM_DESTS];
int last_pop_cycle[NUM_DESTS];
longint charge_weights[3];  // the enabled weight sum as the scheduler's charge sees it

// RECORDS
typedef struct {
  int cycle;
  int dest;
  int wire_bytes;
} pop_event_t;

pop_event_t pop_log[$];
int allow_checks_high = 0;
int allow_checks_low = 0;
int allow_errors = 0;
int grant_level_checks = 0;
int grant_level_errors = 0;
bit cut_valid_seen = 1'b0;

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
    bucket_weight[dest] = 1;
    bucket_burst[dest] = 16384;
    bucket_retx_rate[dest] = 3125;
    intake_level[dest] = 0;
    rate_level[dest] = 0;
    retx_level[dest] = 0;
    replay_kind[dest] = 1'b0;
    expired_kind[dest] = 1'b0;
    allow_class[dest] = 0;
    class_cycles[dest] = 0;
    last_pop_cycle[dest] = -100;
  end
  cut_valid_seen = 1'b0;
  spare_level = 0;
  charge_weights = '{0, 0, 0};
endfunction

function automatic longint take(longint level, int bytes);
  return (level - bytes < LEVEL_FLOOR) ? LEVEL_FLOOR : level - bytes;
endfunction

// Weight sum of the port's enabled destinations.
function automatic longint enabled_weights();
  longint sum = 0;
  foreach (bucket_enable[dest]) begin
    if (bucket_enable[dest] && bucket_port[dest] == PORT) sum += bucket_weight[dest];
  end
  return sum;
endfunction

// Part fill per microsecond and depth in units of 1/V byte, and the port's share in 1/256
// byte per microsecond.
function automatic longint port_share();
  return longint'(retx_share) * (rate_25g ? RATE_25G : RATE_10G);
endfunction

function automatic longint retx_fill(int dest);
  return (port_share() * bucket_weight[dest]) >> 8;
endfunction

localparam longint SPARE_DEPTH = longint'(FRAME_MAX) * 256;

function automatic longint retx_depth(int dest);
  return longint'(FRAME_MAX) * bucket_weight[dest];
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
// write, and a pop counts in its own cycle.
always @(posedge clk) begin
  if (rst) begin
    reset_buckets();
  end else begin
    // A pop is charged to its part unless the part was spent and the spare full, decided
    // on the levels before this cycle's tick, as the scheduler does.
    automatic bit part_owned = s_pop_valid && s_pop_dest < NUM_DESTS && s_pop_retries != 0 &&
        (retx_level[s_pop_dest] > -retx_depth(s_pop_dest) || spare_level < SPARE_DEPTH);
    if (cfg_dest_we && cfg_dest_index < NUM_DESTS) begin
      automatic int dest = cfg_dest_index;
      if (cfg_dest_enable && !bucket_enable[dest]) begin
        intake_level[dest] = cfg_dest_intake_burst;
        rate_level[dest] = FRAME_MAX;
        retx_level[dest] = longint'(FRAME_MAX) * cfg_dest_weight;
        replay_kind[dest] = 1'b0;
        expired_kind[dest] = 1'b0;
      end
      bucket_enable[dest] = cfg_dest_enable;
      bucket_port[dest]   = cfg_dest_port;
      bucket_weight[dest] = cfg_dest_weight;
      bucket_burst[dest]  = cfg_dest_intake_burst;
      // a lower burst cuts a fuller bucket back at once
      if (intake_level[dest] > bucket_burst[dest]) intake_level[dest] = bucket_burst[dest];
      bucket_retx_rate[dest] = cfg_dest_retx_rate;
    end

    // the scheduler's weight sum follows the rows two cycles late
    charge_weights[2] = charge_weights[1];
    charge_weights[1] = charge_weights[0];
    charge_weights[0] = enabled_weights();

    if (s_tick) begin
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        automatic int rate = s_dest_intake_rate[dest*16+:16];
        intake_level[dest] += rate;
        if (intake_level[dest] > bucket_burst[dest]) intake_level[dest] = bucket_burst[dest];
        rate_level[dest] += bucket_retx_rate[dest];
        if (rate_level[dest] > FRAME_MAX) rate_level[dest] = FRAME_MAX;
        retx_level[dest] += retx_fill(dest);
        if (retx_level[dest] > retx_depth(dest)) retx_level[dest] = retx_depth(dest);
      end
      spare_level += port_share();
      if (spare_level > SPARE_DEPTH) spare_level = SPARE_DEPTH;
    end

    if (s_cut_done_valid && s_cut_done_ok && s_cut_done_dest < NUM_DESTS) begin
      intake_level[s_cut_done_dest] =
          take(intake_level[s_cut_done_dest], s_cut_done_length + OVERHEAD);
    end

    // A new frame needs the intake bucket at zero or above, so it repays any overdraft
    // first. A tick may have reached the model a few cycles before the scheduler, and a
    // pop reaches the scheduler's bucket a cycle after the model's.
    if (m_cut_valid && !cut_valid_seen && m_cut_dest < NUM_DESTS &&
        cycle - last_pop_cycle[m_cut_dest] > 4) begin
      automatic int rate = s_dest_intake_rate[m_cut_dest*16+:16];
      grant_level_checks++;
      if (intake_level[m_cut_dest] < -(rate + LEVEL_MARGIN)) begin
        grant_level_errors++;
        if (grant_level_errors <= 5)
          fail($sformatf("grant to destination %0d with its intake bucket at %0d", m_cut_dest,
                         intake_level[m_cut_dest]));
      end
    end
    cut_valid_seen = m_cut_valid;

    if (s_pop_valid && s_pop_dest < NUM_DESTS && bucket_port[s_pop_dest] == PORT) begin
      automatic int dest = s_pop_dest;
      automatic int wire_bytes = s_pop_length + OVERHEAD;
      intake_level[dest] = take(intake_level[dest], wire_bytes);
      rate_level[dest] = take(rate_level[dest], wire_bytes);
      // only an expired frame that its own part let go is charged to the part
      if (part_owned) retx_level[dest] -= longint'(wire_bytes) * charge_weights[2];
      spare_level -= longint'(wire_bytes) * 256;
      if (spare_level < -4 * SPARE_DEPTH) spare_level = -4 * SPARE_DEPTH;
      replay_kind[dest] = s_pop_retries == 0;
      if (s_pop_retries != 0) expired_kind[dest] = 1'b0;
      last_pop_cycle[dest] = cycle;
    end
    if (s_pop_valid) pop_log.push_back('{cycle, s_pop_dest, s_pop_length + OVERHEAD});

    // An expiry of this port's destination gates its pops as expired frames until its next
    // pop of an expired frame, also one in the same cycle.
    if (s_expiry_valid && s_expiry_dest < NUM_DESTS && bucket_enable[s_expiry_dest] &&
        bucket_port[s_expiry_dest] == PORT) begin
      expired_kind[s_expiry_dest] = 1'b1;
    end

    // A refill of this port's destination fills its intake bucket after any pop or expiry of
    // its cycle, and its next pop is gated as a replay.
    if (s_refill_valid && s_refill_dest < NUM_DESTS && bucket_port[s_refill_dest] == PORT) begin
      intake_level[s_refill_dest] = bucket_burst[s_refill_dest];
      replay_kind[s_refill_dest] = 1'b1;
      expired_kind[s_refill_dest] = 1'b0;
    end

    // CHECK
    // A destination whose buckets have been clearly on one side of their thresholds, and
    // whose row has not changed, for SETTLE_CYCLES must show that state on the output. The
    // spare counts as full only at its depth and as empty a fill below it.
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      automatic int rate = s_dest_intake_rate[dest*16+:16];
      automatic int retx_rate = bucket_retx_rate[dest];
      automatic longint intake_margin = ((rate < FRAME_MAX) ? rate : FRAME_MAX) + LEVEL_MARGIN;
      automatic longint rate_margin = ((retx_rate < FRAME_MAX) ? retx_rate : FRAME_MAX) +
          LEVEL_MARGIN;
      automatic longint retx_margin = retx_fill(dest) + LEVEL_MARGIN * enabled_weights();
      automatic bit replay_rule = replay_kind[dest] && !expired_kind[dest];
      automatic longint threshold = replay_rule ? 0 : -FRAME_MAX + 1;
      automatic longint retx_threshold = -retx_depth(dest) + 1;
      automatic bit spare_full = spare_level >= SPARE_DEPTH;
      automatic bit spare_empty = spare_level < SPARE_DEPTH - port_share() - 256 * LEVEL_MARGIN;
      automatic bit part_open = retx_level[dest] >= retx_threshold + retx_margin;
      automatic bit part_held = retx_level[dest] < retx_threshold - retx_margin;
      automatic
      bit
      mapped = bucket_enable[dest] && bucket_port[dest] == PORT;
      automatic
      bit
      held = !mapped || intake_level[dest] < threshold - intake_margin ||
            rate_level[dest] < threshold - rate_margin ||
            (!replay_rule && part_held && spare_empty);
      automatic
      bit
      open = mapped && intake_level[dest] >= threshold + intake_margin &&
            rate_level[dest] >= threshold + rate_margin &&
            (replay_rule || part_open || spare_full);
      automatic int state = open ? 1 : (held ? 0 : 2);
      // a row write moves the weight sums, which the scheduler takes up to 40 cycles to follow
      if (cfg_dest_we) class_cycles[dest] = 0;
      if (state == allow_class[dest]) class_cycles[dest]++;
      else class_cycles[dest] = 0;
      allow_class[dest] = state;
      if (class_cycles[dest] >= SETTLE_CYCLES && state != 2 &&
            cycle - last_pop_cycle[dest] > 3) begin
        if (state == 1) allow_checks_high++;
        else allow_checks_low++;
        if (m_dest_pop_allow[dest] != (state == 1)) begin
          allow_errors++;
          if (allow_errors <= 5) begin
            fail($sformatf(
                 "pop allow of destination %0d is %0b, buckets %0d, %0d and %0d, spare %0d, replay rule %0b",
                 dest,
                 m_dest_pop_allow[dest],
                 intake_level[dest],
                 rate_level[dest],
                 retx_level[dest],
                 spare_level,
                 replay_rule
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
