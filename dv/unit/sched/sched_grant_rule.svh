  // ROW WEIGHT ENCODING
  // Rows carry WEIGHT.WEIGHT (1 to 255).
`define SCHED_ROW_WEIGHT(weight) (weight)
`define SCHED_PORT_WEIGHT cfg_dest_weight

  // RULE PARAMETERS
  localparam int RULE_HISTORY = 63;
  localparam int RULE_FIRST_FRAME = 9038;  // next frame while the port has sent none
  localparam longint RULE_WAIT_LIMIT = (64'd1 << 27) - 1;  // S_d from 2^27 up
  localparam longint RULE_SHARE_LIMIT = (64'd1 << 31) - 1;  // Q_d
  localparam int RULE_STALE = 24;  // the specification's age of the inputs of a grant
  localparam int RULE_MARGIN = 3;  // port registers between the testbench and the rule

  typedef struct {
    int dest;
    int wire_bytes;
    int cycle;
    int phase;
  } rule_frame_t;

  // GRANT RULE
  // The history of the port's last 63 committed frames and the bytes of each destination in
  // it, the bytes of the port since each destination's last frame, the last frames, and the
  // choice among eligible destinations by the excess
  // ((B + f) x W) >> 2 - min(((max(H, S) + f) x w) >> 2, 2^31 - 1).
  class grant_rule;
    int     history_dest [$];
    int     history_bytes[$];
    longint held         [NUM_DESTS];
    longint total;
    longint since        [NUM_DESTS];  // modulo 2^32
    int     last_frame   [NUM_DESTS];
    bit     has_frame    [NUM_DESTS];
    int     port_last;  // -1 before the port's first frame

    function new();
      clear();
    endfunction

    function void clear();
      history_dest.delete();
      history_bytes.delete();
      total = 0;
      port_last = -1;
      foreach (held[dest]) begin
        held[dest] = 0;
        since[dest] = 0;
        last_frame[dest] = 0;
        has_frame[dest] = 1'b0;
      end
    endfunction

    function void commit(int dest, int wire_bytes);
      history_dest.push_back(dest);
      history_bytes.push_back(wire_bytes);
      held[dest] += wire_bytes;
      total += wire_bytes;
      if (history_dest.size() > RULE_HISTORY) begin
        held[history_dest[0]] -= history_bytes[0];
        total -= history_bytes[0];
        void'(history_dest.pop_front());
        void'(history_bytes.pop_front());
      end
      foreach (since[other]) since[other] = (since[other] + wire_bytes) & 64'hffff_ffff;
      since[dest] = 0;
      last_frame[dest] = wire_bytes;
      has_frame[dest] = 1'b1;
      port_last = wire_bytes;
    endfunction

    function longint next_frame(int dest);
      if (has_frame[dest]) return last_frame[dest];
      if (port_last >= 0) return port_last;
      return RULE_FIRST_FRAME;
    endfunction

    function longint wait_bytes(int dest);
      return (since[dest] > RULE_WAIT_LIMIT) ? RULE_WAIT_LIMIT : since[dest];
    endfunction

    // H: the history and the next frame of every destination with a cut in flight.
    function longint history_bytes_in_flight(input bit [NUM_DESTS-1:0] in_flight);
      longint bytes = total;
      for (int dest = 0; dest < NUM_DESTS; dest++) if (in_flight[dest]) bytes += next_frame(dest);
      return bytes;
    endfunction

    function longint excess(int dest, int weight, int weight_sum, longint port_bytes);
      longint next = next_frame(dest);
      longint waited = wait_bytes(dest);
      longint base = (waited > port_bytes) ? waited : port_bytes;
      longint above = ((held[dest] + next) * weight_sum) >>> 2;
      longint share = ((base + next) * weight) >>> 2;
      if (share > RULE_SHARE_LIMIT) share = RULE_SHARE_LIMIT;
      return above - share;
    endfunction

    function int weight_sum(const ref int weights[NUM_DESTS], input bit [NUM_DESTS-1:0] backlogged);
      int sum = 0;
      for (int dest = 0; dest < NUM_DESTS; dest++) if (backlogged[dest]) sum += weights[dest];
      return sum;
    endfunction

    // The eligible destination with the smallest excess, the lowest number on a tie, or -1.
    function int pick(const ref int weights[NUM_DESTS], input bit [NUM_DESTS-1:0] backlogged,
                      input bit [NUM_DESTS-1:0] eligible, input bit [NUM_DESTS-1:0] in_flight);
      int sum = weight_sum(weights, backlogged);
      longint port_bytes = history_bytes_in_flight(in_flight);
      int best = -1;
      longint best_excess = 0;
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        longint value;
        if (!eligible[dest]) continue;
        value = excess(dest, weights[dest], sum, port_bytes);
        if (best < 0 || value < best_excess) begin
          best = dest;
          best_excess = value;
        end
      end
      return best;
    endfunction
  endclass

  // IDEAL SCHEDULE
  // The rule on its own: every destination always eligible, each cut committed before the
  // next decision, lengths from the event mix. Used for the rule's own figures.
  function automatic void ideal_schedule(int dests[$], int weights[$], int count,
                                         output rule_frame_t frames[$]);
    grant_rule rule = new();
    dest_streams feed[NUM_DESTS];
    int row[NUM_DESTS];
    bit [NUM_DESTS-1:0] set = '0;
    frames.delete();
    foreach (row[dest]) row[dest] = 0;
    foreach (dests[index]) begin
      feed[dests[index]] = new();
      row[dests[index]] = weights[index];
      set[dests[index]] = 1'b1;
    end
    for (int index = 0; index < count; index++) begin
      rule_frame_t frame;
      frame.dest = rule.pick(row, set, set, '0);
      frame.wire_bytes = feed[frame.dest].next_length() + OVERHEAD;
      frame.cycle = index;
      frame.phase = 0;
      rule.commit(frame.dest, frame.wire_bytes);
      frames.push_back(frame);
    end
  endfunction

  // 64-FRAME WINDOWS
  // Each destination's wire bytes in every run of 64 frames against its weighted share of
  // the run's bytes. Runs from the frame first_start on are measured.
  function automatic void window_deviation(const ref rule_frame_t frames[$], input int dests[$],
                                           input int weights[$], input int first_start,
                                           output real over, output real under,
                                           output int windows);
    int weight_sum = 0;
    longint bytes[$];
    longint total = 0;
    over = 0.0;
    under = 0.0;
    windows = 0;
    foreach (weights[index]) weight_sum += weights[index];
    foreach (dests[index]) bytes.push_back(0);
    for (int index = 0; index < frames.size(); index++) begin
      total += frames[index].wire_bytes;
      foreach (dests[slot]) if (frames[index].dest == dests[slot]) bytes[slot] += frames[index].wire_bytes;
      if (index >= 64) begin
        total -= frames[index-64].wire_bytes;
        foreach (dests[slot]) begin
          if (frames[index-64].dest == dests[slot]) bytes[slot] -= frames[index-64].wire_bytes;
        end
      end
      if (index >= 63 + first_start) begin
        windows++;
        foreach (dests[slot]) begin
          real off = real'(bytes[slot]) - real'(total) * real'(weights[slot]) / real'(weight_sum);
          if (off > over) over = off;
          if (off < under) under = off;
        end
      end
    end
  endfunction

  // GRANT GAPS
  // The most frames of the port that a destination saw between two of its own, counting
  // the run before its first and after its last, and its own frames.
  function automatic void grant_gaps(const ref rule_frame_t frames[$], input int dests[$],
                                     output int gaps[$], output int counts[$]);
    gaps.delete();
    counts.delete();
    foreach (dests[slot]) begin
      int last = -1;
      int gap = 0;
      int count = 0;
      foreach (frames[index]) begin
        if (frames[index].dest != dests[slot]) continue;
        if (index - last - 1 > gap) gap = index - last - 1;
        last = index;
        count++;
      end
      if (frames.size() - last - 1 > gap) gap = frames.size() - last - 1;
      gaps.push_back(gap);
      counts.push_back(count);
    end
  endfunction

  // GRANT CHECK
  // The rule's inputs as the scheduler sees them at its ports, rebuilt every cycle. A grant
  // is compared with the rule when no input changed in the cycles before it that the
  // specification lets the grant lag behind.
  grant_rule          rule = new();
  bit                 rule_enable     [NUM_DESTS];
  int                 rule_port       [NUM_DESTS];
  int                 rule_weight     [NUM_DESTS];
  bit                 rule_in_flight  [NUM_DESTS];
  bit [NUM_DESTS-1:0] rule_backlogged = '0;
  bit [NUM_DESTS-1:0] rule_eligible = '0;
  int                 rule_cycle = 0;
  int                 rule_changed = 0;  // last cycle in which an input of the rule changed
  bit                 rule_valid_last = 1'b0;
  bit                 rule_taken_last = 1'b0;
  int                 rule_request_dest = 0;
  int                 rule_compared = 0;
  int                 rule_skipped = 0;
  int                 rule_mismatches = 0;
  rule_frame_t        rule_commits    [$];
  rule_frame_t        rule_grants     [$];  // cycle -1 when the grant was not compared
  int                 rule_phase_commits[int];  // committed frames per phase
  int                 rule_miss_phase [$];  // phase and number in the phase of each mismatch
  int                 rule_miss_number[$];

  function automatic void rule_clear();
    rule.clear();
    foreach (rule_enable[dest]) begin
      rule_enable[dest] = 1'b0;
      rule_port[dest] = 0;
      rule_weight[dest] = 0;
      rule_in_flight[dest] = 1'b0;
    end
    rule_backlogged = '0;
    rule_eligible = '0;
    rule_valid_last = 1'b0;
    rule_taken_last = 1'b0;
    rule_changed = rule_cycle;
  endfunction

  function automatic int phase_grant_number(int which);
    int count = 0;
    foreach (rule_grants[index]) if (rule_grants[index].phase == which) count++;
    return count;
  endfunction

  function automatic void rule_check_grant(int dest);
    rule_frame_t record;
    record.dest = dest;
    record.wire_bytes = 0;
    record.phase = phase;
    if (rule_cycle - 1 - rule_changed < RULE_STALE + RULE_MARGIN) begin
      rule_skipped++;
      record.cycle = -1;
    end else begin
      automatic bit [NUM_DESTS-1:0] in_flight;
      automatic int expected;
      foreach (rule_in_flight[other]) in_flight[other] = rule_in_flight[other];
      expected = rule.pick(rule_weight, rule_backlogged, rule_eligible, in_flight);
      rule_compared++;
      record.cycle = rule_cycle;
      if (expected != dest) begin
        automatic int sum = rule.weight_sum(rule_weight, rule_backlogged);
        automatic longint port_bytes = rule.history_bytes_in_flight(in_flight);
        rule_mismatches++;
        rule_miss_phase.push_back(phase);
        rule_miss_number.push_back(phase_grant_number(phase));
        if (rule_mismatches <= 10) begin
          fail($sformatf(
               "grant to destination %0d, the rule picks %0d (excess %0d against %0d, W %0d, H %0d)",
               dest,
               expected,
               rule.excess(dest, rule_weight[dest], sum, port_bytes),
               (expected < 0) ? 0 : rule.excess(expected, rule_weight[expected], sum, port_bytes),
               sum,
               port_bytes
               ));
        end
      end
    end
    rule_grants.push_back(record);
  endfunction

  always @(posedge clk) begin
    rule_cycle++;
    if (rst) begin
      rule_clear();
    end else begin
      automatic bit [NUM_DESTS-1:0] base;
      automatic bit [NUM_DESTS-1:0] backlogged;
      automatic bit [NUM_DESTS-1:0] eligible;

      // grant of the ended cycle, against the inputs of the cycle before
      if (m_cut_valid && !rule_valid_last) begin
        rule_check_grant(m_cut_dest);
        rule_in_flight[m_cut_dest] = 1'b1;
        rule_request_dest = m_cut_dest;
      end

      // a request withdrawn before it was taken leaves no cut in flight
      if (rule_valid_last && !rule_taken_last && !m_cut_valid)
        rule_in_flight[rule_request_dest] = 1'b0;
      rule_valid_last = m_cut_valid;
      rule_taken_last = m_cut_valid && m_cut_ready;

      // cut results
      if (s_cut_done_valid) begin
        rule_in_flight[s_cut_done_dest] = 1'b0;
        if (s_cut_done_ok) begin
          automatic rule_frame_t frame;
          frame.dest = s_cut_done_dest;
          frame.wire_bytes = s_cut_done_length + OVERHEAD;
          frame.cycle = rule_cycle;
          frame.phase = phase;
          rule.commit(frame.dest, frame.wire_bytes);
          rule_commits.push_back(frame);
          if (!rule_phase_commits.exists(phase)) rule_phase_commits[phase] = 0;
          rule_phase_commits[phase]++;
          rule_changed = rule_cycle;
        end
      end

      // row writes
      if (cfg_dest_we) begin
        automatic int dest = cfg_dest_index;
        automatic int weight = `SCHED_PORT_WEIGHT;
        if (rule_enable[dest] != cfg_dest_enable || rule_port[dest] != cfg_dest_port ||
            rule_weight[dest] != weight)
          rule_changed = rule_cycle;
        rule_enable[dest] = cfg_dest_enable;
        rule_port[dest] = cfg_dest_port;
        rule_weight[dest] = weight;
      end

      // backlogged and eligible sets
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        base[dest] = rule_enable[dest] && rule_port[dest] == PORT && !s_dest_halted[dest] &&
            s_dest_resolved[dest] && s_dest_ready[dest] && s_dest_window_room[dest] &&
            s_dest_quota_room[dest];
        backlogged[dest] = base[dest] || rule_in_flight[dest];
        eligible[dest] = base[dest] && !rule_in_flight[dest];
      end
      if (backlogged != rule_backlogged || eligible != rule_eligible) rule_changed = rule_cycle;
      rule_backlogged = backlogged;
      rule_eligible   = eligible;
    end
  end

  // Committed frames of one phase up to a cycle, in the order of their cut results.
  function automatic void phase_commits(int which, int last_cycle, output rule_frame_t frames[$]);
    frames.delete();
    foreach (rule_commits[index]) begin
      if (rule_commits[index].phase == which && rule_commits[index].cycle <= last_cycle)
        frames.push_back(rule_commits[index]);
    end
  endfunction

  // Grants of one phase compared with the rule and skipped, and the numbers in the phase
  // (from 0) of the first grants that differed from it.
  function automatic void phase_grant_counts(int which, output int compared, output int skipped,
                                             output int misses, output string first_misses);
    compared = 0;
    skipped = 0;
    misses = 0;
    first_misses = "";
    foreach (rule_grants[index]) begin
      if (rule_grants[index].phase != which) continue;
      if (rule_grants[index].cycle < 0) skipped++;
      else compared++;
    end
    foreach (rule_miss_phase[index]) begin
      if (rule_miss_phase[index] != which) continue;
      if (misses < 12) first_misses = {first_misses, $sformatf(" %0d", rule_miss_number[index])};
      misses++;
    end
  endfunction
