// Random traffic phase of the window tracker test, methods of its test class.
//
// Every input is applied to the model when it is taken. Acks and expiries are applied by the
// tracker in the order they were taken, so they may touch the same frame freely. No-copy
// marks, replays and session ends are kept clear of pending acks and expiries on the same
// frame or destination, because their order against those is free. Pop holds come and go at
// random.

function automatic bit usable(int d);
  return dst[d].enabled && dst[d].cleared && !dst[d].replay_hold && !restarting[d] && !rst &&
      !traffic_pause;
endfunction

function automatic int pick_dest();
  for (int tries = 0; tries < 16; tries++) begin
    int d = RANDOM_FIRST_DEST + int'($urandom_range(0, RANDOM_DESTS - 1));
    if (usable(d)) return d;
  end
  return -1;
endfunction

function automatic bit nocopy_pending(int d, logic [31:0] seq);
  foreach (nocopy_notes[i]) if (nocopy_notes[i].dest == d && nocopy_notes[i].seq == seq) return 1;
  return 0;
endfunction

function automatic bit ack_pending(int d, logic [31:0] seq);
  foreach (ack_notes[i]) begin
    if (ack_notes[i].dest == d) begin
      logic [31:0] index = ack_notes[i].trigger - seq;
      if (seq_in(seq, ack_notes[i].base, ack_notes[i].cum, 0)) return 1;
      if (index < 64 && ack_notes[i].bitmap[index[5:0]]) return 1;
    end
  end
  return 0;
endfunction

function automatic bit quiet(int d);
  return cycle > dst[d].last_ack_time + PENDING_CYCLES &&
      cycle > dst[d].last_expire_time + PENDING_CYCLES &&
      cycle > dst[d].last_nocopy_time + PENDING_CYCLES;
endfunction

task automatic start_random_dest(int i);
  int d = RANDOM_FIRST_DEST + i;
  logic [31:0] start = $urandom();
  if (i == 1) start = 32'hffff_ff00 + $urandom_range(0, 200);
  start_session(d, d % NUM_PORTS, layout[i][0], layout[i][1], layout[i][2], start, layout[i][3]);
  last_ack_valid[d] = 0;
endtask

// RESERVE AND RECORD
task automatic reserve_process();
  running++;
  while (traffic_on) begin
    int d = pick_dest();
    if (d < 0) begin
      step();
      continue;
    end
    if ($urandom_range(0, 49) == 0) begin
      reserve(NUM_DESTS - 1);
      continue;
    end
    if ((dst[d].next - dst[d].base) < 32'(dst[d].limit) || $urandom_range(0, 19) == 0) begin
      reserve(d);
      wait_cycles($urandom_range(0, 2));
      if (usable(d)) record_next(d, int'($urandom_range(64, 8940)));
    end else begin
      step();
    end
    wait_cycles($urandom_range(0, 3));
  end
  running--;
endtask

// ACKS
task automatic ack_process(int p);
  running++;
  while (traffic_on) begin
    int d;
    wait_cycles($urandom_range(0, 24));
    d = pick_dest();
    // the two smallest windows get few acks, so they fill up and refuse reservations
    if (d >= RANDOM_FIRST_DEST + 4 && d <= RANDOM_FIRST_DEST + 5 && $urandom_range(0, 3) != 0)
      d = -1;
    if (d >= 0) begin
      logic [31:0] base = dst[d].base;
      logic [31:0] available = safe_next[d] - base;
      logic [7:0] epoch = dst[d].epoch;
      logic [31:0] cum = base;
      logic [31:0] trigger = base;
      logic [63:0] bitmap = {$urandom(), $urandom()};
      int kind = int'($urandom_range(0, 99));
      if (kind < 6) begin
        epoch = epoch - 8'd1;
      end else if (kind < 11) begin
        cum = base + 32'(dst[d].limit) + 32'd8 + $urandom_range(0, 100);
      end else if (kind < 15) begin
        trigger = base + 32'(dst[d].limit) + 32'd1 + $urandom_range(0, 50);
      end else if (kind < 20 && last_ack_valid[d]) begin
        cum = last_ack_cum[d];
        trigger = last_ack_trigger[d];
        bitmap = last_ack_bitmap[d];
      end else if (available == 0) begin
        epoch = epoch - 8'd1;
      end else begin
        logic [31:0] advance = $urandom_range(0, (available > 40) ? 40 : int'(available));
        cum = base;
        for (logic [31:0] s = base; s != base + advance && !nocopy_pending(d, s); s++) cum = s + 1;
        if (safe_next[d] != cum) trigger = cum + $urandom_range(0, int'(safe_next[d] - cum) - 1);
        else trigger = base + $urandom_range(0, int'(available) - 1);
        if ($urandom_range(0, 2) == 0) bitmap = bitmap & {$urandom(), $urandom()};
        for (int i = 0; i < 64; i++) begin
          if (bitmap[i] && nocopy_pending(d, trigger - 32'(i))) bitmap[i] = 1'b0;
        end
        last_ack_cum[d] = cum;
        last_ack_trigger[d] = trigger;
        last_ack_bitmap[d] = bitmap;
        last_ack_valid[d] = 1;
      end
      ack(p, d, epoch, cum, trigger, bitmap);
    end
  end
  running--;
endtask

// EXPIRIES
task automatic expire_process();
  running++;
  while (traffic_on) begin
    int d;
    wait_cycles($urandom_range(1, 20));
    d = pick_dest();
    if (d >= 0) begin
      int kind = int'($urandom_range(0, 99));
      int marked = -1;
      foreach (nocopy_marked[m]) begin
        if (marked < 0 && nocopy_marked[m].time_taken + PENDING_CYCLES < cycle) marked = m;
      end
      if (marked >= 0 && kind < 30) begin
        record_note_t note = nocopy_marked[marked];
        nocopy_marked.delete(marked);
        if (usable(
                note.dest
            ) && holds(
                note.dest, note.seq
            ) && !ent[note.dest][offset_of(
                note.dest, note.seq
            )].due) begin
          expire_frame(note.dest, note.seq);
        end
      end else if (kind < 10) begin
        expire(d, 14'(dst[d].region_base + int'($urandom_range(0, region_size(d) - 1))),
               14'($urandom_range(0, SLOTS - 1)), dst[d].epoch);
      end else if (dst[d].next != dst[d].base) begin
        for (int tries = 0; tries < 8; tries++) begin
          logic [31:0] s = dst[d].base + $urandom_range(0, int'(dst[d].next - dst[d].base) - 1);
          entry_t e = ent[d][offset_of(d, s)];
          if (holds(d, s) && !e.due && !nocopy_pending(d, s) && e.record_time + 3 < cycle) begin
            expire(d, pos_of(d, s), e.slot, (kind < 15) ? dst[d].epoch - 8'd1 : dst[d].epoch);
            break;
          end
        end
      end
    end
  end
  running--;
endtask

// NO-COPY MARKS
task automatic nocopy_process();
  running++;
  while (traffic_on) begin
    int d;
    wait_cycles($urandom_range(100, 400));
    d = pick_dest();
    if (d >= 0 && dst[d].next != dst[d].base) begin
      for (int tries = 0; tries < 8; tries++) begin
        logic [31:0] s = dst[d].base + $urandom_range(0, int'(dst[d].next - dst[d].base) - 1);
        entry_t e = ent[d][offset_of(d, s)];
        if (e.seq == s && e.state == FS_INFLIGHT && !e.due && !ack_pending(
                d, s
            ) && cycle > e.expire_time + PENDING_CYCLES && e.record_time + 3 < cycle) begin
          nocopy(d, pos_of(d, s), e.slot, 1'($urandom_range(1)));
          nocopy_marked.push_back('{d, s, cycle});
          break;
        end
      end
    end
  end
  running--;
endtask

// BACKPRESSURE AND POP HOLDS
task automatic backpressure_process();
  running++;
  while (traffic_on) begin
    for (int p = 0; p < NUM_PORTS; p++) s_pump_room[p] = $urandom_range(0, 99) < 70;
    m_read_ready = $urandom_range(0, 99) < 60;
    if ($urandom_range(0, 39) == 0) begin
      int h = RANDOM_FIRST_DEST + int'($urandom_range(0, RANDOM_DESTS - 1));
      s_dest_hold[h] = !s_dest_hold[h];
    end
    step();
  end
  s_dest_hold = '0;
  running--;
endtask

// SESSIONS AND FAILOVER
// One destination at a time is held out of new traffic until nothing of it is pending. A
// halted one then restarts, and another one replays its window, or ends its session and
// starts again after its drain.
task automatic session_process();
  running++;
  while (traffic_on) begin
    int i = int'($urandom_range(0, RANDOM_DESTS - 1));
    int d;
    wait_cycles(800);
    for (int h = 0; h < RANDOM_DESTS; h++) if (dst[RANDOM_FIRST_DEST+h].halted) i = h;
    d = RANDOM_FIRST_DEST + i;
    if (!usable(d)) continue;
    restarting[d] = 1;
    for (int w = 0; w < 4 * PENDING_CYCLES && !quiet(d) && traffic_on; w++) step();
    if (traffic_on && quiet(d) && dst[d].enabled && !rst && !traffic_pause) begin
      if (dst[d].halted) begin
        covered_restarts++;
        covered_drains++;
        start_random_dest(i);
      end else if ($urandom_range(0, 2) == 0) begin
        replay(d);
        wait_cycles(4);
      end else if ($urandom_range(0, 1) == 0) begin
        covered_drains++;
        stop_session(d);
        wait_cycles($urandom_range(0, 200));
        if (!rst && !traffic_pause) start_random_dest(i);
      end
    end
    restarting[d] = 0;
  end
  running--;
endtask

task automatic run_traffic(int cycles);
  traffic_on = 1;
  fork
    reserve_process();
    ack_process(0);
    ack_process(1);
    ack_process(2);
    ack_process(3);
    expire_process();
    nocopy_process();
    backpressure_process();
    session_process();
  join_none
  wait_cycles(cycles);
endtask

task automatic stop_traffic();
  traffic_on = 0;
  while (running != 0) step();
endtask

// Acknowledges every recorded frame of every random destination.
task automatic drain_all(string where);
  settle({where, " pre-drain"}, PENDING_CYCLES);
  for (int i = 0; i < RANDOM_DESTS; i++) begin
    int d = RANDOM_FIRST_DEST + i;
    if (dst[d].enabled && dst[d].cleared && dst[d].next != dst[d].base) begin
      ack(i % NUM_PORTS, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
    end
  end
  settle(where, 2000);
  for (int i = 0; i < RANDOM_DESTS; i++) begin
    int d = RANDOM_FIRST_DEST + i;
    if (dst[d].enabled && dst[d].base != dst[d].next)
      fail($sformatf("%s: dest %0d base short of next", where, d));
  end
endtask

task automatic random_traffic(int seed);
  int errors_at_start = errors;
  int reads_before;
  int releases_before;
  do_reset(6);
  for (int i = 0; i < RANDOM_DESTS; i++) start_random_dest(i);
  reads_before = reads_seen;
  releases_before = releases_seen;

  // traffic, then a reset in the middle of it
  $display("random traffic from cycle %0d", cycle);
  run_traffic(15000);
  $display("reset under traffic at cycle %0d", cycle);
  traffic_pause = 1;
  rst = 1;
  wait_cycles(5);
  stop_traffic();
  rst = 0;
  reserve(RANDOM_FIRST_DEST);
  wait_cycles(3);
  for (int i = 0; i < RANDOM_DESTS; i++) start_random_dest(i);
  traffic_pause = 0;

  run_traffic(20000);
  stop_traffic();
  drain_all("random");
  $display(
      "CASE random_traffic: %0d reads, %0d releases, %0d acks, %0d ignored, %0d expiries dropped",
      reads_seen - reads_before, releases_seen - releases_before, ack_seen, ignored_seen,
      dropped_seen);
  $display(
      "CASE random_traffic: %0d dead reports, %0d halts, %0d halted restarts, %0d replays, %0d no-copy marks, %0d refused reservations",
      covered_dead, covered_halts, covered_restarts, covered_replays, covered_nocopies,
      covered_refused);
  $display("CASE random_traffic: %0d drains (longest %0d cycles), %0d pops met a hold",
           drains_done, longest_drain, covered_held_pops);
  $display(
      "CASE random_traffic: %0d continuations, %0d pop redirects, %0d pop misses, %0d group forwards, %0d word forwards",
      covered_continuations, covered_redirects, covered_misses, covered_group_forwards,
      covered_word_forwards);
  report_case("random_traffic", errors_at_start);
endtask
