// Fairness cases of the excess rule, run on its cycle model without the RTL.
`include "sched_models.svh"

module tb_sched_rule;

  localparam string TEST_NAME = "sched_rule";
  localparam int WATCHDOG_CYCLES = 12_000_000;

  `define SCHED_TB_RULE_MODEL
  `include "sched_tb_common.svh"

  localparam int MIN_FRAME = 64 + OVERHEAD;
  localparam int WINDOW = 64;
  localparam int LIGHT = 60000;  // INV_WEIGHT of weight 1
  localparam int CASES = 12;

  // LOSS MONITOR AND RETRANSMIT RATE
  // The effective intake rate is the row's rate, and the retransmit rate is set per test.
  int retx_rate_row[NUM_DESTS];

  assign cfg_dest_retx_rate = retx_rate_row[cfg_dest_index];

  always @(posedge clk) begin
    for (int dest = 0; dest < NUM_DESTS; dest++) s_dest_intake_rate[dest*16+:16] <= cfg_rate[dest];
  end

  // CASE RECORD
  typedef struct {
    string name;
    int frames;
    int over;
    int under;
    int bound;
    bit checked;  // the fairness target applies
  } result_t;

  result_t results[$];

  function automatic void case_frames(int which, int first_cycle, int last_cycle,
                                      output timed_frame_t frames[$]);
    timed_frame_t merged[$];
    foreach (grants[index]) begin
      if (grants[index].phase == which && grants[index].done && grants[index].ok) begin
        timed_frame_t frame;
        frame.dest = grants[index].dest;
        frame.wire_bytes = grants[index].wire_bytes;
        frame.cycle = grants[index].cycle;
        merged.push_back(frame);
      end
    end
    foreach (retx_log[index]) begin
      if (retx_log[index].cycle >= first_cycle && retx_log[index].cycle <= last_cycle) begin
        timed_frame_t frame;
        frame.dest = retx_log[index].dest;
        frame.wire_bytes = retx_log[index].bytes;
        frame.cycle = retx_log[index].cycle;
        merged.push_back(frame);
      end
    end
    merged.sort(item) with (item.cycle);
    frames = merged;
  endfunction

  function automatic longint case_bytes(int which, int dest, int first_cycle, int last_cycle);
    longint bytes = 0;
    foreach (grants[index]) begin
      if (grants[index].phase == which && grants[index].ok && grants[index].dest == dest &&
          grants[index].cycle >= first_cycle && grants[index].cycle < last_cycle)
        bytes += grants[index].wire_bytes;
    end
    foreach (retx_log[index]) begin
      if (retx_log[index].dest == dest && retx_log[index].cycle >= first_cycle &&
          retx_log[index].cycle < last_cycle)
        bytes += retx_log[index].bytes;
    end
    return bytes;
  endfunction

  function automatic int frames_of(int dests[$]);
    int count = 0;
    foreach (dests[index]) count += frames_ok[dests[index]];
    return count;
  endfunction

  task automatic wait_frames(int dests[$], int count);
    int start = frames_of(dests);
    int waited = 0;
    while (frames_of(dests) - start < count && waited < 3_000_000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 3_000_000) fail("case did not reach its frame count");
  endtask

  // Rows, streams and inputs of a case. 
  task automatic open_case(int which, bit fast, int dests[$], int inv_weights[$], share_window share);
    phase = which;
    rate_25g = fast;
    p_cut_ready = 70;
    latency_low = 8;
    latency_high = 60;
    p_refuse = 20;
    p_stall = 0;
    for (int index = 0; index < dests.size(); index++) begin
      int dest = dests[index];
      streams[dest] = new();
      set_inputs(dest, 1'b1);
      retx_rate_row[dest] = RATE_25G;
      write_row(dest, 1'b1, PORT, inv_weights[index], FULL_INTAKE, FULL_INTAKE);
    end
    // ready destinations elsewhere or disabled are never granted
    write_row(3, 1'b1, OTHER_PORT, 4096, FULL_INTAKE, FULL_INTAKE);
    set_inputs(3, 1'b1);
    set_inputs(4, 1'b1);
    wait_rows();
    for (int index = 0; index < dests.size(); index++) begin
      share.weight(dests[index], 0, inv_weights[index]);
    end
  endtask

  task automatic close_case(string name, int which, int first_cycle, share_window share, bit checked,
                            int bound, int settle_cycle = 0);
    timed_frame_t frames[$];
    result_t result;
    int last_cycle = cycle;
    quiet_all();
    drain(200_000);
    case_frames(which, first_cycle, last_cycle, frames);
    share.check(frames, WINDOW, settle_cycle);
    $display("%s: %0d frames, %0d windows, worst %0d over and %0d under (destinations %0d, %0d, windows at frames %0d, %0d)",
             name, frames.size(), share.windows, int'(share.worst_over), int'(share.worst_under),
             share.worst_over_dest, share.worst_under_dest, share.worst_over_start,
             share.worst_under_start);
    result.name = name;
    result.frames = frames.size();
    result.over = int'(share.worst_over);
    result.under = int'(share.worst_under);
    result.bound = bound;
    result.checked = checked;
    results.push_back(result);
    if (checked && (share.worst_over > bound || -share.worst_under > bound)) begin
      fail($sformatf("%s: a 64-frame window is off its share by more than %0d bytes", name, bound));
    end
  endtask

  function automatic void all_members(share_window share, int dests[$], int from);
    foreach (dests[index]) share.member(dests[index], from);
  endfunction

  // EIGHT BACKLOGGED DESTINATIONS
  task automatic steady_case(string name, int which, bit fast, int inv_weights[$], int count);
    int dests[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    share_window share = new();
    int first;
    open_case(which, fast, dests, inv_weights, share);
    first = cycle;
    all_members(share, dests, 0);
    wait_frames(dests, count);
    close_case(name, which, first, share, 1'b1, MIX_FRAME);
  endtask

  // A DESTINATION BACK AFTER A LONG IDLE
  task automatic idle_case(int which);
    int dests[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int inv[$] = '{20000, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT};
    int idle_dests[$] = '{0, 5, 9, 12, 17, 22, 27};
    share_window share = new();
    int first;
    int idle_cycle;
    int back_cycle;
    open_case(which, 1'b1, dests, inv, share);
    first = cycle;
    wait_frames(dests, 200);
    idle_cycle = cycle;
    want_ready[31] = 1'b0;
    wait_frames(idle_dests, 300);
    back_cycle = cycle;
    want_ready[31] = 1'b1;
    wait_frames(dests, 400);
    for (int index = 0; index < 7; index++) share.member(dests[index], 0);
    share.member(31, 0, idle_cycle);
    share.member(31, back_cycle);
    close_case("idle destination back after 300 frames", which, first, share, 1'b1, MIX_FRAME);
  endtask

  // A WEIGHT COMMIT MID-WINDOW
  task automatic weight_case(int which, bit settled);
    int dests[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int inv[$] = '{20000, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT};
    share_window share = new();
    int first;
    int commit_cycle;
    open_case(which, 1'b1, dests, inv, share);
    first = cycle;
    all_members(share, dests, 0);
    wait_frames(dests, 300);
    // destination 0 drops from 3 to 1 and destination 9 rises from 1 to 4
    write_row(0, 1'b1, PORT, LIGHT, FULL_INTAKE, FULL_INTAKE);
    write_row(9, 1'b1, PORT, 15000, FULL_INTAKE, FULL_INTAKE);
    wait_rows();
    commit_cycle = cycle;
    share.weight(0, commit_cycle, LIGHT);
    share.weight(9, commit_cycle, 15000);
    wait_frames(dests, 500);
    if (settled) begin
      close_case("weight commit, windows from the commit on", which, first, share, 1'b0,
                 MIX_FRAME, commit_cycle);
    end else begin
      close_case("weight commit, every window", which, first, share, 1'b0, MIX_FRAME);
    end
  endtask

  // A DESTINATION HELD BY ITS INTAKE BUCKET
  localparam int HELD_RATE = 150;  // bytes per microsecond, half its share

  task automatic intake_case(int which);
    int dests[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int inv[$] = '{20000, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT};
    share_window share = new();
    int first;
    int ticks_start;
    longint held_bytes;
    open_case(which, 1'b1, dests, inv, share);
    write_row(31, 1'b1, PORT, LIGHT, HELD_RATE, 3000);
    wait_rows();
    first = cycle;
    ticks_start = ticks;
    for (int index = 0; index < 7; index++) share.member(dests[index], 0);
    wait_frames(dests, 800);
    held_bytes = case_bytes(which, 31, first, cycle);
    $display("intake: held destination took %0d bytes in %0d us (%.1f per us, rate %0d, burst 3000)",
             held_bytes, ticks - ticks_start, real'(held_bytes) / real'(ticks - ticks_start),
             HELD_RATE);
    if (held_bytes > 3000 + HELD_RATE * (ticks - ticks_start + 1) + MIX_FRAME)
      fail("intake bucket exceeded");
    close_case("intake-held destination, the seven others", which, first, share, 1'b1, MIX_FRAME);
  endtask

  // RETRANSMISSIONS IN THE WINDOWS
  task automatic retx_case(int which);
    int dests[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int inv[$] = '{20000, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT};
    share_window share = new();
    int first;
    int retx_start = retx_log.size();
    open_case(which, 1'b1, dests, inv, share);
    first = cycle;
    all_members(share, dests, 0);
    retx_source[0] = 1'b1;
    retx_source[12] = 1'b1;
    p_retx = 3;
    wait_frames(dests, 1000);
    p_retx = 0;
    $display("retx: %0d retransmissions", retx_log.size() - retx_start);
    if (retx_log.size() == retx_start) fail("no retransmission was sent");
    close_case("retransmissions of two destinations", which, first, share, 1'b1, MIX_FRAME);
  endtask

  // ONE OF FOUR STALLED
  // Destination 2 stops acknowledging: its window fills and only its retransmissions
  // leave, gated by its retransmit bucket.
  localparam int STALL_RETX_RATE = 200;

  task automatic stall_case(int which);
    int dests[$] = '{2, 7, 19, 26};
    int inv[$] = '{16384, 16384, 16384, 16384};
    share_window share = new();
    int first;
    int stall_cycle;
    int stall_ticks;
    longint stalled_bytes;
    open_case(which, 1'b1, dests, inv, share);
    first = cycle;
    share.member(7, 0);
    share.member(19, 0);
    share.member(26, 0);
    wait_frames(dests, 200);
    stall_cycle = cycle;
    stall_ticks = ticks;
    share.member(2, 0, stall_cycle);
    retx_rate_row[2] = STALL_RETX_RATE;
    write_row(2, 1'b1, PORT, 16384, FULL_INTAKE, FULL_INTAKE);
    want_window[2] = 1'b0;
    retx_source[2] = 1'b1;
    p_retx = 100;
    wait_frames(dests, 600);
    p_retx = 0;
    foreach (dests[index]) begin
      if (index < 4) begin
        longint bytes = case_bytes(which, dests[index], stall_cycle, cycle);
        real rate = real'(bytes) / real'(ticks - stall_ticks);
        $display("stall: destination %0d %.1f wire bytes per us after the stall (%.1f%% of a quarter of the port)",
                 dests[index], rate, 100.0 * rate / (RATE_25G / 4.0));
        if (index > 0 && rate < 0.95 * RATE_25G / 4.0) fail("a healthy destination lost its share");
        if (index == 0 && bytes > longint'(STALL_RETX_RATE) * (ticks - stall_ticks + 1) + 9038 +
            MIX_FRAME)
          fail("stalled destination retransmitted above its retransmit rate");
      end
    end
    close_case("one of four stalled, the three others", which, first, share, 1'b1, MIX_FRAME);
  endtask

  // MINIMUM FRAMES
  // Back-to-back 64-byte payloads at 25 Gb/s: the decisions must keep the port full.
  task automatic minimum_case(int which);
    int dests[$] = '{0, 5, 9, 12, 17, 22, 27, 31};
    int inv[$] = '{20000, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT, LIGHT};
    share_window share = new();
    int first;
    int first_ticks;
    longint bytes = 0;
    real rate;
    fixed_length = 64;
    open_case(which, 1'b1, dests, inv, share);
    // short cuts, so the queue reservations do not limit the grant rate
    p_cut_ready = 100;
    latency_low = 4;
    latency_high = 12;
    p_refuse = 0;
    all_members(share, dests, 0);
    repeat (4 * CLK_MHZ) @(posedge clk);
    first = cycle;
    first_ticks = ticks;
    wait_frames(dests, 3000);
    foreach (dests[index]) bytes += case_bytes(which, dests[index], first, cycle);
    rate = real'(bytes) / real'(ticks - first_ticks);
    $display("minimum frames: %.1f wire bytes per us against %0d, closest grants %0d cycles apart",
             rate, RATE_25G, dut.grant_gap_min);
    if (rate < 0.99 * RATE_25G) fail("minimum frames: the port is not kept full");
    close_case("minimum frames, 64-byte payloads", which, first, share, 1'b1, MIN_FRAME);
    fixed_length = -1;
  endtask

  // MAIN
  initial begin
    int fair_a[$] = '{20000, 60000, 60000, 60000, 60000, 60000, 60000, 60000};
    int fair_b[$] = '{8000, 16000, 32000, 64000, 64000, 64000, 64000, 64000};
    foreach (retx_rate_row[dest]) retx_rate_row[dest] = RATE_25G;
    use_pop_gate = 1'b1;
    single_pop = 1'b1;
    start_test();

    steady_case("weights 3:1:1:1:1:1:1:1 at 25 Gb/s", 1, 1'b1, fair_a, 1000);
    steady_case("weights 8:4:2:1:1:1:1:1 at 25 Gb/s", 2, 1'b1, fair_b, 1000);
    steady_case("weights 3:1:1:1:1:1:1:1 at 10 Gb/s", 3, 1'b0, fair_a, 600);
    steady_case("weights 8:4:2:1:1:1:1:1 at 10 Gb/s", 4, 1'b0, fair_b, 600);
    idle_case(5);
    weight_case(6, 1'b0);
    weight_case(7, 1'b1);
    intake_case(8);
    retx_case(9);
    stall_case(10);
    minimum_case(11);

    $display("decisions %0d, discarded after a grant %0d, grants %0d, closest grants %0d cycles apart",
             dut.decisions_launched, dut.decisions_stale, dut.grants_made,
             dut.grant_gap_min);
    $display("ineligible grants %0d, grants without credit %0d, second cuts %0d",
             ineligible_grants, credit_violations, double_cuts);
    $display("case | frames | worst over | worst under | bound | target applies");
    foreach (results[index]) begin
      $display("%s | %0d | %0d | %0d | %0d | %s", results[index].name, results[index].frames,
               results[index].over, results[index].under, results[index].bound,
               results[index].checked ? "yes" : "no, reported");
    end
    finish_test();
  end

endmodule
