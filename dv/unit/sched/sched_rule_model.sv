// Cycle model of the excess-rule scheduler, with the arithmetic of the planned hardware.
module sched_rule_model #(
    parameter int PORT = 0,
    parameter int NUM_DESTS = 32,
    parameter int CLK_MHZ = 533,
    parameter int QUEUE_WORDS = 576,
    parameter int QUEUE_FRAMES = 32
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    cfg_port_rate_25g,
    input  logic                    cfg_dest_we,
    input  logic [             4:0] cfg_dest_index,
    input  logic                    cfg_dest_enable,
    input  logic [             1:0] cfg_dest_port,
    input  logic [            15:0] cfg_dest_inv_weight,
    input  logic [            15:0] cfg_dest_intake_burst,
    input  logic [            15:0] cfg_dest_retx_rate,
    input  logic [NUM_DESTS*16-1:0] s_dest_intake_rate,
    input  logic [   NUM_DESTS-1:0] s_dest_ready,
    input  logic [   NUM_DESTS-1:0] s_dest_window_room,
    input  logic [   NUM_DESTS-1:0] s_dest_quota_room,
    input  logic [   NUM_DESTS-1:0] s_dest_resolved,
    input  logic [   NUM_DESTS-1:0] s_dest_halted,
    output logic                    m_cut_valid,
    input  logic                    m_cut_ready,
    output logic [             4:0] m_cut_dest,
    input  logic                    s_cut_done_valid,
    input  logic                    s_cut_done_ok,
    input  logic [             4:0] s_cut_done_dest,
    input  logic [            13:0] s_cut_done_length,
    input  logic                    s_queue_credit_valid,
    input  logic [             8:0] s_queue_credit_words,
    input  logic                    s_retx_sent_valid,
    input  logic [             4:0] s_retx_sent_dest,
    input  logic [            13:0] s_retx_sent_length,
    input  logic                    s_pop_valid,
    input  logic [             4:0] s_pop_dest,
    input  logic [            13:0] s_pop_length,
    input  logic                    s_tick,
    input  logic                    s_refill_valid,  // refills are not modelled
    input  logic [             4:0] s_refill_dest,
    output logic [   NUM_DESTS-1:0] m_dest_cut_busy,
    output logic [   NUM_DESTS-1:0] m_dest_pop_allow
);

  // PARAMETERS
  localparam int OVERHEAD = 98;
  localparam int WIRE_MAX = 8940 + OVERHEAD;
  localparam int HISTORY = 63;  // past entries, the candidate makes 64
  localparam int SUM_W = 20;  // byte sums of the history
  localparam int SUM_MAX = (1 << SUM_W) - 1;
  localparam int WEIGHT_SHIFT = 24;  // weight = ceil(2^24 / INV_WEIGHT)
  localparam int MANTISSA = 16;  // normalized weights, radix-4 digits
  localparam int STEPS = MANTISSA / 2;
  localparam int LINGER = 64;  // cycles a destination stays in the share set
  localparam int CONVERT_CYCLES = 27;  // serial weight divider per row
  localparam int WEIGHT_LAG = 7;  // weight tree, leading one and shift
  localparam int DECISION = 21;  // snapshot to grant
  localparam int RESTART = 3;  // grant to the first snapshot that holds it
  localparam int RESERVE_WORDS = 281;
  localparam int FRACTION = 14;
  localparam int LEVEL_MIN = -(1 << 17);

  // ROWS
  bit enable_row[NUM_DESTS];
  int port_row[NUM_DESTS];
  int inv_row[NUM_DESTS];
  int burst_row[NUM_DESTS];
  int retx_rate_row[NUM_DESTS];
  longint weight[NUM_DESTS];
  int convert_queue[$];
  int convert_left;

  // HISTORY RING AND SUMS
  typedef struct {
    int dest;
    int wire_bytes;
    bit empty;  // a refused cut, no frame
  } entry_t;

  typedef struct {
    bit grant;
    bit refused;
    int dest;
    int wire_bytes;
    int delta;
  } event_t;

  entry_t ring[$];  // oldest first
  int real_entries;  // entries that are frames
  longint ring_serial;  // entries pushed so far
  int sum_bytes[NUM_DESTS];  // B
  int joined_bytes[NUM_DESTS];  // J
  int estimate[NUM_DESTS];  // last new-frame wire length, zero before the first
  longint pending_serial[NUM_DESTS];  // ring entry of the cut in flight, -1 none
  int pending_estimate[NUM_DESTS];
  event_t events[$];

  // SHARE SET
  int linger_count[NUM_DESTS];
  bit [NUM_DESTS-1:0] member;
  bit [NUM_DESTS-1:0] member_delay[$];
  longint weight_delay[$][NUM_DESTS];

  // BUCKETS, CREDITS AND CUTS
  longint port_level;
  int intake_level[NUM_DESTS];
  int retx_level[NUM_DESTS];
  bit turn_cut[NUM_DESTS];
  bit [NUM_DESTS-1:0] busy;
  int free_words;
  int free_frames;
  int credit_words_delay[2];
  bit credit_valid_delay[2];
  bit cut_valid;
  int cut_dest;

  // DECISIONS IN FLIGHT
  typedef struct {
    longint launch;
    longint generation;
    int dest;
    bit valid;
  } decision_t;

  decision_t decisions[$];
  decision_t result;
  longint generation;
  longint cycle;
  longint last_launch;
  longint restart_at;

  // STATISTICS
  int grants_made;
  int decisions_launched;
  int decisions_stale;
  int grant_gap_min;
  longint last_grant_cycle;

  // ARITHMETIC
  function automatic int msb(longint value);
    int position = 0;
    for (int bit_index = 0; bit_index < 40; bit_index++) if (value[bit_index]) position = bit_index;
    return position;
  endfunction

  // Shift to a MANTISSA-bit mantissa with the leading one of the total at the top. Bits
  // shifted out are ORed into bit 0, so a nonzero weight never becomes zero.
  function automatic longint normalize(longint value, int top);
    int shift = top - (MANTISSA - 1);
    if (shift <= 0) return value << (-shift);
    return (value >> shift) | longint'((value & ((longint'(1) << shift) - 1)) != 0);
  endfunction

  // Radix-4 shift and add, least significant digit first, two bits dropped per step.
  function automatic longint scale(longint mantissa, longint bytes);
    longint accumulator = 0;
    for (int step = 0; step < STEPS; step++) begin
      longint digit = (mantissa >> (2 * step)) & 3;
      accumulator = (accumulator + digit * bytes) >> 2;
    end
    return accumulator;
  endfunction

  function automatic int weight_of(int inv);
    return int'(((longint'(1) << WEIGHT_SHIFT) + inv - 1) / inv);
  endfunction

  function automatic bit wants_cut(int dest);
    return s_dest_ready[dest] && s_dest_window_room[dest] && s_dest_quota_room[dest] &&
        s_dest_resolved[dest] && !s_dest_halted[dest] && enable_row[dest] && port_row[dest] == PORT;
  endfunction

  function automatic bit eligible(int dest);
    return wants_cut(dest) && intake_level[dest] >= 0 && !busy[dest];
  endfunction

  // The decision of one snapshot: every eligible destination's excess, scaled by the
  // normalized weight total, and the smallest wins.
  function automatic int decide(bit [NUM_DESTS-1:0] candidates, bit [NUM_DESTS-1:0] share_set,
                                longint weights[NUM_DESTS]);
    longint total_weight = 0;
    longint set_bytes = 0;
    longint total_mantissa;
    int top;
    int best = -1;
    longint best_key = 0;
    foreach (weights[dest]) if (share_set[dest]) total_weight += weights[dest];
    for (int dest = 0; dest < NUM_DESTS; dest++) if (member[dest]) set_bytes += sum_bytes[dest];
    if (total_weight == 0) total_weight = 1;
    top = msb(total_weight);
    total_mantissa = normalize(total_weight, top);
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      if (candidates[dest]) begin
        longint own = sum_bytes[dest] + estimate[dest];
        longint base = ((set_bytes <= joined_bytes[dest]) ? set_bytes : joined_bytes[dest]) +
            estimate[dest];
        longint key = scale(total_mantissa, own) - scale(normalize(weights[dest], top), base);
        if (best < 0 || key < best_key) begin
          best = dest;
          best_key = key;
        end
      end
    end
    return best;
  endfunction

  // HISTORY UPDATES
  // One event per cycle, grants first. A push drops the oldest entry once the ring is full.
  function automatic void apply_event(event_t item);
    if (item.wire_bytes >= 0) begin
      entry_t entry;
      entry.dest = item.dest;
      entry.wire_bytes = item.wire_bytes;
      if (real_entries == HISTORY) begin
        bit evicted;
        entry_t oldest;
        longint serial;
        evicted = 1'b0;
        while (!evicted) begin
          oldest = ring.pop_front();
          serial = ring_serial - ring.size() - 1;
          if (!oldest.empty) begin
            sum_bytes[oldest.dest] -= oldest.wire_bytes;
            real_entries--;
            evicted = 1'b1;
          end
          if (pending_serial[oldest.dest] == serial) pending_serial[oldest.dest] = -1;
        end
      end
      entry.empty = 1'b0;
      ring.push_back(entry);
      real_entries++;
      if (item.grant) pending_serial[item.dest] = ring_serial;
      ring_serial++;
      sum_bytes[item.dest] += item.wire_bytes;
      if (member[item.dest]) begin
        foreach (joined_bytes[dest]) begin
          if (member[dest]) joined_bytes[dest] = (joined_bytes[dest] + item.wire_bytes > SUM_MAX) ?
              SUM_MAX : joined_bytes[dest] + item.wire_bytes;
        end
      end
    end else begin
      // correction of a granted entry by the cut result
      if (pending_serial[item.dest] >= 0) begin
        int index = int'(pending_serial[item.dest] - (ring_serial - ring.size()));
        ring[index].wire_bytes += item.delta;
        if (item.refused) begin
          ring[index].empty = 1'b1;
          real_entries--;
        end
        sum_bytes[item.dest] += item.delta;
        if (member[item.dest]) begin
          foreach (joined_bytes[dest]) begin
            if (member[dest]) begin
              joined_bytes[dest] += item.delta;
              if (joined_bytes[dest] < 0) joined_bytes[dest] = 0;
              if (joined_bytes[dest] > SUM_MAX) joined_bytes[dest] = SUM_MAX;
            end
          end
        end
        pending_serial[item.dest] = -1;
      end
    end
  endfunction

  function automatic void reset_state();
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      enable_row[dest] = 1'b0;
      port_row[dest] = 0;
      inv_row[dest] = 256;
      burst_row[dest] = 16384;
      retx_rate_row[dest] = 3125;
      weight[dest] = weight_of(256);
      sum_bytes[dest] = 0;
      joined_bytes[dest] = 0;
      estimate[dest] = 0;
      pending_serial[dest] = -1;
      linger_count[dest] = 0;
      intake_level[dest] = 0;
      retx_level[dest] = 0;
      turn_cut[dest] = 1'b0;
    end
    convert_queue.delete();
    convert_left = 0;
    ring.delete();
    ring_serial = 0;
    real_entries = 0;
    events.delete();
    member = '0;
    member_delay.delete();
    weight_delay.delete();
    port_level = 0;
    busy = '0;
    free_words = QUEUE_WORDS;
    free_frames = QUEUE_FRAMES;
    credit_valid_delay = '{0, 0};
    credit_words_delay = '{0, 0};
    cut_valid = 1'b0;
    cut_dest = 0;
    decisions.delete();
    result.valid = 1'b0;
    generation = 0;
    last_launch = -100;
    restart_at = 0;
  endfunction

  initial begin
    grants_made = 0;
    decisions_launched = 0;
    decisions_stale = 0;
    grant_gap_min = 1 << 30;
    last_grant_cycle = -1;
    cycle = 0;
    reset_state();
  end

  // CYCLE
  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      reset_state();
    end else begin
      automatic longint fill = ((longint'(cfg_port_rate_25g ? 3125 : 1250) << FRACTION) + CLK_MHZ / 2) /
          CLK_MHZ;
      automatic bit grant = 1'b0;

      // TICK
      if (s_tick) begin
        for (int dest = 0; dest < NUM_DESTS; dest++) begin
          automatic int rate = s_dest_intake_rate[dest*16+:16];
          intake_level[dest] = (intake_level[dest] + rate > burst_row[dest]) ? burst_row[dest] :
              intake_level[dest] + rate;
          retx_level[dest] = (retx_level[dest] + retx_rate_row[dest] > WIRE_MAX) ? WIRE_MAX :
              retx_level[dest] + retx_rate_row[dest];
        end
      end

      // POPS
      if (s_pop_valid && s_pop_dest < NUM_DESTS) begin
        automatic int dest = s_pop_dest;
        automatic int wire_bytes = s_pop_length + OVERHEAD;
        intake_level[dest] = (intake_level[dest] - wire_bytes < LEVEL_MIN) ? LEVEL_MIN :
            intake_level[dest] - wire_bytes;
        retx_level[dest] = (retx_level[dest] - wire_bytes < LEVEL_MIN) ? LEVEL_MIN :
            retx_level[dest] - wire_bytes;
        if (wants_cut(dest)) turn_cut[dest] = 1'b1;
      end

      // CUT RESULTS
      if (s_cut_done_valid && s_cut_done_dest < NUM_DESTS) begin
        automatic int dest = s_cut_done_dest;
        automatic event_t item;
        automatic int wire_bytes = s_cut_done_ok ? s_cut_done_length + OVERHEAD : 0;
        busy[dest] = 1'b0;
        item.grant = 1'b0;
        item.refused = !s_cut_done_ok;
        item.dest = dest;
        item.wire_bytes = -1;
        item.delta = wire_bytes - pending_estimate[dest];
        events.push_back(item);
        port_level -= longint'(item.delta) << FRACTION;
        if (s_cut_done_ok) begin
          estimate[dest] = wire_bytes;
          intake_level[dest] = (intake_level[dest] - wire_bytes < LEVEL_MIN) ? LEVEL_MIN :
              intake_level[dest] - wire_bytes;
          free_words += RESERVE_WORDS - 1 - (s_cut_done_length + 31) / 32;
        end else begin
          free_words += RESERVE_WORDS;
          free_frames += 1;
        end
      end

      // RETRANSMISSIONS SENT
      if (s_retx_sent_valid && s_retx_sent_dest < NUM_DESTS) begin
        automatic event_t item;
        item.grant = 1'b0;
        item.refused = 1'b0;
        item.dest = s_retx_sent_dest;
        item.wire_bytes = s_retx_sent_length + OVERHEAD;
        item.delta = 0;
        events.push_back(item);
        port_level -= longint'(item.wire_bytes) << FRACTION;
      end

      // QUEUE CREDITS, TWO CYCLES LATE
      if (credit_valid_delay[1]) begin
        free_words += credit_words_delay[1];
        free_frames += 1;
      end
      credit_valid_delay[1] = credit_valid_delay[0];
      credit_words_delay[1] = credit_words_delay[0];
      credit_valid_delay[0] = s_queue_credit_valid;
      credit_words_delay[0] = s_queue_credit_words;

      // PORT BUCKET
      port_level += fill;
      if (port_level > (longint'(WIRE_MAX) << FRACTION))
        port_level = longint'(WIRE_MAX) << FRACTION;

      // SHARE SET
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        if (eligible(dest) || busy[dest]) linger_count[dest] = LINGER;
        else if (linger_count[dest] > 0) linger_count[dest]--;
        member[dest] = linger_count[dest] > 0;
        if (!member[dest]) joined_bytes[dest] = 0;
        if (!wants_cut(dest)) turn_cut[dest] = 1'b0;
      end
      member_delay.push_back(member);
      weight_delay.push_back(weight);
      if (member_delay.size() > WEIGHT_LAG) begin
        void'(member_delay.pop_front());
        void'(weight_delay.pop_front());
      end

      // GRANT
      // A result counts only if no grant came after its snapshot, and its winner must still
      // be eligible.
      while (decisions.size() > 0 && decisions[0].launch + DECISION <= cycle) begin
        automatic decision_t done = decisions.pop_front();
        if (done.generation == generation) result = done;
        else decisions_stale++;
      end
      if (result.valid && result.generation == generation && result.dest >= 0 &&
          eligible(result.dest) && port_level >= 0 && free_words >= RESERVE_WORDS &&
          free_frames >= 1 && !cut_valid) begin
        automatic event_t item;
        automatic int dest = result.dest;
        grant = 1'b1;
        generation++;
        result.valid = 1'b0;
        restart_at = cycle + RESTART;
        busy[dest] = 1'b1;
        turn_cut[dest] = 1'b0;
        pending_estimate[dest] = estimate[dest];
        port_level -= longint'(estimate[dest]) << FRACTION;
        free_words -= RESERVE_WORDS;
        free_frames -= 1;
        cut_valid = 1'b1;
        cut_dest = dest;
        item.grant = 1'b1;
        item.refused = 1'b0;
        item.dest = dest;
        item.wire_bytes = estimate[dest];
        item.delta = 0;
        events.push_front(item);
        grants_made++;
        if (last_grant_cycle >= 0 && cycle - last_grant_cycle < grant_gap_min)
          grant_gap_min = int'(cycle - last_grant_cycle);
        last_grant_cycle = cycle;
      end else if (cut_valid && m_cut_ready) begin
        cut_valid = 1'b0;
      end

      // ONE HISTORY EVENT PER CYCLE
      if (events.size() > 0 && !grant) apply_event(events.pop_front());

      // LAUNCH
      // The multipliers take a new snapshot every STEPS cycles, and a grant restarts them
      // once its history entry is in.
      if (cycle >= restart_at && (cycle == restart_at || cycle - last_launch >= STEPS)) begin
        automatic decision_t launch;
        bit [NUM_DESTS-1:0] candidates;
        for (int dest = 0; dest < NUM_DESTS; dest++) candidates[dest] = eligible(dest);
        launch.launch = cycle;
        launch.generation = generation;
        launch.dest = decide(candidates, member_delay[0], weight_delay[0]);
        launch.valid = launch.dest >= 0;
        decisions.push_back(launch);
        decisions_launched++;
        last_launch = cycle;
      end

      // ROW WRITES AND WEIGHT CONVERSION
      // A row written in the ended cycle applies from the next one.
      if (cfg_dest_we && cfg_dest_index < NUM_DESTS) begin
        automatic int dest = cfg_dest_index;
        if (cfg_dest_enable && !enable_row[dest]) begin
          intake_level[dest] = cfg_dest_intake_burst;
          retx_level[dest] = WIRE_MAX;
        end
        enable_row[dest] = cfg_dest_enable;
        port_row[dest] = cfg_dest_port;
        burst_row[dest] = cfg_dest_intake_burst;
        retx_rate_row[dest] = cfg_dest_retx_rate;
        if (inv_row[dest] != cfg_dest_inv_weight) begin
          inv_row[dest] = cfg_dest_inv_weight;
          convert_queue.push_back(dest);
        end
      end
      if (convert_left > 0) begin
        convert_left--;
        if (convert_left == 0) begin
          automatic int dest = convert_queue.pop_front();
          weight[dest] = weight_of(inv_row[dest]);
        end
      end else if (convert_queue.size() > 0) begin
        convert_left = CONVERT_CYCLES;
      end
    end

    m_cut_valid <= cut_valid && !rst;
    m_cut_dest <= cut_dest;
    m_dest_cut_busy <= busy;
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      m_dest_pop_allow[dest] <= !rst && enable_row[dest] && port_row[dest] == PORT &&
          retx_level[dest] >= 0 && intake_level[dest] >= 0 && !turn_cut[dest];
    end
  end

endmodule
