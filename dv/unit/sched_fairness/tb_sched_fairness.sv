// Fairness target test of bru_egress_sched over every 64-frame window.
`include "sched_models.svh"

module tb_sched_fairness;

  localparam string TEST_NAME = "sched_fairness";
  localparam int WATCHDOG_CYCLES = 3_000_000;

  `include "sched_tb_common.svh"

  localparam int WINDOW = 64;
  localparam real PACE_TOLERANCE = 0.01;

  // LOSS MONITOR AND RETRANSMIT RATE
  // The effective intake rate is the row's rate, and no retransmit limit is set.
  assign cfg_dest_retx_rate = 16'd0;

  always @(posedge clk) begin
    for (int dest = 0; dest < NUM_DESTS; dest++) s_dest_intake_rate[dest*16+:16] <= cfg_rate[dest];
  end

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
    int counted;
    foreach (dests[index]) begin
      check.set_weight(dests[index], inv_weights[index]);
      reference_check.set_weight(dests[index], inv_weights[index]);
      settled_check.set_weight(dests[index], inv_weights[index]);
      reference.set_weight(dests[index], inv_weights[index]);
    end
    weighted_traffic(which, name, fast, dests, inv_weights, target_frames, counted);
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

  // MAIN
  initial begin
    int fair_a[8] = '{20000, 60000, 60000, 60000, 60000, 60000, 60000, 60000};
    int fair_b[8] = '{8000, 16000, 32000, 64000, 64000, 64000, 64000, 64000};
    start_test();

    fairness_phase(0, "fairness 3:1:1:1:1:1:1:1 at 25 Gb/s", 1'b1, fair_a, 1000);
    fairness_phase(1, "fairness 8:4:2:1:1:1:1:1 at 10 Gb/s", 1'b0, fair_b, 600);

    $display(
        "worst 64-frame window: 3:1:1:1:1:1:1:1 %0d and %0d bytes, 8:4:2:1:1:1:1:1 %0d and %0d bytes, bound %0d",
        worst_over[0], worst_under[0], worst_over[1], worst_under[1], MIX_FRAME);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    finish_test();
  end

endmodule
