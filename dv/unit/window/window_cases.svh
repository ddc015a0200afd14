// Directed cases of the window tracker test, methods of its test class.
function automatic int reads_of(int d, int from);
  int n = 0;
  for (int i = from; i < read_log.size(); i++) if (read_log[i].dest == d) n++;
  return n;
endfunction

// BACK-TO-BACK EXPIRIES IN ONE DUE GROUP
// Frames C, A and B sit in three frame-state words of one due group. C is made due first, then
// A and B expire in consecutive cycles while a pump pulse pops C. The pulse moves by one cycle
// in each round, so the pop meets the expiries in the pipeline at every distance it can.
task automatic case_back_to_back_expiry_one_group();
  int errors_at_start = errors;
  int d = 1;
  logic [31:0] start = 32'd1000;
  int distances[$];
  do_reset(4);
  start_session(d, 1, 0, 8, 256, start, 7);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 160);
  wait_cycles(20);
  for (int k = 0; k < 8; k++) begin
    logic [31:0] c = 32'd1024 + 32'(64 * (k / 5)) + 32'(12 * (k % 5));
    logic [31:0] a = c + 32'd4;
    logic [31:0] b = c + 32'd9;
    int from = read_log.size();
    watched_group = k / 5;
    expire_frame(d, c);
    wait_cycles(20);
    closest_distance = 100;
    fork
      begin
        wait_cycles(4);
        expire_frame(d, a);
        expire_frame(d, b);
      end
      begin
        wait_cycles(k + ((k >= 4) ? 2 : 0));
        s_pump_room[1] = 1;
        step();
        s_pump_room[1] = 0;
      end
    join
    wait_cycles(30);
    distances.push_back(int'(closest_distance));
    s_pump_room[1] = 1;
    for (int w = 0; w < 400 && reads_of(d, from) < 3; w++) step();
    s_pump_room[1] = 0;
    wait_cycles(20);
    if (reads_of(d, from) != 3) begin
      fail($sformatf("round %0d: %0d pops of C, A and B", k, reads_of(d, from)));
    end else begin
      logic [31:0] order[3] = '{c, a, b};
      int n = 0;
      for (int i = from; i < read_log.size(); i++) begin
        if (read_log[i].dest == d) begin
          if (read_log[i].seq != order[n])
            fail($sformatf(
                 "round %0d: pop %0d is seq %0d, expected %0d", k, n, read_log[i].seq, order[n]));
          n++;
        end
      end
    end
    if (due_frames(d) != 0) fail($sformatf("round %0d: %0d due frames left", k, due_frames(d)));
  end
  watched_group = -1;
  $display("CASE back_to_back_expiry_one_group: pop to expiry distances %p", distances);
  foreach (distances[i]) begin
    if (distances[i] > 5)
      fail($sformatf("round %0d: pop and expiries %0d cycles apart", i, distances[i]));
  end
  for (int distance = 1; distance <= 4; distance++) begin
    if (!(distance inside {distances}))
      fail($sformatf("no round with the pop %0d cycles from an expiry", distance));
  end
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("back_to_back_expiry_one_group", 200);
  report_case("back_to_back_expiry_one_group", errors_at_start);
endtask

// ACKS ACROSS SEQUENCE WRAP
task automatic case_ack_straddles_wrap();
  int errors_at_start = errors;
  int d = 2;
  int released_before;
  logic [7:0] epoch;
  logic [63:0] sparse = (64'h1 << 0) | (64'h1 << 1) | (64'h1 << 3) | (64'h1 << 10) |
      (64'h1 << 20) | (64'h1 << 21) | (64'h1 << 30) | (64'h1 << 63);
  do_reset(4);
  start_session(d, 2, 256, 6, 64, 32'hffff_ffe0, 3);
  released_before = releases_seen;
  fill(d, 48);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  ack(0, d, epoch, 32'hffff_fff0, 32'h0000_0005, sparse);
  wait_cycles(30);
  if (dst[d].base != 32'hffff_fff2)
    fail($sformatf("model base %h after the first ack", dst[d].base));
  ack(1, d, epoch, 32'hffff_fff0, 32'h0000_0005, sparse);
  ack(2, d, epoch - 8'd1, 32'h0000_0001, 32'h0000_0001, 64'h1);
  ack(3, d, epoch, 32'h0000_0020, 32'h0000_0005, 64'h1);
  ack(0, d, epoch, 32'hffff_fff8, 32'h0000_0010, 64'h1);
  ack(1, d, epoch, 32'h0000_0002, 32'h0000_000a, '1);
  wait_cycles(40);
  check_quiet("ack_straddles_wrap middle");
  ack(2, d, epoch, 32'h0000_0010, 32'h0000_000f, 64'h1);
  settle("ack_straddles_wrap", 100);
  if (m_dest_base[d*32+:32] != 32'h0000_0010)
    fail($sformatf("base %h after the last ack", m_dest_base[d*32+:32]));
  if (releases_seen - released_before != 48)
    fail($sformatf("%0d releases of 48 frames", releases_seen - released_before));
  // the repeated first ack has its cumulative point behind base and is applied, not ignored
  if (ignored_seen != 3) fail($sformatf("%0d ignored acks, expected 3", ignored_seen));
  report_case("ack_straddles_wrap", errors_at_start);
endtask

// ACK AND EXPIRY OF ONE FRAME IN ONE CYCLE
// Taken together, the ack is applied first: the frame is released once, the expiry is dropped,
// and at the retry limit no dead report follows. Taken one cycle apart, the expiry first counts
// a retry (or a dead report) and the ack still releases the frame.
task automatic case_ack_and_expiry_same_cycle();
  int errors_at_start = errors;
  int d = 3;
  int dropped_before;
  logic [7:0] epoch;
  do_reset(4);
  start_session(d, 3, 512, 6, 32, 32'd500, 2);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 12);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;

  // same cycle, no retries yet
  dropped_before = dropped_seen;
  fork
    ack(0, d, epoch, 32'd503, 32'd502, 64'h1);
    expire_frame(d, 32'd502);
  join
  if (hs_ack_cycle[0] != hs_expire_cycle) fail("ack and expiry were not taken in one cycle");
  wait_cycles(40);
  if (dropped_seen - dropped_before != 1) fail("expiry taken with its ack was not dropped");
  if (reads_of(d, 0) != 0) fail("frame acknowledged with its expiry was popped");

  // same cycle at the retry limit
  for (int round = 0; round < 2; round++) begin
    int from = read_log.size();
    expire_frame(d, 32'd505);
    wait_cycles(20);
    s_pump_room[3] = 1;
    for (int w = 0; w < 200 && reads_of(d, from) == 0; w++) step();
    s_pump_room[3] = 0;
  end
  if (ent[d][offset_of(d, 32'd505)].retries != 2) fail("frame 505 not at its retry limit");
  dropped_before = dropped_seen;
  fork
    ack(1, d, epoch, 32'd506, 32'd505, 64'h1);
    expire_frame(d, 32'd505);
  join
  if (hs_ack_cycle[1] != hs_expire_cycle)
    fail("ack and expiry at the limit were not taken in one cycle");
  wait_cycles(60);
  if (dropped_seen - dropped_before != 1)
    fail("expiry at the limit taken with its ack was not dropped");
  if (dst[d].dead_reports != 0) fail("dead report for a frame acknowledged in the same cycle");

  // expiry one cycle ahead of the ack, at the retry limit
  for (int round = 0; round < 2; round++) begin
    int from = read_log.size();
    expire_frame(d, 32'd509);
    wait_cycles(20);
    s_pump_room[3] = 1;
    for (int w = 0; w < 200 && reads_of(d, from) == 0; w++) step();
    s_pump_room[3] = 0;
  end
  fork
    expire_frame(d, 32'd509);
    begin
      step();
      ack(2, d, epoch, 32'd510, 32'd509, 64'h1);
    end
  join
  wait_cycles(60);
  if (dst[d].dead_reports != 1)
    fail($sformatf("%0d dead reports for an expiry ahead of its ack", dst[d].dead_reports));
  ack(0, d, epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("ack_and_expiry_same_cycle", 100);
  report_case("ack_and_expiry_same_cycle", errors_at_start);
endtask

// ACK WHILE THE READ IS IN FLIGHT
task automatic case_ack_while_read_in_flight();
  int errors_at_start = errors;
  int d = 4;
  int refs_before;
  int from;
  int released_before;
  logic [13:0] slot;
  do_reset(4);
  start_session(d, 0, 1024, 7, 64, 32'd7, 3);
  s_pump_room  = '0;
  m_read_ready = 0;
  fill(d, 10);
  wait_cycles(RECORD_SETTLE + 10);
  slot = ent[d][offset_of(d, 32'd9)].slot;
  expire_frame(d, 32'd9);
  wait_cycles(20);
  refs_before = refs_seen;
  from = read_log.size();
  s_pump_room[0] = 1;
  for (int w = 0; w < 100 && refs_seen == refs_before; w++) step();
  wait_cycles(5);
  if (!(m_read_valid && m_read_seq == 32'd9 && m_read_slot == slot))
    fail("pop of frame 9 not waiting at the read output");
  released_before = releases_seen;
  ack(1, d, dst[d].epoch, 32'd10, 32'd9, 64'h1);
  wait_cycles(40);
  if (expected_release.exists(int'(slot))) fail("frame 9 not released while its read waits");
  if (releases_seen - released_before != 3)
    fail($sformatf("%0d releases for frames 7 to 9", releases_seen - released_before));
  m_read_ready = 1;
  wait_cycles(200);
  if (reads_of(d, from) != 1) fail($sformatf("%0d reads of frame 9", reads_of(d, from)));
  if (refs_seen - refs_before != 1)
    fail($sformatf("%0d read references for frame 9", refs_seen - refs_before));
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("ack_while_read_in_flight", 100);
  report_case("ack_while_read_in_flight", errors_at_start);
endtask

// FAILOVER REPLAY OF A FULL WINDOW
// The window fills the region and base sits inside a due group, so the last frames of the
// window share the group of base. Expiries of the old epoch arrive during and after the mark.
// Frames acknowledged selectively before the failover are replayed with the others.
task automatic case_replay_full_window();
  int errors_at_start = errors;
  int d = 5;
  int dropped_before;
  int from;
  logic [7:0] old_epoch;
  logic [31:0] expected[$];
  int redirects = 0;
  do_reset(4);
  start_session(d, 1, 2048, 8, 256, 32'd100, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 256);
  reserve(d);
  wait_cycles(RECORD_SETTLE + 10);
  if (m_dest_room[d]) fail("full window still has room");
  ack(0, d, dst[d].epoch, 32'd100, 32'd300, 64'h0f0f_0000_00f0_f00f);
  expire_frame(d, 32'd110);
  expire_frame(d, 32'd200);
  expire_frame(d, 32'd340);
  wait_cycles(30);
  for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) begin
    if (ent[d][offset_of(d, s)].state inside {FS_INFLIGHT, FS_ACKED}) expected.push_back(s);
  end
  old_epoch = dst[d].epoch;
  dropped_before = dropped_seen;
  from = read_log.size();
  s_pump_room[1] = 1;
  replay(d);
  for (int i = 0; i < 6; i++)
    expire(d, pos_of(d, 32'd120 + 32'(i)), ent[d][offset_of(d, 32'd120+32'(i))].slot, old_epoch);
  for (int w = 0; w < 20000 && reads_of(d, from) < expected.size(); w++) begin
    step();
    if (dut.pipe.pump_redirect_valid) redirects++;
  end
  expire(d, pos_of(d, 32'd130), ent[d][offset_of(d, 32'd130)].slot, old_epoch);
  wait_cycles(100);
  if (dropped_seen - dropped_before != 7)
    fail($sformatf("%0d old-epoch expiries dropped of 7", dropped_seen - dropped_before));
  begin
    int n = 0;
    for (int i = from; i < read_log.size(); i++) begin
      if (read_log[i].dest != d) continue;
      if (read_log[i].epoch != old_epoch + 8'd1)
        fail($sformatf("replayed seq %0d under epoch %0d", read_log[i].seq, read_log[i].epoch));
      if (n < expected.size() && read_log[i].seq != expected[n]) begin
        fail($sformatf("replay pop %0d is seq %0d, expected %0d", n, read_log[i].seq, expected[n]));
      end
      if (read_log[i].retries != 0)
        fail($sformatf("replayed seq %0d with %0d retries", read_log[i].seq, read_log[i].retries));
      n++;
    end
    if (n != expected.size())
      fail($sformatf("%0d replay pops of %0d frames in flight or acknowledged", n, expected.size()
           ));
  end
  if (dst[d].dead_reports != 0) fail("dead report during replay");
  $display("CASE replay_full_window: %0d pops sent back to try the next group", redirects);
  ack(2, d, dst[d].epoch, dst[d].next, dst[d].next - 1, '1);
  settle("replay_full_window", 200);
  if (m_dest_base[d*32+:32] != dst[d].next) fail("base short of next after the final ack");
  report_case("replay_full_window", errors_at_start);
endtask

// SESSION RESTART UNDER TRAFFIC
// A long cumulative ack streams word operations through the pipeline while the destination is
// disabled, drained and enabled again. The disable moves by one cycle in each round, so the
// session ends at every distance from the ack's word operations. The drain waits for the ack,
// releases what it left, and nothing of the old session may act on the new one.
task automatic case_restart_under_traffic();
  int errors_at_start = errors;
  int d = 6;
  logic [31:0] start = 32'd5000;
  do_reset(4);
  start_session(d, 2, 3072, 6, 64, start, 3);
  s_pump_room  = '1;
  m_read_ready = 1;
  for (int round = 0; round < 10; round++) begin
    fill(d, 48);
    wait_cycles(RECORD_SETTLE + 10);
    expire_frame(d, start + 32'd44);
    fork
      ack(round % NUM_PORTS, d, dst[d].epoch, start + 32'd40, start + 32'd41, 64'h3);
      begin
        while (!hs_ack[round%NUM_PORTS]) step();
        wait_cycles(round);
        start = start + 32'd1000;
        start_session(d, 2, 3072, 6, 64, start, 3);
      end
    join
  end
  fill(d, 20);
  wait_cycles(RECORD_SETTLE + 10);
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 32'd1, 64'h1);
  settle("restart_under_traffic", 300);
  if (m_dest_base[d*32+:32] != start + 32'd20)
    fail($sformatf("base %h after the restarts", m_dest_base[d*32+:32]));
  report_case("restart_under_traffic", errors_at_start);
endtask

// SESSION START LOADS THE EPOCH OF THE ROW
// The epoch is 0 after reset. A session start loads the row's epoch, a replay increments it
// (wrapping from 255 to 0) and a session end keeps it. Reservations carry the epoch in use.
task automatic case_session_start_epoch();
  int errors_at_start = errors;
  int d = 7;
  logic [7:0] row[3] = '{8'h40, 8'hff, 8'h40};
  logic [7:0] expected = 8'd0;
  do_reset(4);
  if (m_dest_epoch[d*8+:8] != expected)
    fail($sformatf("epoch %0d after reset, expected 0", m_dest_epoch[d*8+:8]));
  for (int round = 0; round < 3; round++) begin
    row_epoch = int'(row[round]);
    start_session(d, 3, 3584, 6, 32, 32'h10 + 32'(round * 100), 2);
    row_epoch = -1;
    expected  = row[round];
    if (m_dest_epoch[d*8+:8] != expected)
      fail($sformatf(
           "round %0d: epoch %0d after the session start, expected %0d",
           round,
           m_dest_epoch[d*8+:8],
           expected
           ));
    fill(d, 6);
    wait_cycles(RECORD_SETTLE + 10);
    if (round == 1) begin
      replay(d);
      expected = expected + 8'd1;
      wait_cycles(40);
      if (m_dest_epoch[d*8+:8] != expected)
        fail($sformatf("epoch %0d after a replay, expected %0d", m_dest_epoch[d*8+:8], expected));
    end
    ack(round % NUM_PORTS, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
    settle("session_start_epoch", 60);
    stop_session(d);
    if (m_dest_epoch[d*8+:8] != expected)
      fail($sformatf("epoch %0d after the session end, expected %0d", m_dest_epoch[d*8+:8], expected
           ));
  end
  row_epoch = 5;
  start_session(d, 3, 3584, 6, 32, 32'h0, 2);
  row_epoch = -1;
  if (dst[d].epoch != 8'd5 || m_dest_epoch[d*8+:8] != 8'd5)
    fail($sformatf("epoch %0d after a start with row epoch 5", m_dest_epoch[d*8+:8]));
  settle("session_start_epoch", 20);
  report_case("session_start_epoch", errors_at_start);
endtask

// SELECTIVE ACK KEEPS THE SLOT
// A selective ack ends a frame's retransmissions but releases nothing. The slot is released
// when base passes the entry, also when base runs over it after a cumulative step.
task automatic case_selective_ack_keeps_slot();
  int errors_at_start = errors;
  int d = 8;
  int released_before;
  int dropped_before;
  int from;
  logic [7:0] epoch;
  // frames 2003, 2005, 2006, 2007 and 2012 with trigger 2012
  logic [63:0] bits = (64'h1 << 0) | (64'h1 << 5) | (64'h1 << 6) | (64'h1 << 7) | (64'h1 << 9);
  do_reset(4);
  start_session(d, 0, 4096, 6, 64, 32'd2000, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 20);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  released_before = releases_seen;
  ack(0, d, epoch, 32'd2000, 32'd2012, bits);
  wait_cycles(40);
  if (releases_seen != released_before)
    fail($sformatf("selective ack of 5 frames released %0d slots", releases_seen - released_before
         ));
  if (ent[d][offset_of(d, 32'd2006)].state != FS_ACKED) fail("frame 2006 not acknowledged");

  // an acknowledged frame is neither expired nor popped
  dropped_before = dropped_seen;
  from = read_log.size();
  expire_frame(d, 32'd2006);
  s_pump_room[0] = 1;
  wait_cycles(100);
  s_pump_room[0] = 0;
  if (dropped_seen - dropped_before != 1) fail("expiry of an acknowledged frame not dropped");
  if (reads_of(d, from) != 0) fail("acknowledged frame popped");

  // base passes 2000 to 2003, then runs from 2004 over the acknowledged 2005 to 2007
  ack(1, d, epoch, 32'd2004, 32'd2004, 64'h0);
  wait_cycles(40);
  if (releases_seen - released_before != 4)
    fail($sformatf("%0d releases for base 2000 to 2004", releases_seen - released_before));
  ack(2, d, epoch, 32'd2005, 32'd2004, 64'h0);
  wait_cycles(40);
  if (m_dest_base[d*32+:32] != 32'd2008)
    fail($sformatf("base %0d after the run over acknowledged frames", m_dest_base[d*32+:32]));
  if (releases_seen - released_before != 8)
    fail($sformatf("%0d releases for base 2000 to 2008", releases_seen - released_before));
  ack(3, d, epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("selective_ack_keeps_slot", 100);
  if (releases_seen - released_before != 20)
    fail($sformatf("%0d releases of 20 frames", releases_seen - released_before));
  report_case("selective_ack_keeps_slot", errors_at_start);
endtask

// REPLAY RESENDS ACKNOWLEDGED FRAMES
// The standby has received none of the frames, so the mark makes every entry of [base, next)
// in flight or selectively acknowledged due again with its retry count cleared, in sequence
// order, across the sequence wrap.
task automatic case_replay_resends_acked();
  int errors_at_start = errors;
  int d = 9;
  int from;
  int acked = 0;
  logic [7:0] old_epoch;
  logic [31:0] base;
  logic [31:0] expected[$];
  do_reset(4);
  start_session(d, 1, 4096, 7, 128, 32'hffff_fff0, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 40);
  wait_cycles(RECORD_SETTLE + 10);
  old_epoch = dst[d].epoch;
  base = dst[d].base;
  ack(0, d, old_epoch, base + 32'd4, base + 32'd30, 64'h0c0f_0f33);
  // one frame retried once before the failover
  expire_frame(d, base + 32'd31);
  s_pump_room[1] = 1;
  from = read_log.size();
  for (int w = 0; w < 200 && reads_of(d, from) == 0; w++) step();
  s_pump_room[1] = 0;
  wait_cycles(20);
  for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) begin
    if (ent[d][offset_of(d, s)].state == FS_ACKED) acked++;
    if (ent[d][offset_of(d, s)].state inside {FS_INFLIGHT, FS_ACKED}) expected.push_back(s);
  end
  if (acked < 8) fail($sformatf("only %0d frames acknowledged before the replay", acked));
  from = read_log.size();
  s_pump_room[1] = 1;
  replay(d);
  for (int w = 0; w < 4000 && reads_of(d, from) < expected.size(); w++) step();
  wait_cycles(40);
  begin
    int n = 0;
    for (int i = from; i < read_log.size(); i++) begin
      if (read_log[i].dest != d) continue;
      if (n < expected.size() && read_log[i].seq != expected[n])
        fail($sformatf("replay pop %0d is seq %h, expected %h", n, read_log[i].seq, expected[n]));
      if (read_log[i].epoch != old_epoch + 8'd1 || read_log[i].retries != 0)
        fail($sformatf(
             "replayed seq %h under epoch %0d with %0d retries",
             read_log[i].seq,
             read_log[i].epoch,
             read_log[i].retries
             ));
      n++;
    end
    if (n != expected.size())
      fail($sformatf("%0d replay pops of %0d frames in flight or acknowledged", n, expected.size()
           ));
  end
  if (state_of(d) != ST_STANDBY) fail($sformatf("state %0d after the replay", state_of(d)));
  ack(1, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("replay_resends_acked", 100);
  report_case("replay_resends_acked", errors_at_start);
endtask

// DISABLE DRAINS THE WINDOW
// A full window holds frames in flight, selectively acknowledged, due, without a copy and one
// whose read waits at the output. Clearing the enable ends the session: reservations are
// refused, acks ignored, no pop is taken, every entry that owns a slot releases it, four
// entries a cycle, and the destination is DISABLED with base equal to next.
task automatic case_disable_drains_window();
  int errors_at_start = errors;
  int d = 10;
  int released_before;
  int ignored_before;
  int holding = 0;
  int from;
  logic [7:0] epoch;
  do_reset(4);
  start_session(d, 2, 8192, 9, 400, 32'd7001, 2);
  s_pump_room  = '0;
  m_read_ready = 0;
  fill(d, 300);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  ack(0, d, epoch, 32'd7010, 32'd7100, 64'h5555_0000_ffff_0f0f);
  nocopy(d, pos_of(d, 32'd7200), ent[d][offset_of(d, 32'd7200)].slot, 1'b1);
  expire_frame(d, 32'd7150);
  expire_frame(d, 32'd7151);
  wait_cycles(20);
  from = read_log.size();
  s_pump_room[2] = 1;
  for (int w = 0; w < 100 && !m_read_valid; w++) step();
  s_pump_room[2] = 0;
  if (!m_read_valid) fail("no pop waits at the read output");
  wait_cycles(10);
  for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) if (holds_slot(d, s)) holding++;
  released_before = releases_seen;
  ignored_before = ignored_seen;
  s_pump_room = '1;
  stop_session(d);
  // stop_session returns when the destination reads DISABLED
  if (releases_seen - released_before != holding)
    fail($sformatf("drain released %0d of %0d slots", releases_seen - released_before, holding));
  $display("CASE disable_drains_window: %0d words drained in %0d cycles", dst[d].drain_words,
           dst[d].drain_cycles);
  if (dst[d].drain_cycles > dst[d].drain_words + DRAIN_LATENCY)
    fail($sformatf("drain of %0d words took %0d cycles", dst[d].drain_words, dst[d].drain_cycles));
  if (m_dest_base[d*32+:32] != 32'd7301 || m_dest_room[d])
    fail($sformatf("base %0d room %0d after the drain", m_dest_base[d*32+:32], m_dest_room[d]));
  // a disabled destination refuses reservations and ignores acks
  reserve(d);
  ack(1, d, epoch, 32'd7301, 32'd7300, 64'h1);
  wait_cycles(20);
  if (ignored_seen - ignored_before != 1) fail("ack of a disabled destination not ignored");
  // the read taken before the end still leaves
  m_read_ready = 1;
  wait_cycles(20);
  if (reads_of(d, from) != 1)
    fail($sformatf("%0d reads of the pop taken before the end", reads_of(d, from)));
  start_session(d, 2, 8192, 9, 400, 32'd9000, 2);
  fill(d, 8);
  wait_cycles(RECORD_SETTLE + 10);
  ack(2, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("disable_drains_window", 100);
  report_case("disable_drains_window", errors_at_start);
endtask

// DRAIN DURING AN ACK
// The session ends in the cycle after an accepted ack, whose word operations are still to come.
// The drain waits for them, and acks and reservations taken after the end are refused. In the
// second part the window is one word, and an expiry of a disabled destination goes ahead of
// the ack by 0 to 7 cycles, so in some round the ack decision waits a cycle and a drain that
// did not wait for the ack would finish before the ack's word operation.
task automatic case_drain_meets_ack();
  int errors_at_start = errors;
  int d = 11;
  int other = NUM_DESTS - 1;
  logic [31:0] start;
  do_reset(4);
  start_session(d, 0, 4096, 8, 256, 32'd300, 2);
  s_pump_room  = '1;
  m_read_ready = 1;
  for (int round = 0; round < 4; round++) begin
    logic [31:0] base;
    fill(d, 200);
    wait_cycles(RECORD_SETTLE + 10);
    base = dst[d].base;
    fork
      ack(round, d, dst[d].epoch, base + 32'd180, base + 32'd190, 64'h3ff);
      begin
        while (!hs_ack[round]) step();
        wait_cycles(round);
        cfg_write(d, 0, 0, 4096, 8, 256, 32'd0, 2);
        fork
          ack((round + 1) % NUM_PORTS, d, dst[d].epoch, base + 32'd199, base + 32'd199, 64'h1);
          reserve(d);
        join
        while (dst[d].draining && !rst) step();
      end
    join
    start_session(d, 0, 4096, 8, 256, base + 32'd1000, 2);
  end
  start = 32'd4000;
  for (int k = 0; k < 8; k++) begin
    start = start + 32'd8;
    start_session(d, 0, 4096, 8, 256, start, 2);
    fill(d, 4);
    wait_cycles(RECORD_SETTLE + 10);
    fork
      expire(other, 14'd0, 14'd0, 8'd0);
      begin
        wait_cycles(k);
        ack(k % NUM_PORTS, d, dst[d].epoch, start + 32'd2, start + 32'd3, 64'h1);
      end
      begin
        while (!hs_ack[k%NUM_PORTS]) step();
        cfg_write(d, 0, 0, 4096, 8, 256, 32'd0, 2);
        while (dst[d].draining && !rst) step();
      end
    join
    wait_cycles(20);
  end
  settle("drain_meets_ack", 100);
  report_case("drain_meets_ack", errors_at_start);
endtask

// DRAIN WAITS FOR THE SLOTS
// The walk releases every entry, but a slot of the destination is still charged elsewhere (a
// write, a first copy or a read), so the destination reads DRAINING with base equal to next.
// A row write with the enable set meanwhile starts no session and gives no room, and a
// reservation is refused. Once the last slot is free the destination reads DISABLED within a
// few cycles, and a new session starts as usual.
task automatic case_drain_waits_for_slots();
  int errors_at_start = errors;
  int d = 15;
  int released_before;
  logic [31:0] next;
  do_reset(4);
  s_pump_room  = '1;
  m_read_ready = 1;
  start_session(d, 1, 4096, 8, 256, 32'd500, 2);
  fill(d, 40);
  wait_cycles(RECORD_SETTLE + 10);
  ack(0, d, dst[d].epoch, 32'd510, 32'd512, 64'h5);
  wait_cycles(20);
  next = dst[d].next;
  released_before = releases_seen;
  slots_pinned[d] = 1;
  cfg_write(d, 0, 1, 4096, 8, 256, 32'd0, 2);
  for (int w = 0; w < 200 && slots_held[d] != 0; w++) step();
  if (slots_held[d] != 0) fail($sformatf("drain left %0d slots unreleased", slots_held[d]));
  wait_cycles(100);
  if (state_of(d) != ST_DRAINING)
    fail($sformatf("state %0d while a slot is still charged", state_of(d)));
  if (m_dest_base[d*32+:32] != next || m_dest_next[d*32+:32] != next)
    fail($sformatf("base %h next %h after the walk, expected both %h", m_dest_base[d*32+:32],
                   m_dest_next[d*32+:32], next));
  // an enabling row write while DRAINING is ignored
  cfg_write(d, 1, 1, 4096, 8, 256, 32'd9000, 2);
  wait_cycles(20);
  if (state_of(d) != ST_DRAINING || m_dest_room[d] || m_dest_next[d*32+:32] != next)
    fail($sformatf("row write with the enable started a session: state %0d room %0d next %h",
                   state_of(d), m_dest_room[d], m_dest_next[d*32+:32]));
  reserve(d);
  wait_cycles(10);
  slots_pinned[d] = 0;
  for (int w = 0; w < 8 && dst[d].draining; w++) step();
  if (dst[d].draining) fail("destination still DRAINING 8 cycles after its last slot was freed");
  $display("CASE drain_waits_for_slots: %0d slots released by the walk",
           releases_seen - released_before);
  start_session(d, 1, 4096, 8, 256, 32'd9000, 2);
  fill(d, 8);
  wait_cycles(RECORD_SETTLE + 10);
  ack(1, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("drain_waits_for_slots", 100);
  report_case("drain_waits_for_slots", errors_at_start);
endtask

// RECORD AFTER THE END
// A frame reserved in the session is recorded only after the session has ended and the walk
// has passed. The record is dropped, flagged on m_err_record, and its slot is released at once
// on a free release lane, so the destination can leave DRAINING. The walk meanwhile releases
// a full word per cycle, so the second part meets a busy write stage.
task automatic case_record_after_end();
  int errors_at_start = errors;
  int d = 16;
  logic [31:0] late_seq[$];
  do_reset(4);
  s_pump_room  = '1;
  m_read_ready = 1;
  for (int round = 0; round < 2; round++) begin
    start_session(d, 3, 4352, 8, 256, 32'd100 + 32'(round * 1000), 2);
    fill(d, round == 0 ? 3 : 200);
    for (int k = 0; k < 3; k++) reserve(d);
    late_seq = reserved[d];
    wait_cycles(RECORD_SETTLE + 10);
    slots_pinned[d] = 1;
    if (round == 0) begin
      cfg_write(d, 0, 3, 4352, 8, 256, 32'd0, 2);
      for (int w = 0; w < 200 && slots_held[d] != 0; w++) step();
      wait_cycles(20);
    end else begin
      // the records come while the walk releases four entries a cycle
      cfg_write(d, 0, 3, 4352, 8, 256, 32'd0, 2);
      wait_cycles(8);
    end
    foreach (late_seq[k]) begin
      s_record_valid = 1;
      s_record_dest = 5'(d);
      s_record_seq = late_seq[k];
      s_record_slot = 14'(free_slots.pop_front());
      s_record_length = 14'd100;
      do step(); while (!hs_record && !rst);
      s_record_valid = 0;
    end
    for (int w = 0; w < 400 && slots_held[d] != 0; w++) step();
    if (slots_held[d] != 0)
      fail($sformatf("round %0d: %0d slots of late records never released", round,
                     slots_held[d]));
    if (state_of(d) != ST_DRAINING)
      fail($sformatf("round %0d: state %0d while a slot is pinned", round, state_of(d)));
    slots_pinned[d] = 0;
    for (int w = 0; w < 8 && dst[d].draining; w++) step();
    if (dst[d].draining) fail($sformatf("round %0d: drain did not end", round));
  end
  settle("record_after_end", 100);
  report_case("record_after_end", errors_at_start);
endtask

// REPLAY MEETS A STOP
// A replay taken just before the stop loads a mark, and the stop abandons it: the destination
// reads DRAINING from the stop on, never STANDBY, and the drain releases every slot. A replay
// offered for a destination that is already DRAINING is taken at once, also while the mark of
// another destination runs, steps the epoch and marks nothing, and the destination stays
// DRAINING until its slots are free.
task automatic case_replay_meets_stop();
  int errors_at_start = errors;
  int d = 17;
  int e = 18;
  int waited;
  logic [7:0] epoch;
  bit other_state_seen;
  do_reset(4);
  s_pump_room  = '0;
  m_read_ready = 1;
  for (int round = 0; round < 3; round++) begin
    start_session(d, 0, 8192, 10, 1024, 32'd50 + 32'(round * 5000), 2);
    fill(d, 600);
    wait_cycles(RECORD_SETTLE + 10);
    epoch = dst[d].epoch;
    fork
      replay(d);
      begin
        // stop 0, 5 or 40 cycles after the take, with the mark under way
        while (!hs_replay) step();
        wait_cycles(round == 0 ? 0 : (round == 1 ? 5 : 40));
        cfg_write(d, 0, 0, 8192, 10, 1024, 32'd0, 2);
      end
    join
    other_state_seen = 0;
    for (waited = 0; waited < 2000 && dst[d].draining; waited++) begin
      if (state_of(d) != ST_DRAINING && state_of(d) != ST_DISABLED) other_state_seen = 1;
      step();
    end
    if (other_state_seen) fail($sformatf("round %0d: state left DRAINING during the drain", round));
    if (dst[d].draining) fail($sformatf("round %0d: drain did not end", round));
    if (m_dest_epoch[d*8+:8] != epoch + 8'd1)
      fail($sformatf("round %0d: epoch %0d after the replay, expected %0d", round,
                     m_dest_epoch[d*8+:8], epoch + 8'd1));
    wait_cycles(100);
    if (state_of(d) != ST_DISABLED)
      fail($sformatf("round %0d: state %0d after an abandoned mark", round, state_of(d)));
  end

  // a replay of a DRAINING destination while another destination's mark runs
  start_session(e, 1, 12288, 10, 1024, 32'd900, 2);
  fill(e, 900);
  start_session(d, 0, 8192, 10, 1024, 32'd7000, 2);
  fill(d, 20);
  wait_cycles(RECORD_SETTLE + 10);
  slots_pinned[d] = 1;
  cfg_write(d, 0, 0, 8192, 10, 1024, 32'd0, 2);
  for (int w = 0; w < 200 && slots_held[d] != 0; w++) step();
  epoch = m_dest_epoch[d*8+:8];
  replay(e);
  wait_cycles(4);
  if (dut.sweep.walk_state == 0) fail("the mark of the other destination is not running");
  waited = 0;
  s_replay_valid = 1;
  s_replay_dest  = 5'(d);
  do begin
    step();
    waited++;
  end while (!hs_replay && !rst);
  s_replay_valid = 0;
  if (waited > 1) fail($sformatf("replay of a DRAINING destination waited %0d cycles", waited));
  wait_cycles(10);
  if (m_dest_epoch[d*8+:8] != epoch + 8'd1)
    fail($sformatf("epoch %0d after a replay of a DRAINING destination, expected %0d",
                   m_dest_epoch[d*8+:8], epoch + 8'd1));
  if (state_of(d) != ST_DRAINING)
    fail($sformatf("state %0d after a replay of a DRAINING destination", state_of(d)));
  slots_pinned[d] = 0;
  for (int w = 0; w < 8 && dst[d].draining; w++) step();
  if (dst[d].draining) fail("drain did not end after the replay");
  wait_cycles(600);
  ack(0, e, dst[e].epoch, dst[e].next, dst[e].next - 1, 64'h1);
  settle("replay_meets_stop", 400);
  report_case("replay_meets_stop", errors_at_start);
endtask

// STATES AND STATISTICS
// Each destination's state follows its session through ACTIVE, HALTED, DEAD, STANDBY, DRAINING
// and DISABLED. Accepted and ignored acks and dropped and matching expiries are each counted
// for their own destination, also when an ack and an expiry of two destinations meet.
task automatic case_state_and_statistics();
  int errors_at_start = errors;
  int a = 12;
  int b = 13;
  int c = 14;
  bit dead_seen = 0;
  bit draining_seen = 0;
  int acks_a;
  int ignored_b;
  int dropped_c;
  int expiries_b;
  int stat_waits;
  do_reset(4);
  for (int d = a; d <= c; d++) begin
    if (state_of(d) != ST_DISABLED)
      fail($sformatf("dest %0d state %0d after reset", d, state_of(d)));
  end
  start_session(a, 0, 4096, 8, 256, 32'd10, 3);
  start_session(b, 1, 4352, 6, 64, 32'd20, 3);
  start_session(c, 2, 4416, 6, 64, 32'd30, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(a, 200);
  fill(b, 10);
  fill(c, 10);
  wait_cycles(RECORD_SETTLE + 10);
  for (int d = a; d <= c; d++) begin
    if (state_of(d) != ST_ACTIVE)
      fail($sformatf("dest %0d state %0d in a session", d, state_of(d)));
  end

  // An expiry of another destination leaves the pipeline in the cycle an ack is decided, for
  // an accepted and for an ignored ack. The expiry goes ahead of the ack by 0 to 9 cycles, so
  // some round makes them meet; the ack decision then waits a cycle.
  acks_a = dest_acks_seen[a];
  ignored_b = dest_ignored_seen[b];
  dropped_c = dest_dropped_seen[c];
  expiries_b = dest_expiries_seen[b];
  stat_waits = 0;
  for (int k = 0; k < 10; k++) begin
    fork
      expire(c, pos_of(c, 32'd33), ent[c][offset_of(c, 32'd33)].slot + 14'd1, dst[c].epoch);
      begin
        wait_cycles(k);
        if (k % 2 == 0) ack(0, a, dst[a].epoch, dst[a].base, dst[a].base + 32'd2, 64'h1);
        else ack(1, b, dst[b].epoch - 8'd1, 32'd21, 32'd21, 64'h1);
      end
    join
    for (int w = 0; w < 20; w++) begin
      if (dut.ack.a3_valid && dut.ack.expander_free && dut.stat_hold) stat_waits++;
      step();
    end
  end
  expire_frame(b, 32'd25);
  wait_cycles(40);
  $display("CASE state_and_statistics: %0d ack decisions waited for an expiry", stat_waits);
  if (stat_waits == 0) fail("no ack decision met an expiry leaving the pipeline");
  if (dest_acks_seen[a] - acks_a != 5) fail("accepted acks not counted for their destination");
  if (dest_ignored_seen[b] - ignored_b != 5) fail("ignored acks not counted for their destination");
  if (dest_dropped_seen[c] - dropped_c != 10)
    fail("dropped expiries not named with their destination");
  if (dest_expiries_seen[b] - expiries_b != 1)
    fail("matching expiry not counted for its destination");

  // HALTED: an expiry of a frame without a copy
  nocopy(c, pos_of(c, 32'd35), ent[c][offset_of(c, 32'd35)].slot, 1'b1);
  wait_cycles(20);
  expire_frame(c, 32'd35);
  wait_cycles(30);
  if (state_of(c) != ST_HALTED || !m_dest_halted[c])
    fail($sformatf("dest %0d state %0d after an expiry without a copy", c, state_of(c)));

  // DEAD while the replay mark runs, then STANDBY
  replay(a);
  for (int w = 0; w < 400 && state_of(a) != ST_STANDBY; w++) begin
    if (state_of(a) == ST_DEAD) dead_seen = 1;
    step();
  end
  if (!dead_seen) fail("replay mark never showed DEAD");
  if (state_of(a) != ST_STANDBY) fail($sformatf("state %0d after the replay mark", state_of(a)));

  // DRAINING, then DISABLED
  cfg_write(c, 0, 2, 4416, 6, 64, 32'd0, 3);
  for (int w = 0; w < 400 && dst[c].draining; w++) begin
    if (state_of(c) == ST_DRAINING) draining_seen = 1;
    step();
  end
  if (!draining_seen) fail("session end never showed DRAINING");
  if (state_of(c) != ST_DISABLED || m_dest_halted[c])
    fail($sformatf("state %0d halted %0d after the drain", state_of(c), m_dest_halted[c]));

  ack(2, a, dst[a].epoch, dst[a].next, dst[a].next - 1, 64'h1);
  ack(3, b, dst[b].epoch, dst[b].next, dst[b].next - 1, 64'h1);
  settle("state_and_statistics", 200);
  report_case("state_and_statistics", errors_at_start);
endtask

// HELD POPS WAIT
// Due frames of a held destination are not popped, while another destination of the same port
// is. The hold drops and rises again at every distance from the pump's choice, and in the end
// every due frame is popped exactly once.
task automatic case_hold_pops();
  int errors_at_start = errors;
  int d = 15;
  int e = 16;
  int from;
  int held_misses = 0;
  do_reset(4);
  start_session(d, 3, 4096, 7, 128, 32'd500, 4);
  start_session(e, 3, 4224, 7, 128, 32'd600, 4);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 40);
  fill(e, 10);
  wait_cycles(RECORD_SETTLE + 10);
  for (int i = 0; i < 12; i++) expire_frame(d, 32'd500 + 32'(3 * i));
  for (int i = 0; i < 3; i++) expire_frame(e, 32'd600 + 32'(2 * i));
  wait_cycles(20);
  from = read_log.size();
  s_dest_hold[d] = 1;
  s_pump_room[3] = 1;
  wait_cycles(300);
  if (reads_of(d, from) != 0) fail($sformatf("%0d pops of a held destination", reads_of(d, from)));
  if (reads_of(e, from) != 3)
    fail($sformatf("%0d pops of the destination beside it, expected 3", reads_of(e, from)));
  for (int k = 0; k < 14; k++) begin
    s_dest_hold[d] = 0;
    wait_cycles(k);
    s_dest_hold[d] = 1;
    for (int w = 0; w < 60; w++) begin
      if (dut.pipe.pump_miss_valid && dut.pipe.pump_event_dest == 5'(d)) held_misses++;
      step();
    end
  end
  $display("CASE hold_pops: %0d of 12 frames popped in short hold gaps, %0d pops met the hold",
           reads_of(d, from), held_misses);
  if (held_misses == 0) fail("no pop met a rising hold");
  s_dest_hold[d] = 0;
  for (int w = 0; w < 1000 && reads_of(d, from) < 12; w++) step();
  wait_cycles(40);
  if (reads_of(d, from) != 12)
    fail($sformatf("%0d pops of 12 due frames after the hold", reads_of(d, from)));
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  ack(1, e, dst[e].epoch, dst[e].next, dst[e].next - 1, 64'h1);
  settle("hold_pops", 100);
  report_case("hold_pops", errors_at_start);
endtask

// HALT WITHOUT A STANDBY
// A halt of an old epoch changes nothing. One of the current epoch makes the destination
// HALTED: reservations are refused and due frames wait, while acks still apply. A session
// end drains it, and the next session starts ACTIVE.
task automatic case_halt_without_standby();
  int errors_at_start = errors;
  int d = 15;
  int from;
  logic [7:0] epoch;
  do_reset(4);
  start_session(d, 1, 5120, 6, 64, 32'd40, 2);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 16);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  halt(d, epoch - 8'd1);
  wait_cycles(5);
  if (m_dest_halted[d] || state_of(d) != ST_ACTIVE) fail("halt of an old epoch was applied");
  expire_frame(d, 32'd45);
  wait_cycles(20);
  halt(d, epoch);
  wait_cycles(5);
  if (!m_dest_halted[d] || state_of(d) != ST_HALTED)
    fail($sformatf("state %0d after a halt of the current epoch", state_of(d)));
  if (m_dest_room[d]) fail("halted destination has window room");
  from = read_log.size();
  s_pump_room[1] = 1;
  wait_cycles(100);
  s_pump_room[1] = 0;
  if (reads_of(d, from) != 0) fail("halted destination popped a due frame");
  reserve(d);
  if (dst[d].next != 32'd56) fail("halted destination took a reservation");
  ack(2, d, epoch, 32'd50, 32'd49, 64'h1);
  wait_cycles(40);
  if (m_dest_base[d*32+:32] != 32'd50) fail("ack not applied while halted");
  check_quiet("halt_without_standby halted");
  stop_session(d);
  start_session(d, 1, 5120, 6, 64, 32'd900, 2);
  if (m_dest_halted[d] || state_of(d) != ST_ACTIVE) fail("new session not ACTIVE after a halt");
  settle("halt_without_standby", 40);
  report_case("halt_without_standby", errors_at_start);
endtask

// ACK WITH THE CUMULATIVE POINT BEHIND BASE
// Base is at 1005. An ack with cum 1002 still acknowledges its selective bits 1006 to 1012
// (not 1009), and base stays at the hole. A second one acknowledges 1005, so base runs over
// the contiguous acknowledged entries to the hole at 1009 and releases 1005 to 1008.
task automatic case_ack_below_base();
  int errors_at_start = errors;
  int d = 16;
  int released_before;
  logic [7:0] epoch;
  logic [63:0] bits = 64'h0;
  do_reset(4);
  start_session(d, 2, 6144, 6, 64, 32'd1000, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 30);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  released_before = releases_seen;
  ack(0, d, epoch, 32'd1005, 32'd1004, 64'h1);
  wait_cycles(30);
  if (m_dest_base[d*32+:32] != 32'd1005) fail("base not at 1005 after the first ack");
  for (int i = 0; i <= 6; i++) if (i != 3) bits[i] = 1'b1;  // 1012 down to 1006, not 1009
  ack(1, d, epoch, 32'd1002, 32'd1012, bits);
  wait_cycles(30);
  if (m_dest_base[d*32+:32] != 32'd1005) fail("base moved past the hole at 1005");
  if (ent[d][offset_of(d, 32'd1010)].state != FS_ACKED)
    fail("selective bits of an ack behind base not applied");
  ack(2, d, epoch, 32'd1001, 32'd1005, 64'h1);
  wait_cycles(30);
  if (m_dest_base[d*32+:32] != 32'd1009)
    fail($sformatf("base %0d, expected 1009 after the run", m_dest_base[d*32+:32]));
  if (releases_seen - released_before != 9)
    fail($sformatf("%0d releases for 1000 to 1008", releases_seen - released_before));
  if (ignored_seen != 0) fail($sformatf("%0d acks ignored", ignored_seen));
  check_quiet("ack_below_base middle");
  ack(3, d, epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("ack_below_base", 100);
  report_case("ack_below_base", errors_at_start);
endtask

// EXPIRY AT THE RETRY LIMIT
// With a retry limit of 2, the first two expiries set the due bit and the frame is popped with
// retries 1 and 2. The third reports the destination dead once, sets no due bit and gives no
// pop.
task automatic case_retry_limit_dead();
  int errors_at_start = errors;
  int d = 17;
  int from;
  do_reset(4);
  start_session(d, 3, 7168, 6, 64, 32'd77, 2);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 8);
  wait_cycles(RECORD_SETTLE + 10);
  for (int round = 1; round <= 2; round++) begin
    from = read_log.size();
    expire_frame(d, 32'd80);
    wait_cycles(20);
    if (due_frames(d) != 1) fail($sformatf("round %0d: expiry set no due bit", round));
    s_pump_room[3] = 1;
    for (int w = 0; w < 200 && reads_of(d, from) == 0; w++) step();
    s_pump_room[3] = 0;
    if (reads_of(d, from) != 1) fail($sformatf("round %0d: frame not popped", round));
    else if (read_log[read_log.size()-1].retries != round)
      fail($sformatf(
           "round %0d: popped with %0d retries", round, read_log[read_log.size()-1].retries));
  end
  from = read_log.size();
  expire_frame(d, 32'd80);
  s_pump_room[3] = 1;
  wait_cycles(100);
  s_pump_room[3] = 0;
  if (due_frames(d) != 0) fail("expiry at the retry limit set a due bit");
  if (reads_of(d, from) != 0) fail("frame popped after an expiry at the retry limit");
  if (dst[d].dead_reports != 1)
    fail($sformatf("%0d dead reports for an expiry at the limit", dst[d].dead_reports));
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("retry_limit_dead", 100);
  report_case("retry_limit_dead", errors_at_start);
endtask

// ACKS ACROSS SEQUENCE WRAP WITH FRAMES BEING RESENT
// Frames on both sides of the wrap are due, and two more have been popped (their reads are in
// flight). Acks across the wrap then acknowledge due and popped frames. Acknowledged due frames
// are never popped, and every slot is released once.
task automatic case_ack_wrap_resends();
  int errors_at_start = errors;
  int d = 18;
  int released_before;
  int refs_before;
  int from;
  logic [7:0] epoch;
  do_reset(4);
  start_session(d, 0, 8192, 6, 64, 32'hffff_fff0, 3);
  s_pump_room = '0;
  m_read_ready = 1;
  released_before = releases_seen;
  fill(d, 40);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  // popped: fffffff4 and 00000002; due: fffffffa, ffffffff, 00000000, 00000005
  expire_frame(d, 32'hffff_fff4);
  expire_frame(d, 32'h0000_0002);
  wait_cycles(20);
  refs_before = refs_seen;
  from = read_log.size();
  s_pump_room[0] = 1;
  for (int w = 0; w < 200 && refs_seen - refs_before < 2; w++) step();
  s_pump_room[0] = 0;
  if (refs_seen - refs_before != 2) fail("two pops expected before the acks");
  expire_frame(d, 32'hffff_fffa);
  expire_frame(d, 32'hffff_ffff);
  expire_frame(d, 32'h0000_0000);
  expire_frame(d, 32'h0000_0005);
  wait_cycles(20);
  if (due_frames(d) != 4) fail($sformatf("%0d due frames, expected 4", due_frames(d)));
  // cum over the wrap to 1, selective 1 to 6 from trigger 6, so base runs on to 7
  ack(1, d, epoch, 32'h0000_0001, 32'h0000_0006, 64'h3f);
  wait_cycles(40);
  if (m_dest_base[d*32+:32] != 32'h0000_0007)
    fail($sformatf("base %h after the ack across the wrap", m_dest_base[d*32+:32]));
  if (due_frames(d) != 0) fail($sformatf("%0d due frames after the ack", due_frames(d)));
  s_pump_room[0] = 1;
  wait_cycles(100);
  if (reads_of(d, from) != 2)
    fail($sformatf("%0d reads, expected only the two popped frames", reads_of(d, from)));
  ack(2, d, epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("ack_wrap_resends", 100);
  if (releases_seen - released_before != 40)
    fail($sformatf("%0d releases of 40 frames", releases_seen - released_before));
  report_case("ack_wrap_resends", errors_at_start);
endtask

// FAILOVER REPLAY OF A FULL 4,096-ENTRY WINDOW
// Every entry of a 4,096-entry region is in flight, some selectively acknowledged and some due.
// The mark makes all of them due under the new epoch, and they are popped in sequence order
// with retries 0. Old-epoch expiries during the mark are dropped.
task automatic case_replay_full_window_4096();
  int errors_at_start = errors;
  int d = 19;
  int dropped_before;
  int from;
  int n = 0;
  logic [7:0] old_epoch;
  logic [31:0] expected[$];
  do_reset(4);
  start_session(d, 2, 12288, 12, 4096, 32'h7fff_f800, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 4096);
  wait_cycles(RECORD_SETTLE + 10);
  if (m_dest_room[d]) fail("window of 4,096 frames still has room");
  ack(0, d, dst[d].epoch, 32'h7fff_f800, 32'h7fff_fa00, 64'h00ff_0000_0000_ff01);
  expire_frame(d, 32'h7fff_f900);
  expire_frame(d, 32'h8000_0300);
  wait_cycles(30);
  for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) begin
    if (ent[d][offset_of(d, s)].state inside {FS_INFLIGHT, FS_ACKED}) expected.push_back(s);
  end
  if (expected.size() != 4096) fail($sformatf("%0d entries to replay", expected.size()));
  old_epoch = dst[d].epoch;
  dropped_before = dropped_seen;
  from = read_log.size();
  s_pump_room[2] = 1;
  replay(d);
  for (int i = 0; i < 4; i++)
    expire(d, pos_of(d, 32'h8000_0100 + 32'(i)), ent[d][offset_of(d, 32'h8000_0100+32'(i))].slot,
           old_epoch);
  for (int w = 0; w < 100000 && reads_of(d, from) < expected.size(); w++) step();
  wait_cycles(50);
  if (dropped_seen - dropped_before != 4)
    fail($sformatf("%0d old-epoch expiries dropped of 4", dropped_seen - dropped_before));
  for (int i = from; i < read_log.size(); i++) begin
    if (read_log[i].dest != d) continue;
    if (read_log[i].epoch != old_epoch + 8'd1)
      fail($sformatf("replayed seq %h under epoch %0d", read_log[i].seq, read_log[i].epoch));
    if (n < expected.size() && read_log[i].seq != expected[n]) begin
      fail($sformatf("replay pop %0d is seq %h, expected %h", n, read_log[i].seq, expected[n]));
      break;
    end
    if (read_log[i].retries != 0)
      fail($sformatf("replayed seq %h with %0d retries", read_log[i].seq, read_log[i].retries));
    n++;
  end
  if (n != expected.size()) fail($sformatf("%0d replay pops of %0d frames", n, expected.size()));
  if (dst[d].dead_reports != 0) fail("dead report during replay");
  ack(1, d, dst[d].epoch, dst[d].next, dst[d].next - 1, '1);
  settle("replay_full_window_4096", 2000);
  if (m_dest_base[d*32+:32] != dst[d].next) fail("base short of next after the final ack");
  report_case("replay_full_window_4096", errors_at_start);
endtask

// RESTART OF A HALTED DESTINATION
// A restart take increments the epoch and clears the halt. The mark makes every entry of
// [base, next) in flight or selectively acknowledged due again with its retries cleared, the
// destination shows DEAD while it runs and ACTIVE when it ends, and the pump resends the whole
// window under the new epoch in sequence order. Reservations resume after the mark.
task automatic case_restart_halted();
  int errors_at_start = errors;
  int d = 17;
  int from;
  bit dead_seen = 0;
  logic [7:0] old_epoch;
  logic [31:0] base;
  logic [31:0] expected[$];
  do_reset(4);
  start_session(d, 2, 4096, 7, 128, 32'd7000, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 30);
  wait_cycles(RECORD_SETTLE + 10);
  old_epoch = dst[d].epoch;
  base = dst[d].base;
  ack(0, d, old_epoch, base + 32'd3, base + 32'd20, 64'h00f3);
  wait_cycles(20);
  halt(d, old_epoch);
  wait_cycles(5);
  if (state_of(d) != ST_HALTED) fail($sformatf("state %0d after the halt", state_of(d)));
  for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) begin
    if (ent[d][offset_of(d, s)].state inside {FS_INFLIGHT, FS_ACKED}) expected.push_back(s);
  end
  from = read_log.size();
  s_pump_room[2] = 1;
  replay(d, 1);
  if (m_dest_epoch[d*8+:8] != old_epoch + 8'd1)
    fail($sformatf("epoch %0d after the restart take, expected %0d", m_dest_epoch[d*8+:8],
                   old_epoch + 8'd1));
  if (m_dest_halted[d]) fail("halt not cleared by the restart take");
  for (int w = 0; w < 400 && state_of(d) != ST_ACTIVE; w++) begin
    if (state_of(d) == ST_DEAD) dead_seen = 1;
    else if (state_of(d) != ST_ACTIVE) fail($sformatf("state %0d during the mark", state_of(d)));
    step();
  end
  if (!dead_seen) fail("restart mark never showed DEAD");
  if (state_of(d) != ST_ACTIVE) fail($sformatf("state %0d after the restart mark", state_of(d)));
  for (int w = 0; w < 4000 && reads_of(d, from) < expected.size(); w++) step();
  wait_cycles(40);
  begin
    int n = 0;
    for (int i = from; i < read_log.size(); i++) begin
      if (read_log[i].dest != d) continue;
      if (n < expected.size() && read_log[i].seq != expected[n])
        fail($sformatf("restart pop %0d is seq %0d, expected %0d", n, read_log[i].seq,
                       expected[n]));
      if (read_log[i].epoch != old_epoch + 8'd1 || read_log[i].retries != 0)
        fail($sformatf("resent seq %0d under epoch %0d with %0d retries", read_log[i].seq,
                       read_log[i].epoch, read_log[i].retries));
      n++;
    end
    if (n != expected.size())
      fail($sformatf("%0d restart pops of %0d frames in flight or acknowledged", n,
                     expected.size()));
  end
  begin
    logic [31:0] next_before = dst[d].next;
    reserve(d);
    if (dst[d].next != next_before + 32'd1) fail("no reservation after the restart");
  end
  wait_cycles(RECORD_SETTLE);
  ack(1, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("restart_halted", 100);
  report_case("restart_halted", errors_at_start);
endtask

// A destination halted by an expiry of a frame without a copy is restarted. The restart clears
// the halt, and the mark halts it again when it reaches that frame, under the new epoch.
task automatic case_restart_nocopy();
  int errors_at_start = errors;
  int d = 18;
  logic [7:0] old_epoch;
  do_reset(4);
  start_session(d, 3, 4096, 7, 128, 32'd300, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 20);
  wait_cycles(RECORD_SETTLE + 10);
  old_epoch = dst[d].epoch;
  nocopy(d, pos_of(d, 32'd310), ent[d][offset_of(d, 32'd310)].slot, 1'b1);
  wait_cycles(20);
  expire_frame(d, 32'd310);
  wait_cycles(30);
  if (state_of(d) != ST_HALTED) fail($sformatf("state %0d after the no-copy expiry", state_of(d)));
  replay(d, 1);
  step();
  if (m_dest_halted[d] || state_of(d) != ST_DEAD)
    fail($sformatf("state %0d halted %0d after the restart take", state_of(d), m_dest_halted[d]));
  wait_cycles(100);
  if (state_of(d) != ST_HALTED || !m_dest_halted[d])
    fail($sformatf("state %0d after the restart mark met the frame without a copy", state_of(d)));
  if (m_dest_epoch[d*8+:8] != old_epoch + 8'd1) fail("restart did not move the epoch");
  stop_session(d);
  settle("restart_nocopy", 100);
  report_case("restart_nocopy", errors_at_start);
endtask

// A halt of the old epoch offered in the take cycle of the restart waits that cycle out, is
// then dropped with its epoch, and the destination ends ACTIVE.
task automatic case_restart_meets_halt();
  int errors_at_start = errors;
  int d = 19;
  logic [7:0] old_epoch;
  do_reset(4);
  start_session(d, 0, 4096, 6, 64, 32'd77, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 8);
  wait_cycles(RECORD_SETTLE + 10);
  old_epoch = dst[d].epoch;
  halt(d, old_epoch);
  wait_cycles(5);
  s_halt_valid     = 1;
  s_halt_dest      = 5'(d);
  s_halt_epoch     = old_epoch;
  s_replay_valid   = 1;
  s_replay_dest    = 5'(d);
  s_replay_restart = 1;
  do step(); while (!hs_replay && !rst);
  if (hs_halt) fail("halt taken in the take cycle of a restart of its destination");
  s_replay_valid   = 0;
  s_replay_restart = 0;
  do step(); while (!hs_halt && !rst);
  s_halt_valid = 0;
  wait_cycles(60);
  if (state_of(d) != ST_ACTIVE || m_dest_halted[d])
    fail($sformatf("state %0d after a restart that met a halt of the old epoch", state_of(d)));
  s_pump_room[0] = 1;
  wait_cycles(200);
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("restart_meets_halt", 100);
  report_case("restart_meets_halt", errors_at_start);
endtask

// NO-COPY CAUSE
// A halt from a dead report leaves the no-copy bit clear while every needed frame has its copy.
// A frame without a copy sets it once it is needed, here by its expiry while the destination is
// halted. A restart take clears it and the mark sets it again at that frame. The drain of a
// session end and a reset clear it.
task automatic case_nocopy_cause();
  int errors_at_start = errors;
  int d = 20;
  logic [7:0] epoch;
  do_reset(4);
  start_session(d, 1, 4096, 6, 64, 32'd1200, 1);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 6);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;

  // halt from a dead report at the retry limit
  s_pump_room[1] = 1;
  expire_frame(d, 32'd1201);
  wait_cycles(40);
  expire_frame(d, 32'd1201);
  for (int w = 0; w < 100 && dst[d].dead_reports == 0; w++) step();
  if (dst[d].dead_reports == 0) fail("no dead report at the retry limit");
  halt(d, epoch);
  wait_cycles(5);
  if (state_of(d) != ST_HALTED || m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after a dead report halt", state_of(d),
                   m_dest_nocopy[d]));
  check_quiet("nocopy_cause dead report halt");

  // a frame without a copy, needed once it expires
  nocopy(d, pos_of(d, 32'd1203), ent[d][offset_of(d, 32'd1203)].slot, 1'b1);
  wait_cycles(20);
  if (m_dest_nocopy[d]) fail("no-copy set before the frame was needed");
  expire_frame(d, 32'd1203);
  wait_cycles(30);
  if (state_of(d) != ST_HALTED || !m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after the expiry of a frame without a copy",
                   state_of(d), m_dest_nocopy[d]));

  // restart, then the mark meets the frame again
  replay(d, 1);
  step();
  if (m_dest_nocopy[d] || state_of(d) != ST_DEAD)
    fail($sformatf("state %0d no-copy %0d after the restart take", state_of(d),
                   m_dest_nocopy[d]));
  wait_cycles(100);
  if (state_of(d) != ST_HALTED || !m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after the restart mark", state_of(d),
                   m_dest_nocopy[d]));
  check_quiet("nocopy_cause restart mark");

  // session end
  stop_session(d);
  if (state_of(d) != ST_DISABLED || m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after the drain", state_of(d), m_dest_nocopy[d]));

  // reset
  start_session(d, 1, 4096, 6, 64, 32'd50, 1);
  fill(d, 4);
  wait_cycles(RECORD_SETTLE + 10);
  nocopy(d, pos_of(d, 32'd51), ent[d][offset_of(d, 32'd51)].slot, 1'b1);
  wait_cycles(20);
  expire_frame(d, 32'd51);
  wait_cycles(30);
  if (!m_dest_nocopy[d]) fail("no-copy not set by the expiry of a frame without a copy");
  do_reset(4);
  if (m_dest_nocopy != '0 || m_dest_halted != '0) fail("no-copy or halt kept over a reset");
  settle("nocopy_cause", 40);
  report_case("nocopy_cause", errors_at_start);
endtask

// NO-COPY REPORTS ARE RETURNED
// Reports of both kinds come back once each, in the order taken, with their slot and kind:
// one that marks its in-flight entry, one that finds another slot at its position, and one for
// a destination that is not enabled. Two reports that arrive during a replay mark of another
// destination wait behind its walk and come back only once the walk has let them in.
task automatic case_nocopy_returned();
  int errors_at_start = errors;
  int d = 21;
  int e = 22;
  int returned_before;
  int waited;
  do_reset(4);
  s_pump_room  = '0;
  m_read_ready = 1;
  start_session(d, 1, 2048, 6, 64, 32'd700, 3);
  start_session(e, 2, 8192, 10, 1024, 32'd0, 3);
  fill(d, 8);
  fill(e, 1024);
  wait_cycles(RECORD_SETTLE + 10);

  returned_before = returns_seen;
  nocopy(d, pos_of(d, 32'd701), ent[d][offset_of(d, 32'd701)].slot, 1'b1);
  nocopy(d, pos_of(d, 32'd702), ent[d][offset_of(d, 32'd703)].slot, 1'b0);
  nocopy(23, 14'd100, 14'd55, 1'b1);
  wait_cycles(20);
  if (returns_seen - returned_before != 3)
    fail($sformatf("%0d of 3 no-copy reports returned", returns_seen - returned_before));

  // behind a walk of 1,024 entries
  returned_before = returns_seen;
  replay(e);
  nocopy(d, pos_of(d, 32'd704), ent[d][offset_of(d, 32'd704)].slot, 1'b0);
  nocopy(d, pos_of(d, 32'd705), ent[d][offset_of(d, 32'd705)].slot, 1'b1);
  wait_cycles(100);
  if (returns_seen != returned_before || reports_out.size() != 2)
    fail($sformatf("%0d reports returned and %0d out during the walk",
                   returns_seen - returned_before, reports_out.size()));
  waited = 0;
  while (reports_out.size() != 0 && waited < 4000) begin
    step();
    waited++;
  end
  if (reports_out.size() != 0) fail("reports held behind the walk never returned");
  $display("CASE nocopy_returned: reports waited %0d cycles more behind the walk", waited);

  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, '1);
  ack(1, e, dst[e].epoch, dst[e].next, dst[e].next - 1, '1);
  settle("nocopy_returned", 400);
  report_case("nocopy_returned", errors_at_start);
endtask

// A REPORT OF AN ENDED SESSION
// A read of D's frame is given up, and its report waits behind a replay mark of another
// destination. D's session ends meanwhile. The report holds its slot, so D stays DRAINING
// after its walk until the report has been taken and returned, and only then becomes DISABLED.
// A new session of D at the same positions is not touched by the old report: its frame expires
// and is resent, and D stays ACTIVE.
task automatic case_nocopy_session_end();
  int errors_at_start = errors;
  int d = 24;
  int e = 25;
  int waited;
  bit left_early = 1'b0;
  do_reset(4);
  s_pump_room  = '0;
  m_read_ready = 1;
  start_session(d, 1, 2048, 6, 64, 32'd1000, 3);
  start_session(e, 3, 8192, 10, 1024, 32'd0, 3);
  fill(d, 4);
  fill(e, 1024);
  wait_cycles(RECORD_SETTLE + 10);

  replay(e);
  nocopy(d, pos_of(d, 32'd1001), ent[d][offset_of(d, 32'd1001)].slot, 1'b0);
  cfg_write(d, 0, dst[d].port, dst[d].region_base, dst[d].region_log2, dst[d].limit, 0,
            dst[d].retry_limit);
  step();
  waited = 0;
  while (report_held[d] != 0 && waited < 4000) begin
    if (state_of(d) != ST_DRAINING) left_early = 1'b1;
    step();
    waited++;
  end
  if (report_held[d] != 0) fail("report of the ended session never returned");
  if (left_early) fail("destination left DRAINING while its report was out");
  for (int w = 0; w < 200 && dst[d].draining; w++) step();
  if (dst[d].draining) fail("destination still DRAINING 200 cycles after its report returned");
  $display("CASE nocopy_session_end: DRAINING for %0d cycles while the report waited", waited);

  start_session(d, 1, 2048, 6, 64, 32'd1000, 3);
  s_pump_room = '1;
  fill(d, 4);
  wait_cycles(RECORD_SETTLE + 10);
  expire_frame(d, 32'd1001);
  wait_cycles(60);
  if (state_of(d) != ST_ACTIVE || m_dest_nocopy[d])
    fail($sformatf("new session state %0d no-copy %0d after the expiry", state_of(d),
                   m_dest_nocopy[d]));
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, '1);
  ack(1, e, dst[e].epoch, dst[e].next, dst[e].next - 1, '1);
  settle("nocopy_session_end", 400);
  report_case("nocopy_session_end", errors_at_start);
endtask

// Replays the window to the standby and waits until every one of its frames has been popped,
// so each entry is in flight with its retry count cleared and its due bit clear again.
task automatic replay_and_pop(int d, int port, int frames);
  int from = read_log.size();
  s_pump_room[port] = 1;
  replay(d);
  for (int w = 0; w < 1000 && reads_of(d, from) < frames; w++) step();
  wait_cycles(20);
  s_pump_room[port] = 0;
  if (reads_of(d, from) != frames)
    fail($sformatf("%0d of %0d frames popped after the replay", reads_of(d, from), frames));
endtask

function automatic void expect_popped(int d, logic [31:0] seq, string where);
  entry_t e = ent[d][offset_of(d, seq)];
  if (e.seq != seq || e.state != FS_INFLIGHT || e.due || e.retries != 0)
    fail($sformatf("%s: seq %0d state %0d due %0d retries %0d before the report", where, seq,
                   e.state, e.due, e.retries));
endfunction

// READ GIVEN UP AFTER A REPLAY
// The mark clears the retry count and sets the due bit, and the pop clears the due bit. The
// resend read is given up, and its report must halt the destination even though the entry
// shows no retry and no due bit, because nothing else would ever need the frame again.
task automatic case_nocopy_read_after_mark();
  int errors_at_start = errors;
  int d = 26;
  do_reset(4);
  start_session(d, 1, 2048, 6, 64, 32'd400, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 6);
  wait_cycles(RECORD_SETTLE + 10);
  replay_and_pop(d, 1, 6);
  expect_popped(d, 32'd402, "nocopy_read_after_mark");
  if (m_dest_halted[d] || state_of(d) != ST_STANDBY)
    fail($sformatf("state %0d halted %0d before the report", state_of(d), m_dest_halted[d]));
  nocopy(d, pos_of(d, 32'd402), ent[d][offset_of(d, 32'd402)].slot, 1'b0);
  wait_cycles(20);
  if (state_of(d) != ST_HALTED || !m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after a read given up following the mark",
                   state_of(d), m_dest_nocopy[d]));
  check_quiet("nocopy_read_after_mark");
  stop_session(d);
  settle("nocopy_read_after_mark", 100);
  report_case("nocopy_read_after_mark", errors_at_start);
endtask

// WRITE REPORT, THEN READ REPORT
// The write of a popped frame is given up, and the read that waited behind it ends as given up
// too, so the write report comes first. The write report finds no retry and no due bit and only
// marks the entry, and the read report then finds it without a copy and halts.
task automatic case_nocopy_write_then_read();
  int errors_at_start = errors;
  int d = 27;
  logic [13:0] slot;
  do_reset(4);
  start_session(d, 2, 2048, 6, 64, 32'd800, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 6);
  wait_cycles(RECORD_SETTLE + 10);
  replay_and_pop(d, 2, 6);
  expect_popped(d, 32'd803, "nocopy_write_then_read");
  slot = ent[d][offset_of(d, 32'd803)].slot;
  nocopy(d, pos_of(d, 32'd803), slot, 1'b1);
  wait_cycles(20);
  if (m_dest_halted[d] || m_dest_nocopy[d] || ent[d][offset_of(d, 32'd803)].state != FS_NOCOPY)
    fail($sformatf("halted %0d no-copy %0d entry %0d after the write report", m_dest_halted[d],
                   m_dest_nocopy[d], ent[d][offset_of(d, 32'd803)].state));
  check_quiet("nocopy_write_then_read write report");
  nocopy(d, pos_of(d, 32'd803), slot, 1'b0);
  wait_cycles(20);
  if (state_of(d) != ST_HALTED || !m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after the read report of a frame without a copy",
                   state_of(d), m_dest_nocopy[d]));
  check_quiet("nocopy_write_then_read");
  stop_session(d);
  settle("nocopy_write_then_read", 100);
  report_case("nocopy_write_then_read", errors_at_start);
endtask

// READ REPORT, THEN WRITE REPORT
// The read report halts at once and marks the entry. The write report of the same frame then
// finds it without a copy and changes nothing, and a write report of another popped frame only
// marks its entry.
task automatic case_nocopy_read_then_write();
  int errors_at_start = errors;
  int d = 28;
  logic [13:0] slot;
  do_reset(4);
  start_session(d, 3, 2048, 6, 64, 32'd900, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 6);
  wait_cycles(RECORD_SETTLE + 10);
  replay_and_pop(d, 3, 6);
  expect_popped(d, 32'd901, "nocopy_read_then_write");
  expect_popped(d, 32'd904, "nocopy_read_then_write");
  slot = ent[d][offset_of(d, 32'd901)].slot;
  nocopy(d, pos_of(d, 32'd901), slot, 1'b0);
  wait_cycles(20);
  if (state_of(d) != ST_HALTED || !m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after the read report", state_of(d), m_dest_nocopy[d]));
  nocopy(d, pos_of(d, 32'd901), slot, 1'b1);
  nocopy(d, pos_of(d, 32'd904), ent[d][offset_of(d, 32'd904)].slot, 1'b1);
  wait_cycles(20);
  if (state_of(d) != ST_HALTED || !m_dest_nocopy[d])
    fail($sformatf("state %0d no-copy %0d after the write reports", state_of(d),
                   m_dest_nocopy[d]));
  if (ent[d][offset_of(d, 32'd904)].state != FS_NOCOPY)
    fail("write report of a popped frame did not mark its entry");
  check_quiet("nocopy_read_then_write");
  stop_session(d);
  settle("nocopy_read_then_write", 100);
  report_case("nocopy_read_then_write", errors_at_start);
endtask

// READ REPORT OF AN ACKNOWLEDGED FRAME
// A frame that is acknowledged is never needed again. Read reports of a selectively
// acknowledged frame that keeps its slot, of one that a write report had marked before its
// ack, and of one that base has passed, leave the destination ACTIVE.
task automatic case_nocopy_read_acked();
  int errors_at_start = errors;
  int d = 29;
  logic [7:0] epoch;
  logic [13:0] slot_passed;
  do_reset(4);
  start_session(d, 1, 2048, 6, 64, 32'd500, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 8);
  wait_cycles(RECORD_SETTLE + 10);
  epoch = dst[d].epoch;
  slot_passed = ent[d][offset_of(d, 32'd500)].slot;
  nocopy(d, pos_of(d, 32'd503), ent[d][offset_of(d, 32'd503)].slot, 1'b1);
  wait_cycles(20);
  ack(0, d, epoch, 32'd501, 32'd503, 64'h3);
  wait_cycles(20);
  if (ent[d][offset_of(d, 32'd502)].state != FS_ACKED ||
      ent[d][offset_of(d, 32'd503)].state != FS_ACKED)
    fail("selective ack did not reach both frames");
  nocopy(d, pos_of(d, 32'd502), ent[d][offset_of(d, 32'd502)].slot, 1'b0);
  nocopy(d, pos_of(d, 32'd503), ent[d][offset_of(d, 32'd503)].slot, 1'b0);
  nocopy(d, pos_of(d, 32'd500), slot_passed, 1'b0);
  wait_cycles(20);
  if (state_of(d) != ST_ACTIVE || m_dest_halted[d] || m_dest_nocopy[d])
    fail($sformatf("state %0d halted %0d no-copy %0d after reads of acknowledged frames",
                   state_of(d), m_dest_halted[d], m_dest_nocopy[d]));
  check_quiet("nocopy_read_acked");
  ack(1, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("nocopy_read_acked", 100);
  report_case("nocopy_read_acked", errors_at_start);
endtask

// REPORT OF A DESTINATION NOT ENABLED
// Reports of both kinds for a destination whose session has ended and for one that was never
// enabled change nothing, and a new session at the same positions starts ACTIVE.
task automatic case_nocopy_not_enabled();
  int errors_at_start = errors;
  int d = 30;
  int never = 31;
  logic [13:0] slot;
  do_reset(4);
  start_session(d, 0, 2048, 6, 64, 32'd600, 3);
  s_pump_room  = '0;
  m_read_ready = 1;
  fill(d, 4);
  wait_cycles(RECORD_SETTLE + 10);
  replay_and_pop(d, 0, 4);
  slot = ent[d][offset_of(d, 32'd601)].slot;
  stop_session(d);
  nocopy(d, pos_of(d, 32'd601), slot, 1'b0);
  nocopy(d, pos_of(d, 32'd601), slot, 1'b1);
  nocopy(never, 14'd300, 14'd77, 1'b0);
  wait_cycles(20);
  if (state_of(d) != ST_DISABLED || m_dest_halted[d] || m_dest_nocopy[d])
    fail($sformatf("ended dest state %0d halted %0d no-copy %0d after the reports", state_of(d),
                   m_dest_halted[d], m_dest_nocopy[d]));
  if (state_of(never) != ST_DISABLED || m_dest_halted[never] || m_dest_nocopy[never])
    fail($sformatf("dest never enabled state %0d halted %0d no-copy %0d after a read report",
                   state_of(never), m_dest_halted[never], m_dest_nocopy[never]));
  check_quiet("nocopy_not_enabled reports");
  start_session(d, 0, 2048, 6, 64, 32'd600, 3);
  fill(d, 4);
  wait_cycles(RECORD_SETTLE + 10);
  if (state_of(d) != ST_ACTIVE || m_dest_halted[d] || m_dest_nocopy[d])
    fail($sformatf("new session state %0d halted %0d no-copy %0d", state_of(d), m_dest_halted[d],
                   m_dest_nocopy[d]));
  ack(0, d, dst[d].epoch, dst[d].next, dst[d].next - 1, 64'h1);
  settle("nocopy_not_enabled", 100);
  report_case("nocopy_not_enabled", errors_at_start);
endtask
