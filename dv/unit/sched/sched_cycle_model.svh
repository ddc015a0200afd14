// Cycle model of the scheduler's surroundings: rows, splicer, builder, retransmissions and helpers.

  // CONFIGURATION MODEL
  // The rows as the scheduler holds them, updated on the edge that applies a row write.
  typedef struct {
    int dest;
    bit enable;
    int port;
    int weight;
    int rate;
    int burst;
  } row_t;

  bit cfg_enable[NUM_DESTS];
  int cfg_port[NUM_DESTS];
  int cfg_weight[NUM_DESTS];
  int cfg_rate[NUM_DESTS];
  int cfg_burst[NUM_DESTS];
  row_t row_requests[$];
  bit rate_25g = 1'b1;
  int retx_share = 26;

  // WANTED INPUT LEVELS AND KNOBS
  bit want_ready[NUM_DESTS];
  bit want_window[NUM_DESTS];
  bit want_quota[NUM_DESTS];
  bit want_resolved[NUM_DESTS];
  bit want_halted[NUM_DESTS];
  bit toggle[NUM_DESTS];  // inputs flip at random
  bit retx_source[NUM_DESTS];
  bit mixed_lengths[NUM_DESTS];  // some lengths drawn from 0 to the maximum payload
  int unsigned p_cut_ready = 100;  // percent
  int unsigned latency_low = 8;
  int unsigned latency_high = 60;
  int unsigned p_refuse = 0;  // per mille
  int unsigned p_stall = 0;  // percent of builder cycles without a start
  int unsigned p_retx = 0;  // per 10,000 cycles per retransmitting destination
  int unsigned p_toggle = 0;  // per 1,000 cycles per toggling destination
  int unsigned p_mixed = 0;  // percent of cuts with a random length
  int fixed_length = -1;  // every cut this payload length when not negative
  bit in_order_cuts = 1'b0;  // cut results in grant order, as one splicer gives them
  dest_streams streams[NUM_DESTS];

  // RETRANSMISSION POPS
  // The gate is open for every destination unless a test drives it from the scheduler.
  logic                 s_pop_valid = 1'b0;
  logic [          4:0] s_pop_dest = '0;
  logic [         13:0] s_pop_length = '0;
  logic [          3:0] s_pop_retries = '0;
  int                   pop_retries_value[NUM_DESTS];  // retry count of the next pop
  int                   due_frames[NUM_DESTS];  // frames waiting for the gate alone
  int                   due_since[NUM_DESTS];
  int                   due_waits[$];  // cycles each due frame waited for its pop
  logic [NUM_DESTS-1:0] pop_gate;
  bit                   use_pop_gate = 1'b0;
  bit                   single_pop = 1'b0;  // at most one pop per cycle
  bit                   popped = 1'b0;
  int                   pops[NUM_DESTS];

  // GRANT RECORD
  typedef struct {
    int dest;
    int cycle;
    int phase;
    bit done;
    bit ok;
    int wire_bytes;
    bit overlapped;  // another cut was in flight at the grant
  } grant_t;

  typedef struct {
    int grant;
    int due;
  } cut_t;

  typedef struct {
    int dest;
    int words;
    int wire_bytes;
    int arrival;
  } queued_t;

  typedef struct {
    int dest;
    int length;
  } retx_t;

  typedef struct {
    int dest;
    int wire_bytes;
    int phase;
    int cycle;
  } commit_t;

  grant_t      grants                [        $];
  commit_t     commits               [        $];
  cut_t        outstanding           [        $];
  queued_t     new_queue             [        $];
  retx_t       retx_queue            [        $];
  bit          in_flight             [NUM_DESTS];
  int          model_words;
  int          model_frames;
  int          phase = 0;
  int          frames_ok             [NUM_DESTS];
  longint      retx_bytes            [NUM_DESTS];
  longint      retx_total;
  real         builder_free;
  int unsigned cycle = 0;
  int unsigned ticks = 0;

  // ERRORS
  string       failures              [        $];
  int          ineligible_grants = 0;
  int          credit_violations = 0;
  int          busy_checks = 0;
  int          busy_gaps = 0;
  int          double_cuts = 0;

  function automatic void fail(string message);
    if (failures.size() < 20) $display("ERROR cycle %0d: %s", cycle, message);
    failures.push_back(message);
  endfunction

  function automatic void reset_models();
    foreach (cfg_enable[dest]) begin
      cfg_enable[dest] = 1'b0;
      cfg_port[dest] = 0;
      cfg_weight[dest] = 1;
      cfg_rate[dest] = 3125;
      cfg_burst[dest] = 16384;
      in_flight[dest] = 1'b0;
      due_frames[dest] = 0;
    end
    outstanding.delete();
    new_queue.delete();
    retx_queue.delete();
    model_words  = QUEUE_WORDS;
    model_frames = QUEUE_FRAMES;
    builder_free = 0.0;
    foreach (grants[index]) begin
      if (!grants[index].done) begin
        grants[index].done = 1'b1;
        grants[index].ok   = 1'b0;
      end
    end
  endfunction

  function automatic bit input_ok(int dest);
    return s_dest_ready[dest] && s_dest_window_room[dest] && s_dest_quota_room[dest] &&
        s_dest_resolved[dest] && !s_dest_halted[dest] && cfg_enable[dest] &&
        cfg_port[dest] == PORT;
  endfunction

  function automatic int payload_words(int length);
    return (length + 31) / 32;
  endfunction

  // CYCLE MODEL
  // Reads the values of the cycle that just ended and drives those of the next one.
  bit [NUM_DESTS-1:0] ok_last;
  bit [NUM_DESTS-1:0] ok_before;
  int words_last;
  int words_before;
  int frames_last;
  int frames_before;
  bit cut_valid_last = 1'b0;
  bit m_cut_ready_last = 1'b0;
  // latency probe: its destination, and the edges that first saw its ready and a request
  int probe_dest = -1;
  int probe_ready_edge = -1;
  int probe_valid_edge = -1;
  int reset_cycles = 10;
  bit reset_request = 1'b0;
  int reset_length = 0;

  typedef struct {
    int cycle;
    int bytes;
    int dest;
  } retx_event_t;
  retx_event_t retx_log[$];

  always @(posedge clk) begin
    cycle++;

    // VIEW OF THE CYCLE THAT ENDED
    ok_before = ok_last;
    for (int dest = 0; dest < NUM_DESTS; dest++) ok_last[dest] = input_ok(dest);
    words_before = words_last;
    frames_before = frames_last;
    words_last = model_words;
    frames_last = model_frames;

    if (probe_dest >= 0 && probe_ready_edge < 0 && s_dest_ready[probe_dest]) begin
      probe_ready_edge = cycle;
    end
    if (probe_ready_edge >= 0 && probe_valid_edge < 0 && m_cut_valid) begin
      probe_valid_edge = cycle;
    end

    if (rst) begin
      // Reset is driven here too. The row queued for the first cycle after reset goes out
      // with the edge that ends reset.
      if (m_cut_valid) fail("m_cut_valid high during reset");
      reset_models();
      cut_valid_last = 1'b0;
      s_cut_done_valid <= 1'b0;
      s_queue_credit_valid <= 1'b0;
      s_retx_sent_valid <= 1'b0;
      s_pop_valid <= 1'b0;
      cfg_dest_we <= 1'b0;
      m_cut_ready <= 1'b0;
      s_tick <= 1'b0;
      if (reset_cycles > 0) reset_cycles--;
      if (reset_cycles == 0) begin
        rst <= 1'b0;
        if (row_requests.size() > 0) begin
          automatic row_t row = row_requests.pop_front();
          cfg_dest_we <= 1'b1;
          cfg_dest_index <= row.dest;
          cfg_dest_enable <= row.enable;
          cfg_dest_port <= row.port;
          cfg_dest_weight <= row.weight;
          cfg_dest_intake_rate <= row.rate;
          cfg_dest_intake_burst <= row.burst;
        end
      end
    end else begin
      if (reset_request) begin
        reset_request = 1'b0;
        reset_cycles  = reset_length;
        rst <= 1'b1;
      end

      // CUT BUSY
      // A destination stays busy from its grant until the builder has returned the queue
      // credit of its frame, so a port change never finds a frame on its way to the old port.
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        automatic bit model_busy = in_flight[dest];
        foreach (new_queue[index]) model_busy |= new_queue[index].dest == dest;
        if (model_busy) begin
          busy_checks++;
          if (!m_dest_cut_busy[dest]) begin
            busy_gaps++;
            if (busy_gaps <= 5)
              fail($sformatf("destination %0d not busy with a frame not yet credited", dest));
          end
        end
      end

      // GRANTS
      // A request that rises in the ended cycle was granted in the cycle before it.
      if (m_cut_valid && !cut_valid_last) begin
        automatic grant_t record;
        automatic int dest = m_cut_dest;
        automatic bit overlapped = 1'b0;
        foreach (in_flight[other]) overlapped |= in_flight[other];
        if (!ok_before[dest]) begin
          ineligible_grants++;
          fail($sformatf("grant to destination %0d that was not eligible", dest));
        end
        if (words_before < RESERVE_WORDS || frames_before < 1) begin
          credit_violations++;
          fail($sformatf(
               "grant with %0d free words and %0d free frames", words_before, frames_before));
        end
        if (in_flight[dest]) begin
          double_cuts++;
          fail($sformatf("second cut in flight for destination %0d", dest));
        end
        in_flight[dest] = 1'b1;
        model_words -= RESERVE_WORDS;
        model_frames -= 1;
        record.dest = dest;
        record.cycle = cycle - 2;
        record.phase = phase;
        record.done = 1'b0;
        record.ok = 1'b0;
        record.wire_bytes = 0;
        record.overlapped = overlapped;
        grants.push_back(record);
      end
      if (cut_valid_last && !m_cut_valid && !m_cut_ready_last) begin
        fail("cut request withdrawn before it was taken");
      end
      if (m_cut_valid && m_cut_ready) begin
        automatic cut_t cut;
        cut.grant = grants.size() - 1;
        cut.due   = cycle + $urandom_range(latency_high, latency_low);
        outstanding.push_back(cut);
      end
      cut_valid_last = m_cut_valid;

      // ROW WRITES APPLY AT THIS EDGE
      if (cfg_dest_we) begin
        automatic int dest = cfg_dest_index;
        cfg_enable[dest] = cfg_dest_enable;
        cfg_port[dest] = cfg_dest_port;
        cfg_weight[dest] = cfg_dest_weight;
        cfg_rate[dest] = cfg_dest_intake_rate;
        cfg_burst[dest] = cfg_dest_intake_burst;
      end

      // SPLICER
      begin
        automatic int pick = -1;
        foreach (outstanding[index]) begin
          if (outstanding[index].due <= cycle && pick < 0 && (!in_order_cuts || index == 0))
            pick = index;
        end
        if (pick >= 0) begin
          automatic int index = outstanding[pick].grant;
          automatic int dest = grants[index].dest;
          automatic bit ok = $urandom_range(999) >= p_refuse;
          automatic int length = 0;
          outstanding.delete(pick);
          if (ok) begin
            if (fixed_length >= 0) begin
              length = fixed_length;
            end else if (mixed_lengths[dest] && $urandom_range(99) < p_mixed) begin
              length = $urandom_range(MAX_PAYLOAD, 0);
            end else begin
              length = streams[dest].next_length();
            end
          end
          s_cut_done_valid <= 1'b1;
          s_cut_done_ok <= ok;
          s_cut_done_dest <= dest;
          s_cut_done_length <= ok ? length : $urandom_range(16383);
          in_flight[dest] = 1'b0;
          grants[index].done = 1'b1;
          grants[index].ok = ok;
          if (ok) begin
            automatic queued_t frame;
            commits.push_back('{dest, length + OVERHEAD, phase, cycle});
            grants[index].wire_bytes = length + OVERHEAD;
            frames_ok[dest]++;
            model_words += RESERVE_WORDS - 1 - payload_words(length);
            frame.dest = dest;
            frame.words = payload_words(length) + 1;
            frame.wire_bytes = length + OVERHEAD;
            frame.arrival = cycle + frame.words + 2;
            new_queue.push_back(frame);
          end else begin
            model_words += RESERVE_WORDS;
            model_frames += 1;
          end
        end else begin
          s_cut_done_valid <= 1'b0;
        end
      end

      // RETRANSMISSIONS WAITING IN THE BUILDER
      // A retransmission is popped only while its destination's pop gate is open, and the
      // pop is reported on s_pop_* for a scheduler that charges it.
      // Due frames pop as soon as the gate allows, without the random draw and past the
      // usual queue limit, so their waits measure the gate alone.
      s_pop_valid <= 1'b0;
      foreach (retx_source[dest]) begin
        automatic bit due = due_frames[dest] > 0;
        if ((due || (retx_source[dest] && retx_queue.size() < 4 &&
                     $urandom_range(9999) < p_retx)) &&
            (!use_pop_gate || pop_gate[dest]) && !(single_pop && popped)) begin
          automatic retx_t frame;
          frame.dest   = dest;
          frame.length = streams[dest].next_length();
          retx_queue.push_back(frame);
          s_pop_valid   <= 1'b1;
          s_pop_dest    <= dest;
          s_pop_length  <= frame.length;
          s_pop_retries <= pop_retries_value[dest];
          popped = 1'b1;
          pops[dest]++;
          if (due) begin
            due_waits.push_back(cycle - due_since[dest]);
            due_frames[dest]--;
            due_since[dest] = cycle;
          end
        end
      end
      popped = 1'b0;

      // BUILDER
      // Frames leave at the line rate of the port, retransmissions first.
      s_queue_credit_valid <= 1'b0;
      s_retx_sent_valid <= 1'b0;
      if (real'(cycle) >= builder_free && $urandom_range(99) >= p_stall) begin
        automatic real cycles_per_byte = real'(CLK_MHZ) / real'(rate_25g ? RATE_25G : RATE_10G);
        if (retx_queue.size() > 0) begin
          automatic retx_t frame = retx_queue.pop_front();
          s_retx_sent_valid  <= 1'b1;
          s_retx_sent_dest   <= frame.dest;
          s_retx_sent_length <= frame.length;
          retx_bytes[frame.dest] += frame.length + OVERHEAD;
          retx_total += frame.length + OVERHEAD;
          retx_log.push_back('{cycle, frame.length + OVERHEAD, frame.dest});
          builder_free = real'(cycle) + real'(frame.length + OVERHEAD) * cycles_per_byte;
        end else if (new_queue.size() > 0 && new_queue[0].arrival <= cycle) begin
          automatic queued_t frame = new_queue.pop_front();
          s_queue_credit_valid <= 1'b1;
          s_queue_credit_words <= frame.words;
          model_words += frame.words;
          model_frames += 1;
          builder_free = real'(cycle) + real'(frame.wire_bytes) * cycles_per_byte;
        end
      end

      // ROW WRITE FOR THE NEXT CYCLE
      if (row_requests.size() > 0) begin
        automatic row_t row = row_requests.pop_front();
        cfg_dest_we <= 1'b1;
        cfg_dest_index <= row.dest;
        cfg_dest_enable <= row.enable;
        cfg_dest_port <= row.port;
        cfg_dest_weight <= row.weight;
        cfg_dest_intake_rate <= row.rate;
        cfg_dest_intake_burst <= row.burst;
      end else begin
        cfg_dest_we <= 1'b0;
      end

      // INPUT LEVELS, TICK AND CUT READY
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        if (toggle[dest] && $urandom_range(999) < p_toggle) begin
          case ($urandom_range(
              4
          ))
            0: want_ready[dest] = !want_ready[dest];
            1: want_window[dest] = !want_window[dest];
            2: want_quota[dest] = !want_quota[dest];
            3: want_resolved[dest] = !want_resolved[dest];
            default: want_halted[dest] = !want_halted[dest];
          endcase
        end
        s_dest_ready[dest] <= want_ready[dest];
        s_dest_window_room[dest] <= want_window[dest];
        s_dest_quota_room[dest] <= want_quota[dest];
        s_dest_resolved[dest] <= want_resolved[dest];
        s_dest_halted[dest] <= want_halted[dest];
      end
      s_tick <= (cycle % CLK_MHZ) == 0;
      if (s_tick) ticks++;
      m_cut_ready <= $urandom_range(99) < p_cut_ready;
      cfg_port_rate_25g <= rate_25g;
      cfg_port_retx_share <= retx_share;
    end
    m_cut_ready_last = m_cut_ready;
  end

  // SCENARIO HELPERS
  task automatic write_row(int dest, bit enable, int port, int weight, int rate, int burst);
    row_t row;
    row.dest = dest;
    row.enable = enable;
    row.port = port;
    row.weight = weight;
    row.rate = rate;
    row.burst = burst;
    row_requests.push_back(row);
  endtask

  task automatic wait_rows();
    while (row_requests.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic set_inputs(int dest, bit ready);
    want_ready[dest] = ready;
    want_window[dest] = 1'b1;
    want_quota[dest] = 1'b1;
    want_resolved[dest] = 1'b1;
    want_halted[dest] = 1'b0;
  endtask

  task automatic quiet_all();
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      set_inputs(dest, 1'b0);
      toggle[dest] = 1'b0;
      retx_source[dest] = 1'b0;
      mixed_lengths[dest] = 1'b0;
      pop_retries_value[dest] = 1;
      if (cfg_enable[dest])
        write_row(dest, 1'b0, cfg_port[dest], cfg_weight[dest], cfg_rate[dest], cfg_burst[dest]);
    end
    p_retx = 0;
    wait_rows();
  endtask

  // Waits until no cut is outstanding and the builder queue is empty.
  task automatic drain(int limit);
    int waited = 0;
    while ((outstanding.size() > 0 || m_cut_valid || new_queue.size() > 0 ||
            retx_queue.size() > 0 || m_dest_cut_busy != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
    repeat (8) @(posedge clk);
  endtask
