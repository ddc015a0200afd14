`include "sched_models.svh"

module tb_sched_fairness;

  localparam string TEST_NAME = "sched_fairness";
  localparam int WATCHDOG_CYCLES = 8_000_000;

  localparam int COMMIT_WAIT_CYCLES = 2_000_000;

  `include "sched_rule_tb_common.svh"

  // RETRANSMIT RATE
  // No retransmit limit is set.
  assign cfg_dest_retx_rate = 16'd0;

  localparam int SETTLE_FRAMES = 63;

  int dests[8] = '{0, 5, 9, 12, 17, 22, 27, 31};
  int worst[3];

  // TARGET PHASE
  // Eight destinations of the port become backlogged together after a reset, with no
  // refusals and the intake buckets never empty, so the fairness target applies to every
  // run of 64 frames whose first frame has 63 frames of the phase before it.
  task automatic target_phase(int slot, int which, string name, int weights[8], int count);
    rule_frame_t frames[$];
    int list[$];
    int weight_list[$];
    real over;
    real under;
    real first_over;
    real first_under;
    int windows;
    int first_windows;
    int stop_cycle;
    int off;
    fresh_reset();
    phase = which;
    rate_25g = 1'b1;
    p_cut_ready = 70;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 0;
    p_stall = 0;
    foreach (dests[index]) begin
      streams[dests[index]] = new();
      set_inputs(dests[index], 1'b0);
      write_row(dests[index], 1'b1, PORT, `SCHED_ROW_WEIGHT(weights[index]), FULL_INTAKE,
                FULL_INTAKE);
      list.push_back(dests[index]);
      weight_list.push_back(weights[index]);
    end
    wait_rows();
    foreach (dests[index]) want_ready[dests[index]] = 1'b1;
    wait_commits(which, count);
    stop_cycle = rule_cycle;
    quiet_all();
    drain(100_000);

    phase_commits(which, stop_cycle, frames);
    window_deviation(frames, list, weight_list, SETTLE_FRAMES, over, under, windows);
    window_deviation(frames, list, weight_list, 0, first_over, first_under, first_windows);
    off = int'((over > -under) ? over : -under);
    worst[slot] = off;
    $display("%s: %0d frames, worst 64-frame window %0d wire bytes off the share (%0d over, %0d under) in %0d windows, bound %0d",
             name, frames.size(), off, int'(over), int'(under), windows, MIX_FRAME);
    $display("%s: counting the first 63 frames too, %0d over and %0d under in %0d windows",
             name, int'(first_over), int'(first_under), first_windows);
    report_grants(name, which, 1);
    if (windows < 100) fail($sformatf("%s: only %0d windows", name, windows));
    if (off > MIX_FRAME)
      fail($sformatf("%s: 64-frame window %0d wire bytes off the share, bound %0d", name, off,
                     MIX_FRAME));
  endtask

  // REFUSAL PHASES
  // Refused cuts and random splicer readiness. The specification gives no byte bound for
  // such traffic, so every grant whose inputs held still is compared with the rule and the
  // windows are only printed.
  task automatic refusal_phase(int which, string name, bit fast, int weights[8], int count);
    int rows[8];
    int counted;
    rule_frame_t frames[$];
    int list[$];
    int weight_list[$];
    real over;
    real under;
    int windows;
    foreach (weights[index]) begin
      rows[index] = `SCHED_ROW_WEIGHT(weights[index]);
      list.push_back(dests[index]);
      weight_list.push_back(weights[index]);
    end
    weighted_traffic(which, name, fast, dests, rows, count, counted);
    phase_commits(which + 1, rule_cycle, frames);
    window_deviation(frames, list, weight_list, SETTLE_FRAMES, over, under, windows);
    $display("%s: %0d frames, 64-frame windows %0d over and %0d under (not a bound here)", name,
             frames.size(), int'(over), int'(under));
    report_grants(name, which + 1, 1);
  endtask

  // MAIN
  initial begin
    int fair_a[8] = '{3, 1, 1, 1, 1, 1, 1, 1};
    int fair_b[8] = '{8, 4, 2, 1, 1, 1, 1, 1};
    int fair_c[8] = '{16, 1, 1, 1, 1, 1, 1, 1};
    start_test();

    target_phase(0, 10, "fairness 3:1:1:1:1:1:1:1", fair_a, 1200);
    target_phase(1, 11, "fairness 8:4:2:1:1:1:1:1", fair_b, 1200);
    target_phase(2, 12, "fairness 16:1:1:1:1:1:1:1", fair_c, 1200);
    refusal_phase(0, "refusals 3:1:1:1:1:1:1:1 at 25 Gb/s", 1'b1, fair_a, 1000);
    refusal_phase(1, "refusals 8:4:2:1:1:1:1:1 at 10 Gb/s", 1'b0, fair_b, 600);

    $display(
        "worst 64-frame window: 3:1:1:1:1:1:1:1 %0d, 8:4:2:1:1:1:1:1 %0d, 16:1:1:1:1:1:1:1 %0d wire bytes, bound %0d",
        worst[0], worst[1], worst[2], MIX_FRAME);
    $display("grants compared with the rule %0d, skipped %0d, mismatches %0d", rule_compared,
             rule_skipped, rule_mismatches);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    finish_test();
  end

endmodule
