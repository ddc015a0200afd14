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

  // WEIGHTED PACING PHASE
  // Eight backlogged destinations with unequal weights, spread over the tree, paced to the
  // port rate. The 64-frame fairness bound on the same traffic is the sched_fairness test.
  task automatic weighted_phase(int which, string name, bit fast, int inv_weights[8],
                                int target_frames);
    int dests[8] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int counted;
    real rate;
    real expected;
    weighted_traffic(which, name, fast, dests, inv_weights, target_frames, counted);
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
      write_row(dests[index], 1'b1, PORT, 4096 * (index + 1), FULL_INTAKE, FULL_INTAKE);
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
    write_row(dests[0], 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    while (rst) begin
      if (m_dest_pop_allow != '0) fail("pop allowed during reset");
      @(posedge clk);
    end
    reset_end = cycle;
    phase = 31;
    // the first row's buckets are full, the others are not enabled yet
    repeat (6) @(posedge clk);
    if (!m_dest_pop_allow[dests[0]]) fail("no pop allowed for the row written after reset");
    if (m_dest_pop_allow[dests[1]]) fail("pop allowed for a row not written since reset");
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
  // Two destinations pop as fast as their gates allow, one with a low retransmit rate and
  // one at the port rate, and a destination of another port tries to pop as well.
  localparam int SLOW_DEST = 3;
  localparam int FAST_DEST = 8;
  localparam int AWAY_DEST = 11;
  localparam int SLOW_RETX_RATE = 200;

  task automatic pop_gating_phase(int span_us);
    int start_cycle;
    int start_ticks;
    int end_cycle;
    int span_ticks;
    int split_cycles = 0;
    longint slow_bytes;
    longint fast_bytes;
    longint away_bytes;
    longint slow_limit;
    longint slow_floor;
    real fast_floor;
    phase = 60;
    rate_25g = 1'b1;
    p_cut_ready = 100;
    p_refuse = 0;
    p_stall = 0;
    retx_rate_row[SLOW_DEST] = SLOW_RETX_RATE;
    retx_rate_row[FAST_DEST] = RATE_25G;
    retx_rate_row[AWAY_DEST] = RATE_25G;
    foreach (retx_source[dest])
      retx_source[dest] = dest == SLOW_DEST || dest == FAST_DEST || dest == AWAY_DEST;
    foreach (want_ready[dest]) want_ready[dest] = 1'b0;
    write_row(SLOW_DEST, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    write_row(FAST_DEST, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    write_row(AWAY_DEST, 1'b1, OTHER_PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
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
    slow_bytes = pop_bytes(SLOW_DEST, start_cycle, end_cycle);
    fast_bytes = pop_bytes(FAST_DEST, start_cycle, end_cycle);
    away_bytes = pop_bytes(AWAY_DEST, start_cycle, end_cycle);
    slow_limit = RETX_DEPTH + longint'(SLOW_RETX_RATE) * (span_ticks + 1) + 2 * MIX_FRAME;
    slow_floor = longint'(SLOW_RETX_RATE) * span_ticks - 2 * MIX_FRAME;
    fast_floor = 0.9 * real'(RATE_25G - SLOW_RETX_RATE) * real'(span_ticks);
    $display("pop gating: %0d us, limited destination popped %0d bytes (limits %0d to %0d)",
             span_ticks, slow_bytes, slow_floor, slow_limit);
    $display("pop gating: other destination popped %0d bytes (at least %.0f), %0d cycles held",
             fast_bytes, fast_floor, split_cycles);
    $display("pop gating: destination of another port popped %0d bytes", away_bytes);
    if (slow_bytes > slow_limit || slow_bytes < slow_floor)
      fail($sformatf(
           "retransmit bucket: %0d bytes popped in %0d us at %0d bytes per us",
           slow_bytes,
           span_ticks,
           SLOW_RETX_RATE
           ));
    if (real'(fast_bytes) < fast_floor)
      fail($sformatf("unlimited destination held back to %0d bytes", fast_bytes));
    if (away_bytes != 0) fail("a destination of another port was allowed to pop");
    if (split_cycles == 0) fail("the limited destination was never held alone");
    use_pop_gate = 1'b0;
    single_pop   = 1'b0;
    quiet_all();
    drain(100_000);
  endtask

  // POPS AND CUTS ON ONE INTAKE BUCKET
  // A backlogged destination retransmits as fast as its gate allows. Its cuts and pops share
  // the intake rate, and after a pop further pops wait for a cut.
  localparam int SHARE_DEST = 20;
  localparam int SHARE_PEER = 21;
  localparam int SHARE_RATE = 800;
  localparam int SHARE_BURST = 4000;

  task automatic pop_share_phase(int span_us);
    int start_cycle;
    int start_ticks;
    int end_cycle;
    int span_ticks;
    int previous = -1;
    int out_of_turn = 0;
    int owed = 0;
    int pops_counted = 0;
    longint pops;
    longint cuts;
    longint total;
    longint limit;
    longint floor;
    phase = 61;
    rate_25g = 1'b1;
    p_cut_ready = 80;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 0;
    p_stall = 0;
    retx_rate_row[SHARE_DEST] = RATE_25G;
    streams[SHARE_DEST] = new();
    streams[SHARE_PEER] = new();
    set_inputs(SHARE_DEST, 1'b1);
    set_inputs(SHARE_PEER, 1'b1);
    retx_source[SHARE_DEST] = 1'b1;
    write_row(SHARE_DEST, 1'b1, PORT, 4096, SHARE_RATE, SHARE_BURST);
    write_row(SHARE_PEER, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    p_retx = 10000;
    start_cycle = cycle;
    start_ticks = ticks;
    repeat (span_us * CLK_MHZ) @(posedge clk);
    end_cycle = cycle;
    span_ticks = ticks - start_ticks;
    p_retx = 0;
    pops = pop_bytes(SHARE_DEST, start_cycle, end_cycle);
    cuts = cut_bytes(SHARE_DEST, start_cycle, end_cycle);
    total = pops + cuts;
    limit = SHARE_BURST + longint'(SHARE_RATE) * (span_ticks + 1) + 3 * MIX_FRAME;
    floor = longint'(SHARE_RATE) * span_ticks - 3 * MIX_FRAME;

    // Every pop is owed a cut request before the next pop, apart from a pop in the cycle
    // right after another, which the gate cannot stop yet.
    foreach (pop_log[index]) begin
      automatic int at = pop_log[index].cycle;
      if (pop_log[index].dest != SHARE_DEST || at < start_cycle || at >= end_cycle) continue;
      if (previous >= 0) begin
        foreach (rise_log[SHARE_DEST][rise]) begin
          if (rise_log[SHARE_DEST][rise] > previous && rise_log[SHARE_DEST][rise] <= at && owed > 0)
            owed--;
        end
        if (owed > 0 && at > previous + 1) out_of_turn++;
      end
      owed++;
      pops_counted++;
      previous = at;
    end
    $display("pop share: %0d us, %0d bytes of cuts and %0d of %0d pops (limits %0d to %0d)",
             span_ticks, cuts, pops, pops_counted, floor, limit);
    $display("pop share: %0d pops without a cut since the last pop", out_of_turn);
    if (total > limit || total < floor)
      fail($sformatf(
           "shared intake bucket: %0d bytes in %0d us at %0d bytes per us",
           total,
           span_ticks,
           SHARE_RATE
           ));
    if (cuts * 10 < total * 3)
      fail($sformatf("cuts starved by pops: %0d of %0d bytes", cuts, total));
    if (pops * 10 < total * 3)
      fail($sformatf("pops starved by cuts: %0d of %0d bytes", pops, total));
    if (out_of_turn != 0) fail($sformatf("%0d pops out of turn", out_of_turn));
    use_pop_gate = 1'b0;
    single_pop   = 1'b0;
    quiet_all();
    drain(100_000);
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
    write_row(RATE_DEST, 1'b1, PORT, 4096, 3125, RATE_BURST);
    write_row(RATE_PEER, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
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

  // NO RETRANSMIT LIMIT
  // With RETX_RATE zero, one destination pops at the port rate and another is held only by
  // its intake bucket.
  localparam int FREE_DEST = 27;
  localparam int FREE_LIMITED_DEST = 26;  // the lower index pops first when both may
  localparam int FREE_RATE = 500;
  localparam int FREE_BURST = 3000;

  task automatic no_retx_limit_phase(int span_us);
    int start_cycle;
    int start_ticks;
    int end_cycle;
    int span_ticks;
    longint free_bytes;
    longint limited_bytes;
    longint limit;
    longint floor;
    real free_floor;
    phase = 63;
    rate_25g = 1'b1;
    p_stall = 0;
    retx_rate_row[FREE_DEST] = 0;
    retx_rate_row[FREE_LIMITED_DEST] = 0;
    foreach (want_ready[dest]) want_ready[dest] = 1'b0;
    retx_source[FREE_DEST] = 1'b1;
    retx_source[FREE_LIMITED_DEST] = 1'b1;
    write_row(FREE_DEST, 1'b1, PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    write_row(FREE_LIMITED_DEST, 1'b1, PORT, 4096, FREE_RATE, FREE_BURST);
    wait_rows();
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    p_retx = 10000;
    start_cycle = cycle;
    start_ticks = ticks;
    repeat (span_us * CLK_MHZ) @(posedge clk);
    end_cycle = cycle;
    span_ticks = ticks - start_ticks;
    p_retx = 0;
    free_bytes = pop_bytes(FREE_DEST, start_cycle, end_cycle);
    limited_bytes = pop_bytes(FREE_LIMITED_DEST, start_cycle, end_cycle);
    free_floor = 0.9 * real'(RATE_25G - FREE_RATE) * real'(span_ticks);
    limit = FREE_BURST + longint'(FREE_RATE) * (span_ticks + 1) + 2 * MIX_FRAME;
    floor = longint'(FREE_RATE) * span_ticks - 2 * MIX_FRAME;
    $display("RETX_RATE 0: %0d us, %0d bytes popped without a limit (at least %.0f)", span_ticks,
             free_bytes, free_floor);
    $display("RETX_RATE 0: %0d bytes popped under the intake bucket (limits %0d to %0d)",
             limited_bytes, floor, limit);
    if (real'(free_bytes) < free_floor)
      fail($sformatf("RETX_RATE 0 held pops to %0d bytes", free_bytes));
    if (limited_bytes > limit || limited_bytes < floor)
      fail($sformatf("RETX_RATE 0: %0d bytes popped at intake rate %0d", limited_bytes, FREE_RATE));
    use_pop_gate = 1'b0;
    single_pop = 1'b0;
    retx_rate_row[FREE_DEST] = RATE_25G;
    retx_rate_row[FREE_LIMITED_DEST] = RATE_25G;
    quiet_all();
    drain(100_000);
  endtask

  // INTAKE REFILL
  // A destination without intake rate pops until its intake bucket is below zero and is then
  // held. A refill pulse fills the bucket to its burst once, so about one burst more is popped.
  localparam int REFILL_DEST = 29;
  localparam int REFILL_BURST = 6000;

  task automatic refill_phase(int span_us);
    int start_cycle;
    int refill_cycle;
    longint first_bytes;
    longint refill_bytes;
    longint limit;
    phase = 64;
    rate_25g = 1'b1;
    p_stall = 0;
    retx_rate_row[REFILL_DEST] = RATE_25G;
    intake_override[REFILL_DEST] = 0;
    foreach (want_ready[dest]) want_ready[dest] = 1'b0;
    retx_source[REFILL_DEST] = 1'b1;
    write_row(REFILL_DEST, 1'b1, PORT, 4096, RATE_25G, REFILL_BURST);
    wait_rows();
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    p_retx = 10000;
    start_cycle = cycle;
    repeat (span_us * CLK_MHZ) @(posedge clk);
    refill_cycle = cycle;
    s_refill_valid <= 1'b1;
    s_refill_dest  <= REFILL_DEST;
    @(posedge clk);
    s_refill_valid <= 1'b0;
    repeat (span_us * CLK_MHZ) @(posedge clk);
    p_retx = 0;
    first_bytes = pop_bytes(REFILL_DEST, start_cycle, refill_cycle);
    refill_bytes = pop_bytes(REFILL_DEST, refill_cycle, cycle);
    // the pop that takes the bucket below zero and those that slip through the closing gate
    limit = REFILL_BURST + 6 * MIX_FRAME;
    $display(
        "refill: %0d bytes popped from the session's bucket, %0d after the refill (limits %0d to %0d)",
        first_bytes, refill_bytes, REFILL_BURST, limit);
    if (first_bytes <= REFILL_BURST || first_bytes > limit)
      fail($sformatf(
           "%0d bytes popped from a full bucket of %0d without rate", first_bytes, REFILL_BURST));
    if (refill_bytes <= REFILL_BURST || refill_bytes > limit)
      fail($sformatf("%0d bytes popped refill_bytes a refill to %0d", refill_bytes, REFILL_BURST));
    use_pop_gate = 1'b0;
    single_pop = 1'b0;
    intake_override[REFILL_DEST] = -1;
    quiet_all();
    drain(100_000);
  endtask

  // MAIN
  initial begin
    int fair_a[8] = '{20000, 60000, 60000, 60000, 60000, 60000, 60000, 60000};
    int fair_b[8] = '{8000, 16000, 32000, 64000, 64000, 64000, 64000, 64000};
    start_test();

    weighted_phase(0, "weights 3:1:1:1:1:1:1:1 at 25 Gb/s", 1'b1, fair_a, 1000);
    weighted_phase(1, "weights 8:4:2:1:1:1:1:1 at 10 Gb/s", 1'b0, fair_b, 600);
    mixed_phase(240_000);
    retx_phase(600);
    slow_cut_phase(400);
    latency_phase();
    pop_gating_phase(300);
    pop_share_phase(400);
    intake_rate_phase(150);
    no_retx_limit_phase(100);
    refill_phase(20);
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
