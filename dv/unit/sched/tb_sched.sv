// Unit test of bru_egress_sched against models of the splicer, the builder and the grant rules.
`include "sched_models.svh"

module tb_sched;

  localparam int PORT = 1;
  localparam int OTHER_PORT = 2;
  localparam int NUM_DESTS = 32;
  localparam int CLK_MHZ = 533;
  localparam int QUEUE_WORDS = 576;
  localparam int QUEUE_FRAMES = 32;
  localparam int OVERHEAD = 98;
  localparam int MAX_PAYLOAD = 8940;
  localparam int RESERVE_WORDS = 281;
  localparam int MIX_FRAME = 1400 + OVERHEAD;  // largest frame of the event mix
  localparam int RATE_25G = 3125;  // bytes per microsecond
  localparam int RATE_10G = 1250;
  localparam real PACE_TOLERANCE = 0.01;
  localparam int FULL_INTAKE = 65535;
  localparam int WATCHDOG_CYCLES = 8_000_000;

  // DUT PORTS
  logic                 clk = 1'b0;
  logic                 rst = 1'b1;
  logic                 cfg_port_rate_25g;
  logic                 cfg_dest_we;
  logic [          4:0] cfg_dest_index;
  logic                 cfg_dest_enable;
  logic [          1:0] cfg_dest_port;
  logic [         15:0] cfg_dest_inv_weight;
  logic [         15:0] cfg_dest_intake_rate;
  logic [         15:0] cfg_dest_intake_burst;
  logic [NUM_DESTS-1:0] s_dest_ready;
  logic [NUM_DESTS-1:0] s_dest_window_room;
  logic [NUM_DESTS-1:0] s_dest_quota_room;
  logic [NUM_DESTS-1:0] s_dest_resolved;
  logic [NUM_DESTS-1:0] s_dest_halted;
  logic                 m_cut_valid;
  logic                 m_cut_ready;
  logic [          4:0] m_cut_dest;
  logic                 s_cut_done_valid;
  logic                 s_cut_done_ok;
  logic [          4:0] s_cut_done_dest;
  logic [         13:0] s_cut_done_length;
  logic                 s_queue_credit_valid;
  logic [          8:0] s_queue_credit_words;
  logic                 s_retx_sent_valid;
  logic [          4:0] s_retx_sent_dest;
  logic [         13:0] s_retx_sent_length;
  logic                 s_tick;
  logic [NUM_DESTS-1:0] m_dest_cut_busy;

  bru_egress_sched #(
      .PORT        (PORT),
      .NUM_DESTS   (NUM_DESTS),
      .CLK_MHZ     (CLK_MHZ),
      .QUEUE_WORDS (QUEUE_WORDS),
      .QUEUE_FRAMES(QUEUE_FRAMES)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_port_rate_25g    (cfg_port_rate_25g),
      .cfg_dest_we          (cfg_dest_we),
      .cfg_dest_index       (cfg_dest_index),
      .cfg_dest_enable      (cfg_dest_enable),
      .cfg_dest_port        (cfg_dest_port),
      .cfg_dest_inv_weight  (cfg_dest_inv_weight),
      .cfg_dest_intake_rate (cfg_dest_intake_rate),
      .cfg_dest_intake_burst(cfg_dest_intake_burst),
      .s_dest_ready         (s_dest_ready),
      .s_dest_window_room   (s_dest_window_room),
      .s_dest_quota_room    (s_dest_quota_room),
      .s_dest_resolved      (s_dest_resolved),
      .s_dest_halted        (s_dest_halted),
      .m_cut_valid          (m_cut_valid),
      .m_cut_ready          (m_cut_ready),
      .m_cut_dest           (m_cut_dest),
      .s_cut_done_valid     (s_cut_done_valid),
      .s_cut_done_ok        (s_cut_done_ok),
      .s_cut_done_dest      (s_cut_done_dest),
      .s_cut_done_length    (s_cut_done_length),
      .s_queue_credit_valid (s_queue_credit_valid),
      .s_queue_credit_words (s_queue_credit_words),
      .s_retx_sent_valid    (s_retx_sent_valid),
      .s_retx_sent_dest     (s_retx_sent_dest),
      .s_retx_sent_length   (s_retx_sent_length),
      .s_tick               (s_tick),
      .m_dest_cut_busy      (m_dest_cut_busy)
  );

  always #5 clk = !clk;

  // CONFIGURATION MODEL
  // The rows as the scheduler holds them, updated on the edge that applies a row write.
  typedef struct {
    int dest;
    bit enable;
    int port;
    int inv_weight;
    int rate;
    int burst;
  } row_t;

  bit cfg_enable[NUM_DESTS];
  int cfg_port[NUM_DESTS];
  int cfg_inv[NUM_DESTS];
  int cfg_rate[NUM_DESTS];
  int cfg_burst[NUM_DESTS];
  row_t row_requests[$];
  bit rate_25g = 1'b1;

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
  dest_streams streams[NUM_DESTS];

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
    int words;
    int wire_bytes;
    int arrival;
  } queued_t;

  typedef struct {
    int dest;
    int length;
  } retx_t;

  grant_t      grants                [        $];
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
  int          double_cuts = 0;

  function automatic void fail(string message);
    if (failures.size() < 20) $display("ERROR cycle %0d: %s", cycle, message);
    failures.push_back(message);
  endfunction

  function automatic void reset_models();
    foreach (cfg_enable[dest]) begin
      cfg_enable[dest] = 1'b0;
      cfg_port[dest] = 0;
      cfg_inv[dest] = 256;
      cfg_rate[dest] = 3125;
      cfg_burst[dest] = 16384;
      in_flight[dest] = 1'b0;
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
        cfg_inv[dest] = cfg_dest_inv_weight;
        cfg_rate[dest] = cfg_dest_intake_rate;
        cfg_burst[dest] = cfg_dest_intake_burst;
      end

      // SPLICER
      begin
        automatic int pick = -1;
        foreach (outstanding[index]) begin
          if (outstanding[index].due <= cycle && pick < 0) pick = index;
        end
        if (pick >= 0) begin
          automatic int index = outstanding[pick].grant;
          automatic int dest = grants[index].dest;
          automatic bit ok = $urandom_range(999) >= p_refuse;
          automatic int length = 0;
          outstanding.delete(pick);
          if (ok) begin
            if (mixed_lengths[dest] && $urandom_range(99) < p_mixed) begin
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
            grants[index].wire_bytes = length + OVERHEAD;
            frames_ok[dest]++;
            model_words += RESERVE_WORDS - 1 - payload_words(length);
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
      foreach (retx_source[dest]) begin
        if (retx_source[dest] && retx_queue.size() < 4 && $urandom_range(9999) < p_retx) begin
          automatic retx_t frame;
          frame.dest   = dest;
          frame.length = streams[dest].next_length();
          retx_queue.push_back(frame);
        end
      end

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
          retx_log.push_back('{cycle, frame.length + OVERHEAD});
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
        cfg_dest_inv_weight <= row.inv_weight;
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
    end
    m_cut_ready_last = m_cut_ready;
  end

  // SCENARIO HELPERS
  task automatic write_row(int dest, bit enable, int port, int inv_weight, int rate, int burst);
    row_t row;
    row.dest = dest;
    row.enable = enable;
    row.port = port;
    row.inv_weight = inv_weight;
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
      if (cfg_enable[dest])
        write_row(dest, 1'b0, cfg_port[dest], cfg_inv[dest], cfg_rate[dest], cfg_burst[dest]);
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

  // Wire bytes per microsecond between the first and the last grant of a phase after
  // a settling time, counting the frames granted in between and the retransmissions.
  function automatic real phase_rate(int which, int settle_cycles, bit with_retx);
    longint retx_in_span = 0;
    int first_cycle = -1;
    int last_cycle = -1;
    longint bytes = 0;
    int start_cycle = -1;
    foreach (grants[index]) begin
      if (grants[index].phase == which && start_cycle < 0) start_cycle = grants[index].cycle;
    end
    foreach (grants[index]) begin
      if (grants[index].phase == which && grants[index].ok &&
          grants[index].cycle >= start_cycle + settle_cycles) begin
        if (first_cycle < 0) first_cycle = grants[index].cycle;
        else bytes += grants[index].wire_bytes;
        last_cycle = grants[index].cycle;
      end
    end
    if (last_cycle <= first_cycle) return 0.0;
    if (with_retx) begin
      foreach (retx_log[index]) begin
        if (retx_log[index].cycle > first_cycle && retx_log[index].cycle <= last_cycle)
          retx_in_span += retx_log[index].bytes;
      end
    end
    return (real'(bytes) + real'(retx_in_span)) * real'(CLK_MHZ) / real'(last_cycle - first_cycle);
  endfunction

  int summary_overlaps = 0;

  // WEIGHTED PACING PHASE
  // Eight backlogged destinations with unequal weights, spread over the tree, paced to the
  // port rate. The 64-frame fairness bound on the same traffic is the sched_fairness test.
  task automatic weighted_phase(int which, string name, bit fast, int inv_weights[8],
                                int target_frames);
    int dests[8] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int counted_start = 0;
    int counted = 0;
    int waited = 0;
    real rate;
    real expected;
    phase = which + 1;
    foreach (dests[index]) counted_start += frames_ok[dests[index]];
    rate_25g = fast;
    p_cut_ready = 70;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 20;
    p_stall = 0;
    for (int index = 0; index < 8; index++) begin
      int dest = dests[index];
      streams[dest] = new();
      set_inputs(dest, 1'b1);
      write_row(dest, 1'b1, PORT, inv_weights[index], FULL_INTAKE, FULL_INTAKE);
    end
    // Ready destinations elsewhere or disabled must never be granted.
    write_row(3, 1'b1, OTHER_PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    set_inputs(3, 1'b1);
    set_inputs(4, 1'b1);
    wait_rows();
    while (counted < target_frames && waited < 4_000_000) begin
      @(posedge clk);
      waited++;
      counted = -counted_start;
      foreach (dests[index]) counted += frames_ok[dests[index]];
    end
    if (waited >= 4_000_000) fail($sformatf("%s: phase did not finish", name));
    quiet_all();
    drain(100_000);
    rate = phase_rate(phase, 20 * CLK_MHZ, 1'b0);
    expected = real'(fast ? RATE_25G : RATE_10G);
    $display("%s: %0d frames, granted %.1f wire bytes per us against %.0f (%.3f%%)", name, counted,
             rate, expected, 100.0 * (rate - expected) / expected);
    if (rate < expected * (1.0 - PACE_TOLERANCE) || rate > expected * (1.0 + PACE_TOLERANCE)) begin
      fail($sformatf("%s: pacing %.1f bytes per us against %.0f", name, rate, expected));
    end
  endtask

  // MIXED PHASE
  // Random eligibility, other-port and disabled destinations, an intake-limited one, a port
  // move and back, session restarts, retransmissions, refusals and backpressure.
  localparam int INTAKE_DEST = 13;
  localparam int INTAKE_RATE = 400;
  localparam int INTAKE_BURST = 3000;
  localparam int MOVE_DEST = 14;
  localparam int RESTART_DEST = 15;

  task automatic mixed_phase(int cycles);
    int start_cycle;
    int start_ticks;
    longint intake_bytes = 0;
    longint intake_limit;
    longint intake_floor;
    int moved_grants = 0;
    int move_back_cycle;
    int stall_grants;
    int stall_cycle;
    int stall_ticks;
    phase = 10;
    rate_25g = 1'b1;
    p_cut_ready = 50;
    latency_low = 4;
    latency_high = 200;
    p_refuse = 100;
    p_stall = 10;
    p_toggle = 20;
    p_mixed = 30;
    p_retx = 1;
    for (int dest = 0; dest < 16; dest++) begin
      streams[dest] = new();
      set_inputs(dest, 1'b1);
      toggle[dest] = dest < 12;
      mixed_lengths[dest] = dest < 12;
      retx_source[dest] = dest < 4;
      write_row(dest, 1'b1, PORT, 2048 << (dest % 4), FULL_INTAKE, FULL_INTAKE);
    end
    write_row(INTAKE_DEST, 1'b1, PORT, 1024, INTAKE_RATE, INTAKE_BURST);
    for (int dest = 16; dest < 24; dest++) begin
      set_inputs(dest, 1'b1);
      write_row(dest, 1'b1, OTHER_PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    end
    for (int dest = 24; dest < NUM_DESTS; dest++) set_inputs(dest, 1'b1);
    wait_rows();
    start_cycle = cycle;
    start_ticks = ticks;

    // move a destination away and back between its grants
    repeat (cycles / 4) @(posedge clk);
    write_row(MOVE_DEST, 1'b1, OTHER_PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    write_row(RESTART_DEST, 1'b0, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    repeat (cycles / 8) @(posedge clk);
    write_row(RESTART_DEST, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    repeat (cycles / 8) @(posedge clk);
    write_row(MOVE_DEST, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    move_back_cycle = cycle;
    repeat (cycles / 4) @(posedge clk);

    // the builder stops, so the queue credits run out, then it starts again
    stall_cycle = cycle;
    stall_ticks = ticks;
    p_stall = 100;
    repeat (20 * CLK_MHZ) @(posedge clk);
    stall_grants = grants.size();
    repeat (10 * CLK_MHZ) @(posedge clk);
    stall_grants = grants.size() - stall_grants;
    p_stall = 10;
    repeat (cycles / 4) @(posedge clk);
    $display("mixed: %0d grants in the last 10 us of a full builder stall", stall_grants);
    if (stall_grants != 0)
      fail($sformatf("%0d grants while the queue had no credit", stall_grants));

    // the intake-limited destination, measured up to the builder stall
    foreach (grants[index]) begin
      if (grants[index].phase == phase && grants[index].dest == INTAKE_DEST && grants[index].ok &&
          grants[index].cycle < stall_cycle)
        intake_bytes += grants[index].wire_bytes;
      if (grants[index].phase == phase && grants[index].dest == MOVE_DEST &&
          grants[index].cycle > move_back_cycle)
        moved_grants++;
    end
    intake_limit = INTAKE_BURST + longint'(INTAKE_RATE) * (stall_ticks - start_ticks + 1) +
        MIX_FRAME;
    intake_floor = longint'(INTAKE_RATE) * (stall_ticks - start_ticks) - 3 * MIX_FRAME;
    $display("mixed: intake-limited destination took %0d bytes in %0d us, limits %0d to %0d",
             intake_bytes, stall_ticks - start_ticks, intake_floor, intake_limit);
    if (intake_bytes > intake_limit || intake_bytes < intake_floor) begin
      fail($sformatf(
           "intake bucket: %0d bytes in %0d us at %0d bytes per us, burst %0d",
           intake_bytes,
           stall_ticks - start_ticks,
           INTAKE_RATE,
           INTAKE_BURST
           ));
    end
    $display("mixed: moved destination granted %0d times after returning", moved_grants);
    if (moved_grants == 0) fail("destination moved back to the port was never granted");
    quiet_all();
    drain(200_000);
  endtask

  // RETRANSMISSION PHASE
  // Four equal destinations, one of them with retransmissions that count against its share.
  task automatic retx_phase(int target_frames);
    int dests[4] = '{2, 7, 19, 26};
    longint total = 0;
    longint share_bytes[4];
    longint retx_start[NUM_DESTS];
    longint retx_total_start;
    int counted_start = 0;
    int counted = 0;
    int waited = 0;
    int worst = 0;
    real rate;
    phase = 20;
    rate_25g = 1'b1;
    p_cut_ready = 80;
    latency_low = 8;
    latency_high = 40;
    p_refuse = 0;
    p_stall = 0;
    p_retx = 6;
    foreach (retx_bytes[dest]) retx_start[dest] = retx_bytes[dest];
    retx_total_start = retx_total;
    foreach (dests[index]) begin
      int dest = dests[index];
      streams[dest] = new();
      set_inputs(dest, 1'b1);
      retx_source[dest] = index == 0;
      write_row(dest, 1'b1, PORT, 8192, FULL_INTAKE, FULL_INTAKE);
      counted_start += frames_ok[dest];
    end
    wait_rows();
    while (counted < target_frames && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      counted = -counted_start;
      foreach (dests[index]) counted += frames_ok[dests[index]];
    end
    quiet_all();
    drain(100_000);
    foreach (dests[index]) begin
      share_bytes[index] = retx_bytes[dests[index]] - retx_start[dests[index]];
      foreach (grants[grant]) begin
        if (grants[grant].phase == phase && grants[grant].ok && grants[grant].dest == dests[index])
          share_bytes[index] += grants[grant].wire_bytes;
      end
      total += share_bytes[index];
    end
    foreach (dests[index]) begin
      int off = int'(share_bytes[index] - total / 4);
      if (off < 0) off = -off;
      if (off > worst) worst = off;
      $display("retx: destination %0d sent %0d new and retransmitted bytes, share %0d",
               dests[index], share_bytes[index], total / 4);
    end
    rate = phase_rate(phase, 20 * CLK_MHZ, 1'b1);
    $display("retx: %0d retransmitted bytes, new and retransmitted %.1f bytes per us (%.3f%%)",
             retx_total - retx_total_start, rate, 100.0 * (rate - RATE_25G) / RATE_25G);
    if (rate < RATE_25G * (1.0 - PACE_TOLERANCE) || rate > RATE_25G * (1.0 + PACE_TOLERANCE)) begin
      fail($sformatf("retx: pacing %.1f bytes per us with retransmissions", rate));
    end
    if (worst > 3 * MIX_FRAME) begin
      fail($sformatf(
           "retransmitted bytes not charged: a destination is %0d bytes off its share", worst));
    end
    if (retx_total == retx_total_start) fail("no retransmission was sent");
  endtask

  // SLOW CUTS
  // Cut results take longer than a frame time, so the port stays busy only if cuts of
  // different destinations overlap.
  task automatic slow_cut_phase(int target_frames);
    int dests[8] = '{1, 4, 8, 11, 16, 21, 26, 30};
    int counted_start = 0;
    int counted = 0;
    int waited = 0;
    int overlaps = 0;
    int granted = 0;
    real rate;
    phase = 40;
    rate_25g = 1'b1;
    p_cut_ready = 100;
    latency_low = 300;
    latency_high = 450;
    p_refuse = 0;
    p_stall = 0;
    foreach (dests[index]) begin
      streams[dests[index]] = new();
      set_inputs(dests[index], 1'b1);
      write_row(dests[index], 1'b1, PORT, 8192, FULL_INTAKE, FULL_INTAKE);
      counted_start += frames_ok[dests[index]];
    end
    wait_rows();
    while (counted < target_frames && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      counted = -counted_start;
      foreach (dests[index]) counted += frames_ok[dests[index]];
    end
    quiet_all();
    drain(100_000);
    foreach (grants[index]) begin
      if (grants[index].phase == phase) begin
        granted++;
        if (grants[index].overlapped) overlaps++;
      end
    end
    rate = phase_rate(phase, 20 * CLK_MHZ, 1'b0);
    $display("slow cuts: %0d of %0d grants overlapped a cut in flight, %.1f bytes per us (%.3f%%)",
             overlaps, granted, rate, 100.0 * (rate - RATE_25G) / RATE_25G);
    if (rate < RATE_25G * (1.0 - PACE_TOLERANCE) || rate > RATE_25G * (1.0 + PACE_TOLERANCE)) begin
      fail($sformatf("slow cuts: %.1f bytes per us against %0d", rate, RATE_25G));
    end
    if (overlaps < granted / 2) fail($sformatf("slow cuts: only %0d grants overlapped", overlaps));
  endtask

  // GRANT LATENCY
  // One idle destination with full buckets and credits becomes ready; the cycles until
  // its request are measured.
  int latency_cycles = 0;

  task automatic latency_phase();
    phase = 50;
    rate_25g = 1'b1;
    p_cut_ready = 100;
    latency_low = 8;
    latency_high = 8;
    p_refuse = 0;
    streams[7] = new();
    set_inputs(7, 1'b0);
    write_row(7, 1'b1, PORT, 8192, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    repeat (5 * CLK_MHZ) @(posedge clk);
    probe_dest = 7;
    want_ready[7] = 1'b1;
    repeat (100) @(posedge clk);
    // both edges sample the value of the cycle before them, so the difference counts the
    // cycles from the first with the input high to the first with m_cut_valid high
    latency_cycles = probe_valid_edge - probe_ready_edge;
    probe_dest = -1;
    $display("latency: eligible in cycle 0, m_cut_valid high in cycle %0d", latency_cycles);
    if (latency_cycles < 1 || latency_cycles > 16) begin
      fail($sformatf("grant took %0d cycles", latency_cycles));
    end
    quiet_all();
    drain(100_000);
  endtask

  // RESET PHASE
  // Reset in the middle of traffic, then a row write in the first cycle after reset.
  task automatic reset_phase();
    int dests[6] = '{1, 6, 10, 20, 25, 30};
    int grants_before;
    int grants_after = 0;
    int first_row_grants = 0;
    phase = 30;
    rate_25g = 1'b1;
    p_cut_ready = 60;
    latency_low = 8;
    latency_high = 80;
    p_refuse = 50;
    p_stall = 10;
    foreach (dests[index]) begin
      streams[dests[index]] = new();
      set_inputs(dests[index], 1'b1);
      write_row(dests[index], 1'b1, PORT, 4096 * (index + 1), FULL_INTAKE, FULL_INTAKE);
    end
    wait_rows();
    repeat (20 * CLK_MHZ + $urandom_range(CLK_MHZ)) @(posedge clk);
    grants_before = 0;
    foreach (grants[index]) if (grants[index].phase == 30) grants_before++;
    @(posedge clk);
    reset_length  = $urandom_range(12, 3);
    reset_request = 1'b1;
    while (!rst) @(posedge clk);
    // first cycle after reset: this row reaches the scheduler on the edge that ends reset
    write_row(dests[0], 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    while (rst) @(posedge clk);
    phase = 31;
    for (int index = 1; index < 6; index++) begin
      write_row(dests[index], 1'b1, PORT, 4096 * (index + 1), FULL_INTAKE, FULL_INTAKE);
    end
    wait_rows();
    repeat (20 * CLK_MHZ) @(posedge clk);
    foreach (grants[index]) begin
      if (grants[index].phase == 31) grants_after++;
      if (grants[index].phase == 31 && grants[index].dest == dests[0]) first_row_grants++;
    end
    $display(
        "reset: %0d grants before reset, %0d after, %0d for the row written in the first cycle",
        grants_before, grants_after, first_row_grants);
    if (grants_after < 20) fail($sformatf("only %0d grants in 20 us after reset", grants_after));
    if (first_row_grants == 0) fail("row written in the first cycle after reset was lost");
    quiet_all();
    drain(100_000);
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST sched FAIL watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // MAIN
  initial begin
    int unsigned seed = 1;
    int fair_a[8] = '{20000, 60000, 60000, 60000, 60000, 60000, 60000, 60000};
    int fair_b[8] = '{8000, 16000, 32000, 64000, 64000, 64000, 64000, 64000};
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      streams[dest] = new();
      frames_ok[dest] = 0;
      retx_bytes[dest] = 0;
    end
    retx_total = 0;
    reset_models();
    quiet_all();
    cfg_dest_we = 1'b0;
    cfg_port_rate_25g = 1'b1;
    m_cut_ready = 1'b0;
    s_cut_done_valid = 1'b0;
    s_queue_credit_valid = 1'b0;
    s_retx_sent_valid = 1'b0;
    s_tick = 1'b0;
    s_dest_ready = '0;
    s_dest_window_room = '0;
    s_dest_quota_room = '0;
    s_dest_resolved = '0;
    s_dest_halted = '0;
    while (rst) @(posedge clk);
    repeat (4) @(posedge clk);

    weighted_phase(0, "weights 3:1:1:1:1:1:1:1 at 25 Gb/s", 1'b1, fair_a, 1000);
    weighted_phase(1, "weights 8:4:2:1:1:1:1:1 at 10 Gb/s", 1'b0, fair_b, 600);
    mixed_phase(240_000);
    retx_phase(600);
    slow_cut_phase(400);
    latency_phase();
    reset_phase();

    foreach (grants[index]) if (grants[index].overlapped) summary_overlaps++;
    $display("grants %0d, granted while another cut was in flight %0d", grants.size(),
             summary_overlaps);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    if (summary_overlaps == 0) fail("no grant overlapped a cut in flight");
    if (failures.size() == 0) begin
      $display("TEST sched PASS");
    end else begin
      $display("TEST sched FAIL %s (%0d errors)", failures[0], failures.size());
    end
    $finish;
  end

endmodule
