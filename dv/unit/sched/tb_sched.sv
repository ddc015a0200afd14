// Unit test of bru_egress_sched against models of the splicer, the builder and the grant rules.
`include "sched_models.svh"

module tb_sched;

  localparam string TEST_NAME = "sched";
  localparam int WATCHDOG_CYCLES = 12_000_000;

  `include "sched_tb_common.svh"

  localparam real PACE_TOLERANCE = 0.01;

  `include "sched_bucket_model.svh"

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

  // 64-FRAME WINDOWS
  // Each destination's wire bytes in every run of 64 committed frames of a phase against
  // its weighted share of the run. Runs start once the history holds 63 frames of the
  // phase and end before the destinations stop being ready.
  function automatic int window_deviation(int which, int dests[8], int weights[8],
                                          output int windows);
    commit_t run[$];
    int weight_sum = 0;
    int worst = 0;
    windows = 0;
    foreach (weights[index]) weight_sum += weights[index];
    foreach (commits[index]) begin
      if (commits[index].phase == which && commits[index].cycle <= weighted_stop_cycle)
        run.push_back(commits[index]);
    end
    for (int first = 63; first + 64 <= run.size(); first++) begin
      longint total = 0;
      longint bytes[8];
      foreach (bytes[index]) bytes[index] = 0;
      for (int frame = first; frame < first + 64; frame++) begin
        total += run[frame].wire_bytes;
        foreach (dests[index]) if (run[frame].dest == dests[index]) bytes[index] += run[frame].wire_bytes;
      end
      foreach (dests[index]) begin
        real off = real'(bytes[index]) - real'(total) * real'(weights[index]) / real'(weight_sum);
        if (off < 0.0) off = -off;
        if (int'(off) > worst) worst = int'(off);
      end
      windows++;
    end
    return worst;
  endfunction

  // WEIGHTED PACING PHASE
  // Eight continuously backlogged destinations with unequal weights, spread over the tree,
  // paced to the port rate, with the 64-frame bound checked on their committed frames.
  task automatic weighted_phase(int which, string name, bit fast, int weights[8],
                                int target_frames);
    int dests[8] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int counted;
    int windows;
    int worst;
    real rate;
    real expected;
    weighted_refuse = 0;
    weighted_traffic(which, name, fast, dests, weights, target_frames, counted);
    rate = phase_rate(phase, 20 * CLK_MHZ, 1'b0);
    expected = real'(fast ? RATE_25G : RATE_10G);
    $display("%s: %0d frames, granted %.1f wire bytes per us against %.0f (%.3f%%)", name, counted,
             rate, expected, 100.0 * (rate - expected) / expected);
    if (rate < expected * (1.0 - PACE_TOLERANCE) || rate > expected * (1.0 + PACE_TOLERANCE)) begin
      fail($sformatf("%s: pacing %.1f bytes per us against %.0f", name, rate, expected));
    end
    worst = window_deviation(which + 1, dests, weights, windows);
    $display("%s: worst 64-frame window %0d wire bytes off the share over %0d windows (bound %0d)",
             name, worst, windows, MIX_FRAME);
    if (windows < 100) fail($sformatf("%s: only %0d windows", name, windows));
    if (worst > MIX_FRAME) fail($sformatf("%s: 64-frame window %0d bytes off the share", name, worst));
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
      write_row(dest, 1'b1, PORT, 1 << (dest % 4), FULL_INTAKE, FULL_INTAKE);
    end
    write_row(INTAKE_DEST, 1'b1, PORT, 64, INTAKE_RATE, INTAKE_BURST);
    for (int dest = 16; dest < 24; dest++) begin
      set_inputs(dest, 1'b1);
      write_row(dest, 1'b1, OTHER_PORT, 16, FULL_INTAKE, FULL_INTAKE);
    end
    for (int dest = 24; dest < NUM_DESTS; dest++) set_inputs(dest, 1'b1);
    wait_rows();
    start_cycle = cycle;
    start_ticks = ticks;

    // move a destination away and back between its grants
    repeat (cycles / 4) @(posedge clk);
    write_row(MOVE_DEST, 1'b1, OTHER_PORT, 16, FULL_INTAKE, FULL_INTAKE);
    write_row(RESTART_DEST, 1'b0, PORT, 16, FULL_INTAKE, FULL_INTAKE);
    repeat (cycles / 8) @(posedge clk);
    write_row(RESTART_DEST, 1'b1, PORT, 16, FULL_INTAKE, FULL_INTAKE);
    repeat (cycles / 8) @(posedge clk);
    write_row(MOVE_DEST, 1'b1, PORT, 16, FULL_INTAKE, FULL_INTAKE);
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
  // Four equal destinations, one of them with retransmissions, which take port time but do
  // not count against its share of new frames.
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
      write_row(dest, 1'b1, PORT, 8, FULL_INTAKE, FULL_INTAKE);
      counted_start += frames_ok[dest];
    end
    retx_share = 255;
    wait_rows();
    while (counted < target_frames && waited < 2_000_000) begin
      @(posedge clk);
      waited++;
      counted = -counted_start;
      foreach (dests[index]) counted += frames_ok[dests[index]];
    end
    quiet_all();
    drain(100_000);
    retx_share = 26;
    foreach (dests[index]) begin
      share_bytes[index] = 0;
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
      $display("retx: destination %0d sent %0d bytes of new frames, share %0d",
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
           "retransmitted bytes charged: a destination's new frames are %0d bytes off its share",
           worst));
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
      write_row(dests[index], 1'b1, PORT, 8, FULL_INTAKE, FULL_INTAKE);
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
  localparam int GRANT_LATENCY_MAX = 26;  // 24 cycles to the decision, and the request

  task automatic latency_phase();
    phase = 50;
    rate_25g = 1'b1;
    p_cut_ready = 100;
    latency_low = 8;
    latency_high = 8;
    p_refuse = 0;
    streams[7] = new();
    set_inputs(7, 1'b0);
    write_row(7, 1'b1, PORT, 8, FULL_INTAKE, FULL_INTAKE);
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
    if (latency_cycles < 1 || latency_cycles > GRANT_LATENCY_MAX) begin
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
    int reset_end;
    longint pops_after;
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
      write_row(dests[index], 1'b1, PORT, index + 1, FULL_INTAKE, FULL_INTAKE);
    end
    retx_source[dests[0]] = 1'b1;
    retx_source[dests[1]] = 1'b1;
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    p_retx = 20;
    wait_rows();
    repeat (20 * CLK_MHZ + $urandom_range(CLK_MHZ)) @(posedge clk);
    grants_before = 0;
    foreach (grants[index]) if (grants[index].phase == 30) grants_before++;
    @(posedge clk);
    reset_length  = $urandom_range(12, 3);
    reset_request = 1'b1;
    while (!rst) @(posedge clk);
    // first cycle after reset: this row reaches the scheduler on the edge that ends reset
    write_row(dests[0], 1'b1, PORT, 1, FULL_INTAKE, FULL_INTAKE);
    // Pops wait until the rows are in, because the bucket model follows the weight sums of
    // the scheduler only approximately while they change from cycle to cycle.
    p_retx = 0;
    while (rst) begin
      if (m_dest_pop_allow != '0) fail("pop allowed during reset");
      @(posedge clk);
    end
    reset_end = cycle;
    phase = 31;
    // the first row's buckets are full, the others are not enabled yet
    repeat (8) @(posedge clk);
    if (!m_dest_pop_allow[dests[0]]) fail("no pop allowed for the row written after reset");
    if (m_dest_pop_allow[dests[1]]) fail("pop allowed for a row not written since reset");
    for (int index = 1; index < 6; index++) begin
      write_row(dests[index], 1'b1, PORT, index + 1, FULL_INTAKE, FULL_INTAKE);
    end
    wait_rows();
    repeat (64) @(posedge clk);
    p_retx = 20;
    repeat (20 * CLK_MHZ) @(posedge clk);
    foreach (grants[index]) begin
      if (grants[index].phase == 31) grants_after++;
      if (grants[index].phase == 31 && grants[index].dest == dests[0]) first_row_grants++;
    end
    $display(
        "reset: %0d grants before reset, %0d after, %0d for the row written in the first cycle",
        grants_before, grants_after, first_row_grants);
    pops_after = pop_bytes(dests[0], reset_end, cycle) + pop_bytes(dests[1], reset_end, cycle);
    $display("reset: %0d bytes popped after reset", pops_after);
    if (grants_after < 20) fail($sformatf("only %0d grants in 20 us after reset", grants_after));
    if (first_row_grants == 0) fail("row written in the first cycle after reset was lost");
    if (pops_after == 0) fail("no pop after reset");
    p_retx = 0;
    use_pop_gate = 1'b0;
    single_pop = 1'b0;
    quiet_all();
    drain(100_000);
  endtask

  // POP GATING PER DESTINATION
  // Two destinations pop as fast as their gates allow, one capped by a low RETX_RATE and
  // one by its part of the share and the spare, and a destination of another port tries to
  // pop as well.
  localparam int SLOW_DEST = 3;
  localparam int FAST_DEST = 8;
  localparam int AWAY_DEST = 11;
  localparam int SLOW_RETX_RATE = 200;

  // Bytes per microsecond of a destination's part of the share at weight over the sum.
  function automatic real share_part(int share, int weight, int weight_sum);
    return real'((longint'(share) * (rate_25g ? RATE_25G : RATE_10G) * weight) >> 8) /
        real'(weight_sum);
  endfunction

  // Checks a destination's pops over span_ticks against its fill and depth in bytes.
  function automatic void check_pops(string name, longint bytes, real fill, real depth,
                                     int span_ticks);
    real limit = 2.0 * depth + fill * real'(span_ticks + 1) + 5.0 * real'(MIX_FRAME);
    real floor = fill * real'(span_ticks) - real'(MIX_FRAME);
    $display("%s: %0d bytes popped in %0d us at %.1f bytes per us (limits %.0f to %.0f)", name,
             bytes, span_ticks, fill, floor, limit);
    if (real'(bytes) > limit || real'(bytes) < floor)
      fail($sformatf("%s: %0d bytes popped in %0d us at %.1f bytes per us", name, bytes,
                     span_ticks, fill));
  endfunction

  // Checks a destination's pops against the floor of its part.
  function automatic void check_part(string name, longint bytes, real fill, int span_ticks);
    real floor = fill * real'(span_ticks) - real'(MIX_FRAME);
    $display("%s: %0d bytes popped in %0d us, its part %.1f bytes per us (at least %.0f)", name,
             bytes, span_ticks, fill, floor);
    if (real'(bytes) < floor)
      fail($sformatf("%s: %0d bytes popped in %0d us below a part of %.1f bytes per us", name,
                     bytes, span_ticks, fill));
  endfunction

  task automatic pop_gating_phase(int span_us);
    int start_cycle;
    int start_ticks;
    int end_cycle;
    int span_ticks;
    int split_cycles = 0;
    real fast_fill;
    phase = 60;
    rate_25g = 1'b1;
    retx_share = 255;
    p_cut_ready = 100;
    p_refuse = 0;
    p_stall = 0;
    retx_rate_row[SLOW_DEST] = SLOW_RETX_RATE;
    retx_rate_row[FAST_DEST] = RATE_25G;
    retx_rate_row[AWAY_DEST] = RATE_25G;
    foreach (retx_source[dest])
      retx_source[dest] = dest == SLOW_DEST || dest == FAST_DEST || dest == AWAY_DEST;
    foreach (want_ready[dest]) want_ready[dest] = 1'b0;
    write_row(SLOW_DEST, 1'b1, PORT, 1, FULL_INTAKE, FULL_INTAKE);
    write_row(FAST_DEST, 1'b1, PORT, 3, FULL_INTAKE, FULL_INTAKE);
    write_row(AWAY_DEST, 1'b1, OTHER_PORT, 4, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    repeat (64) @(posedge clk);
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    p_retx = 10000;
    start_cycle = cycle;
    start_ticks = ticks;
    for (int step = 0; step < span_us * CLK_MHZ; step++) begin
      @(posedge clk);
      if (!m_dest_pop_allow[SLOW_DEST] && m_dest_pop_allow[FAST_DEST]) split_cycles++;
    end
    end_cycle = cycle;
    span_ticks = ticks - start_ticks;
    p_retx = 0;
    // The limited destination's spent part is made up from the spare only within its rate,
    // and the other takes the rest of the share.
    fast_fill = share_part(255, 4, 4) - real'(SLOW_RETX_RATE);
    check_pops("pop gating, RETX_RATE cap", pop_bytes(SLOW_DEST, start_cycle, end_cycle),
               real'(SLOW_RETX_RATE), real'(FRAME_MAX), span_ticks);
    check_part("pop gating, part", pop_bytes(FAST_DEST, start_cycle, end_cycle),
               share_part(255, 3, 4), span_ticks);
    if (real'(pop_bytes(FAST_DEST, start_cycle, end_cycle)) > fast_fill * real'(span_ticks + 1) +
        4.0 * real'(FRAME_MAX) + 5.0 * real'(MIX_FRAME))
      fail("pop gating: the share and the spare exceeded");
    $display("pop gating: destination of another port popped %0d bytes, %0d cycles held alone",
             pop_bytes(AWAY_DEST, start_cycle, end_cycle), split_cycles);
    if (pop_bytes(AWAY_DEST, start_cycle, end_cycle) != 0)
      fail("a destination of another port was allowed to pop");
    if (split_cycles == 0) fail("the limited destination was never held alone");
    use_pop_gate = 1'b0;
    single_pop   = 1'b0;
    retx_share   = 26;
    retx_rate_row[SLOW_DEST] = RATE_25G;
    quiet_all();
    drain(100_000);
  endtask

  // DUE FRAMES WITHOUT A GRANT
  // A backlogged destination whose cut request is never taken has five frames fall due at
  // once. They must pop one after another as the gate reopens, without a grant.
  localparam int DUE_DEST = 6;
  localparam int DUE_PEER = 10;
  localparam int DUE_COUNT = 5;
  // The gate closes for three cycles after each pop, and the model pops a cycle after it
  // sees the gate open.
  localparam int DUE_WAIT_MAX = 5;

  task automatic due_burst_phase();
    int first;
    int worst = 0;
    int grants_before;
    phase = 65;
    rate_25g = 1'b1;
    p_cut_ready = 0;
    p_refuse = 0;
    streams[DUE_DEST] = new();
    streams[DUE_PEER] = new();
    set_inputs(DUE_DEST, 1'b1);
    set_inputs(DUE_PEER, 1'b1);
    write_row(DUE_DEST, 1'b1, PORT, 1, FULL_INTAKE, FULL_INTAKE);
    write_row(DUE_PEER, 1'b1, PORT, 1, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    repeat (64) @(posedge clk);
    grants_before = grants.size();
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    first = due_waits.size();
    due_since[DUE_DEST] = cycle;
    due_frames[DUE_DEST] = DUE_COUNT;
    repeat (100) @(posedge clk);
    for (int index = first; index < due_waits.size(); index++)
      if (due_waits[index] > worst) worst = due_waits[index];
    $display("due frames: %0d of %0d popped without a grant, at most %0d cycles apart (%0d grants)",
             due_waits.size() - first, DUE_COUNT, worst, grants.size() - grants_before);
    if (due_waits.size() - first != DUE_COUNT || due_frames[DUE_DEST] != 0)
      fail($sformatf("due frames: %0d of %0d popped", due_waits.size() - first, DUE_COUNT));
    if (worst > DUE_WAIT_MAX) fail($sformatf("due frames: a pop waited %0d cycles", worst));
    if (!m_cut_valid) fail("due frames: no cut request was waiting");
    use_pop_gate = 1'b0;
    single_pop = 1'b0;
    p_cut_ready = 100;
    quiet_all();
    drain(100_000);
  endtask

  // OVERDRAFT BY AN EXPIRED FRAME
  // A backlogged destination at its intake limit keeps its intake bucket near zero with its
  // own cuts. A frame of it expires every 10 us and must pop at once, and its new frames wait
  // for the bucket to climb back to zero, so cuts and pops together keep to the intake rate.
  localparam int OVER_DEST = 20;
  localparam int OVER_PEER = 21;
  localparam int OVER_RATE = 800;
  localparam int OVER_BURST = 4000;

  task automatic intake_overdraft_phase(int span_us);
    int start_cycle;
    int start_ticks;
    int span_ticks;
    int first;
    int worst = 0;
    int pops_counted;
    longint pops;
    longint cuts;
    longint limit;
    longint floor;
    phase = 61;
    rate_25g = 1'b1;
    p_cut_ready = 80;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 0;
    p_stall = 0;
    streams[OVER_DEST] = new();
    streams[OVER_PEER] = new();
    set_inputs(OVER_DEST, 1'b1);
    set_inputs(OVER_PEER, 1'b1);
    write_row(OVER_DEST, 1'b1, PORT, 1, OVER_RATE, OVER_BURST);
    write_row(OVER_PEER, 1'b1, PORT, 1, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    // the burst is spent first, so every expiry below meets a bucket near zero
    repeat (10 * CLK_MHZ) @(posedge clk);
    start_cycle = cycle;
    start_ticks = ticks;
    first = due_waits.size();
    grant_level_checks = 0;
    for (int period = 0; period < span_us / 10; period++) begin
      due_since[OVER_DEST] = cycle;
      due_frames[OVER_DEST] = 1;
      repeat (10 * CLK_MHZ) @(posedge clk);
    end
    span_ticks = ticks - start_ticks;
    pops_counted = due_waits.size() - first;
    for (int index = first; index < due_waits.size(); index++)
      if (due_waits[index] > worst) worst = due_waits[index];
    pops = pop_bytes(OVER_DEST, start_cycle, cycle);
    cuts = cut_bytes(OVER_DEST, start_cycle, cycle);
    limit = OVER_BURST + FRAME_MAX + longint'(OVER_RATE) * (span_ticks + 1) + 6 * MIX_FRAME;
    floor = longint'(OVER_RATE) * span_ticks - FRAME_MAX - 3 * MIX_FRAME;
    $display("overdraft: %0d expired frames popped, the longest wait %0d cycles", pops_counted,
             worst);
    $display("overdraft: %0d us, %0d bytes of cuts and %0d of pops (limits %0d to %0d)",
             span_ticks, cuts, pops, floor, limit);
    $display("overdraft: %0d grants checked against the intake level, %0d below zero",
             grant_level_checks, grant_level_errors);
    if (pops_counted != span_us / 10)
      fail($sformatf("overdraft: %0d of %0d expired frames popped", pops_counted, span_us / 10));
    if (worst > DUE_WAIT_MAX) fail($sformatf("overdraft: an expired frame waited %0d cycles", worst));
    if (pops + cuts > limit || pops + cuts < floor)
      fail($sformatf("overdraft: %0d bytes in %0d us at %0d bytes per us", pops + cuts, span_ticks,
                     OVER_RATE));
    if (grant_level_checks == 0) fail("overdraft: no grant checked");
    use_pop_gate = 1'b0;
    single_pop   = 1'b0;
    quiet_all();
    drain(100_000);
  endtask

  // SHARE BY WEIGHT OVER THE ENABLED DESTINATIONS
  // Two destinations pop as fast as their gates allow while a third, enabled but idle, does
  // not pop, so its part is spare. Each busy one must get at least its own part, which the
  // lower-numbered one cannot take from the other, and together they use the whole share.
  // Then the idle one is disabled, which raises the parts of the other two.
  localparam int SPLIT_LIGHT = 16;
  localparam int SPLIT_HEAVY = 18;
  localparam int SPLIT_IDLE = 19;

  task automatic share_weight_phase(int span_us);
    int start_cycle;
    int start_ticks;
    for (int step = 0; step < 2; step++) begin
      int sum = (step == 0) ? 8 : 4;
      longint light;
      longint heavy;
      real whole;
      phase = 66 + step;
      rate_25g = 1'b1;
      retx_share = 26;
      p_stall = 0;
      foreach (want_ready[dest]) want_ready[dest] = 1'b0;
      retx_source[SPLIT_LIGHT] = 1'b1;
      retx_source[SPLIT_HEAVY] = 1'b1;
      write_row(SPLIT_LIGHT, 1'b1, PORT, 1, FULL_INTAKE, FULL_INTAKE);
      write_row(SPLIT_HEAVY, 1'b1, PORT, 3, FULL_INTAKE, FULL_INTAKE);
      write_row(SPLIT_IDLE, step == 0, PORT, 4, FULL_INTAKE, FULL_INTAKE);
      wait_rows();
      repeat (64) @(posedge clk);
      use_pop_gate = 1'b1;
      single_pop = 1'b1;
      p_retx = 10000;
      start_cycle = cycle;
      start_ticks = ticks;
      repeat (span_us * CLK_MHZ) @(posedge clk);
      p_retx = 0;
      light = pop_bytes(SPLIT_LIGHT, start_cycle, cycle);
      heavy = pop_bytes(SPLIT_HEAVY, start_cycle, cycle);
      check_part($sformatf("share over weight sum %0d, weight 1", sum), light,
                 share_part(26, 1, sum), ticks - start_ticks);
      check_part($sformatf("share over weight sum %0d, weight 3", sum), heavy,
                 share_part(26, 3, sum), ticks - start_ticks);
      whole = share_part(26, 1, 1);
      check_pops($sformatf("share over weight sum %0d, both", sum), light + heavy, whole,
                 2.0 * real'(FRAME_MAX), ticks - start_ticks);
      use_pop_gate = 1'b0;
      single_pop = 1'b0;
      quiet_all();
      drain(100_000);
    end
  endtask

  // LIGHT WEIGHTS AND LATE STARTERS
  // A weight-1 destination beside heavy ones holds less than a frame of share in the 63
  // frames of the history. The wait since its last frame must bring it a grant within
  // 2 W / w frames and 64 more. Two destinations that become ready only after the others
  // have filled the history must get a first grant within 64 frames.
  task automatic light_phase(int which, string name, int weights[8], int late, int limit);
    int dests[8] = '{2, 4, 7, 13, 15, 23, 28, 30};
    int start_commits;
    int late_start;
    int worst = 0;
    phase = which;
    rate_25g = 1'b1;
    p_cut_ready = 100;
    latency_low = 8;
    latency_high = 40;
    p_refuse = 0;
    p_stall = 0;
    foreach (dests[index]) begin
      if (weights[index] == 0) continue;
      streams[dests[index]] = new();
      set_inputs(dests[index], index < 8 - late);
      write_row(dests[index], 1'b1, PORT, weights[index], FULL_INTAKE, FULL_INTAKE);
    end
    wait_rows();
    while (commits.size() == 0 || commits[$].phase != which) @(posedge clk);
    start_commits = commits.size() - 1;
    while (commits.size() - start_commits < 200) @(posedge clk);
    late_start = commits.size();
    for (int index = 8 - late; index < 8; index++) want_ready[dests[index]] = 1'b1;
    while (commits.size() - start_commits < limit + 400) @(posedge clk);
    // the longest run of the port's frames without one of the destination's, once it is ready
    foreach (dests[index]) begin
      int gap = 0;
      int from = (index >= 8 - late) ? late_start : start_commits;
      if (weights[index] == 0) continue;
      for (int frame = from; frame < commits.size(); frame++) begin
        if (commits[frame].dest == dests[index]) gap = 0;
        else gap++;
        if (gap > worst) worst = gap;
      end
    end
    $display("%s: longest run without a frame of a ready destination %0d frames (limit %0d)", name,
             worst, limit);
    if (worst > limit) fail($sformatf("%s: a destination waited %0d frames", name, worst));
    quiet_all();
    drain(100_000);
  endtask

  // MINIMUM FRAMES
  // Eight backlogged destinations with 64-byte payloads, so grants come 28 cycles apart and
  // meet cuts in flight, with cut results in order within 20 cycles. The 64-frame bound is
  // specified for the frames of the fairness target only, and a destination has at most one
  // cut in flight, so this phase reports its worst window and checks it against two frames.
  task automatic minimum_frame_phase(int target_frames);
    int dests[8] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int weights[8] = '{3, 1, 1, 1, 1, 1, 1, 1};
    int counted;
    int windows;
    int worst;
    fixed_length = 64;
    in_order_cuts = 1'b1;
    weighted_refuse = 0;
    weighted_latency_high = 20;
    weighted_traffic(70, "minimum frames", 1'b1, dests, weights, target_frames, counted);
    weighted_latency_high = 60;
    fixed_length = -1;
    in_order_cuts = 1'b0;
    worst = window_deviation(71, dests, weights, windows);
    $display("minimum frames: worst 64-frame window %0d wire bytes off the share over %0d windows (one frame %0d)",
             worst, windows, 64 + OVERHEAD);
    if (windows < 100) fail($sformatf("minimum frames: only %0d windows", windows));
    if (worst > 2 * (64 + OVERHEAD))
      fail($sformatf("minimum frames: 64-frame window %0d bytes off the share", worst));
  endtask

  // INTAKE RATE CHANGES
  // The loss monitor's effective rate for a backlogged destination changes twice, and the
  // cut bytes of each period follow the rate of that period.
  localparam int RATE_DEST = 24;
  localparam int RATE_PEER = 25;
  localparam int RATE_BURST = 2000;

  task automatic intake_rate_phase(int span_us);
    int rates[3] = '{600, 1200, 300};
    phase = 62;
    rate_25g = 1'b1;
    p_cut_ready = 80;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 0;
    p_stall = 0;
    streams[RATE_DEST] = new();
    streams[RATE_PEER] = new();
    set_inputs(RATE_DEST, 1'b1);
    set_inputs(RATE_PEER, 1'b1);
    intake_override[RATE_DEST] = rates[0];
    write_row(RATE_DEST, 1'b1, PORT, 16, 3125, RATE_BURST);
    write_row(RATE_PEER, 1'b1, PORT, 16, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    foreach (rates[period]) begin
      automatic int start_cycle;
      automatic int start_ticks;
      automatic int span_ticks;
      automatic longint bytes;
      automatic longint limit;
      automatic longint floor;
      intake_override[RATE_DEST] = rates[period];
      start_cycle = cycle;
      start_ticks = ticks;
      repeat (span_us * CLK_MHZ) @(posedge clk);
      span_ticks = ticks - start_ticks;
      bytes = cut_bytes(RATE_DEST, start_cycle, cycle);
      // a period can start or end with a full bucket and a frame in flight
      limit = RATE_BURST + longint'(rates[period]) * (span_ticks + 1) + 2 * MIX_FRAME;
      floor = longint'(rates[period]) * span_ticks - RATE_BURST - 2 * MIX_FRAME;
      $display("intake rate %0d: %0d bytes in %0d us (limits %0d to %0d)", rates[period], bytes,
               span_ticks, floor, limit);
      if (bytes > limit || bytes < floor)
        fail($sformatf("intake rate %0d: %0d bytes in %0d us", rates[period], bytes, span_ticks));
    end
    intake_override[RATE_DEST] = -1;
    quiet_all();
    drain(100_000);
  endtask

  // INTAKE REFILL
  // A destination without intake rate pops expired frames until its intake bucket is one
  // maximum frame below zero. A refill fills the bucket to its burst and starts a replay,
  // whose pops stop at zero.
  localparam int REFILL_DEST = 29;
  localparam int REFILL_BURST = 6000;

  task automatic refill_phase(int span_us);
    int start_cycle;
    int refill_cycle;
    longint first_bytes;
    longint refill_bytes;
    phase = 64;
    rate_25g = 1'b1;
    retx_share = 255;
    p_stall = 0;
    retx_rate_row[REFILL_DEST] = RATE_25G;
    intake_override[REFILL_DEST] = 0;
    foreach (want_ready[dest]) want_ready[dest] = 1'b0;
    retx_source[REFILL_DEST] = 1'b1;
    write_row(REFILL_DEST, 1'b1, PORT, 1, RATE_25G, REFILL_BURST);
    wait_rows();
    repeat (64) @(posedge clk);
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    p_retx = 10000;
    start_cycle = cycle;
    repeat (span_us * CLK_MHZ) @(posedge clk);
    refill_cycle = cycle;
    pop_retries_value[REFILL_DEST] = 0;
    s_refill_valid <= 1'b1;
    s_refill_dest  <= REFILL_DEST;
    @(posedge clk);
    s_refill_valid <= 1'b0;
    repeat (span_us * CLK_MHZ) @(posedge clk);
    p_retx = 0;
    first_bytes = pop_bytes(REFILL_DEST, start_cycle, refill_cycle);
    refill_bytes = pop_bytes(REFILL_DEST, refill_cycle, cycle);
    // the pop that crosses the threshold and those that slip through the closing gate
    $display("refill: %0d bytes of expired frames popped from a bucket of %0d (limits %0d to %0d)",
             first_bytes, REFILL_BURST, REFILL_BURST + FRAME_MAX,
             REFILL_BURST + FRAME_MAX + 5 * MIX_FRAME);
    $display("refill: %0d bytes of replay popped after the refill (limits %0d to %0d)",
             refill_bytes, REFILL_BURST, REFILL_BURST + 5 * MIX_FRAME);
    if (first_bytes < REFILL_BURST + FRAME_MAX || first_bytes > REFILL_BURST + FRAME_MAX + 5 * MIX_FRAME)
      fail($sformatf("%0d bytes of expired frames popped from a bucket of %0d", first_bytes,
                     REFILL_BURST));
    if (refill_bytes < REFILL_BURST || refill_bytes > REFILL_BURST + 5 * MIX_FRAME)
      fail($sformatf("%0d bytes of replay popped after a refill to %0d", refill_bytes,
                     REFILL_BURST));
    use_pop_gate = 1'b0;
    single_pop = 1'b0;
    retx_share = 26;
    intake_override[REFILL_DEST] = -1;
    quiet_all();
    drain(100_000);
  endtask

  // REPLAYED FRAME LOST AGAIN
  // After a refill a replay pops as fast as the intake bucket allows, so the bucket stays
  // near zero. Every 10 us one replayed frame expires again. Its expiry comes before its
  // pop, which must go at once under the expired rule, and the replay around it must keep
  // to the intake rate.
  localparam int LOST_DEST = 27;
  localparam int LOST_RATE = 800;
  localparam int LOST_BURST = 4000;
  localparam int LOST_WAIT_MAX = 8;  // expiry to pop: the gate's four cycles and a pop hold

  task automatic replay_lost_phase(int span_us);
    int start_cycle;
    int start_ticks;
    int span_ticks;
    int worst = 0;
    int expired_pops = 0;
    longint pops;
    longint limit;
    longint floor;
    phase = 70;
    rate_25g = 1'b1;
    retx_share = 255;
    p_stall = 0;
    retx_rate_row[LOST_DEST] = RATE_25G;
    foreach (want_ready[dest]) want_ready[dest] = 1'b0;
    streams[LOST_DEST] = new();
    write_row(LOST_DEST, 1'b1, PORT, 1, LOST_RATE, LOST_BURST);
    wait_rows();
    repeat (64) @(posedge clk);
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    pop_retries_value[LOST_DEST] = 0;
    s_refill_valid <= 1'b1;
    s_refill_dest  <= LOST_DEST;
    @(posedge clk);
    s_refill_valid <= 1'b0;
    due_frames[LOST_DEST] = 1_000_000;
    due_since[LOST_DEST] = cycle;
    // the burst is spent first, so every expiry below meets a bucket near zero
    repeat (10 * CLK_MHZ) @(posedge clk);
    start_cycle = cycle;
    start_ticks = ticks;
    for (int period = 0; period < span_us / 10; period++) begin
      int expiry_cycle;
      int waited = 0;
      repeat (10 * CLK_MHZ - 1) @(posedge clk);
      s_expiry_valid <= 1'b1;
      s_expiry_dest  <= LOST_DEST;
      pop_retries_value[LOST_DEST] = 1;
      @(posedge clk);
      s_expiry_valid <= 1'b0;
      expiry_cycle = cycle;
      while (!(s_pop_valid && s_pop_dest == LOST_DEST && s_pop_retries != 0) && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      pop_retries_value[LOST_DEST] = 0;
      if (waited < 4000) expired_pops++;
      if (cycle - expiry_cycle > worst) worst = cycle - expiry_cycle;
    end
    span_ticks = ticks - start_ticks;
    pops = pop_bytes(LOST_DEST, start_cycle, cycle);
    // one expired frame's overdraft on top of the bucket bound
    limit = LOST_BURST + FRAME_MAX + longint'(LOST_RATE) * (span_ticks + 1) + 6 * MIX_FRAME;
    floor = longint'(LOST_RATE) * span_ticks - FRAME_MAX - 3 * MIX_FRAME;
    $display("replay lost: %0d of %0d expired replayed frames popped, the longest wait %0d cycles",
             expired_pops, span_us / 10, worst);
    $display("replay lost: %0d us, %0d bytes of pops (limits %0d to %0d)", span_ticks, pops,
             floor, limit);
    if (expired_pops != span_us / 10)
      fail($sformatf("replay lost: %0d of %0d expired frames popped", expired_pops, span_us / 10));
    if (worst > LOST_WAIT_MAX)
      fail($sformatf("replay lost: an expired replayed frame waited %0d cycles", worst));
    if (pops > limit || pops < floor)
      fail($sformatf("replay lost: %0d bytes of pops in %0d us at %0d bytes per us", pops,
                     span_ticks, LOST_RATE));
    due_frames[LOST_DEST] = 0;
    use_pop_gate = 1'b0;
    single_pop = 1'b0;
    retx_share = 26;
    quiet_all();
    drain(100_000);
  endtask

  // MAIN
  initial begin
    int fair_a[8] = '{3, 1, 1, 1, 1, 1, 1, 1};
    int fair_b[8] = '{8, 4, 2, 1, 1, 1, 1, 1};
    start_test();

    weighted_phase(0, "weights 3:1:1:1:1:1:1:1 at 25 Gb/s", 1'b1, fair_a, 1000);
    weighted_phase(1, "weights 8:4:2:1:1:1:1:1 at 10 Gb/s", 1'b0, fair_b, 600);
    light_phase(80, "weights 255:1", '{255, 1, 0, 0, 0, 0, 0, 0}, 0, 2 * 256 + 64);
    light_phase(81, "weights 255 x7:1", '{255, 255, 255, 255, 255, 255, 255, 1}, 0, 2 * 1786 + 64);
    light_phase(82, "late starters at 8:4:2:1:1:1:1:1", '{8, 4, 2, 1, 1, 1, 1, 1}, 2, 64);
    minimum_frame_phase(2000);
    mixed_phase(240_000);
    retx_phase(600);
    slow_cut_phase(400);
    latency_phase();
    pop_gating_phase(300);
    due_burst_phase();
    intake_overdraft_phase(400);
    share_weight_phase(600);
    intake_rate_phase(150);
    refill_phase(20);
    replay_lost_phase(200);
    reset_phase();

    foreach (grants[index]) if (grants[index].overlapped) summary_overlaps++;
    $display("grants %0d, granted while another cut was in flight %0d", grants.size(),
             summary_overlaps);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    $display("pop allow checked %0d times high and %0d times low, %0d errors", allow_checks_high,
             allow_checks_low, allow_errors);
    $display("cut busy checked %0d times, %0d gaps", busy_checks, busy_gaps);
    if (allow_checks_high == 0 || allow_checks_low == 0) fail("pop allow never checked");
    if (busy_checks == 0) fail("cut busy never checked");
    if (summary_overlaps == 0) fail("no grant overlapped a cut in flight");
    finish_test();
  end

endmodule
