// Directed and random cases of the loss monitor test, included by tb_loss_monitor.

// Bursts of up to four transmissions and an expiry in one cycle, checked against the exact rate.
task automatic case_multi_sample();
  int errors_before = errors;
  for (int d = 0; d < 8; d++) row_write(d, 1, 0, 3125, 0, 0, 200, 8'(d + 1));
  for (int i = 0; i < 3000; i++) begin
    int count = $urandom_range(4);
    int same = $urandom_range(7);
    for (int k = 0; k < count; k++)
    sent_queue.push_back(($urandom_range(1) != 0) ? same : $urandom_range(7));
    if ($urandom_range(9) < 3)
      expiry_queue.push_back(($urandom_range(1) != 0) ? same : $urandom_range(7));
    @(posedge clk);
  end
  check_loss("multi_sample");
  check_outcomes("multi_sample");
  report_case("multi_sample", errors_before);
endtask

// 1% random loss on sixteen destinations never backs off and never reports a server dead.
task automatic case_random_loss();
  int errors_before = errors;
  int dests[$];
  for (int d = 0; d < 16; d++) begin
    srtt[d] = 8 + $urandom_range(24);
    srtt_valid[d] = 1;
    row_write(d, 1, 1, 3125, 32, 128, 200, 8'(d + 1));
    dests.push_back(d);
  end
  traffic(dests, 12000, 10, 4);
  check_loss("random_loss");
  for (int d = 0; d < 16; d++) begin
    if (backoffs_seen[d] != 0 || decreases_seen[d] != 0)
      fail($sformatf("random_loss: destination %0d backed off %0d times", d, backoffs_seen[d]));
    if (m_dest_intake_rate[d*16+:16] != 16'd3125)
      fail($sformatf("random_loss: destination %0d rate %0d", d, m_dest_intake_rate[d*16+:16]));
  end
  check_outcomes("random_loss");
  report_case("random_loss", errors_before);
endtask

// Loss above the backoff threshold halves the rate down to the floor, and it recovers afterwards.
task automatic case_backoff_recover();
  int errors_before = errors;
  int dests[$] = '{3, 4};
  srtt[3] = 10;
  srtt_valid[3] = 1;
  srtt[4] = 0;
  srtt_valid[4] = 0;
  row_write(3, 1, 0, 3125, 32, 200, 200, 8'd9);
  row_write(4, 1, 0, 4000, 40, 0, 12, 8'd17);
  traffic(dests, 3000, 300, 4);
  for (int k = 0; k < 2; k++) begin
    int d = dests[k];
    if (decreases_seen[d] == 0)
      fail($sformatf("backoff_recover: destination %0d never backed off", d));
    if (m_dest_intake_rate[d*16+:16] != 16'(dst[d].rate >> 6))
      fail($sformatf(
           "backoff_recover: destination %0d rate %0d under loss, floor %0d",
           d,
           m_dest_intake_rate[d*16+:16],
           dst[d].rate >> 6
           ));
  end
  traffic(dests, 3000, 0, 4);
  for (int k = 0; k < 2; k++) begin
    int d = dests[k];
    if (increases_seen[d] < 16)
      fail($sformatf("backoff_recover: destination %0d recovered in %0d steps", d, increases_seen[d]
           ));
    if (m_dest_intake_rate[d*16+:16] != 16'(dst[d].rate))
      fail($sformatf(
           "backoff_recover: destination %0d rate %0d after recovery",
           d,
           m_dest_intake_rate[d*16+:16]
           ));
  end
  check_loss("backoff_recover");
  check_outcomes("backoff_recover");
  report_case("backoff_recover", errors_before);
endtask

// Total loss reaches the dead threshold: the server fails over to the standby, whose loss
// then halts the destination because no standby is left.
task automatic case_dead_threshold();
  int errors_before = errors;
  int dests[$] = '{5, 6};
  srtt[5] = 10;
  srtt_valid[5] = 1;
  srtt[6] = 10;
  srtt_valid[6] = 1;
  row_write(5, 1, 1, 3125, 32, 128, 200, 8'd40);
  row_write(6, 1, 0, 3125, 0, 64, 200, 8'd41);
  traffic(dests, 400, 1000, 6);
  check_outcomes("dead_threshold");
  if (replays_seen[5] != 1 || halts_seen[5] != 1)
    fail($sformatf(
         "dead_threshold: destination 5 %0d replays and %0d halts", replays_seen[5], halts_seen[5]
         ));
  if (replays_seen[6] != 0 || halts_seen[6] != 1)
    fail($sformatf(
         "dead_threshold: destination 6 %0d replays and %0d halts", replays_seen[6], halts_seen[6]
         ));
  report_case("dead_threshold", errors_before);
endtask

// Retry-limit reports: duplicates in adjacent cycles, old epochs, a report while the replay
// waits, a report during the replay mark, a second failover to a new standby, a dead standby,
// and the restart of the halted destination.
task automatic case_retry_dead();
  int errors_before = errors;
  srtt[7] = 10;
  srtt_valid[7] = 1;
  row_write(7, 1, 1, 3125, 32, 128, 200, 8'd5);
  replay_ready_percent = 0;
  wait_cycles(4);

  // two reports in adjacent cycles and an old one
  @(negedge clk);
  s_dead_valid <= 1'b1;
  s_dead_dest  <= 5'd7;
  s_dead_epoch <= 8'd5;
  @(negedge clk);
  s_dead_epoch <= 8'd5;
  @(negedge clk);
  s_dead_epoch <= 8'd4;
  @(negedge clk);
  s_dead_valid <= 1'b0;
  wait_cycles(20);
  if (!m_replay_valid || m_replay_dest != 5'd7) fail("retry_dead: no replay request");

  // a report while the replay waits, then the replay
  dead_report(7, 8'd5);
  wait_cycles(10);
  mark_cycles = 60;
  replay_ready_percent = 100;
  wait_cycles(4);
  replay_ready_percent = 0;
  wait_cycles(6);
  if (dst[7].state != ST_DEAD) fail("retry_dead: replay not taken");

  // a report of the new epoch during the mark
  dead_report(7, 8'd6);
  wait_cycles(80);
  if (dst[7].state != ST_STANDBY) fail("retry_dead: mark did not end");

  // a new standby, then a second failover
  row_write(7, 1, 1, 3125, 32, 128, 200);
  replay_ready_percent = 50;
  dead_report(7, 8'd6);
  wait_cycles(100);
  if (replays_seen[7] != 2) fail($sformatf("retry_dead: %0d replays, expected 2", replays_seen[7]));

  // the standby dies too and the destination halts
  dead_report(7, 8'd7);
  wait_cycles(20);
  dead_report(7, 8'd7);
  dead_report(9, 8'd0);
  wait_cycles(20);
  if (dst[7].state != ST_HALTED) fail("retry_dead: destination did not halt");

  // restart with a new server, under the epoch after 7
  row_write(7, 1, 0, 3125, 32, 128, 200, 8'd0, 1, 1'b0);
  wait_cycles(100);
  if (restarts_seen[7] != 1 || dst[7].state != ST_ACTIVE)
    fail($sformatf("retry_dead: %0d restarts, state %0d", restarts_seen[7], dst[7].state));
  dead_report(7, 8'd7);
  dead_report(7, 8'd8);
  mark_cycles = 20;
  check_outcomes("retry_dead");
  if (replays_seen[7] != 2 || halts_seen[7] != 2)
    fail($sformatf(
         "retry_dead: %0d replays and %0d halts, expected 2 and 2", replays_seen[7], halts_seen[7]
         ));
  report_case("retry_dead", errors_before);
endtask

// Sixteen destinations reach the dead threshold within a few cycles of each other, half of
// them with a standby, while the window takes replays and halts slowly.
task automatic case_many_dead();
  int errors_before = errors;
  int dests[$];
  replay_ready_percent = 30;
  halt_ready_percent   = 30;
  for (int d = 16; d < 32; d++) begin
    srtt[d] = 10;
    srtt_valid[d] = 1;
    row_write(d, 1, d % 2 == 0, 3125, 0, 100, 200, 8'(d * 3));
    dests.push_back(d);
  end
  traffic(dests, 70, 1000, 8);
  check_outcomes("many_dead");
  for (int d = 16; d < 32; d++) begin
    if (replays_seen[d] + halts_seen[d] == 0)
      fail($sformatf(
           "many_dead: destination %0d %0d replays and %0d halts", d, replays_seen[d], halts_seen[d]
           ));
  end
  replay_ready_percent = 100;
  halt_ready_percent   = 100;
  report_case("many_dead", errors_before);
endtask

// A reset in the middle of traffic, then a row write and a dead report in the first cycle
// after it.
task automatic case_reset_traffic();
  int errors_before = errors;
  int dests[$] = '{0, 1, 2, 11};
  for (int k = 0; k < 4; k++) begin
    srtt[dests[k]] = 6;
    srtt_valid[dests[k]] = 1;
    row_write(dests[k], 1, 1, 2000, 16, 100, 200, 8'(k + 60));
  end
  fork
    traffic(dests, 2000, 250, 4);
  join_none
  wait_cycles(3000 + $urandom_range(500));
  stop_traffic = 1;
  reset_block();
  for (int d = 0; d < NUM_DESTS; d++) begin
    if (m_dest_intake_rate[d*16+:16] != 16'd3125)
      fail($sformatf(
           "reset_traffic: destination %0d rate %0d after reset", d, m_dest_intake_rate[d*16+:16]));
    if (dut_loss[d] != 0)
      fail($sformatf("reset_traffic: destination %0d loss rate %0d after reset", d, dut_loss[d]));
  end
  wait_cycles(2);
  stop_traffic = 0;

  // first cycle after reset
  @(negedge clk);
  rst <= 1'b1;
  @(negedge clk);
  rst          <= 1'b0;
  s_dead_valid <= 1'b1;
  s_dead_dest  <= 5'd2;
  s_dead_epoch <= 8'd0;
  @(negedge clk);
  s_dead_valid <= 1'b0;
  clear_counts();
  row_write(2, 1, 0, 3125, 32, 128, 200, 8'd1);
  srtt[2] = 6;
  srtt_valid[2] = 1;
  begin
    int only_two[$] = '{2};
    traffic(only_two, 400, 20, 4);
  end
  check_loss("reset_traffic");
  check_outcomes("reset_traffic");
  report_case("reset_traffic", errors_before);
endtask

// Two destinations fail over while the window takes no replay. The one whose replay is
// still waiting inside the monitor is disabled and never replayed, and the offered one is.
task automatic case_disable_waiting();
  int errors_before = errors;
  int offered;
  int waiting;
  replay_ready_percent = 0;
  row_write(13, 1, 1, 3125, 32, 128, 200, 8'd70);
  row_write(14, 1, 1, 3125, 32, 128, 200, 8'd80);
  @(negedge clk);
  s_dead_valid <= 1'b1;
  s_dead_dest  <= 5'd13;
  s_dead_epoch <= 8'd70;
  @(negedge clk);
  s_dead_dest  <= 5'd14;
  s_dead_epoch <= 8'd80;
  @(negedge clk);
  s_dead_valid <= 1'b0;
  wait_cycles(20);
  if (!m_replay_valid) fail("disable_waiting: no replay offered");
  offered = m_replay_dest;
  waiting = (offered == 13) ? 14 : 13;
  row_write(waiting, 0, 1, 3125, 32, 128, 200);
  replays_expected[waiting]--;
  wait_cycles(10);
  replay_ready_percent = 100;
  check_outcomes("disable_waiting");
  if (replays_seen[offered] != 1 || replays_seen[waiting] != 0)
    fail($sformatf(
         "disable_waiting: %0d and %0d replays", replays_seen[offered], replays_seen[waiting]));
  report_case("disable_waiting", errors_before);
endtask

// Halts a live destination the way the window does when a needed frame has no copy.
task automatic window_halt(int d);
  @(posedge clk);
  dst[d].state = ST_HALTED;
  wait_cycles(4);
endtask

// A restart of a HALTED destination: one replay flagged as a restart, the session pulse in its
// take cycle, no failover pulse and no dead-report event, the loss rate cleared at the take,
// and ACTIVE after the mark. Rows that are not restarts are ignored: a wrong parity, a live
// destination, and an enable without the flag.
task automatic case_restart();
  int errors_before = errors;
  int events_before;
  srtt[20] = 10;
  srtt_valid[20] = 1;
  row_write(20, 1, 0, 3125, 0, 0, 200, 8'd10);
  row_write(23, 1, 1, 3125, 0, 0, 200, 8'd30);
  for (int k = 0; k < 40; k++) expiry_queue.push_back(20);
  drain();
  if (dut_loss[20] == 0) fail("restart: no loss before the halt");
  dead_report(20, 8'd10);
  wait_cycles(20);
  if (dst[20].state != ST_HALTED) fail("restart: destination did not halt");
  events_before = events_seen;

  // ignored rows
  row_write(20, 1, 0, 3125, 0, 0, 200, 8'd0, 1, 1'b0);
  row_write(20, 1, 0, 3125, 0, 0, 200, 8'd0, 0, 1'b1);
  row_write(23, 1, 1, 3125, 0, 0, 200, 8'd0, 1, 1'b1);
  wait_cycles(20);
  if (restarts_seen[20] != 0 || restarts_seen[23] != 0 || m_replay_valid)
    fail("restart: a row that is not a restart was taken as one");

  // the restart, held at the window first
  replay_ready_percent = 0;
  row_write(20, 1, 0, 2500, 0, 0, 200, 8'd0, 1, 1'b1);
  wait_cycles(10);
  if (!m_replay_valid || m_replay_dest != 5'd20 || !m_replay_restart)
    fail("restart: no restart offered");
  if (dut_loss[20] == 0) fail("restart: loss rate cleared before the take");
  replay_ready_percent = 100;
  wait_cycles(4);
  if (restarts_seen[20] != 1) fail("restart: not taken");
  if (dut_loss[20] != 0) fail("restart: loss rate not cleared at the take");
  if (m_dest_intake_rate[20*16+:16] != 16'd2500)
    fail($sformatf("restart: intake rate %0d after the take", m_dest_intake_rate[20*16+:16]));
  wait_cycles(40);
  if (dst[20].state != ST_ACTIVE || dst[20].epoch != 8'd11)
    fail($sformatf("restart: state %0d epoch %0d after the mark", dst[20].state, dst[20].epoch));
  if (events_seen != events_before) fail("restart: counted as a dead report");
  check_outcomes("restart");
  if (failovers_seen[20] != 0) fail("restart: failover pulse for a restart");
  report_case("restart", errors_before);
endtask

// A restart replaces a failover still waiting in the monitor. A restart row that arrives
// while the destination's failover is offered, or after that failover's take with the parity
// of the epoch before it, is dropped, because that failover moves the epoch first, and the row
// written again with the next parity after the take restarts it.
task automatic case_restart_replaces();
  int errors_before = errors;
  int offered;
  int waiting;
  logic [7:0] epoch_offered;
  replay_ready_percent = 0;
  row_write(24, 1, 1, 3125, 0, 0, 200, 8'd50);
  row_write(25, 1, 1, 3125, 0, 0, 200, 8'd60);
  @(negedge clk);
  s_dead_valid <= 1'b1;
  s_dead_dest  <= 5'd24;
  s_dead_epoch <= 8'd50;
  @(negedge clk);
  s_dead_dest  <= 5'd25;
  s_dead_epoch <= 8'd60;
  @(negedge clk);
  s_dead_valid <= 1'b0;
  wait_cycles(20);
  if (!m_replay_valid || m_replay_restart) fail("restart_replaces: no failover offered");
  offered = m_replay_dest;
  waiting = (offered == 24) ? 25 : 24;
  window_halt(24);
  window_halt(25);

  // restart of the waiting one replaces its failover
  row_write(waiting, 1, 0, 3125, 0, 0, 200, 8'd0, 1, !dst[waiting].epoch[0]);
  if (replays_expected[waiting] != 0) fail("restart_replaces: model kept the failover");

  // restart of the offered one is dropped
  epoch_offered = dst[offered].epoch;
  row_write(offered, 1, 0, 3125, 0, 0, 200, 8'd0, 1, !epoch_offered[0]);
  wait_cycles(10);
  if (restarts_expected[offered] != 0) fail("restart_replaces: model took the offered restart");
  replay_ready_percent = 100;
  wait_cycles(100);
  if (replays_seen[offered] != 1 || restarts_seen[offered] != 0)
    fail($sformatf(
         "restart_replaces: offered destination %0d replays and %0d restarts",
         replays_seen[offered],
         restarts_seen[offered]
         ));
  if (dst[offered].state != ST_HALTED || dst[offered].epoch != epoch_offered + 8'd1)
    fail("restart_replaces: failover of the halted destination changed its state");

  // the first row again, judged before the failover's take, is dropped too
  row_write(offered, 1, 0, 3125, 0, 0, 200, 8'd0, 1, !epoch_offered[0]);
  wait_cycles(10);
  if (m_replay_valid) fail("restart_replaces: a restart row of the old parity was taken");

  // the row again, with the parity after the failover
  row_write(offered, 1, 0, 3125, 0, 0, 200, 8'd0, 1, epoch_offered[0]);
  wait_cycles(100);
  check_outcomes("restart_replaces");
  if (replays_seen[waiting] != 0 || restarts_seen[waiting] != 1)
    fail($sformatf(
         "restart_replaces: waiting destination %0d replays and %0d restarts",
         replays_seen[waiting],
         restarts_seen[waiting]
         ));
  if (restarts_seen[offered] != 1 || dst[offered].state != ST_ACTIVE ||
      dst[offered].epoch != epoch_offered + 8'd2)
    fail($sformatf(
         "restart_replaces: offered destination %0d restarts, state %0d, epoch %0d",
         restarts_seen[offered],
         dst[offered].state,
         dst[offered].epoch
         ));
  report_case("restart_replaces", errors_before);
endtask

// Clearing ENABLE drops a waiting restart, and a new session starts with nothing waiting.
task automatic case_restart_disable();
  int errors_before = errors;
  replay_ready_percent = 0;
  row_write(26, 1, 1, 3125, 0, 0, 200, 8'd90);
  row_write(27, 1, 0, 3125, 0, 0, 200, 8'd91);
  dead_report(26, 8'd90);
  wait_cycles(10);
  if (!m_replay_valid || m_replay_dest != 5'd26) fail("restart_disable: no failover offered");
  window_halt(27);
  row_write(27, 1, 0, 3125, 0, 0, 200, 8'd0, 1, 1'b0);
  wait_cycles(10);
  row_write(27, 0, 0, 3125, 0, 0, 200);
  wait_cycles(10);
  row_write(27, 1, 0, 3125, 0, 0, 200, 8'd95);
  replay_ready_percent = 100;
  wait_cycles(100);
  check_outcomes("restart_disable");
  if (restarts_seen[27] != 0 || replays_seen[27] != 0)
    fail("restart_disable: a dropped restart was replayed");
  report_case("restart_disable", errors_before);
endtask

// Holds the window's ready high for exactly the next cycle. The driver samples the percentage
// at the falling edge, so it is changed at rising edges only.
task automatic ready_for_one_cycle();
  @(posedge clk);
  replay_ready_percent = 100;
  @(posedge clk);
  replay_ready_percent = 0;
endtask

// Drives one restart row without the model's judgement. The row reaches the restart check two
// cycles after the cycle in which it is written.
task automatic raw_restart_row(int d, bit parity);
  @(negedge clk);
  cfg_dest_we            <= 1'b1;
  cfg_dest_index         <= 5'(d);
  cfg_dest_enable        <= 1'b1;
  cfg_dest_standby_valid <= 1'b0;
  cfg_dest_restart       <= 1'b1;
  cfg_dest_server_parity <= parity;
  cfg_dest_epoch         <= 8'd0;
  cfg_dest_intake_rate   <= 16'd3125;
  cfg_dest_loss_backoff  <= 8'd0;
  cfg_dest_loss_dead     <= 8'd0;
  cfg_dest_rto_min       <= 16'd200;
  @(negedge clk);
  cfg_dest_we      <= 1'b0;
  cfg_dest_restart <= 1'b0;
  dst[d].standby = 0;
endtask

// A restart row of a HALTED destination whose failover is offered, checked in the cycles
// around that failover's take: the take two cycles before the check, one before, in the same
// cycle and one after. These are the cycles in which the window's epoch reached the monitor
// late. A row with the parity of the epoch after the failover restarts the destination under
// the epoch after that, and a row with the parity judged before the failover is dropped.
task automatic case_restart_at_take();
  int errors_before = errors;
  int offsets[4] = '{-2, -1, 0, 1};
  replay_ready_percent = 0;
  foreach (offsets[k]) begin
    for (int old_parity = 0; old_parity < 2; old_parity++) begin
      int d = 8 + 2 * k + old_parity;
      logic [7:0] epoch = 8'(100 + 4 * d);
      bit expect_restart = !old_parity;
      row_write(d, 1, 1, 3125, 0, 0, 200, epoch);
      dead_report(d, epoch);
      wait_cycles(10);
      if (!m_replay_valid || m_replay_dest != 5'(d) || m_replay_restart)
        fail($sformatf("restart_at_take: no failover offered for destination %0d", d));
      window_halt(d);
      // The row is written in cycle 0 and checked in cycle 2, and the take is in cycle
      // 2 + offset.
      fork
        raw_restart_row(d, old_parity ? !epoch[0] : epoch[0]);
        begin
          repeat (2 + offsets[k]) @(posedge clk);
          ready_for_one_cycle();
        end
      join
      wait_cycles(6);
      if (replays_seen[d] != 1)
        fail($sformatf("restart_at_take: failover of destination %0d not taken", d));
      if (expect_restart) restarts_expected[d]++;
      replay_ready_percent = 100;
      wait_cycles(60);
      replay_ready_percent = 0;
      if (restarts_seen[d] != restarts_expected[d])
        fail($sformatf(
             "restart_at_take: destination %0d offset %0d old parity %0d: %0d restarts",
             d,
             offsets[k],
             old_parity,
             restarts_seen[d]
             ));
      if (expect_restart && dst[d].epoch != epoch + 8'd2)
        fail($sformatf("restart_at_take: destination %0d epoch %0d after the restart", d,
                       dst[d].epoch));
    end
  end
  replay_ready_percent = 100;
  check_outcomes("restart_at_take");
  report_case("restart_at_take", errors_before);
endtask

// A take and a row write meet the step scan's visit of their destination: in the cycle in
// which the visit reads the RAMs, the cycle in which it reads the flip-flops, the cycle in
// which it writes, and the cycles just before and after. The destination is
// backed off first. A take returns the rate to the row's rate and restarts the step period,
// and the visit never writes a stale rate or period over it. A row write with a higher rate
// leaves a backed-off rate alone.
task automatic case_scan_meetings();
  int errors_before = errors;
  int offsets[5] = '{-2, -1, 0, 1, 2};
  int d = 12;
  int dests[$] = '{12};
  srtt[d] = 4;
  srtt_valid[d] = 1;
  foreach (offsets[k]) begin
    logic [7:0] epoch = 8'(40 + k);
    replay_ready_percent = 0;
    row_write(d, 1, 1, 3200, 16, 0, 200, epoch);
    traffic(dests, 300, 600, 4);
    drain();
    if (m_dest_intake_rate[d*16+:16] >= 16'd3200)
      fail($sformatf("scan_meetings: destination %0d not backed off", d));
    dead_report(d, epoch);
    wait_cycles(10);
    // take in the cycle at the given offset from the one in which the visit reads d
    @(posedge clk);
    #1;
    while (int'(dut.step.visit_index_reg) != (d - offsets[k] + NUM_DESTS) % NUM_DESTS) begin
      @(posedge clk);
      #1;
    end
    replay_ready_percent = 100;
    @(posedge clk);
    replay_ready_percent = 0;
    wait_cycles(4);
    if (m_dest_intake_rate[d*16+:16] != 16'd3200 || dut.step.backed_reg[d])
      fail($sformatf(
           "scan_meetings: take at offset %0d left rate %0d", offsets[k], m_dest_intake_rate[d*16+:16]
           ));
    wait_cycles(40 * TICK_CYCLES);

    // a row write with a higher rate at the same offset of a later visit
    traffic(dests, 300, 600, 4);
    drain();
    begin
      int backed = m_dest_intake_rate[d*16+:16];
      if (backed >= 3200) fail("scan_meetings: not backed off before the row write");
      @(posedge clk);
      #1;
      while (int'(dut.step.visit_index_reg) != (d - offsets[k] - 1 + 2 * NUM_DESTS) % NUM_DESTS)
      begin
        @(posedge clk);
        #1;
      end
      row_write(d, 1, 0, 6400, 16, 0, 200);
      wait_cycles(4);
      if (m_dest_intake_rate[d*16+:16] > backed || !dut.step.backed_reg[d])
        fail($sformatf(
             "scan_meetings: row write at offset %0d raised a backed-off rate %0d to %0d",
             offsets[k],
             backed,
             m_dest_intake_rate[d*16+:16]
             ));
    end
    row_write(d, 0, 0, 3200, 16, 0, 200);
    wait_cycles(8);
  end
  replay_ready_percent = 100;
  check_outcomes("scan_meetings");
  report_case("scan_meetings", errors_before);
endtask

task automatic run_cases(string only);
  if (only == "" || only == "multi_sample") begin
    case_multi_sample();
    reset_block();
  end
  if (only == "" || only == "random_loss") begin
    case_random_loss();
    reset_block();
  end
  if (only == "" || only == "backoff_recover") begin
    case_backoff_recover();
    reset_block();
  end
  if (only == "" || only == "dead_threshold") begin
    case_dead_threshold();
    reset_block();
  end
  if (only == "" || only == "retry_dead") begin
    case_retry_dead();
    reset_block();
  end
  if (only == "" || only == "many_dead") begin
    case_many_dead();
    reset_block();
  end
  if (only == "" || only == "disable_waiting") begin
    case_disable_waiting();
    reset_block();
  end
  if (only == "" || only == "restart") begin
    case_restart();
    reset_block();
  end
  if (only == "" || only == "restart_replaces") begin
    case_restart_replaces();
    reset_block();
  end
  if (only == "" || only == "restart_disable") begin
    case_restart_disable();
    reset_block();
  end
  if (only == "" || only == "restart_at_take") begin
    case_restart_at_take();
    reset_block();
  end
  if (only == "" || only == "scan_meetings") begin
    case_scan_meetings();
    reset_block();
  end
  if (only == "" || only == "reset_traffic") begin
    case_reset_traffic();
  end
endtask
