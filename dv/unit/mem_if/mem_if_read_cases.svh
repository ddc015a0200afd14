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
