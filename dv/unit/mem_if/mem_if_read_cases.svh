// READ CASES

// Writes fill the slots with frames that reads can take, then stop.
task automatic fill_slots(int cycles, int low = 0, int high = 280);
  p_read_start = 0;
  payload_low  = low;
  payload_high = high;
  random_traffic(cycles);
  settle(100000);
endtask

function automatic int pick_readable();
  int candidates[$];
  foreach (stored_ok[slot]) if (readable(slot)) candidates.push_back(slot);
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size() - 1)];
endfunction

task automatic directed_read(int slot, int port);
  directed_read_port = port;
  directed_read_slot = slot;
  while (directed_read_slot >= 0 || s_read_valid) @(posedge clk);
endtask

task automatic case_random_reads();
  phase_name = "random reads";
  p_err = 0;
  p_read_err = 0;
  p_gap = 10;
  fill_slots(20000);
  // reads beside writes, every channel with backpressure
  p_arready = 60;
  p_rbeat = 80;
  p_retx_ready = 60;
  p_awready = 70;
  p_wready = 70;
  read_latency_low = 2;
  read_latency_high = 213;
  p_read_start = 50;
  random_traffic(30000);
  settle(100000);
  check_counts();
  // 8 KB slots split at 128 beats, and 2 KB slots at an odd slot start half way in a page
  for (int slot_log2 = 13; slot_log2 >= 11; slot_log2 -= 2) begin
    phase_name = $sformatf("random reads, %0d KB slots", 1 << (slot_log2 - 10));
    do_reset(2, slot_log2);
    fill_slots(15000);
    p_read_start = 50;
    random_traffic(20000);
    settle(100000);
    check_counts();
  end
  p_arready = 100;
  p_rbeat = 100;
  p_retx_ready = 100;
  p_awready = 100;
  p_wready = 100;
  p_gap = 0;
  $display("CASE reads %s", (failure == "") ? "PASS" : "FAIL");
endtask

// Every failure kind in turn, then random failures. A read that fails four times is given
// up: its entry gets a no-copy report and its read reference is dropped.
task automatic case_read_errors();
  int dropped_before;
  int expected_drops = 0;
  phase_name = "read errors";
  do_reset(2, 14);
  p_err = 0;
  fill_slots(20000);
  dropped_before = reads_dropped;
  for (int kind = 0; kind < 4; kind++) begin
    for (int failures = 1; failures <= ATTEMPTS; failures++) begin
      int slot = pick_readable();
      if (slot < 0) begin
        fail("no frame left to read");
        break;
      end
      read_fail_plan[slot] = failures;
      read_fail_kind_plan[slot] = kind;
      if (failures == ATTEMPTS) expected_drops++;
      directed_read(slot, $urandom_range(3));
    end
  end
  read_settle(100000);
  read_fail_plan.delete();
  read_fail_kind_plan.delete();
  if (reads_dropped - dropped_before != expected_drops) begin
    fail($sformatf("%0d reads given up, expected %0d", reads_dropped - dropped_before,
                   expected_drops));
  end
  check_counts();

  // random failures with the no-copy port held off for a while
  phase_name = "random read errors";
  p_read_err = 30;
  p_nocopy_ready = 0;
  p_read_start = 40;
  p_arready = 70;
  p_rbeat = 80;
  repeat (20000) @(posedge clk);
  p_nocopy_ready = 100;
  read_settle(100000);
  settle(100000);
  p_read_err = 0;
  p_arready = 100;
  p_rbeat = 100;
  check_counts();
  $display("CASE read_errors %s", (failure == "") ? "PASS" : "FAIL");
endtask

// A read of a slot whose write has no OKAY yet waits for it, also through write retries.
task automatic case_read_after_write();
  int waited_before = reads_waited_write;
  phase_name = "read after write";
  p_err = 0;
  p_read_start = 0;
  fill_slots(10000);
  latency_low  = 150;
  latency_high = 400;
  payload_low  = 100;
  payload_high = 280;
  for (int round = 0; round < 6; round++) begin
    int slot = pick_readable();
    if (slot < 0) break;
    directed_slot = slot;
    p_start = 100;
    while (directed_slot >= 0) @(posedge clk);
    p_start = 0;
    if (round >= 4) fail_plan[slot] = 2;
    while (!(write_open.exists(slot) && write_open[slot])) @(posedge clk);
    directed_read(slot, round % 4);
    settle(100000);
    fail_plan.delete(slot);
  end
  latency_low  = 2;
  latency_high = 20;
  if (reads_waited_write - waited_before != 6) begin
    fail($sformatf("%0d of 6 reads were taken while their write was open",
                   reads_waited_write - waited_before));
  end
  check_counts();
  $display("CASE read_after_write %s", (failure == "") ? "PASS" : "FAIL");
endtask

// Writes and reads both saturate one beat per cycle of address budget, and the byte split
// follows the weights.
task automatic run_split(int write_weight, int read_weight);
  int unsigned write_start;
  int unsigned contended_start;
  int unsigned read_start;
  int unsigned written;
  int unsigned contended;
  int unsigned read;
  real write_share;
  real contended_share;
  real expected;
  cfg_mem_write_weight = 16'(write_weight);
  cfg_mem_read_weight = 16'(read_weight);
  repeat (3000) @(posedge clk);
  write_start = aw_bytes;
  contended_start = aw_contended_bytes;
  read_start = ar_bytes;
  repeat (20000) @(posedge clk);
  written = aw_bytes - write_start;
  contended = aw_contended_bytes - contended_start;
  read = ar_bytes - read_start;
  write_share = real'(written) / real'(written + read);
  contended_share = real'(contended) / real'(contended + read);
  expected = real'(write_weight) / real'(write_weight + read_weight);
  $display("split: weights write %0d read %0d, bytes written %0d (%0d with a read waiting) read %0d",
           write_weight, read_weight, written, contended, read);
  $display("split: write share %0.3f, %0.3f while both wait, %0.3f from the weights", write_share,
           contended_share, expected);
  if (written == 0 || read == 0) fail("a direction starved");
  // writes wait all the time here, and reads only while their queue entries allow
  if (contended_share > expected + 0.05 || contended_share < expected - 0.05) begin
    fail($sformatf("write share %0.3f while both wait, %0.3f from the weights", contended_share,
                   expected));
  end
endtask

task automatic case_full_load();
  phase_name = "full load";
  do_reset(2, 14);
  p_err = 0;
  fill_slots(20000);
  budget_mode = 1'b1;
  p_gap = 0;
  p_wready = 100;
  p_rbeat = 100;
  p_retx_ready = 100;
  payload_low = 40;
  payload_high = 280;
  // short read latency, so that the four queue entries of each port keep reads backlogged
  read_latency_low = 2;
  read_latency_high = 30;
  p_start = 100;
  p_read_start = 100;
  run_split(4096, 4096);
  run_split(8192, 2048);
  run_split(2048, 8192);
  budget_mode = 1'b0;
  read_latency_high = 213;
  cfg_mem_write_weight = 16'd4096;
  cfg_mem_read_weight = 16'd4096;
  settle(200000);
  check_counts();
  $display("CASE full_load %s", (failure == "") ? "PASS" : "FAIL");
endtask

// Port 0 drains its retransmit queue at 25 Gb/s while writes load DRAM fully and reads see
// 0.4 us of latency. The queue must never leave the port waiting for a frame.
task automatic run_retx_rate(int payload_words);
  int unsigned starved_start;
  int unsigned frames_start;
  real starved_share;
  payload_low  = payload_words;
  payload_high = payload_words;
  p_start = 0;
  settle(100000);
  // only frames of this size are read
  foreach (stored_ok[slot]) stored_ok[slot] = 1'b0;
  fill_slots(15000, payload_words, payload_words);
  payload_low  = payload_words;
  payload_high = payload_words;
  budget_mode = 1'b1;
  p_start = 100;
  only_read_port = 0;
  rate_limited = 1'b1;
  p_read_start = 100;
  repeat (5000) @(posedge clk);
  starved_start = rate_starved;
  frames_start = rate_frames;
  repeat (20000) @(posedge clk);
  starved_share = real'(rate_starved - starved_start) / 20000.0;
  $display("retransmit rate: %0d-word frames, %0d frames in 20000 cycles, %0d cycles waiting (%0.2f%%)",
           payload_words, rate_frames - frames_start, rate_starved - starved_start,
           starved_share * 100.0);
  if (starved_share > 0.01) begin
    fail($sformatf("port waited %0d cycles of 20000 for a retransmission",
                   rate_starved - starved_start));
  end
  p_read_start = 0;
  budget_mode = 1'b0;
  rate_limited = 1'b0;
  only_read_port = -1;
  settle(200000);
endtask

task automatic case_retx_rate();
  phase_name = "retransmit rate";
  do_reset(2, 14);
  p_err = 0;
  p_read_err = 0;
  p_gap = 0;
  p_wready = 100;
  p_rbeat = 100;
  p_retx_ready = 100;
  read_latency_low = 213;
  read_latency_high = 213;
  run_retx_rate(44);
  run_retx_rate(280);
  read_latency_low = 2;
  check_counts();
  $display("CASE retx_rate %s", (failure == "") ? "PASS" : "FAIL");
endtask

task automatic check_read_coverage();
  if (reads_delivered == 0) fail("no read was delivered");
  foreach (port_deliveries[port]) begin
    if (port_deliveries[port] == 0) fail($sformatf("no read delivered on port %0d", port));
  end
  if (read_split_frames == 0) fail("no read was split at a 4 KB boundary");
  if (interleaved_beats == 0) fail("R beats never interleaved");
  if (out_of_order_ends == 0) fail("bursts never ended out of order");
  foreach (failure_kinds[kind]) begin
    if (failure_kinds[kind] == 0) fail($sformatf("read failure kind %0d never made", kind));
  end
  if (reads_dropped == 0) fail("no read was given up");
  if (first_cycle_reads == 0) fail("no read in the first cycle after reset");
endtask

function automatic int pick_free_stored();
  int candidates[$];
  foreach (slot_pool[index]) begin
    int slot = slot_pool[index];
    if (stored_ok.exists(slot) && stored_ok[slot] && !read_of_slot.exists(slot)) begin
      candidates.push_back(slot);
    end
  end
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size() - 1)];
endfunction

// A read popped while its frame is still entering waits for that write, so its first attempt
// returns the new frame and never the slot's older one. The write is held at six places:
//   0  payload words partly taken
//   1  every payload word taken, metadata word held back
//   2  frame with no payload, metadata word offered while every buffer record is in use
//   3  metadata word taken, AW held
//   4  AW taken, W held
//   5  W taken, B late
// A read taken while a frame's payload is entering cannot know that frame's slot, so it waits
// for the metadata word in any case. Once the slot is known, reads of other slots on the other
// ports must go past the waiting one, which mode 4 checks.
task automatic case_read_while_entering();
  int waited_before = reads_waited_write;
  int errors_before = read_errors_seen;
  int expected_errors_before = read_errors_expected;
  int rounds = 12;
  phase_name = "read while entering";
  p_err = 0;
  p_read_err = 0;
  p_gap = 0;
  fill_slots(20000, 20, 280);
  latency_low = 1;
  latency_high = 200;
  read_latency_low = 2;
  read_latency_high = 213;
  for (int round = 0; round < rounds; round++) begin
    int mode = round % 6;
    int port = $urandom_range(3);
    int slot;
    int id;
    int others[$];
    int waited;
    phase_name = $sformatf("read while entering, mode %0d", mode);
    payload_low  = 20;
    payload_high = 280;
    if (mode == 2) begin
      // short frames that cannot be written take all but one record
      p_awready = 0;
      payload_low = 0;
      payload_high = 2;
      start_limit = WBUF_FRAMES - 1;
      p_start = 100;
      while (SLOTS_USED - slot_pool.size() != WBUF_FRAMES - 1 || source_state != 0) begin
        @(posedge clk);
      end
      p_start = 0;
      start_limit = SLOTS_USED;
      payload_low = 0;
      payload_high = 0;
    end
    if (mode == 3) p_awready = 0;
    if (mode == 4) p_wready = 0;
    if (mode == 5) begin
      latency_low  = 300;
      latency_high = 600;
    end
    slot = pick_free_stored();
    if (slot < 0) begin
      fail("no free slot holds an older frame");
      break;
    end
    if (mode == 0) hold_before = $urandom_range(20, 2);
    if (mode == 1) hold_before = 0;
    directed_slot = slot;
    p_start = 100;
    while (directed_slot >= 0) @(posedge clk);
    p_start = 0;
    case (mode)
      0: while (source_index != hold_before) @(posedge clk);
      1: while (source_state != 2) @(posedge clk);
      2: while (!(s_frame_desc_valid && !s_frame_desc_ready)) @(posedge clk);
      default: while (!(write_open.exists(slot) && write_open[slot])) @(posedge clk);
    endcase
    id = next_read_id;
    directed_read(slot, port);

    // reads of other slots go past the waiting one
    if (mode == 4) begin
      for (int other_port = 0; other_port < 4; other_port++) begin
        int other;
        if (other_port == port) continue;
        other = pick_readable();
        if (other < 0) break;
        others.push_back(other);
        directed_read(other, other_port);
      end
      waited = 0;
      while (waited < 20000) begin
        bit open = 1'b0;
        foreach (others[index]) if (read_of_slot.exists(others[index])) open = 1'b1;
        if (!open) break;
        @(posedge clk);
        waited++;
      end
      foreach (others[index]) begin
        if (read_of_slot.exists(others[index])) begin
          fail($sformatf("read of slot %0d held behind the read of slot %0d", others[index], slot));
        end
      end
    end
    repeat (300) @(posedge clk);
    if (mode == 2 && !(s_frame_desc_valid && !s_frame_desc_ready)) begin
      fail("the metadata word was taken while every record was in use");
    end
    if (mode != 5 && (!read_of_slot.exists(slot) || rd_attempts[id] != 0)) begin
      fail($sformatf("read of slot %0d issued while its write was held", slot));
    end

    // release the write
    hold_before  = -1;
    p_awready    = 100;
    p_wready     = 100;
    latency_low  = 1;
    latency_high = 200;
    settle(100000);
    if (rd_attempts[id] != 1 || rd_failed[id] != 0) begin
      fail($sformatf("slot %0d read %0d times before its new frame came back", slot,
                     rd_attempts[id]));
    end
  end
  payload_low  = 0;
  payload_high = 280;
  latency_low  = 2;
  latency_high = 20;
  if (read_errors_seen - errors_before != read_errors_expected - expected_errors_before) begin
    fail($sformatf("%0d read errors with no failure planned", read_errors_seen - errors_before));
  end
  if (reads_waited_write - waited_before != rounds) begin
    fail($sformatf("%0d of %0d reads were taken while their write was open",
                   reads_waited_write - waited_before, rounds));
  end
  check_counts();
  $display("CASE read_while_entering %s", (failure == "") ? "PASS" : "FAIL");
endtask

// The write channel stops (AWREADY, WREADY or both held low) with frames waiting in the buffer.
// Reads of slots whose writes have ended must still be issued and delivered on the other
// ports, and a read of a slot with a write open or entering must wait for that write. The
// kinds of round are:
//   0  AW and W held, every record in use, a frame's metadata word offered
//   1  AW held, every record in use, a frame's metadata word offered
//   2  W held, every record in use, a frame's metadata word offered
//   3  AW and W held, a few frames waiting, none entering
task automatic case_read_during_write_stall();
  int waited_before = reads_waited_write;
  int errors_before = read_errors_seen;
  int expected_errors_before = read_errors_expected;
  int rounds = 8;
  int longest = 0;
  phase_name = "read during write stall";
  p_err = 0;
  p_read_err = 0;
  p_gap = 0;
  fill_slots(20000, 1, 280);
  latency_low = 1;
  latency_high = 200;
  read_latency_low = 2;
  read_latency_high = 213;
  for (int round = 0; round < rounds; round++) begin
    int kind = round % 4;
    int held = (kind == 3) ? 4 : WBUF_FRAMES - 1;
    int port = $urandom_range(3);
    int slot = -1;
    int id;
    int others[$];
    int waited;
    phase_name = $sformatf("read during write stall, kind %0d", kind);

    // frames that cannot be written take their records
    p_awready = (kind == 2) ? 100 : 0;
    p_wready = (kind == 1) ? 100 : 0;
    payload_low = 1;
    payload_high = 8;
    start_limit = held;
    p_start = 100;
    while (SLOTS_USED - slot_pool.size() != held || source_state != 0) @(posedge clk);
    p_start = 0;
    start_limit = SLOTS_USED;
    repeat (20) @(posedge clk);

    if (kind == 3) begin
      // a slot whose write is waiting on AW
      foreach (write_open[open_slot]) if (write_open[open_slot] && slot < 0) slot = open_slot;
    end else begin
      // a frame over a slot with an older copy enters, its metadata word waiting for a record
      slot = pick_free_stored();
      if (slot >= 0) begin
        directed_slot = slot;
        p_start = 100;
        while (directed_slot >= 0) @(posedge clk);
        p_start = 0;
        while (!(s_frame_desc_valid && !s_frame_desc_ready)) @(posedge clk);
      end
    end
    if (slot < 0) begin
      fail("no slot to read behind the stalled write");
      break;
    end
    id = next_read_id;
    directed_read(slot, port);

    // reads of written slots on the other ports go past it
    for (int other_port = 0; other_port < 4; other_port++) begin
      int other;
      if (other_port == port) continue;
      other = pick_readable();
      if (other < 0) break;
      others.push_back(other);
      directed_read(other, other_port);
    end
    waited = 0;
    while (waited < 3000) begin
      bit open = 1'b0;
      foreach (others[index]) if (read_of_slot.exists(others[index])) open = 1'b1;
      if (!open) break;
      @(posedge clk);
      waited++;
    end
    if (waited > longest) longest = waited;
    foreach (others[index]) begin
      if (read_of_slot.exists(others[index])) begin
        fail($sformatf("read of written slot %0d held while the write channel is stopped",
                       others[index]));
      end
    end
    repeat (300) @(posedge clk);
    if (kind != 3 && !(s_frame_desc_valid && !s_frame_desc_ready)) begin
      fail("the metadata word was taken while every record was in use");
    end
    if (!read_of_slot.exists(slot) || rd_attempts[id] != 0) begin
      fail($sformatf("read of slot %0d issued while its write was held", slot));
    end

    // the write channel runs again
    p_awready = 100;
    p_wready  = 100;
    settle(100000);
    if (rd_attempts[id] != 1 || rd_failed[id] != 0) begin
      fail($sformatf("slot %0d read %0d times before its new frame came back", slot,
                     rd_attempts[id]));
    end
  end
  $display("read during write stall: other reads delivered within %0d cycles", longest);
  payload_low  = 0;
  payload_high = 280;
  latency_low  = 2;
  latency_high = 20;
  if (read_errors_seen - errors_before != read_errors_expected - expected_errors_before) begin
    fail($sformatf("%0d read errors with no failure planned", read_errors_seen - errors_before));
  end
  if (reads_waited_write - waited_before != rounds) begin
    fail($sformatf("%0d of %0d reads were taken while their write was open",
                   reads_waited_write - waited_before, rounds));
  end
  check_counts();
  $display("CASE read_during_write_stall %s", (failure == "") ? "PASS" : "FAIL");
endtask

// The DRAM controller takes AR ahead of AW: it shares one address beat per cycle and holds
// AWREADY low while ARVALID is high or it took an AR in the last 32 cycles. Writes and reads
// on every port stay backlogged, and AWREADY is held low for 600 cycles so that a write
// address stalls and reads go beside it. Once the hold ends the controller must see that
// write address alone, so it is taken within 1,000 cycles, and afterwards no write address
// waits that long while both directions keep going. In the last round the writes run alone
// with a read quantum of 65,535, which they leave in the read deficit, and the quantum drops to
// 4,096 during the hold just before the reads come back.
task automatic case_write_behind_reads();
  int rounds = 5;
  int errors_before = read_errors_seen;
  int expected_errors_before = read_errors_expected;
  phase_name = "write behind reads";
  do_reset(2, 14);
  p_err = 0;
  p_read_err = 0;
  p_gap = 0;
  fill_slots(20000, 40, 280);
  budget_mode = 1'b1;
  ar_first = 1'b1;
  read_room_fresh = 1'b1;
  p_wready = 100;
  p_rbeat = 100;
  p_retx_ready = 100;
  read_latency_low = 2;
  read_latency_high = 30;
  payload_low = 40;
  payload_high = 280;
  p_start = 100;
  p_read_start = 100;
  repeat (2000) @(posedge clk);
  for (int round = 0; round < rounds; round++) begin
    int unsigned read_start;
    int unsigned write_start;
    int waited;
    phase_name = $sformatf("write behind reads, round %0d", round);

    // a write address stalls and reads go beside it
    if (round == rounds - 1) begin
      cfg_mem_read_weight = 16'd65535;
      p_read_start = 0;
      read_settle(20000);
      repeat (500) @(posedge clk);
    end
    read_start = ar_bytes;
    aw_held = 1'b1;
    if (round == rounds - 1) begin
      repeat (100) @(posedge clk);
      cfg_mem_read_weight = 16'd4096;
      repeat (10) @(posedge clk);
      p_read_start = 100;
      repeat (490) @(posedge clk);
    end else begin
      repeat (600) @(posedge clk);
    end
    if (ar_bytes == read_start) fail("no read was issued beside the stalled write");

    // the controller must see it alone
    write_start = aw_bytes;
    aw_held = 1'b0;
    waited = 0;
    while (aw_bytes == write_start && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    $display("write behind reads: round %0d, write address taken %0d cycles after the hold",
             round, waited);
    if (aw_bytes == write_start) begin
      fail("the stalled write address was never taken while reads kept coming");
      break;
    end
    if (waited > 1000) fail($sformatf("the stalled write address was taken after %0d cycles",
                                      waited));

    // both directions go on, and no write address waits that long again
    read_start  = ar_bytes;
    write_start = aw_bytes;
    aw_wait_longest = 0;
    repeat (4000) @(posedge clk);
    $display("write behind reads: %0d bytes written and %0d read in 4000 cycles, longest AW wait %0d",
             aw_bytes - write_start, ar_bytes - read_start, aw_wait_longest);
    if (aw_bytes == write_start || ar_bytes == read_start) fail("a direction starved");
    if (aw_wait_longest > 1000) fail($sformatf("a write address waited %0d cycles",
                                               aw_wait_longest));
  end
  p_start = 0;
  p_read_start = 0;
  ar_first = 1'b0;
  read_room_fresh = 1'b0;
  aw_held = 1'b0;
  budget_mode = 1'b0;
  read_latency_high = 213;
  payload_low = 0;
  settle(200000);
  if (read_errors_seen - errors_before != read_errors_expected - expected_errors_before) begin
    fail($sformatf("%0d read errors with no failure planned", read_errors_seen - errors_before));
  end
  check_counts();
  $display("CASE write_behind_reads %s", (failure == "") ? "PASS" : "FAIL");
endtask

// The metadata burst of a frame is written OKAY and its payload bursts fail four times, so
// the write is given up. A read of the slot taken while the write was still open, and another
// taken after the give-up, both end as no copy without an AR and without a read error.
task automatic case_read_after_give_up();
  int errors_before = read_errors_seen;
  int expected_errors_before = read_errors_expected;
  int lost_before = reads_lost_slot;
  int given_up_before;
  int rounds = 4;
  phase_name = "read after give-up";
  p_err = 0;
  p_read_err = 0;
  p_gap = 0;
  p_nocopy_ready = 100;
  for (int round = 0; round < rounds; round++) begin
    int slot;
    int early;
    int late;
    int waited;
    phase_name = $sformatf("read after give-up, round %0d", round);
    // 200 to 280 payload words in a 16 KB slot take two or three bursts, the first with the
    // metadata word
    payload_low  = 200;
    payload_high = 280;
    latency_low  = 60;
    latency_high = 120;
    slot = pick_free_stored();
    if (slot < 0) slot = slot_pool[$urandom_range(slot_pool.size() - 1)];
    given_up_before = frames_given_up;
    directed_slot = slot;
    p_start = 100;
    while (directed_slot >= 0) @(posedge clk);
    p_start = 0;
    fail_plan[slot] = -1;
    fail_payload_only[slot] = 1'b1;
    while (!(write_open.exists(slot) && write_open[slot])) @(posedge clk);

    // the read popped before the give-up waits behind the write
    early = next_read_id;
    directed_read(slot, $urandom_range(3));
    waited = 0;
    while (frames_given_up == given_up_before && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (frames_given_up == given_up_before) fail($sformatf("the write of slot %0d never ended",
                                                           slot));
    if (rd_attempts[early] != 0) fail($sformatf("slot %0d read while its write was open", slot));
    waited = 0;
    while (read_of_slot.exists(slot) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (read_of_slot.exists(slot)) fail($sformatf("the waiting read of slot %0d never ended",
                                                  slot));

    // a read popped after the give-up, straight away or later
    repeat ($urandom_range(40)) @(posedge clk);
    late = next_read_id;
    directed_read(slot, $urandom_range(3));
    settle(100000);
    if (rd_attempts[late] != 0) fail($sformatf("slot %0d read after its give-up", slot));
    fail_plan.delete(slot);
    fail_payload_only.delete(slot);
  end
  latency_low  = 2;
  latency_high = 20;
  payload_low  = 0;
  payload_high = 280;
  if (reads_lost_slot - lost_before != 2 * rounds) begin
    fail($sformatf("%0d of %0d reads of slots without a copy ended as no copy",
                   reads_lost_slot - lost_before, 2 * rounds));
  end
  if (read_errors_seen - errors_before != read_errors_expected - expected_errors_before) begin
    fail($sformatf("%0d read errors with no failure planned", read_errors_seen - errors_before));
  end
  check_counts();
  $display("CASE read_after_give_up %s", (failure == "") ? "PASS" : "FAIL");
endtask
