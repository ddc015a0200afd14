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

  // restart with a new server
  row_write(7, 1, 0, 3125, 32, 128, 200);
  wait_cycles(100);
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
  if (only == "" || only == "reset_traffic") begin
    case_reset_traffic();
  end
endtask
