// Common part of the scheduler testbenches that compare grants with the rule.
// The including testbench declares TEST_NAME, WATCHDOG_CYCLES and COMMIT_WAIT_CYCLES first.

  `include "sched_tb_common.svh"
  `include "sched_grant_rule.svh"

  // LOSS MONITOR
  // The effective intake rate is the row's rate.
  always @(posedge clk) begin
    for (int dest = 0; dest < NUM_DESTS; dest++) s_dest_intake_rate[dest*16+:16] <= cfg_rate[dest];
  end

  // PHASES
  task automatic fresh_reset();
    reset_length  = 5;
    reset_request = 1'b1;
    while (!rst) @(posedge clk);
    while (rst) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_commits(int which, int count);
    int waited = 0;
    int seen = 0;
    while (seen < count && waited < COMMIT_WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
      seen = rule_phase_commits.exists(which) ? rule_phase_commits[which] : 0;
    end
    if (waited >= COMMIT_WAIT_CYCLES)
      fail($sformatf("phase %0d did not reach %0d frames", which, count));
  endtask

  function automatic void report_grants(string name, int which, int minimum);
    int compared;
    int skipped;
    int misses;
    string first_misses;
    phase_grant_counts(which, compared, skipped, misses, first_misses);
    $display("%s: %0d grants compared with the rule, %0d with an input changed in the %0d cycles before",
             name, compared, skipped, RULE_STALE + RULE_MARGIN);
    if (misses > 0)
      $display("%s: %0d grants differ from the rule, the first at grants%s of the phase", name,
               misses, first_misses);
    if (compared < minimum)
      fail($sformatf("%s: only %0d grants compared with the rule", name, compared));
  endfunction
