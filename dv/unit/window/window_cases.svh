// Directed cases of the window tracker test, included in tb_window.

// Measures how close, in issue cycles, a pop and an expiry of the watched due group came in
// the pipeline. This only shows that the stimulus made them meet; the checks use the model.
int watched_group = -1;
longint last_group_expire = -100;
longint last_group_pop = -100;
longint closest_distance = 100;

always @(posedge clk) begin
  if (!rst && dut.pipe.r0_valid && watched_group >= 0) begin
    int group;
    group = int'(dut.pipe.r0_op[dut.pipe.OP_GROUP_LSB+:8]);
    if (group == watched_group && dut.pipe.r0_op[dut.pipe.OP_KIND_LSB+dut.pipe.KIND_EXPIRE]) begin
      if (cycle - last_group_pop < closest_distance) closest_distance = cycle - last_group_pop;
      last_group_expire = cycle;
    end
    if (group == watched_group && dut.pipe.r0_op[dut.pipe.OP_KIND_LSB+dut.pipe.KIND_POP]) begin
      if (cycle - last_group_expire < closest_distance)
        closest_distance = cycle - last_group_expire;
      last_group_pop = cycle;
    end
  end
end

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
  if (ignored_seen != 4) fail($sformatf("%0d ignored acks, expected 4", ignored_seen));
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
    if (ent[d][offset_of(d, s)].state == FS_INFLIGHT) expected.push_back(s);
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
      fail($sformatf("%0d replay pops of %0d frames in flight", n, expected.size()));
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
// disabled and enabled again. The enable moves by one cycle in each round, so some round has an
// operation of the old session in the modify stage exactly when the new session starts. Nothing
// of the old session may act on the new one.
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
