// Timer wheel test with directed corner cases and random traffic against a per-slot timer model.
module tb_timer_wheel;

  localparam int NUM_SLOTS = 16384;
  localparam int NUM_DESTS = 32;
  localparam int LANES = 4;
  localparam int FAST_TICK = 4;  // cycles per microsecond in compressed time
  localparam int REAL_TICK = 533;
  localparam int RACE_CYCLES = 24;  // an arm or cancel accepted this early removes the old timer
  localparam int REPLACED_KEPT = 8;  // superseded timers remembered per slot
  localparam int DRAIN_SLACK = 48;  // cycles a dense group may take beyond one per cycle
  localparam int ARM_WAIT_LIMIT = 64;  // cycles an arm may wait for ready after the clear
  localparam int CATCH_UP_CYCLES = 60000;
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
  logic [            15:0] cfg_dest_rto_max = '0;
  logic [             2:0] cfg_dest_backoff_cap = '0;
  logic [NUM_DESTS*16-1:0] s_dest_rto = '0;
  logic [       LANES-1:0] s_arm_valid = '0;
  logic [       LANES-1:0] s_arm_ready;
  logic [    LANES*14-1:0] s_arm_slot = '0;
  logic [     LANES*5-1:0] s_arm_dest = '0;
  logic [    LANES*14-1:0] s_arm_pos = '0;
  logic [     LANES*8-1:0] s_arm_epoch = '0;
  logic [     LANES*4-1:0] s_arm_retries = '0;
  logic                    s_cancel_valid = 1'b0;
  logic                    s_cancel_ready;
  logic [            13:0] s_cancel_slot = '0;
  logic                    m_expire_valid;
  logic                    m_expire_ready = 1'b0;
  logic [            13:0] m_expire_slot;
  logic [             4:0] m_expire_dest;
  logic [            13:0] m_expire_pos;
  logic [             7:0] m_expire_epoch;
  logic                    m_stat_late;

  bru_timer_wheel #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_DESTS(NUM_DESTS),
      .ARM_LANES(LANES)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_tick              (s_tick),
      .s_time_us           (s_time_us),
      .cfg_dest_we         (cfg_dest_we),
      .cfg_dest_index      (cfg_dest_index),
      .cfg_dest_rto_max    (cfg_dest_rto_max),
      .cfg_dest_backoff_cap(cfg_dest_backoff_cap),
      .s_dest_rto          (s_dest_rto),
      .s_arm_valid         (s_arm_valid),
      .s_arm_ready         (s_arm_ready),
      .s_arm_slot          (s_arm_slot),
      .s_arm_dest          (s_arm_dest),
      .s_arm_pos           (s_arm_pos),
      .s_arm_epoch         (s_arm_epoch),
      .s_arm_retries       (s_arm_retries),
      .s_cancel_valid      (s_cancel_valid),
      .s_cancel_ready      (s_cancel_ready),
      .s_cancel_slot       (s_cancel_slot),
      .m_expire_valid      (m_expire_valid),
      .m_expire_ready      (m_expire_ready),
      .m_expire_slot       (m_expire_slot),
      .m_expire_dest       (m_expire_dest),
      .m_expire_pos        (m_expire_pos),
      .m_expire_epoch      (m_expire_epoch),
      .m_stat_late         (m_stat_late)
  );

  // RESULTS
  int errors = 0;
  longint expiries = 0;
  longint late_expiries = 0;
  longint late_pulses = 0;
  longint races = 0;
  longint worst_late = 0;  // ticks past the deadline, at transfer
  longint timely_worst_late = 0;
  longint phase_worst_late = 0;
  longint late_cycles[$];  // transfers of late expiries, kept to settle the count at a reset

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // TIME
  // TIME_US steps every tick_cycles cycles unless paused; tick_at records the cycle of each step.
  int tick_cycles = FAST_TICK;
  bit time_paused = 1'b0;
  int tick_count = 0;
  longint tick_at[int unsigned];

  always @(negedge clk) begin
    s_tick <= 1'b0;
    if (!time_paused) begin
      tick_count <= tick_count + 1;
      if (tick_count + 1 >= tick_cycles) begin
        tick_count <= 0;
        s_tick <= 1'b1;
        s_time_us <= s_time_us + 1;
        tick_at[s_time_us+1] = cycle;
      end
    end
  end

  function automatic longint cycle_of_time(int unsigned value);
    if (tick_at.exists(value)) return tick_at[value];
    return 64'h7fff_ffff_ffff;
  endfunction

  // DESTINATION SETTINGS (the model's copy)
  int unsigned rto[NUM_DESTS];
  int unsigned rto_max[NUM_DESTS];
  int unsigned cap[NUM_DESTS];

  task automatic write_row(int dest, int unsigned maximum, int unsigned shift_cap);
    @(negedge clk);
    cfg_dest_we <= 1'b1;
    cfg_dest_index <= dest[4:0];
    cfg_dest_rto_max <= maximum[15:0];
    cfg_dest_backoff_cap <= shift_cap[2:0];
    @(negedge clk);
    cfg_dest_we <= 1'b0;
    rto_max[dest] = maximum;
    cap[dest] = shift_cap;
  endtask

  // RTO inputs change only while no arm is on its way in.
  task automatic set_rto(int dest, int unsigned value);
    rto[dest] = value;
    s_dest_rto[dest*16+:16] = value[15:0];
  endtask

  function automatic int unsigned timeout(int dest, int retries);
    longint shifted;
    int shift;
    shift   = (retries < cap[dest]) ? retries : cap[dest];
    shifted = longint'(rto[dest]) << shift;
    if (shifted > rto_max[dest]) shifted = rto_max[dest];
    return int'(shifted);
  endfunction

  // TIMER MODEL
  typedef struct {
    bit armed;
    int unsigned deadline;
    logic [4:0] dest;
    logic [13:0] pos;
    logic [7:0] epoch;
    longint group;
    longint replaced_at;
  } timer_t;

  // Every superseded timer may still fire once if it was superseded late, so each is kept.
  timer_t current[NUM_SLOTS];
  timer_t replaced[NUM_SLOTS][$];
  int armed_count = 0;
  int unsigned arm_serial = 0;
  bit timely = 1'b0;  // every expiry of this phase must be at most one tick late

  // dense groups: count, delivered, last delivery cycle
  longint group_size[longint];
  longint group_done[longint];
  longint group_last[longint];
  longint group_deadline[longint];

  bit picked[NUM_SLOTS];  // chosen for an arm that is not yet accepted

  function automatic void model_reset();
    foreach (current[slot]) begin
      current[slot].armed = 1'b0;
      replaced[slot].delete();
      picked[slot] = 1'b0;
    end
    armed_count = 0;
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      rto_max[dest] = 10000;
      cap[dest] = 4;
    end
  endfunction

  function automatic void supersede(int slot);
    if (current[slot].armed) begin
      if (current[slot].group >= 0) group_size[current[slot].group]--;
      current[slot].replaced_at = cycle;
      replaced[slot].push_back(current[slot]);
      if (replaced[slot].size() > REPLACED_KEPT) void'(replaced[slot].pop_front());
      current[slot].armed = 1'b0;
      armed_count--;
    end
  endfunction

  // ARM AND CANCEL DRIVERS
  typedef struct {
    int slot;
    int dest;
    int retries;
    longint group;
  } arm_t;

  arm_t arm_queue[LANES][$];
  int cancel_queue[$];
  longint arm_request_at[LANES];
  longint worst_arm_wait = 0;
  arm_t lane_arm[LANES];
  longint foreground_ops = 0;  // list cycles taken by arms (two) and cancels (one)
  bit [LANES-1:0] lane_done = '0;
  bit cancel_done = 1'b0;

  function automatic bit drivers_idle();
    for (int lane = 0; lane < LANES; lane++) begin
      if (arm_queue[lane].size() != 0 || s_arm_valid[lane]) return 1'b0;
    end
    return (cancel_queue.size() == 0) && !s_cancel_valid;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (s_arm_valid[lane] && s_arm_ready[lane]) begin
          arm_t request;
          int unsigned deadline;
          request  = lane_arm[lane];
          deadline = s_time_us + timeout(request.dest, request.retries);
          supersede(request.slot);
          picked[request.slot] = 1'b0;
          current[request.slot].armed = 1'b1;
          current[request.slot].deadline = deadline;
          current[request.slot].dest = s_arm_dest[lane*5+:5];
          current[request.slot].pos = s_arm_pos[lane*14+:14];
          current[request.slot].epoch = s_arm_epoch[lane*8+:8];
          current[request.slot].group = request.group;
          armed_count++;
          if (request.group >= 0) begin
            if (!group_size.exists(request.group)) begin
              group_size[request.group] = 0;
              group_done[request.group] = 0;
              group_last[request.group] = 0;
            end
            group_size[request.group]++;
            group_deadline[request.group] = deadline;
          end
          if (cycle - arm_request_at[lane] > worst_arm_wait) begin
            worst_arm_wait = cycle - arm_request_at[lane];
          end
          lane_done[lane] = 1'b1;
          foreground_ops += 2;
        end
      end
      if (s_cancel_valid && s_cancel_ready) begin
        supersede(s_cancel_slot);
        cancel_done = 1'b1;
        foreground_ops += 1;
      end
    end
  end

  always @(negedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      bit lane_free;
      lane_free = !s_arm_valid[lane] || lane_done[lane];
      if (lane_done[lane]) s_arm_valid[lane] <= 1'b0;
      lane_done[lane] = 1'b0;
      if (lane_free && arm_queue[lane].size() != 0) begin
        arm_t request;
        request = arm_queue[lane].pop_front();
        lane_arm[lane] = request;
        arm_serial++;
        s_arm_valid[lane] <= 1'b1;
        s_arm_slot[lane*14+:14] <= request.slot[13:0];
        s_arm_dest[lane*5+:5] <= request.dest[4:0];
        s_arm_pos[lane*14+:14] <= arm_serial[13:0];
        s_arm_epoch[lane*8+:8] <= arm_serial[21:14];
        s_arm_retries[lane*4+:4] <= request.retries[3:0];
        arm_request_at[lane] = cycle;
      end
    end
    if (cancel_done) s_cancel_valid <= 1'b0;
    if ((!s_cancel_valid || cancel_done) && cancel_queue.size() != 0) begin
      s_cancel_valid <= 1'b1;
      s_cancel_slot  <= cancel_queue.pop_front();
    end
    cancel_done = 1'b0;
  end

  task automatic arm(int slot, int dest, int retries, longint group = -1);
    arm_t request;
    request.slot = slot;
    request.dest = dest;
    request.retries = retries;
    request.group = group;
    arm_queue[$urandom_range(LANES-1)].push_back(request);
  endtask

  task automatic cancel(int slot);
    cancel_queue.push_back(slot);
  endtask

  task automatic wait_drivers();
    while (!drivers_idle()) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  // EXPIRY MONITOR
  int ready_percent = 100;
  bit ready_hold = 1'b0;

  always @(negedge clk) begin
    m_expire_ready <= !ready_hold && ($urandom_range(99) < ready_percent);
  end

  function automatic bit same(timer_t timer);
    return timer.armed && timer.dest == m_expire_dest && timer.pos == m_expire_pos &&
        timer.epoch == m_expire_epoch;
  endfunction

  always @(posedge clk) begin
    if (!rst && m_expire_valid && m_expire_ready) begin
      int slot;
      timer_t timer;
      longint late;
      bit found;
      slot  = m_expire_slot;
      found = 1'b0;
      if (same(current[slot])) begin
        timer = current[slot];
        current[slot].armed = 1'b0;
        armed_count--;
        found = 1'b1;
      end else begin
        int hit;
        hit = -1;
        foreach (replaced[slot][index]) begin
          if (hit < 0 && same(replaced[slot][index])) hit = index;
        end
        if (hit >= 0) begin
          timer = replaced[slot][hit];
          replaced[slot].delete(hit);
          found = 1'b1;
          races++;
          if (timer.group >= 0) group_size[timer.group]++;
          if (timer.replaced_at + RACE_CYCLES <= cycle_of_time(timer.deadline)) begin
            fail($sformatf(
                 "slot %0d fired although replaced at cycle %0d, deadline tick at %0d",
                 slot,
                 timer.replaced_at,
                 cycle_of_time(
                     timer.deadline
                 )
                 ));
          end
        end
      end
      if (!found) begin
        fail($sformatf("unexpected expiry of slot %0d", slot));
      end else begin
        expiries++;
        late = longint'(s_time_us) - longint'(timer.deadline);
        if (int'(s_time_us - timer.deadline) < 0) begin
          fail($sformatf(
               "slot %0d fired at %0d before its deadline %0d", slot, s_time_us, timer.deadline));
        end
        if (late > worst_late) worst_late = late;
        if (late > 1) begin
          late_expiries++;
          late_cycles.push_back(cycle);
        end
        if (late > phase_worst_late) phase_worst_late = late;
        if (timely && late > timely_worst_late) timely_worst_late = late;
        if (timely && late > 1) begin
          fail($sformatf("slot %0d fired %0d ticks after its deadline", slot, late));
        end
        if (timer.group >= 0 && group_size.exists(timer.group)) begin
          group_done[timer.group]++;
          group_last[timer.group] = cycle;
        end
      end
    end
    if (!rst && m_stat_late) late_pulses++;
  end

  // CHECKS
  task automatic check_none_lost(string phase, int margin);
    int lost = 0;
    foreach (current[slot]) begin
      if (current[slot].armed && int'(s_time_us - current[slot].deadline) > margin) begin
        lost++;
        if (lost <= 4)
          $display("%s: slot %0d due %0d not fired", phase, slot, current[slot].deadline);
      end
    end
    if (lost != 0) fail($sformatf("%s: %0d timers past their deadline did not fire", phase, lost));
  endtask

  // Groups in deadline order each take a cycle per timer after the previous group and its tick.
  task automatic check_groups(string phase, longint first, longint last, longint extra);
    longint finish = 0;
    for (longint group = first; group <= last; group++) begin
      longint start;
      if (!group_size.exists(group)) continue;
      if (group_done[group] != group_size[group]) begin
        fail(
            $sformatf(
            "%s: group %0d delivered %0d of %0d", phase, group, group_done[group], group_size[group]
            ));
        continue;
      end
      start = cycle_of_time(group_deadline[group]);
      if (finish > start) start = finish;
      finish = start + group_size[group];
      if (group_last[group] > finish + DRAIN_SLACK + extra) begin
        fail($sformatf(
             "%s: group %0d of %0d at %0d ended at cycle %0d, bound %0d",
             phase,
             group,
             group_size[group],
             group_deadline[group],
             group_last[group],
             finish + DRAIN_SLACK + extra
             ));
      end
      $display("%s: group %0d, %0d timers due %0d, done %0d cycles after the deadline tick", phase,
               group, group_size[group], group_deadline[group], group_last[group] - cycle_of_time(
               group_deadline[group]));
    end
  endtask

  task automatic wait_time(int unsigned target);
    while (int'(s_time_us - target) < 0) @(negedge clk);
  endtask

  task automatic wait_clear();
    while (s_arm_ready == '0) @(negedge clk);
  endtask

  // SLOT CHOICE
  // The try count is a variable, not a constant, because a constant loop is unrolled at every one
  // of the many call sites, which multiplied the testbench build time.
  int slot_tries = 64;

  function automatic int free_slot();
    int slot;
    repeat (slot_tries) begin
      slot = $urandom_range(NUM_SLOTS - 1);
      if (!current[slot].armed && !picked[slot]) begin
        picked[slot] = 1'b1;
        return slot;
      end
    end
    picked[slot] = 1'b1;
    return slot;
  endfunction

  // RESET
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst <= 1'b1;
    // The late pulse follows its transfer by three cycles, so a reset drops the last ones.
    foreach (late_cycles[index]) if (late_cycles[index] > cycle - 4) late_expiries--;
    for (int lane = 0; lane < LANES; lane++) arm_queue[lane].delete();
    cancel_queue.delete();
    s_arm_valid <= '0;
    s_cancel_valid <= 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    arm(free_slot(), 3, 0);  // valid in the first cycle after the reset
    rst <= 1'b0;
  endtask

  task automatic default_rows();
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      write_row(dest, 65535, 7);
      set_rto(dest, 1 + dest * 11);
    end
  endtask

  // DIRECTED: DENSE BUCKETS AT LEVEL BOUNDARIES
  // Time stands still while the groups are armed, so each group shares one deadline.
  // Cancels and re-arms of group members meet the cascades and the drain.
  bit disturb = 1'b0;
  int disturb_slots  [$];

  always @(negedge clk) begin
    if (disturb && disturb_slots.size() != 0 && $urandom_range(3) == 0 && drivers_idle()) begin
      int slot;
      slot = disturb_slots[$urandom_range(disturb_slots.size()-1)];
      if ($urandom_range(1) == 0) cancel(slot);
      else arm(slot, 31, 0);
    end
  end

  task automatic dense_boundaries(string phase, int unsigned mask, int unsigned lead, int per_group,
                                  longint first_group, int offsets[$], bit disturbed = 1'b0);
    int unsigned start;
    int unsigned boundary;
    longint foreground_start;
    time_paused = 1'b1;
    @(negedge clk);
    start = s_time_us;
    boundary = ((start + lead) | mask) + 1;
    $display("%s: armed at %0d, boundary %0d", phase, start, boundary);
    for (int group = 0; group < offsets.size(); group++) begin
      write_row(group, 65535, 0);
      set_rto(group, boundary - start + offsets[group]);
    end
    for (int group = 0; group < offsets.size(); group++) begin
      for (int index = 0; index < per_group; index++) begin
        int slot;
        slot = free_slot();
        if (index % 4 == 0) disturb_slots.push_back(slot);
        arm(slot, group, $urandom_range(3), first_group + group);
      end
      wait_drivers();
    end
    time_paused = 1'b0;
    foreground_start = foreground_ops;
    disturb = disturbed;
    wait_time(boundary + offsets[offsets.size()-1] + 2);
    repeat (per_group * offsets.size() + 200) @(negedge clk);
    disturb = 1'b0;
    disturb_slots.delete();
    wait_drivers();
    check_groups(phase, first_group, first_group + offsets.size() - 1,
                 foreground_ops - foreground_start);
    check_none_lost(phase, 1);
  endtask

  // DIRECTED: EVERY SLOT IN ONE BUCKET
  task automatic full_bucket();
    int unsigned deadline;
    longint release_at;
    int remaining = 0;
    time_paused = 1'b1;
    ready_hold  = 1'b1;
    write_row(5, 65535, 0);
    set_rto(5, 700);
    deadline = s_time_us + 700;
    for (int slot = 0; slot < NUM_SLOTS; slot++) arm(slot, 5, 0, 1000);
    wait_drivers();
    time_paused = 1'b0;
    wait_time(deadline + 6000);
    // arms and cancels keep flowing while the output is held off
    set_rto(6, 4000);
    write_row(6, 65535, 0);
    for (int index = 0; index < 300; index++) begin
      int slot = $urandom_range(NUM_SLOTS - 1);
      if (index % 2 == 0) cancel(slot);
      else arm(slot, 6, 0);
    end
    wait_drivers();
    if (worst_arm_wait > ARM_WAIT_LIMIT) begin
      fail($sformatf("an arm waited %0d cycles while the output was held", worst_arm_wait));
    end
    @(negedge clk);
    release_at = cycle;
    ready_hold = 1'b0;
    foreach (current[slot]) if (current[slot].armed && current[slot].group == 1000) remaining++;
    while (group_done[1000] < remaining && cycle < release_at + 2 * NUM_SLOTS) @(negedge clk);
    $display("full bucket: %0d expiries drained in %0d cycles", remaining, cycle - release_at);
    if (cycle - release_at > remaining + DRAIN_SLACK) begin
      fail($sformatf("full bucket drained %0d expiries in %0d cycles", remaining, cycle - release_at
           ));
    end
  endtask

  // DIRECTED: RE-ARM OF AN ARMED SLOT
  task automatic rearm_cases();
    int unsigned start;
    timely = 1'b1;
    set_rto(7, 40);
    set_rto(8, 900);
    set_rto(9, 3);
    write_row(7, 65535, 0);
    write_row(8, 65535, 0);
    write_row(9, 65535, 0);
    start = s_time_us;
    for (int index = 0; index < 40; index++) begin
      int slot = free_slot();
      arm(slot, 8, 0);
      wait_drivers();
      arm(slot, (index % 2 == 0) ? 7 : 9, 0);  // sooner
      wait_drivers();
      if (index % 4 == 1) begin
        arm(slot, 8, 1);  // later again
        wait_drivers();
      end
    end
    wait_time(start + 2000);
    repeat (50) @(negedge clk);
    check_none_lost("rearm", 1);
    timely = 1'b0;
  endtask

  // DIRECTED: OPERATIONS BACK TO BACK ON ONE NODE OR ONE BUCKET
  // Requests presented in the same cycle reach the lists two cycles apart, so each pair below
  // meets a link of the cycle before: a cancel of the old tail behind an arm into its bucket, a
  // cancel or a second arm of the node just linked, and an arm of the bucket tail.
  task automatic hazard_pairs();
    timely = 1'b1;
    set_rto(12, 300);
    set_rto(13, 300);
    set_rto(14, 100);
    write_row(12, 65535, 0);
    write_row(13, 65535, 0);
    write_row(14, 65535, 0);
    for (int round = 0; round < 60; round++) begin
      int   first;
      int   second;
      arm_t request;
      time_paused = 1'b1;
      first = free_slot();
      second = free_slot();
      arm(first, 12, 0);
      wait_drivers();
      request.slot = second;
      request.dest = (round % 2 == 0) ? 12 : 13;
      request.retries = 0;
      request.group = -1;
      case (round % 4)
        0: begin
          arm_queue[0].push_back(request);
          cancel(first);
        end
        1: begin
          arm_queue[1].push_back(request);
          request.slot = first;
          request.dest = 14;
          arm_queue[2].push_back(request);
        end
        2: begin
          arm_queue[3].push_back(request);
          cancel(second);
        end
        default: begin
          // two arms of one slot on two lanes, a cycle apart to fix their order
          arm_queue[0].push_back(request);
          cancel(first);
          @(negedge clk);
          request.dest = 14;
          arm_queue[1].push_back(request);
        end
      endcase
      wait_drivers();
      time_paused = 1'b0;
      repeat ($urandom_range(8)) @(negedge clk);
    end
    wait_all("hazard pairs");
    timely = 1'b0;
  endtask

  // DIRECTED: CANCEL OF EXPIRIES HELD INSIDE THE WHEEL
  // With the output held, one expiry is on the output and the others wait inside the wheel. A
  // cancel removes every one of them except the one on the output.
  bit watched[NUM_SLOTS];
  int watched_fired = 0;
  int watched_last = -1;

  always @(posedge clk) begin
    if (!rst && m_expire_valid && m_expire_ready && watched[m_expire_slot]) begin
      watched_fired++;
      watched_last = m_expire_slot;
    end
  end

  task automatic cancel_held();
    int slots[$];
    int unsigned deadline;
    int shown;
    set_rto(15, 50);
    write_row(15, 65535, 0);
    for (int round = 0; round < 4; round++) begin
      time_paused = 1'b1;
      ready_hold  = 1'b1;
      @(negedge clk);
      deadline = s_time_us + 50;
      slots.delete();
      for (int index = 0; index < 8; index++) begin
        slots.push_back(free_slot());
        watched[slots[index]] = 1'b1;
        arm(slots[index], 15, 0);
      end
      wait_drivers();
      time_paused = 1'b0;
      wait_time(deadline + 20);
      shown = m_expire_valid ? int'(m_expire_slot) : -1;
      foreach (slots[index]) cancel(slots[index]);
      wait_drivers();
      repeat (20) @(negedge clk);
      watched_fired = 0;
      ready_hold = 1'b0;
      repeat (60) @(negedge clk);
      if (watched_fired > 1 || (watched_fired == 1 && watched_last != shown)) begin
        fail($sformatf(
             "%0d cancelled expiries left the wheel, the one on the output was %0d",
             watched_fired,
             shown
             ));
      end
      foreach (slots[index]) watched[slots[index]] = 1'b0;
    end
  endtask

  // DIRECTED: A TICK EVERY OTHER CYCLE
  // The wheel steps at most once per cycle, so this is the fastest time it can follow. Arms with
  // short timeouts meet a step of the wheel between their placement and their link.
  task automatic tick_every_other_cycle();
    tick_cycles = 2;
    phase_worst_late = 0;
    for (int dest = 16; dest < 20; dest++) begin
      write_row(dest, 65535, 0);
      set_rto(dest, 1 + dest - 16);
    end
    for (int index = 0; index < 400; index++) begin
      arm(free_slot(), 16 + $urandom_range(3), 0);
      repeat (8 + $urandom_range(8)) @(negedge clk);
    end
    wait_all("tick every other cycle");
    $display("tick every other cycle: worst lateness %0d ticks", phase_worst_late);
    if (phase_worst_late > 16) begin
      fail($sformatf("tick every other cycle: an expiry came %0d ticks late", phase_worst_late));
    end
    tick_cycles = FAST_TICK;
  endtask

  // DIRECTED: CANCEL RACING THE EXPIRY
  task automatic cancel_races();
    int slots[$];
    int unsigned deadline;
    set_rto(10, 20);
    write_row(10, 65535, 0);
    for (int round = 0; round < 24; round++) begin
      int slot = free_slot();
      time_paused = 1'b1;
      @(negedge clk);
      deadline = s_time_us + 20;
      arm(slot, 10, 0);
      wait_drivers();
      time_paused = 1'b0;
      wait_time(deadline - 1);
      repeat (round % 9) @(negedge clk);
      cancel(slot);
      wait_drivers();
      if (round % 3 == 0) begin
        arm(slot, 10, 0);
        wait_drivers();
      end
    end
    repeat (200) @(negedge clk);
    check_none_lost("cancel race", 1);
    // cancels of unarmed slots are harmless
    for (int index = 0; index < 20; index++) cancel(free_slot());
    wait_drivers();
  endtask

  // DIRECTED: CANCELS AND RE-ARMS MEETING A WALK
  // One lane arms a level-1 bucket, so its list holds the arm order. Just as the wheel enters
  // the block before it, the same slots are cancelled or re-armed in list order, in pairs
  // swapped, or odd ones first, starting a few cycles apart from round to round. The walk and
  // the stream then meet on the node just cascaded and on the tail it is linked behind. The
  // last rounds do the same with cancels on a level-0 bucket as it falls due, so an unlink
  // takes the head just before a pop starts from it.
  task automatic walk_crossing();
    localparam int NODES = 48;
    set_rto(26, 40);
    write_row(26, 65535, 0);
    for (int round = 0; round < 18; round++) begin
      bit level0;
      int slots[$];
      int order[$];
      int unsigned start;
      int unsigned boundary;
      level0 = (round >= 12);
      time_paused = 1'b1;
      @(negedge clk);
      start = s_time_us;
      boundary = (start | 32'hff) + 1;
      if (boundary - start < 32) boundary += 256;
      if (level0) boundary = start + 30;
      set_rto(25, level0 ? boundary - start : boundary + 256 + 17 - start);
      write_row(25, 65535, 0);
      for (int index = 0; index < NODES; index++) begin
        arm_t request;
        request.slot = free_slot();
        request.dest = 25;
        request.retries = 0;
        request.group = -1;
        slots.push_back(request.slot);
        arm_queue[0].push_back(request);
      end
      wait_drivers();
      time_paused = 1'b0;
      for (int index = 0; index < NODES; index++) begin
        case (round % 3)
          0: order.push_back(index);
          1: order.push_back(index ^ 1);
          default: order.push_back((index < NODES / 2) ? 2 * index + 1 : 2 * (index - NODES / 2));
        endcase
      end
      wait_time(boundary - 1);
      repeat (round % 12) @(negedge clk);
      foreach (order[index]) begin
        if (level0 || (round / 3) % 2 == 0) begin
          cancel(slots[order[index]]);
        end else begin
          arm_t request;
          request.slot = slots[order[index]];
          request.dest = 26;
          request.retries = 0;
          request.group = -1;
          arm_queue[0].push_back(request);
        end
      end
      wait_drivers();
    end
    wait_all("walk crossing");
  endtask

  // DIRECTED: ARM OR CANCEL RACING THE OLD DEADLINE
  // A slot is armed for the next tick and then cancelled, re-armed to a later deadline, or re-armed
  // on every lane and cancelled. Time is stepped by hand, and the tick is released exactly k
  // cycles after the first of these operations is accepted (k = 0 is the same cycle). The worst
  // case is built around it: a level-1 cascade walks through the window, the four lanes and the
  // cancel input carry other operations back to back, and the operation on the slot enters its
  // input just as the one ahead of it leaves, so every other requester is served before it. In
  // two of the five cases the output is held off until 12 cycles after the tick, with an expiry
  // of the same tick ahead of the slot. A trial counts only if the wheel time had caught up and
  // the cascade source still held nodes at the tick. From k = RACE_CYCLES up the old timer must
  // not fire, and below that it may fire once.
  localparam int RACE_FIRST = 40;
  localparam int RACE_CASES = 5;  // variant and output hold, see race_variant and race_held
  localparam int RACE_CASCADE = 2000;  // nodes cascaded in each block of trials
  localparam int RACE_POOL = 16;
  localparam int RACE_LEAD = 3;  // operations of every input ahead of the one on the slot
  localparam int RACE_TAIL = 3;
  localparam int RACE_AFTER = 24;  // cycles watched after the tick
  localparam int RACE_RELEASE = 12;
  localparam int OLD_DEST = 20;
  localparam int FILL_DEST = 21;
  localparam int LATER_DEST = 22;
  localparam int CASCADE_DEST = 23;

  int race_slot = -1;
  int race_fired = 0;
  int race_pool[LANES][RACE_POOL];
  int race_spare[RACE_POOL];
  int race_turn[LANES+1];
  int unsigned race_block_end;

  always @(posedge clk) begin
    if (!rst && m_expire_valid && m_expire_ready && int'(m_expire_slot) == race_slot) race_fired++;
  end

  function automatic int race_variant(int race_case);
    return (race_case < 3) ? race_case : race_case - 3;
  endfunction

  function automatic bit race_held(int race_case);
    return race_case >= 3;
  endfunction

  function automatic string race_name(int race_case);
    string name;
    case (race_variant(
        race_case
    ))
      0: name = "cancel";
      1: name = "re-arm";
      default: name = "re-arm on four lanes and cancel";
    endcase
    return {name, race_held(race_case) ? ", output held" : ", output free"};
  endfunction

  function automatic arm_t race_request(int slot, int dest);
    arm_t request;
    request.slot = slot;
    request.dest = dest;
    request.retries = 0;
    request.group = -1;
    return request;
  endfunction

  function automatic int race_filler(int lane);
    int slot;
    slot = (lane < LANES) ? race_pool[lane][race_turn[lane]] : race_spare[race_turn[lane]];
    race_turn[lane] = (race_turn[lane] + 1) % RACE_POOL;
    return slot;
  endfunction

  // The operation of this cycle on the slot, if one is accepted at the next edge
  function automatic bit race_offered(int slot);
    for (int lane = 0; lane < LANES; lane++) begin
      if (s_arm_valid[lane] && s_arm_ready[lane] && int'(s_arm_slot[lane*14+:14]) == slot) return 1;
    end
    return s_cancel_valid && s_cancel_ready && int'(s_cancel_slot) == slot;
  endfunction

  // Called just after a falling edge while time is paused
  task automatic step_time();
    tick_at[s_time_us+1] = cycle;
    s_time_us <= s_time_us + 1;
  endtask

  // Each step waits for the wheel, so nothing falls due late.
  task automatic hand_time(int unsigned target);
    while (s_time_us != target) begin
      while (dut.lists.wheel_time_reg != s_time_us) @(negedge clk);
      @(negedge clk);
      step_time();
      @(negedge clk);
    end
    while (dut.lists.wheel_time_reg != s_time_us) @(negedge clk);
  endtask

  task automatic race_block();
    int unsigned start;
    int unsigned boundary;
    start = s_time_us;
    boundary = (start | 32'hff) + 1;
    if (boundary - start < 8) boundary += 256;
    // placed in the level-1 bucket that is the cascade source of the block from the boundary on
    set_rto(CASCADE_DEST, boundary + 256 + 250 - start);
    for (int index = 0; index < RACE_CASCADE; index++) arm(free_slot(), CASCADE_DEST, 0);
    wait_drivers();
    hand_time(boundary + 1);
    race_block_end = boundary + 240;
  endtask

  task automatic race_trial(int race_case, int k, output bit valid, output int fired);
    int variant;
    bit held;
    int slot;
    int target_lane;
    longint accepted;
    longint tick_cycle;
    bit caught_up;
    bit cascading;
    variant = race_variant(race_case);
    held = race_held(race_case);

    // old timer due at the next tick, behind another one when the output is held
    if (held) arm_queue[0].push_back(race_request(free_slot(), OLD_DEST));
    slot = free_slot();
    arm_queue[0].push_back(race_request(slot, OLD_DEST));
    wait_drivers();
    repeat (8) @(negedge clk);

    // other traffic on every input, with the operations on the slot behind RACE_LEAD of it
    target_lane = k % LANES;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < RACE_LEAD; index++) begin
        arm_queue[lane].push_back(race_request(race_filler(lane), FILL_DEST));
      end
    end
    for (int index = 0; index < RACE_LEAD; index++) cancel_queue.push_back(race_filler(LANES));
    case (variant)
      0: cancel_queue.push_back(slot);
      1: arm_queue[target_lane].push_back(race_request(slot, LATER_DEST));
      default: begin
        for (int lane = 0; lane < LANES; lane++) begin
          arm_queue[(target_lane+lane)%LANES].push_back(race_request(slot, LATER_DEST));
        end
        cancel_queue.push_back(slot);
      end
    endcase
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < RACE_TAIL; index++) begin
        arm_queue[lane].push_back(race_request(race_filler(lane), FILL_DEST));
      end
    end
    for (int index = 0; index < RACE_TAIL; index++) cancel_queue.push_back(race_filler(LANES));
    ready_hold = held;
    race_slot  = slot;
    race_fired = 0;

    // tick k cycles after the acceptance
    accepted   = -1;
    tick_cycle = -1;
    caught_up  = 1'b0;
    cascading  = 1'b0;
    while (tick_cycle < 0 || cycle < tick_cycle + RACE_AFTER) begin
      @(negedge clk);
      #1;
      if (accepted < 0 && race_offered(slot)) accepted = cycle;
      if (accepted >= 0 && tick_cycle < 0 && cycle == accepted + k) begin
        caught_up = (dut.lists.wheel_time_reg == s_time_us);
        cascading = dut.lists.level1_open;
        step_time();
        tick_cycle = cycle;
      end
      if (held && tick_cycle >= 0 && cycle >= tick_cycle + RACE_RELEASE) ready_hold = 1'b0;
    end
    wait_drivers();
    fired = race_fired;
    valid = caught_up && cascading;

    // the later deadline is not waited for
    if (variant != 0) begin
      cancel(slot);
      wait_drivers();
    end
    race_slot = -1;
  endtask

  task automatic race_window();
    int latest[RACE_CASES];
    string fired_at[RACE_CASES];
    int repeats = 0;
    time_paused = 1'b1;
    @(negedge clk);
    for (int dest = OLD_DEST; dest <= CASCADE_DEST; dest++) write_row(dest, 65535, 0);
    set_rto(OLD_DEST, 1);
    set_rto(FILL_DEST, 12000);
    set_rto(LATER_DEST, 600);
    for (int lane = 0; lane <= LANES; lane++) begin
      race_turn[lane] = 0;
      for (int index = 0; index < RACE_POOL; index++) begin
        if (lane < LANES) race_pool[lane][index] = free_slot();
        else race_spare[index] = free_slot();
      end
    end
    for (int race_case = 0; race_case < RACE_CASES; race_case++) begin
      latest[race_case]   = -1;
      fired_at[race_case] = "";
    end
    race_block();
    for (int k = RACE_FIRST; k >= 0; k--) begin
      for (int race_case = 0; race_case < RACE_CASES; race_case++) begin
        bit valid;
        int fired;
        valid = 1'b0;
        while (!valid) begin
          if (int'(s_time_us - race_block_end) >= 0 || !dut.lists.level1_open) race_block();
          race_trial(race_case, k, valid, fired);
          if (!valid) repeats++;
        end
        if (fired != 0 && k > latest[race_case]) latest[race_case] = k;
        if (fired != 0) fired_at[race_case] = {fired_at[race_case], $sformatf(" %0d", k)};
        if (fired > 1) fail($sformatf("race window: old timer fired %0d times at k %0d", fired, k));
        if (fired != 0 && k >= RACE_CYCLES) begin
          fail($sformatf(
               "race window, %s: old timer fired with the operation %0d cycles ahead",
               race_name(
                   race_case
               ),
               k
               ));
        end
      end
    end
    for (int race_case = 0; race_case < RACE_CASES; race_case++) begin
      $display("race window, %s: old timer fired at k =%s (largest %0d)", race_name(race_case),
               (fired_at[race_case] == "") ? " none" : fired_at[race_case], latest[race_case]);
    end
    $display("race window: %0d trials repeated in a new block", repeats);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < RACE_POOL; index++) cancel(race_pool[lane][index]);
    end
    wait_drivers();
    // the last cascaded nodes fall due at the end of the block
    hand_time(race_block_end + 12);
    time_paused = 1'b0;
    wait_all("race window");
  endtask

  // DIRECTED: ARMS OF ONE SLOT ON TWO LANES, ONE CYCLE APART
  // The first arm enters its lane in the cycle the arm ahead of it is taken, so the round-robin
  // pointer has just passed that lane, and the second arm enters an empty lane one cycle later.
  // The second arm has the earlier deadline and is the one that must fire. In odd rounds a cancel
  // of the slot is accepted between the two arms.
  localparam int NEAR_DEST = 27;
  localparam int FAR_DEST = 28;

  task automatic arm_order();
    int slots[$];
    write_row(NEAR_DEST, 65535, 0);
    write_row(FAR_DEST, 65535, 0);
    set_rto(NEAR_DEST, 3);
    set_rto(FAR_DEST, 600);
    for (int round = 0; round < 24; round++) begin
      int first_lane;
      int second_lane;
      int slot;
      bit with_cancel;
      first_lane = round % LANES;
      second_lane = (first_lane + 1 + (round / LANES) % (LANES - 1)) % LANES;
      with_cancel = round % 2;
      slot = free_slot();
      slots.push_back(slot);
      time_paused = 1'b1;
      arm_queue[first_lane].push_back(race_request(free_slot(), FAR_DEST));
      arm_queue[first_lane].push_back(race_request(slot, FAR_DEST));
      do begin
        @(negedge clk);
        #1;
      end while (!(s_arm_valid[first_lane] && s_arm_ready[first_lane] &&
                   int'(s_arm_slot[first_lane*14+:14]) == slot));
      if (with_cancel) begin
        cancel(slot);
        @(negedge clk);
        #1;
      end
      arm_queue[second_lane].push_back(race_request(slot, NEAR_DEST));
      wait_drivers();
      time_paused = 1'b0;
      repeat (8 * FAST_TICK) @(negedge clk);
    end
    wait_all("arm order");
    foreach (slots[index]) cancel(slots[index]);
    wait_drivers();
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(int arms, int gap, int max_rto, int ready);
    ready_percent = ready;
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      write_row(dest, 1 + $urandom_range(max_rto * 4), $urandom_range(7));
      set_rto(dest, 1 + $urandom_range(max_rto));
    end
    for (int index = 0; index < arms; index++) begin
      int choice = $urandom_range(99);
      if (choice < 12 && armed_count > 0) begin
        cancel($urandom_range(NUM_SLOTS - 1));
      end else if (choice < 25) begin
        arm($urandom_range(NUM_SLOTS - 1), $urandom_range(NUM_DESTS - 1), $urandom_range(15));
      end else begin
        arm(free_slot(), $urandom_range(NUM_DESTS - 1), $urandom_range(15));
      end
      repeat ($urandom_range(gap)) @(negedge clk);
    end
    wait_drivers();
    ready_percent = 100;
  endtask

  task automatic wait_all(string phase);
    int unsigned latest = s_time_us;
    foreach (current[slot]) begin
      if (current[slot].armed && int'(current[slot].deadline - latest) > 0)
        latest = current[slot].deadline;
    end
    wait_time(latest + 2);
    // The wheel steps one tick per cycle, so after a long hold it catches up at that rate.
    repeat (200) @(negedge clk);
    for (int index = 0; index < CATCH_UP_CYCLES && armed_count != 0; index++) @(negedge clk);
    check_none_lost(phase, 1);
    if (armed_count != 0) fail($sformatf("%s: %0d timers still armed", phase, armed_count));
  endtask

  // REDUCED SIZE
  // A second wheel at 1,024 slots and four destinations, the size of the gate-level build. Its
  // slot fields are still 14 bits per lane, so each lane must take its own field. Every round
  // arms all four lanes in one cycle and may cancel one of the arms.
  localparam int SMALL_SLOTS = 1024;
  localparam int SMALL_DESTS = 4;
  localparam int SMALL_ROUNDS = 96;
  localparam int SMALL_RTO = 8;  // ticks, plus three per destination
  localparam int SMALL_LATE = 16;  // ticks past the last deadline by which every timer has fired

  logic                      small_rst = 1'b1;
  logic [              31:0] small_time_us = '0;
  logic [SMALL_DESTS*16-1:0] small_dest_rto;
  logic [         LANES-1:0] small_arm_valid = '0;
  logic [         LANES-1:0] small_arm_ready;
  logic [      LANES*14-1:0] small_arm_slot = '0;
  logic [       LANES*5-1:0] small_arm_dest = '0;
  logic [      LANES*14-1:0] small_arm_pos = '0;
  logic [       LANES*8-1:0] small_arm_epoch = '0;
  logic                      small_cancel_valid = 1'b0;
  logic                      small_cancel_ready;
  logic [              13:0] small_cancel_slot = '0;
  logic                      small_expire_valid;
  logic                      small_expire_ready = 1'b0;
  logic [              13:0] small_expire_slot;
  logic [               4:0] small_expire_dest;
  logic [              13:0] small_expire_pos;
  logic [               7:0] small_expire_epoch;
  logic                      small_ready;

  always_comb begin
    for (int dest = 0; dest < SMALL_DESTS; dest++) begin
      small_dest_rto[dest*16+:16] = 16'(SMALL_RTO + 3 * dest);
    end
  end

  bru_timer_wheel #(
      .NUM_SLOTS(SMALL_SLOTS),
      .NUM_DESTS(SMALL_DESTS),
      .ARM_LANES(LANES)
  ) small_dut (
      .clk                 (clk),
      .rst                 (small_rst),
      .s_tick              (1'b0),
      .s_time_us           (small_time_us),
      .cfg_dest_we         (1'b0),
      .cfg_dest_index      (5'd0),
      .cfg_dest_rto_max    (16'd0),
      .cfg_dest_backoff_cap(3'd0),
      .s_dest_rto          (small_dest_rto),
      .s_arm_valid         (small_arm_valid),
      .s_arm_ready         (small_arm_ready),
      .s_arm_slot          (small_arm_slot),
      .s_arm_dest          (small_arm_dest),
      .s_arm_pos           (small_arm_pos),
      .s_arm_epoch         (small_arm_epoch),
      .s_arm_retries       (16'd0),
      .s_cancel_valid      (small_cancel_valid),
      .s_cancel_ready      (small_cancel_ready),
      .s_cancel_slot       (small_cancel_slot),
      .m_expire_valid      (small_expire_valid),
      .m_expire_ready      (small_expire_ready),
      .m_expire_slot       (small_expire_slot),
      .m_expire_dest       (small_expire_dest),
      .m_expire_pos        (small_expire_pos),
      .m_expire_epoch      (small_expire_epoch),
      .m_stat_late         (),
      .m_ready             (small_ready)
  );

  // The small wheel has a time of its own, so pauses of the main test do not reach it. Its
  // output ready draws random numbers only while its case runs, which keeps the main phases of
  // every seed as they were.
  int small_tick_count = 0;
  bit small_active = 1'b0;

  always @(negedge clk) begin
    small_tick_count <= (small_tick_count + 1) % FAST_TICK;
    if (small_tick_count + 1 == FAST_TICK) small_time_us <= small_time_us + 1;
    small_expire_ready <= small_active && ($urandom_range(99) < 70);
  end

  // Timers of the small wheel by slot: destination, position and epoch, and the deadline
  typedef struct {
    logic [26:0] tag;
    int unsigned deadline;
  } small_timer_t;

  small_timer_t small_armed[int];
  longint small_expiries = 0;

  always @(posedge clk) begin
    if (!small_rst) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (small_arm_valid[lane] && small_arm_ready[lane]) begin
          small_timer_t timer;
          timer.tag = {
            small_arm_dest[lane*5+:5], small_arm_pos[lane*14+:14], small_arm_epoch[lane*8+:8]
          };
          timer.deadline = small_time_us + SMALL_RTO + 3 * small_arm_dest[lane*5+:5];
          small_armed[int'(small_arm_slot[lane*14+:14])] = timer;
        end
      end
      if (small_cancel_valid && small_cancel_ready) begin
        small_armed.delete(int'(small_cancel_slot));
      end
      if (small_expire_valid && small_expire_ready) begin
        int slot;
        slot = int'(small_expire_slot);
        small_expiries++;
        if (!small_armed.exists(slot)) begin
          fail($sformatf("reduced size: unexpected expiry of slot %0d", slot));
        end else if (small_armed[slot].tag !=
                     {small_expire_dest, small_expire_pos, small_expire_epoch}) begin
          fail($sformatf(
               "reduced size: slot %0d expired with tag %h, armed with %h",
               slot,
               {
                 small_expire_dest, small_expire_pos, small_expire_epoch
               },
               small_armed[slot].tag
               ));
        end else begin
          if (int'(small_time_us - small_armed[slot].deadline) < 0) begin
            fail($sformatf(
                 "reduced size: slot %0d fired at %0d before its deadline %0d",
                 slot,
                 small_time_us,
                 small_armed[slot].deadline
                 ));
          end
          small_armed.delete(slot);
        end
      end
    end
  end

  task automatic reduced_slots();
    int unsigned serial = 0;
    int unsigned last_deadline;
    @(negedge clk);
    small_rst <= 1'b0;
    small_active = 1'b1;
    while (!small_ready) @(negedge clk);
    for (int round = 0; round < SMALL_ROUNDS; round++) begin
      int slots[LANES];
      logic [LANES-1:0] accepted;
      bit cancel_accepted;
      // four different slots, none armed
      for (int lane = 0; lane < LANES; lane++) begin
        bit taken;
        do begin
          slots[lane] = $urandom_range(SMALL_SLOTS - 1);
          taken = small_armed.exists(slots[lane]);
          for (int other = 0; other < lane; other++) taken |= (slots[other] == slots[lane]);
        end while (taken);
      end
      // Inputs change at the falling edge, and ready does not depend on valid.
      for (int lane = 0; lane < LANES; lane++) begin
        serial++;
        small_arm_slot[lane*14+:14] = 14'(slots[lane]);
        small_arm_dest[lane*5+:5]   = 5'((lane + round) % SMALL_DESTS);
        small_arm_pos[lane*14+:14]  = serial[13:0];
        small_arm_epoch[lane*8+:8]  = serial[21:14];
      end
      small_arm_valid = '1;
      do begin
        #1;
        accepted = small_arm_valid & small_arm_ready;
        @(negedge clk);
        small_arm_valid = small_arm_valid & ~accepted;
      end while (small_arm_valid != '0);
      // Every other round cancels one of the four, well ahead of its deadline.
      if (round % 2 == 1) begin
        small_cancel_slot  = 14'(slots[(round/2)%LANES]);
        small_cancel_valid = 1'b1;
        do begin
          #1;
          cancel_accepted = small_cancel_ready;
          @(negedge clk);
        end while (!cancel_accepted);
        small_cancel_valid = 1'b0;
      end
      repeat ($urandom_range(4 * FAST_TICK)) @(negedge clk);
    end
    last_deadline = small_time_us + SMALL_RTO + 3 * SMALL_DESTS;
    while (small_armed.size() != 0 && int'(small_time_us - last_deadline) < SMALL_LATE) begin
      @(negedge clk);
    end
    foreach (small_armed[slot]) begin
      fail($sformatf("reduced size: slot %0d due %0d not fired", slot, small_armed[slot].deadline));
    end
    small_active = 1'b0;
    $display("reduced size: %0d expiries in %0d rounds", small_expiries, SMALL_ROUNDS);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST timer_wheel FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // MAIN
  initial begin
    int seed = 1;
    bit real_tick;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    real_tick = (seed % 3 == 0);
    $display("timer wheel test seed %0d, %0s tick", seed, real_tick ? "533-cycle" : "fast");
    model_reset();
    tick_cycles = real_tick ? REAL_TICK : FAST_TICK;
    // Start a little before a level-2 boundary, and near the wrap of TIME_US on some seeds.
    s_time_us   = (seed % 2 == 0) ? 32'hffff_fc00 : (32'h0001_0000 * seed - 32'd700);
    time_paused = 1'b1;
    repeat (4) @(negedge clk);
    rst <= 1'b0;
    @(negedge clk);
    time_paused = 1'b0;
    wait_clear();
    default_rows();

    if (real_tick) begin
      // realistic rates with the real tick: nothing may be late
      timely = 1'b1;
      random_traffic(3000, 40, 150, 97);
      wait_all("real tick random");
      dense_boundaries("real tick dense", 32'hff, 300, 300, 100, '{-1, 0, 1});
      timely = 1'b0;
      race_window();
    end else begin
      write_row(31, 65535, 0);
      set_rto(31, 700);
      dense_boundaries("level-1 boundaries", 32'hff, 600, 150, 10, '{-1, 0, 1, 255, 256, 512},
                       1'b1);
      dense_boundaries("level-2 boundary", 32'h3fff, 33000, 150, 20, '{-1, 0, 1, 256});
      rearm_cases();
      hazard_pairs();
      cancel_held();
      tick_every_other_cycle();
      cancel_races();
      walk_crossing();
      race_window();
      arm_order();
      random_traffic(4000, 6, 400, 80);
      // reset in mid-traffic, then an arm in the first cycle after the reset
      random_traffic(300, 2, 100, 60);
      do_reset(3);
      wait_clear();
      wait_all("after reset");
      worst_arm_wait = 0;
      full_bucket();
      wait_all("full bucket");
      random_traffic(2000, 10, 200, 100);
      wait_all("final random");
    end

    reduced_slots();

    // the late pulse follows its expiry by three cycles
    repeat (4) @(negedge clk);
    if (late_pulses != late_expiries) begin
      fail($sformatf(
           "m_stat_late pulsed %0d times for %0d late expiries", late_pulses, late_expiries));
    end
    $display("expiries %0d, late %0d, worst lateness %0d ticks (%0d in timely phases), races %0d",
             expiries, late_expiries, worst_late, timely_worst_late, races);
    $display("worst arm wait %0d cycles", worst_arm_wait);
    if (errors == 0) $display("TEST timer_wheel PASS");
    else $display("TEST timer_wheel FAIL %0d errors", errors);
    $finish;
  end

endmodule
