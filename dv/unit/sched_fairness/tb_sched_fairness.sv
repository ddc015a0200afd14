// Fairness target test of bru_egress_sched over every 64-frame window.
`include "sched_models.svh"

module tb_sched_fairness;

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
  localparam int WINDOW = 64;
  localparam int RATE_25G = 3125;  // bytes per microsecond
  localparam int RATE_10G = 1250;
  localparam real PACE_TOLERANCE = 0.01;
  localparam int FULL_INTAKE = 65535;
  localparam int WATCHDOG_CYCLES = 3_000_000;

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

  // Frames of one phase that were cut, in grant order.
  function automatic void phase_frames(int which, output frame_t frames[$]);
    frames.delete();
    foreach (grants[index]) begin
      if (grants[index].phase == which && grants[index].done && grants[index].ok) begin
        frame_t frame;
        frame.dest = grants[index].dest;
        frame.wire_bytes = grants[index].wire_bytes;
        frames.push_back(frame);
      end
    end
  endfunction

  int worst_over [2];
  int worst_under[2];

  // FAIRNESS PHASE
  // Eight backlogged destinations with unequal weights, spread over the tree, start together
  // and every window of 64 granted frames is checked from the first grant on.
  task automatic fairness_phase(int which, string name, bit fast, int inv_weights[8],
                                int target_frames);
    int dests[8] = '{0, 5, 9, 12, 17, 22, 27, 31};
    fairness_window check = new();
    fairness_window reference_check = new();
    fairness_window settled_check = new();
    wf2q_reference reference = new();
    frame_t frames[$];
    frame_t reference_frames[$];
    int counted_start = 0;
    int counted = 0;
    int waited = 0;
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
      check.set_weight(dest, inv_weights[index]);
      reference_check.set_weight(dest, inv_weights[index]);
      settled_check.set_weight(dest, inv_weights[index]);
      reference.set_weight(dest, inv_weights[index]);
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
    phase_frames(phase, frames);
    check.check(frames, WINDOW);
    foreach (frames[index]) reference.add(frames[index].dest, frames[index].wire_bytes);
    reference.order(reference_frames);
    reference_check.check(reference_frames, WINDOW, WINDOW);
    settled_check.check(frames, WINDOW, WINDOW);
    $display("%s: %0d frames, %0d windows of %0d frames", name, frames.size(), check.windows,
             WINDOW);
    $display("%s: worst excess %0d bytes (destination %0d, window at frame %0d)", name,
             int'(check.worst_over), check.worst_over_dest, check.worst_over_start);
    $display("%s: worst shortfall %0d bytes (destination %0d, window at frame %0d)", name,
             int'(check.worst_under), check.worst_under_dest, check.worst_under_start);
    $display("%s: bound one frame of %0d bytes", name, MIX_FRAME);
    $display("%s: after the first %0d frames %0d and %0d bytes", name, WINDOW,
             int'(settled_check.worst_over), int'(settled_check.worst_under));
    $display("%s: exact WF2Q+ on the same lengths after %0d frames %0d and %0d bytes", name,
             WINDOW, int'(reference_check.worst_over), int'(reference_check.worst_under));
    if (check.worst_over > MIX_FRAME || -check.worst_under > MIX_FRAME) begin
      fail($sformatf(
           "%s: 64-frame window off its weighted share by %0d bytes, bound %0d",
           name,
           int'((check.worst_over > -check.worst_under) ? check.worst_over : -check.worst_under),
           MIX_FRAME
           ));
    end
    worst_over[which]  = int'(check.worst_over);
    worst_under[which] = int'(check.worst_under);
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST sched_fairness FAIL watchdog after %0d cycles", WATCHDOG_CYCLES);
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

    fairness_phase(0, "fairness 3:1:1:1:1:1:1:1 at 25 Gb/s", 1'b1, fair_a, 1000);
    fairness_phase(1, "fairness 8:4:2:1:1:1:1:1 at 10 Gb/s", 1'b0, fair_b, 600);

    $display(
        "worst 64-frame window: 3:1:1:1:1:1:1:1 %0d and %0d bytes, 8:4:2:1:1:1:1:1 %0d and %0d bytes, bound %0d",
        worst_over[0], worst_under[0], worst_over[1], worst_under[1], MIX_FRAME);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    if (failures.size() == 0) begin
      $display("TEST sched_fairness PASS");
    end else begin
      $display("TEST sched_fairness FAIL %s (%0d errors)", failures[0], failures.size());
    end
    $finish;
  end

endmodule
