`include "sched_models.svh"

module tb_sched_rule;

  localparam string TEST_NAME = "sched_rule";
  localparam int WATCHDOG_CYCLES = 10_000_000;

  localparam int COMMIT_WAIT_CYCLES = 3_000_000;

  `include "sched_rule_tb_common.svh"

  // The specification gives about W / w frames for a waiting destination's grant when the
  // others are near their shares. The progress phases allow that plus one history.
  function automatic int progress_bound(int weight, int weight_sum);
    return (weight_sum + weight - 1) / weight + 64;
  endfunction
  localparam int MIN_COMPARED = 100;

  // RETRANSMIT RATE
  // Each row takes its destination's retransmit rate. The rows' intake rates are full, so
  // no intake bucket empties and the eligible set is known from the ports.
  int retx_rate_row[NUM_DESTS];

  assign cfg_dest_retx_rate = retx_rate_row[cfg_dest_index];

  // THE RULE ON ITS OWN
  // Figures of the specified rule without the scheduler: every destination always eligible
  // and each frame committed before the next decision. They are printed, not checked.
  task automatic rule_figures();
    int eight[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int two[$] = '{0, 5};
    int sets[5][$];
    string names[5] = '{"3:1:1:1:1:1:1:1", "8:4:2:1:1:1:1:1", "16:1:1:1:1:1:1:1", "255:1",
                        "255:1:1:1:1:1:1:1"};
    sets[0] = '{3, 1, 1, 1, 1, 1, 1, 1};
    sets[1] = '{8, 4, 2, 1, 1, 1, 1, 1};
    sets[2] = '{16, 1, 1, 1, 1, 1, 1, 1};
    sets[3] = '{255, 1};
    sets[4] = '{255, 1, 1, 1, 1, 1, 1, 1};
    foreach (sets[index]) begin
      rule_frame_t frames[$];
      int members[$];
      int gaps[$];
      int counts[$];
      real over;
      real under;
      int windows;
      string line;
      members = (sets[index].size() == 2) ? two : eight;
      ideal_schedule(members, sets[index], 4000, frames);
      window_deviation(frames, members, sets[index], 63, over, under, windows);
      grant_gaps(frames, members, gaps, counts);
      line = "";
      foreach (members[slot]) line = {line, $sformatf(" %0d/%0d", counts[slot], gaps[slot])};
      $display("rule alone %s: 4000 frames, 64-frame windows %0d over and %0d under, frames/longest gap per destination%s",
               names[index], int'(over), int'(under), line);
    end
  endtask

  // RANDOM TRAFFIC
  // Twelve destinations of the port with random weights, readiness that flips at random,
  // refusals, random lengths, retransmissions, weight commits and an enable change, beside
  // ready destinations of another port and disabled ones. Every grant whose inputs held
  // still for the specification's 24 cycles is compared with the rule.
  task automatic random_phase(int which, string name, bit fast, bit slow_cuts, int cycles);
    fresh_reset();
    phase = which;
    rate_25g = fast;
    p_cut_ready = 60;
    latency_low = slow_cuts ? 200 : 4;
    latency_high = slow_cuts ? 450 : 120;
    p_refuse = 50;
    p_stall = 5;
    p_toggle = 4;
    p_mixed = 30;
    p_retx = 2;
    for (int dest = 0; dest < 12; dest++) begin
      automatic int weight = (dest < 2) ? ((dest == 0) ? 255 : 1) : $urandom_range(255, 1);
      streams[dest] = new();
      set_inputs(dest, 1'b1);
      toggle[dest] = 1'b1;
      mixed_lengths[dest] = dest >= 6;
      retx_source[dest] = dest % 3 == 0;
      retx_rate_row[dest] = RATE_25G;
      write_row(dest, 1'b1, PORT, `SCHED_ROW_WEIGHT(weight), FULL_INTAKE, FULL_INTAKE);
    end
    for (int dest = 16; dest < 20; dest++) begin
      set_inputs(dest, 1'b1);
      write_row(dest, 1'b1, OTHER_PORT, `SCHED_ROW_WEIGHT(4), FULL_INTAKE, FULL_INTAKE);
    end
    for (int dest = 24; dest < NUM_DESTS; dest++) set_inputs(dest, 1'b1);
    wait_rows();
    repeat (cycles / 3) @(posedge clk);
    for (int count = 0; count < 3; count++) begin
      automatic int dest = $urandom_range(11, 2);
      write_row(dest, 1'b1, PORT, `SCHED_ROW_WEIGHT($urandom_range(255, 1)), FULL_INTAKE,
                FULL_INTAKE);
    end
    repeat (cycles / 3) @(posedge clk);
    write_row(3, 1'b0, PORT, `SCHED_ROW_WEIGHT(7), FULL_INTAKE, FULL_INTAKE);
    repeat (cycles / 6) @(posedge clk);
    write_row(3, 1'b1, PORT, `SCHED_ROW_WEIGHT(7), FULL_INTAKE, FULL_INTAKE);
    repeat (cycles / 6) @(posedge clk);
    quiet_all();
    drain(200_000);
    report_grants(name, which, MIN_COMPARED);
  endtask

  // PROGRESS
  // Extreme legal weights with every destination backlogged and no refusals. No run of the
  // port's frames without one of a destination's own may be longer than its bound, counting
  // the run before its first frame and after its last.
  task automatic progress_phase(int which, string name, int members[$], int weights[$],
                                int count);
    rule_frame_t frames[$];
    int gaps[$];
    int counts[$];
    int weight_sum = 0;
    int stop_cycle;
    fresh_reset();
    phase = which;
    rate_25g = 1'b1;
    p_cut_ready = 70;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 0;
    p_stall = 0;
    p_toggle = 0;
    p_mixed = 0;
    p_retx = 0;
    foreach (members[index]) begin
      streams[members[index]] = new();
      set_inputs(members[index], 1'b0);
      write_row(members[index], 1'b1, PORT, `SCHED_ROW_WEIGHT(weights[index]), FULL_INTAKE,
                FULL_INTAKE);
      weight_sum += weights[index];
    end
    wait_rows();
    foreach (members[index]) want_ready[members[index]] = 1'b1;
    wait_commits(which, count);
    stop_cycle = rule_cycle;
    quiet_all();
    drain(100_000);
    phase_commits(which, stop_cycle, frames);
    grant_gaps(frames, members, gaps, counts);
    foreach (members[slot]) begin
      $display("%s: destination %0d (weight %0d of %0d) took %0d of %0d frames, share %0.1f, longest run without a frame %0d, bound %0d",
               name, members[slot], weights[slot], weight_sum, counts[slot], frames.size(),
               real'(frames.size()) * real'(weights[slot]) / real'(weight_sum), gaps[slot],
               progress_bound(weights[slot], weight_sum));
      if (counts[slot] == 0)
        fail($sformatf("%s: backlogged destination %0d was never granted in %0d frames", name,
                       members[slot], frames.size()));
      else if (progress_bound(weights[slot], weight_sum) >= 0 &&
               gaps[slot] > progress_bound(weights[slot], weight_sum))
        fail($sformatf("%s: destination %0d waited %0d frames, bound %0d", name, members[slot],
                       gaps[slot], progress_bound(weights[slot], weight_sum)));
    end
    report_grants(name, which, count / 2);
  endtask

  // MAIN
  initial begin
    int pair[$] = '{0, 5};
    int eight[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int heavy_pair[$] = '{255, 1};
    int heavy_eight[$] = '{255, 1, 1, 1, 1, 1, 1, 1};
    start_test();
    foreach (retx_rate_row[dest]) retx_rate_row[dest] = RATE_25G;

    rule_figures();
    random_phase(20, "random traffic at 25 Gb/s", 1'b1, 1'b0, 400_000);
    random_phase(21, "random traffic at 10 Gb/s, slow cuts", 1'b0, 1'b1, 2_000_000);
    progress_phase(30, "progress 255:1", pair, heavy_pair, 1500);
    progress_phase(31, "progress 255:1:1:1:1:1:1:1", eight, heavy_eight, 2000);

    $display("grants compared with the rule %0d, skipped %0d, mismatches %0d", rule_compared,
             rule_skipped, rule_mismatches);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    finish_test();
  end

endmodule
