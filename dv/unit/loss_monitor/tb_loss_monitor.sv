// Loss monitor test: loss rate, intake backoff and failover sequencing against a model of the specification.
module tb_loss_monitor;

  localparam int NUM_DESTS = 32;
  localparam int LANES = 4;
  localparam logic [2:0] ST_DISABLED = 3'd0;
  localparam logic [2:0] ST_ACTIVE = 3'd1;
  localparam logic [2:0] ST_DEAD = 3'd2;
  localparam logic [2:0] ST_STANDBY = 3'd3;
  localparam logic [2:0] ST_HALTED = 3'd4;
  localparam int TICK_CYCLES = 40;  // cycles per microsecond in this test, above NUM_DESTS
  localparam int HISTORY = 16;  // cycles of model loss rate kept for the threshold checks
  localparam int STEP_SLACK = 3;  // ticks a due step may lag its period
  localparam int OUTCOME_CYCLES = 64;  // bound on the time from a dead report to its request
  localparam longint WATCHDOG_CYCLES = 3000000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                    s_tick = 1'b0;
  logic [            31:0] s_time_us = '0;
  logic                    cfg_dest_we = 1'b0;
  logic [             4:0] cfg_dest_index = '0;
  logic                    cfg_dest_enable = 1'b0;
  logic                    cfg_dest_standby_valid = 1'b0;
  logic                    cfg_dest_restart = 1'b0;
  logic                    cfg_dest_server_parity = 1'b0;
  logic [             7:0] cfg_dest_epoch = '0;
  logic [            15:0] cfg_dest_intake_rate = '0;
  logic [             7:0] cfg_dest_loss_backoff = '0;
  logic [             7:0] cfg_dest_loss_dead = '0;
  logic [            15:0] cfg_dest_rto_min = '0;
  logic [       LANES-1:0] s_sent_valid = '0;
  logic [     LANES*5-1:0] s_sent_dest = '0;
  logic                    s_expiry_valid = 1'b0;
  logic [             4:0] s_expiry_dest = '0;
  logic                    s_dead_valid = 1'b0;
  logic [             4:0] s_dead_dest = '0;
  logic [             7:0] s_dead_epoch = '0;
  logic [ NUM_DESTS*3-1:0] s_dest_state = '0;
  logic [NUM_DESTS*16-1:0] s_dest_srtt = '0;
  logic [   NUM_DESTS-1:0] s_dest_srtt_valid = '0;
  logic [NUM_DESTS*16-1:0] m_dest_intake_rate;
  logic                    m_failover_valid;
  logic [             4:0] m_failover_dest;
  logic                    m_replay_valid;
  logic                    m_replay_ready = 1'b0;
  logic [             4:0] m_replay_dest;
  logic                    m_replay_restart;
  logic                    m_halt_valid;
  logic                    m_halt_ready = 1'b0;
  logic [             4:0] m_halt_dest;
  logic [             7:0] m_halt_epoch;
  logic                    m_session_valid;
  logic [             4:0] m_session_dest;
  logic                    m_restart_taken_valid;
  logic [             4:0] m_restart_taken_dest;
  logic                    m_restart_refused_valid;
  logic [             4:0] m_restart_refused_dest;
  logic                    m_event_failover;
  logic                    m_event_halted;
  logic                    m_stat_backoff;
  logic [             4:0] m_stat_backoff_dest;

  bru_loss_monitor #(
      .NUM_DESTS(NUM_DESTS)
  ) dut (
      .clk                   (clk),
      .rst                   (rst),
      .s_tick                (s_tick),
      .s_time_us             (s_time_us),
      .cfg_dest_we           (cfg_dest_we),
      .cfg_dest_index        (cfg_dest_index),
      .cfg_dest_enable       (cfg_dest_enable),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .cfg_dest_restart      (cfg_dest_restart),
      .cfg_dest_server_parity(cfg_dest_server_parity),
      .cfg_dest_epoch        (cfg_dest_epoch),
      .cfg_dest_intake_rate  (cfg_dest_intake_rate),
      .cfg_dest_loss_backoff (cfg_dest_loss_backoff),
      .cfg_dest_loss_dead    (cfg_dest_loss_dead),
      .cfg_dest_rto_min      (cfg_dest_rto_min),
      .s_sent_valid          (s_sent_valid),
      .s_sent_dest           (s_sent_dest),
      .s_expiry_valid        (s_expiry_valid),
      .s_expiry_dest         (s_expiry_dest),
      .s_dead_valid          (s_dead_valid),
      .s_dead_dest           (s_dead_dest),
      .s_dead_epoch          (s_dead_epoch),
      .s_dest_state          (s_dest_state),
      .s_dest_srtt           (s_dest_srtt),
      .s_dest_srtt_valid     (s_dest_srtt_valid),
      .m_dest_intake_rate    (m_dest_intake_rate),
      .m_failover_valid      (m_failover_valid),
      .m_failover_dest       (m_failover_dest),
      .m_replay_valid        (m_replay_valid),
      .m_replay_ready        (m_replay_ready),
      .m_replay_dest         (m_replay_dest),
      .m_replay_restart      (m_replay_restart),
      .m_halt_valid          (m_halt_valid),
      .m_halt_ready          (m_halt_ready),
      .m_halt_dest           (m_halt_dest),
      .m_halt_epoch          (m_halt_epoch),
      .m_session_valid       (m_session_valid),
      .m_session_dest        (m_session_dest),
      .m_restart_taken_valid (m_restart_taken_valid),
      .m_restart_taken_dest  (m_restart_taken_dest),
      .m_restart_refused_valid(m_restart_refused_valid),
      .m_restart_refused_dest(m_restart_refused_dest),
      .m_event_failover      (m_event_failover),
      .m_event_halted        (m_event_halted),
      .m_stat_backoff        (m_stat_backoff),
      .m_stat_backoff_dest   (m_stat_backoff_dest)
  );

  // The loss rate has no port, so it is read from each destination for the exact comparison.
  logic [15:0] dut_loss[NUM_DESTS];
  for (genvar g = 0; g < NUM_DESTS; g++) begin : peek
    assign dut_loss[g] = dut.dest[g].average.loss_reg;
  end

  // ERRORS
  int errors = 0;
  string first_error = "";

  function automatic void fail(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ROW AND WINDOW MODEL
  typedef struct {
    bit enable;
    bit standby;
    int rate;
    int backoff_threshold;
    int dead_threshold;
    int rto_min;
    logic [2:0] state;
    logic [7:0] epoch;
    bit lock_valid;
    logic [7:0] lock_epoch;
    int mark_left;
  } dest_t;

  dest_t dst[NUM_DESTS];
  bit restart_waiting[NUM_DESTS];
  int srtt[NUM_DESTS];
  bit srtt_valid[NUM_DESTS];
  int replay_ready_percent = 100;
  int halt_ready_percent = 100;
  int mark_cycles = 20;

  // expected and seen outcomes
  int replays_expected[NUM_DESTS];
  int halts_expected[NUM_DESTS];
  int replays_seen[NUM_DESTS];
  int restarts_expected[NUM_DESTS];
  int restarts_seen[NUM_DESTS];
  int refusals_expected[NUM_DESTS];
  int refusals_seen[NUM_DESTS];
  int restart_pulses_seen[NUM_DESTS];
  bit mark_restart[NUM_DESTS];
  int halts_seen[NUM_DESTS];
  int failovers_seen[NUM_DESTS];
  int sessions_seen[NUM_DESTS];
  int sessions_expected[NUM_DESTS];
  int events_seen;
  int events_expected;
  int halted_events_seen;
  int backoffs_seen[NUM_DESTS];
  int decreases_seen[NUM_DESTS];
  int increases_seen[NUM_DESTS];
  logic [7:0] halt_epoch_expected[NUM_DESTS];

  function automatic bit live(int d);
    return dst[d].enable && (dst[d].state == ST_ACTIVE || dst[d].state == ST_STANDBY);
  endfunction

  // A dead report of the current epoch of a live destination is accepted once per epoch.
  function automatic void model_report(int d, logic [7:0] epoch);
    if (!live(d) || epoch != dst[d].epoch) return;
    if (dst[d].lock_valid && dst[d].lock_epoch == epoch) return;
    dst[d].lock_valid = 1;
    dst[d].lock_epoch = epoch;
    events_expected++;
    if (dst[d].standby) begin
      dst[d].standby = 0;
      replays_expected[d]++;
    end else begin
      halts_expected[d]++;
      halt_epoch_expected[d] = epoch;
    end
  endfunction

  // LOSS MODEL
  // Samples of a destination are applied one per cycle, a pending expiry first.
  int loss[NUM_DESTS];
  int pend_zero[NUM_DESTS];
  int pend_one[NUM_DESTS];
  int loss_history[NUM_DESTS][HISTORY];
  bit exact[NUM_DESTS];

  function automatic int loss_step(int value, bit sample);
    int error = (sample ? 65536 : 0) - value;
    return value + (error >>> 6);
  endfunction

  function automatic void model_clear(int d);
    loss[d] = 0;
    pend_zero[d] = 0;
    pend_one[d] = 0;
  endfunction

  function automatic int history_high(int d);
    int high = 0;
    for (int h = 0; h < HISTORY; h++)
    if ((loss_history[d][h] >> 8) > high) high = loss_history[d][h] >> 8;
    return high;
  endfunction

  function automatic int history_low(int d);
    int low = 256;
    for (int h = 0; h < HISTORY; h++)
    if ((loss_history[d][h] >> 8) < low) low = loss_history[d][h] >> 8;
    return low;
  endfunction

  // RATE MODEL
  int rate_seen[NUM_DESTS];
  int ticks_since_step[NUM_DESTS];
  longint settle_until[NUM_DESTS];
  bit step_reported[NUM_DESTS];
  bit stop_traffic = 0;

  function automatic int period_of(int d);
    int period = srtt_valid[d] ? srtt[d] : dst[d].rto_min;
    return (period < 1) ? 1 : period;
  endfunction

  // MODEL RESET
  function automatic void model_reset();
    for (int d = 0; d < NUM_DESTS; d++) begin
      dst[d] = '{0, 0, 3125, 32, 128, 200, ST_DISABLED, 8'd0, 0, 8'd0, 0};
      srtt[d] = 0;
      srtt_valid[d] = 0;
      model_clear(d);
      for (int h = 0; h < HISTORY; h++) loss_history[d][h] = 0;
      rate_seen[d] = 3125;
      ticks_since_step[d] = 0;
      settle_until[d] = 0;
      step_reported[d] = 0;
      exact[d] = 1;
    end
  endfunction

  function automatic void clear_counts();
    for (int d = 0; d < NUM_DESTS; d++) begin
      replays_expected[d] = 0;
      halts_expected[d] = 0;
      replays_seen[d] = 0;
      restarts_expected[d] = 0;
      restarts_seen[d] = 0;
      refusals_expected[d] = 0;
      refusals_seen[d] = 0;
      restart_pulses_seen[d] = 0;
      halts_seen[d] = 0;
      failovers_seen[d] = 0;
      restart_waiting[d] = 0;
      sessions_seen[d] = 0;
      sessions_expected[d] = 0;
      backoffs_seen[d] = 0;
      decreases_seen[d] = 0;
      increases_seen[d] = 0;
    end
    events_seen = 0;
    events_expected = 0;
    halted_events_seen = 0;
  endfunction

  // STIMULUS QUEUES
  // Inputs are driven after the clock edge and taken by the model at the next edge.
  int sent_queue  [$];
  int expiry_queue[$];

  // CYCLE MODEL
  // The session, failover and restart pulses follow the take by one cycle.
  bit take_before = 0;
  logic [4:0] take_dest_before;
  bit take_restart_before;

  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      take_before = 0;
    end else begin
      if (take_before) begin
        if (!m_session_valid || m_session_dest != take_dest_before)
          fail($sformatf("no session pulse in the cycle after the take of destination %0d",
                         take_dest_before));
        if (m_failover_valid != !take_restart_before ||
            (m_failover_valid && m_failover_dest != take_dest_before))
          fail($sformatf(
               "failover pulse %0d in the cycle after the take of destination %0d, restart %0d",
               m_failover_valid,
               take_dest_before,
               take_restart_before
               ));
        if (m_restart_taken_valid != take_restart_before ||
            (m_restart_taken_valid && m_restart_taken_dest != take_dest_before))
          fail($sformatf(
               "restart pulse %0d in the cycle after the take of destination %0d, restart %0d",
               m_restart_taken_valid,
               take_dest_before,
               take_restart_before
               ));
      end else begin
        if (m_session_valid) fail("session pulse without a take");
        if (m_failover_valid) fail("failover pulse without a take");
        if (m_restart_taken_valid) fail("restart pulse without a take");
      end
      take_before = m_replay_valid && m_replay_ready;
      take_dest_before = m_replay_dest;
      take_restart_before = m_replay_restart;
      if (m_restart_taken_valid) restart_pulses_seen[m_restart_taken_dest]++;
      if (m_restart_refused_valid) refusals_seen[m_restart_refused_dest]++;

      // samples reach the model as they reach the ports
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (pend_one[d] > 0) begin
          loss[d] = loss_step(loss[d], 1);
          pend_one[d]--;
        end else if (pend_zero[d] > 0) begin
          loss[d] = loss_step(loss[d], 0);
          pend_zero[d]--;
        end
        for (int h = HISTORY - 1; h > 0; h--) loss_history[d][h] = loss_history[d][h-1];
        loss_history[d][0] = loss[d];
        if (dst[d].dead_threshold != 0 && (loss[d] >> 8) >= dst[d].dead_threshold)
          model_report(d, dst[d].epoch);
      end
      for (int lane = 0; lane < LANES; lane++)
      if (s_sent_valid[lane]) pend_zero[s_sent_dest[lane*5+:5]]++;
      if (s_expiry_valid) pend_one[s_expiry_dest]++;
      if (s_dead_valid) model_report(int'(s_dead_dest), s_dead_epoch);

      // window side of the replay and the halt
      // A failover's mark ends in STANDBY and a restart's in ACTIVE. A failover taken while
      // the destination is HALTED leaves it HALTED.
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (dst[d].state == ST_DEAD) begin
          if (dst[d].mark_left > 0) dst[d].mark_left--;
          else dst[d].state = mark_restart[d] ? ST_ACTIVE : ST_STANDBY;
        end
      end
      if (m_replay_valid && m_replay_ready) begin
        int d;
        d = m_replay_dest;
        if (m_replay_restart) begin
          restarts_seen[d]++;
          restart_waiting[d] = 0;
        end
        else replays_seen[d]++;
        if (!dst[d].enable) fail($sformatf("replay of disabled destination %0d", d));
        dst[d].epoch++;
        if (m_replay_restart || dst[d].state != ST_HALTED) begin
          dst[d].state = ST_DEAD;
          dst[d].mark_left = mark_cycles;
          mark_restart[d] = m_replay_restart;
        end
        exact[d] = 0;
        model_clear(d);
        settle_until[d] = cycle + 8;
      end
      if (m_halt_valid && m_halt_ready) begin
        int d;
        d = m_halt_dest;
        halts_seen[d]++;
        if (m_halt_epoch != halt_epoch_expected[d])
          fail($sformatf(
               "halt of destination %0d with epoch %0d, expected %0d",
               d,
               m_halt_epoch,
               halt_epoch_expected[d]
               ));
        if (m_halt_epoch == dst[d].epoch && dst[d].enable) dst[d].state = ST_HALTED;
      end

      // pulses
      if (m_failover_valid) failovers_seen[m_failover_dest]++;
      if (m_session_valid) sessions_seen[m_session_dest]++;
      if (m_event_failover) events_seen++;
      if (m_event_halted) halted_events_seen++;
      if (m_stat_backoff) begin
        int d;
        d = m_stat_backoff_dest;
        backoffs_seen[d]++;
        if (history_high(d) < dst[d].backoff_threshold || dst[d].backoff_threshold == 0)
          fail($sformatf(
               "backoff of destination %0d with loss rate %0d/256 below %0d",
               d,
               history_high(
                   d
               ),
               dst[d].backoff_threshold
               ));
      end

      // intake rate steps
      if (s_tick) for (int d = 0; d < NUM_DESTS; d++) ticks_since_step[d]++;
      for (int d = 0; d < NUM_DESTS; d++) begin
        int now;
        int rate;
        now  = m_dest_intake_rate[d*16+:16];
        rate = dst[d].rate;
        if (cycle < settle_until[d] || !live(d)) begin
          rate_seen[d] = now;
          ticks_since_step[d] = 0;
          continue;
        end
        if (now != rate_seen[d]) begin
          int low;
          int up;
          low = rate_seen[d] >> 1;
          up  = rate_seen[d] + (rate >> 4);
          if (low < (rate >> 6)) low = rate >> 6;
          if (up > rate) up = rate;
          if (now < rate_seen[d]) begin
            decreases_seen[d]++;
            if (now != low)
              fail($sformatf(
                   "destination %0d rate %0d backed off to %0d, expected %0d",
                   d,
                   rate_seen[d],
                   now,
                   low
                   ));
          end else begin
            increases_seen[d]++;
            if (now != up)
              fail($sformatf(
                   "destination %0d rate %0d raised to %0d, expected %0d", d, rate_seen[d], now, up
                   ));
            if (history_low(d) >= dst[d].backoff_threshold && dst[d].backoff_threshold != 0)
              fail($sformatf(
                   "destination %0d raised its rate at loss rate %0d/256", d, history_low(d)));
          end
          if (ticks_since_step[d] + 1 < period_of(d))
            fail($sformatf(
                 "destination %0d stepped its rate after %0d ticks, period %0d",
                 d,
                 ticks_since_step[d],
                 period_of(
                     d
                 )
                 ));
          ticks_since_step[d] = 0;
          step_reported[d] = 0;
        end
        if (!step_reported[d] && ticks_since_step[d] > period_of(d) + STEP_SLACK) begin
          if (rate_seen[d] < rate && history_high(d) < dst[d].backoff_threshold)
            fail($sformatf("destination %0d missed a recovery step at rate %0d", d, rate_seen[d]));
          if (history_low(
                  d
              ) >= dst[d].backoff_threshold && dst[d].backoff_threshold != 0 &&
                  rate_seen[d] > (rate >> 6))
            fail($sformatf(
                 "destination %0d missed a backoff at loss rate %0d/256", d, history_low(d)));
          step_reported[d] = 1;
        end
        rate_seen[d] = now;
      end
    end
  end

  // READY AND STATE DRIVERS
  always @(negedge clk) begin
    m_replay_ready <= ($urandom_range(99) < replay_ready_percent);
    m_halt_ready   <= ($urandom_range(99) < halt_ready_percent);
    for (int d = 0; d < NUM_DESTS; d++) begin
      s_dest_state[d*3+:3]  <= dst[d].state;
      s_dest_srtt[d*16+:16] <= 16'(srtt[d]);
      s_dest_srtt_valid[d]  <= srtt_valid[d];
    end
  end

  // TICKS
  always @(negedge clk) begin
    s_tick <= !rst && (cycle % TICK_CYCLES == 0);
    if (!rst && cycle % TICK_CYCLES == 0) s_time_us <= s_time_us + 1;
  end

  // SAMPLE DRIVER
  // Expiries take the single expiry input one per cycle, transmissions up to four per cycle.
  always @(negedge clk) begin
    s_sent_valid   <= '0;
    s_expiry_valid <= 1'b0;
    if (!rst) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sent_queue.size() > 0) begin
          s_sent_valid[lane] <= 1'b1;
          s_sent_dest[lane*5+:5] <= 5'(sent_queue.pop_front());
        end
      end
      if (expiry_queue.size() > 0) begin
        s_expiry_valid <= 1'b1;
        s_expiry_dest  <= 5'(expiry_queue.pop_front());
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST loss_monitor FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // TASKS
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // A restart row names the parity of the epoch it restarts under. The model expects a restart
  // when the destination is HALTED and the parity is that of the epoch after every replay of
  // the destination already taken or offered.
  task automatic row_write(int d, bit enable, bit standby, int rate = 3125, int backoff = 32,
                           int dead = 128, int rto_min = 200, logic [7:0] epoch = 8'd0,
                           bit restart = 0, bit parity = 0);
    @(negedge clk);
    cfg_dest_we            <= 1'b1;
    cfg_dest_index         <= 5'(d);
    cfg_dest_enable        <= enable;
    cfg_dest_standby_valid <= standby;
    cfg_dest_restart       <= restart;
    cfg_dest_server_parity <= parity;
    cfg_dest_epoch         <= epoch;
    cfg_dest_intake_rate   <= 16'(rate);
    cfg_dest_loss_backoff  <= 8'(backoff);
    cfg_dest_loss_dead     <= 8'(dead);
    cfg_dest_rto_min       <= 16'(rto_min);
    @(posedge clk);
    settle_until[d] = cycle + 8;
    // A flagged row that finds the destination out of HALTED is refused.
    if (restart && !(enable && dst[d].state == ST_HALTED)) refusals_expected[d]++;
    // window side of the row write
    if (enable && dst[d].state == ST_DISABLED) begin
      dst[d].state = ST_ACTIVE;
      dst[d].epoch = epoch;
      dst[d].lock_valid = 0;
      model_clear(d);
      rate_seen[d] = rate;
      ticks_since_step[d] = 0;
    end else if (enable && restart && dst[d].state == ST_HALTED) begin
      bit offered;
      offered = m_replay_valid && m_replay_dest == 5'(d);
      if (parity == !(dst[d].epoch[0] ^ offered) && restart_waiting[d] == 0) begin
        restarts_expected[d]++;
        restart_waiting[d] = 1;
        if (!offered && replays_expected[d] > replays_seen[d]) replays_expected[d]--;
      end
    end else if (!enable) begin
      if (restart_waiting[d] && !(m_replay_valid && m_replay_dest == 5'(d))) begin
        restarts_expected[d]--;
        restart_waiting[d] = 0;
      end
      dst[d].state = ST_DISABLED;
    end
    dst[d].enable = enable;
    dst[d].standby = standby;
    dst[d].rate = rate;
    dst[d].backoff_threshold = backoff;
    dst[d].dead_threshold = dead;
    dst[d].rto_min = rto_min;
    @(negedge clk);
    cfg_dest_we      <= 1'b0;
    cfg_dest_restart <= 1'b0;
  endtask

  task automatic dead_report(int d, logic [7:0] epoch);
    @(negedge clk);
    s_dead_valid <= 1'b1;
    s_dead_dest  <= 5'(d);
    s_dead_epoch <= epoch;
    @(negedge clk);
    s_dead_valid <= 1'b0;
  endtask

  // Frames of the given destinations, each lost with the given probability in percent tenths.
  task automatic traffic(int dests[$], int frames, int loss_permille, int gap_cycles = 4);
    for (int f = 0; f < frames && !stop_traffic; f++) begin
      foreach (dests[k]) begin
        sent_queue.push_back(dests[k]);
        if ($urandom_range(999) < loss_permille) expiry_queue.push_back(dests[k]);
      end
      wait_cycles(gap_cycles);
    end
  endtask

  task automatic drain();
    while (sent_queue.size() > 0 || expiry_queue.size() > 0) @(posedge clk);
    wait_cycles(4 * OUTCOME_CYCLES);
  endtask

  // Compares the exact loss rate of quiet destinations with the model.
  task automatic check_loss(string where);
    drain();
    for (int d = 0; d < NUM_DESTS; d++) begin
      if (exact[d] && pend_one[d] == 0 && pend_zero[d] == 0 && dut_loss[d] != loss[d])
        fail($sformatf(
             "%s: destination %0d loss rate %0d, model %0d", where, d, dut_loss[d], loss[d]));
    end
  endtask

  task automatic check_outcomes(string where);
    drain();
    for (int d = 0; d < NUM_DESTS; d++) begin
      if (replays_seen[d] != replays_expected[d])
        fail($sformatf(
             "%s: destination %0d %0d replays, expected %0d",
             where,
             d,
             replays_seen[d],
             replays_expected[d]
             ));
      if (halts_seen[d] != halts_expected[d])
        fail($sformatf(
             "%s: destination %0d %0d halts, expected %0d",
             where,
             d,
             halts_seen[d],
             halts_expected[d]
             ));
      if (failovers_seen[d] != replays_seen[d])
        fail($sformatf(
             "%s: destination %0d %0d failover pulses for %0d replays",
             where,
             d,
             failovers_seen[d],
             replays_seen[d]
             ));
      if (sessions_seen[d] != replays_seen[d] + restarts_seen[d])
        fail($sformatf(
             "%s: destination %0d %0d session pulses, expected %0d",
             where,
             d,
             sessions_seen[d],
             replays_seen[d] + restarts_seen[d]
             ));
      if (restart_pulses_seen[d] != restarts_seen[d])
        fail($sformatf(
             "%s: destination %0d %0d restart pulses for %0d restarts",
             where,
             d,
             restart_pulses_seen[d],
             restarts_seen[d]
             ));
      if (refusals_seen[d] != refusals_expected[d])
        fail($sformatf(
             "%s: destination %0d %0d restart refusals, expected %0d",
             where,
             d,
             refusals_seen[d],
             refusals_expected[d]
             ));
      if (restarts_seen[d] != restarts_expected[d])
        fail($sformatf(
             "%s: destination %0d %0d restarts, expected %0d",
             where,
             d,
             restarts_seen[d],
             restarts_expected[d]
             ));
      if (backoffs_seen[d] < decreases_seen[d])
        fail($sformatf(
             "%s: destination %0d %0d backoff pulses for %0d decreases",
             where,
             d,
             backoffs_seen[d],
             decreases_seen[d]
             ));
    end
    if (events_seen != events_expected)
      fail($sformatf("%s: %0d failover events, expected %0d", where, events_seen, events_expected));
    if (halted_events_seen != count_halts())
      fail($sformatf("%s: %0d halted events for %0d halts", where, halted_events_seen, count_halts()
           ));
  endtask

  function automatic int count_halts();
    int total = 0;
    for (int d = 0; d < NUM_DESTS; d++) total += halts_seen[d];
    return total;
  endfunction

  function automatic void report_case(string name, int errors_before);
    if (errors == errors_before) $display("CASE %s PASS", name);
    else $display("CASE %s FAIL (%0d errors)", name, errors - errors_before);
  endfunction

  task automatic reset_block();
    @(negedge clk);
    rst <= 1'b1;
    sent_queue.delete();
    expiry_queue.delete();
    wait_cycles(4);
    @(negedge clk);
    rst <= 1'b0;
    clear_counts();
  endtask

  `include "loss_monitor_cases.svh"

  initial begin
    int seed = 1;
    string only = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%s", only));
    void'($urandom(seed));
    $display("loss_monitor test seed %0d", seed);
    clear_counts();
    model_reset();
    reset_block();
    run_cases(only);
    if (errors == 0) $display("TEST loss_monitor PASS");
    else $display("TEST loss_monitor FAIL %s", first_error);
    $finish;
  end

endmodule
