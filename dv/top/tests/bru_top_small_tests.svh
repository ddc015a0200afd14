    // REDUCED SIZE
    // Eight frames of destination 1 on port 1 at the size of the top_small
    // build, the first copy of frame 3 lost. Ticks are 64 cycles, so its
    // 20 us timeout ends within a few thousand cycles.
    task t_small_slots_port1();
      string tag = "small_slots_port1";
      bru_stream_gen g;
      bit ok;
      bit [31:0] base;
      small_setup();
      env.cfg.ports[0].enable = 1;
      small_dest(1, 1);
      env.cfg.dests[1].quota = 8;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 1;
      env.attach_servers();
      small_net(1, 0, 20, 60);
      env.net[1].drop_first[{8'd1, 32'd3}] = 1;
      env.reset(20);
      env.cfg.dests[1].epoch = 2;  // enabled with EPOCH 3
      env.bring_up();

      g = gen_of(0);
      g.sizes = '{1400};
      g.count = 8;
      wait_sources_or_fail(20000);
      env.wait_settled(100 * env.cfg.cycles_per_us, ok);

      check_one_resend(tag, 1, 3);
      env.regs.rd(BRU_DEST_SEQ_BASE + 1 * BRU_DEST_STRIDE, base);
      expect_eq($sformatf("%s: dest 1 SEQ_BASE", tag), base, 8);

      // only frame 3's timer matches; frames 4 to 7 are selectively
      // acknowledged and keep their slots and timers until frame 3's resend
      // is acknowledged, so an expiry of theirs at that time is dropped
      check_expiries(tag);

      if (ok) begin
        check_dest_state();
        check_link_counters();
        check_port_counters();
      end
    endtask

    // Every reduced-size test below ticks every 64 cycles and logs each
    // transmission and ack, for the expiry bounds
    function void small_setup();
      env.cfg.cycles_per_us = 64;
      env.sb.measure_latency = 1;
      env.sb.log_tx_times = 1;
      env.sb.log_ack_times = 1;
      env.sb.time_slack_us = 8;
    endfunction

    // Destination d on port p: 64 frame-state entries at d x 64, window and
    // quota of 64, RTO fixed, no loss monitor action
    function void small_dest(int d, int p, int rto_us = 20);
      bru_dest_cfg dc = env.cfg.dests[d];
      dc.enable = 1;
      dc.port = p;
      dc.region_fixed = 1;
      dc.region_base = d * 64;
      dc.region_log2 = 6;
      dc.window = 64;
      dc.quota = 64;
      set_rto(d, rto_us, rto_us);
      dc.loss_backoff = 0;
      dc.loss_dead = 0;
    endfunction

    function void small_net(int p, int delay_max, int ack_min, int ack_max);
      env.net[p].delay_min = 0;
      env.net[p].delay_max = delay_max;
      env.net[p].ack_delay_min = ack_min;
      env.net[p].ack_delay_max = ack_max;
    endfunction

    // EXPIRY BOUNDS
    // The expiries of destination d that the rules allow, from the time field
    // of every transmission and the cycles at which acks covering the frame
    // entered s_mac_rx. A transmission that another followed fired and
    // matched. The last one's timer is cancelled when the cumulative ack came
    // eight ticks before its deadline. Its expiry is dropped when a selective
    // ack came that early and the cumulative one three ticks after the
    // deadline, and it matches when no ack came until three ticks after. In
    // between either may happen, or nothing.
    function void expiry_bounds(int d, output int fired, output int dropped, output int open);
      longint tick = env.cfg.cycles_per_us;
      fired = 0;
      dropped = 0;
      open = 0;
      foreach (env.sb.tx_times[d][s]) begin
        int n = env.sb.tx_times[d][s].size();
        longint due = env.sb.retx_deadline(env.sb.tx_times[d][s][n-1], env.cfg.dests[d].rto_max_us);
        longint cum_at = env.sb.cum_at[d].exists(s) ? env.sb.cum_at[d][s] : bru_cycle();
        longint ack_at = cum_at;
        if (env.sb.sack_at[d].exists(s) && env.sb.sack_at[d][s] < cum_at)
          ack_at = env.sb.sack_at[d][s];
        fired += n - 1;
        if (cum_at + 8 * tick < due) continue;
        if (ack_at + 8 * tick < due && cum_at > due + 3 * tick) dropped++;
        else if (ack_at > due + 3 * tick) fired++;
        else open++;
      end
    endfunction

    // EXPIRIES of each destination, EXPIRE_DROPPED and LATE_EXPIRIES against
    // the bounds, and RETX_FRAMES against the retransmissions on the wire
    task check_expiries(string tag);
      int fired;
      int dropped;
      int open;
      int dropped_min = 0;
      int open_all = 0;
      longint extra = 0;
      longint c[5];
      longint v;
      for (int d = 0; d < 4; d++) begin
        if (!env.cfg.dests[d].enable) continue;
        expiry_bounds(d, fired, dropped, open);
        dest_stats(d, c);
        if (c[0] < fired || c[0] > fired + open)
          bru_log::error($sformatf("%s: dest %0d EXPIRIES %0d, expected %0d to %0d", tag, d, c[0],
                                   fired, fired + open));
        expect_eq($sformatf("%s: dest %0d RETX_FRAMES", tag, d), c[1], env.sb.dest_retx[d]);
        $display("%s: dest %0d EXPIRIES %0d (%0d to %0d), RETX_FRAMES %0d, %0d expiries surely dropped",
                 tag, d, c[0], fired, fired + open, c[1], dropped);
        if (c[0] > fired) extra += c[0] - fired;
        dropped_min += dropped;
        open_all += open;
      end
      global_stat(BRU_STAT_GLOBAL_EXPIRE_DROPPED_LO_OFFSET, v);
      $display("%s: EXPIRE_DROPPED %0d, %0d to %0d allowed", tag, v, dropped_min,
               dropped_min + open_all - extra);
      if (v < dropped_min || v + extra > dropped_min + open_all)
        bru_log::error($sformatf(
                       "%s: EXPIRE_DROPPED %0d, expected %0d to %0d (%0d open cases, %0d of them matched)",
                       tag, v, dropped_min, dropped_min + open_all - extra, open_all, extra));
      global_stat(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO_OFFSET, v);
      expect_eq($sformatf("%s: LATE_EXPIRIES", tag), v, 0);
    endtask

    // Destination d resent frame lost alone, once and within 2 us of its
    // deadline, with one expiry and nothing spurious on its port
    task check_one_resend(string tag, int d, bit [31:0] lost);
      int p = env.cfg.dests[d].port;
      int n = 0;
      longint c[5];
      foreach (env.sb.retx_lat_dest[p][i]) begin
        real ns = env.sb.retx_lat_ns[p][i];
        if (env.sb.retx_lat_dest[p][i] != d) continue;
        n++;
        if (env.sb.retx_lat_seq[p][i] != lost)
          bru_log::error($sformatf("%s: dest %0d resent frame %0d, only frame %0d was lost", tag, d,
                                   env.sb.retx_lat_seq[p][i], lost));
        else if (ns < -ns_of(4) || ns > 2000.0)
          bru_log::error($sformatf("%s: dest %0d frame %0d resent %0.0f ns after its deadline", tag,
                                   d, lost, ns));
      end
      if (n == 0) bru_log::error($sformatf("%s: dest %0d frame %0d not resent", tag, d, lost));
      if (env.sb.dest_retx[d] != 1 || env.sb.tx_spurious[p] != 0)
        bru_log::error($sformatf("%s: dest %0d %0d retransmissions, %0d spurious on port %0d", tag,
                                 d, env.sb.dest_retx[d], env.sb.tx_spurious[p], p));
      dest_stats(d, c);
      expect_eq($sformatf("%s: dest %0d EXPIRIES", tag, d), c[0], 1);
      expect_eq($sformatf("%s: dest %0d RETX_FRAMES", tag, d), c[1], 1);
    endtask

    task check_small_end(string tag, bit ok);
      longint v;
      global_stat(BRU_STAT_GLOBAL_EXPIRE_DROPPED_LO_OFFSET, v);
      expect_eq($sformatf("%s: EXPIRE_DROPPED", tag), v, 0);
      check_expiries(tag);
      if (!ok) begin
        if (fail_reason == "")
          fail_reason = $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                                  env.sb.unacked_total());
        return;
      end
      check_dest_state();
      check_link_counters();
      check_port_counters();
    endtask

    // A FRAME LOST ON EACH PORT
    // Destination 3 - p on port p, eight 1,400-byte events 40 us apart on
    // stream 16 x p, the first copy of frame 3 lost. Acks come 20 to 60
    // cycles after each frame, and frame 4 leaves after frame 3's resend is
    // acknowledged, so only frame 3's timer fires.
    task t_small_lost_port(int p);
      string tag = $sformatf("small_lost_port%0d", p);
      int d = 3 - p;
      int s = 16 * p;
      bru_stream_gen g;
      bit ok;
      bit [31:0] base;
      small_setup();
      env.cfg.ports[0].enable = 1;
      small_dest(d, p);
      env.cfg.streams[s].enable = 1;
      env.cfg.streams[s].dest = d;
      env.attach_servers();
      small_net(p, 0, 20, 60);
      env.net[p].drop_first[{8'(d), 32'd3}] = 1;
      start_block();

      g = gen_of(s);
      g.sizes = '{1400};
      g.period = 40 * env.cfg.cycles_per_us;
      g.count = 8;
      wait_sources_or_fail(40000);
      env.wait_settled(100 * env.cfg.cycles_per_us, ok);

      check_one_resend(tag, d, 3);
      env.regs.rd(BRU_DEST_SEQ_BASE + d * BRU_DEST_STRIDE, base);
      expect_eq($sformatf("%s: dest %0d SEQ_BASE", tag, d), base, 8);
      check_small_end(tag, ok);
    endtask

    // FOUR PORTS AT ONCE
    // Destination d on port (d + 1) mod 4, with two streams on two links.
    // Each stream sends 1,400, 2,800, 700 and 4,200 bytes, so every
    // destination cuts frames 0 to 13, and the first copy of frame 13 is
    // lost on each port. No frame waits behind the hole, and acks come 20 to
    // 140 cycles after the last beat, well inside the timeout. Once the four
    // resends are out the same events go again without loss, frames 14 to 27.
    task t_small_four_ports();
      string tag = "small_four_ports";
      bit ok;
      bit [31:0] base;
      longint t0;
      small_setup();
      for (int d = 0; d < 4; d++) begin
        small_dest(d, (d + 1) % 4);
        small_net((d + 1) % 4, 40, 20, 100);
      end
      for (int i = 0; i < 8; i++) begin
        int s = spread_stream(i);
        env.cfg.streams[s].enable = 1;
        env.cfg.streams[s].dest = (i % 4 + i / 4) % 4;
      end
      env.attach_servers();
      for (int d = 0; d < 4; d++) env.net[(d+1)%4].drop_first[{8'(d), 32'd13}] = 1;
      start_block();

      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < 8; i++) begin
          bru_stream_gen g = gen_of(spread_stream(i));
          g.sizes = '{1400, 2800, 700, 4200};
          g.next_size = 0;
          g.count = 4;
        end
        wait_sources_or_fail(40000);
        t0 = bru_cycle();
        while (round == 0 && bru_cycle() - t0 < 100 * env.cfg.cycles_per_us &&
               !(env.sb.dest_retx[0] && env.sb.dest_retx[1] && env.sb.dest_retx[2] &&
                 env.sb.dest_retx[3]))
          @(posedge env.ctl.clk);
      end
      env.wait_settled(100 * env.cfg.cycles_per_us, ok);

      for (int d = 0; d < 4; d++) begin
        check_one_resend(tag, d, 13);
        env.regs.rd(BRU_DEST_SEQ_BASE + d * BRU_DEST_STRIDE, base);
        expect_eq($sformatf("%s: dest %0d SEQ_BASE", tag, d), base, 28);
      end
      check_small_end(tag, ok);
    endtask

    // RANDOM LOSS
    // Destination d on port d with two streams on two links, events of 0 to
    // 6,000 bytes, 1% of data frames and of acks lost on every port, frames
    // and acks delayed by 20 to 400 cycles each, so frames are reordered and
    // wait behind holes. RTO is 40 us, so that an ack comes at least eight
    // ticks before the deadline. Every byte arrives once and in order, every
    // resend leaves within 2 us of its deadline, and the expiries stay
    // within the bounds.
    task t_small_random_loss();
      string tag = "small_random_loss";
      longint late = 0;
      int resends = 0;
      small_setup();
      for (int d = 0; d < 4; d++) small_dest(d, d, 40);
      for (int i = 0; i < 8; i++) begin
        int s = spread_stream(i);
        env.cfg.streams[s].enable = 1;
        env.cfg.streams[s].dest = (i % 4 + i / 4) % 4;
      end
      env.attach_servers();
      set_loss(10000, 10000);
      start_block();

      for (int i = 0; i < 8; i++) stream_events(spread_stream(i), 0, 6000, 60);
      wait_sources_or_fail(300000);
      set_loss(0, 0);
      settle(100000, tag);

      for (int p = 0; p < 4; p++)
        foreach (env.sb.retx_lat_ns[p][i]) begin
          real ns = env.sb.retx_lat_ns[p][i];
          resends++;
          if (ns < -ns_of(4) || ns > 2000.0)
            bru_log::error($sformatf("%s: dest %0d frame %0d resent %0.0f ns after its deadline",
                                     tag, env.sb.retx_lat_dest[p][i], env.sb.retx_lat_seq[p][i],
                                     ns));
        end
      $display("%s: %0d frames and %0d acks lost, %0d resends timed, %0d spurious", tag,
               env.net[0].lost + env.net[1].lost + env.net[2].lost + env.net[3].lost,
               env.net[0].acks_lost + env.net[1].acks_lost + env.net[2].acks_lost +
               env.net[3].acks_lost, resends,
               env.sb.tx_spurious[0] + env.sb.tx_spurious[1] + env.sb.tx_spurious[2] +
               env.sb.tx_spurious[3]);
      if (env.net[0].lost + env.net[1].lost + env.net[2].lost + env.net[3].lost == 0)
        bru_log::error($sformatf("%s: no frame was lost, the test did not reach its case", tag));
      check_expiries(tag);
      if (fail_reason == "") begin
        check_link_counters();
        check_port_counters();
      end
    endtask

    // SESSION STARTS WHILE FIRST COPIES ARE HELD
    // Destination 0 on port 0 with stream 0 and every other destination
    // setting at its reset value. Four 1,400-byte events are cut, tready of
    // port 0 goes low 300 cycles after they start, and from 400 cycles later
    // software ends and starts the session 256 times while tready stays low.
    // Start k uses the first session's epoch plus 1 + (k mod 255), which
    // differs from the current epoch, and each end polls STATE for DISABLED
    // for up to 300 cycles. The outcome of every commit is recorded, not
    // assumed. Then tready returns, a session still enabled is ended, and once
    // STATE reads DISABLED a session starts under a fresh epoch (retried on
    // DEST_BUSY) and eight more events follow. No frame cut in the first
    // session may leave once a later session has started, under any epoch,
    // and the last session's server releases the new events alone, once and
    // in order from START_SEQ 0.
    task t_small_session_starts_held();
      string tag = "small_session_starts_held";
      bru_dest_cfg dc = env.cfg.dests[0];
      int reason;
      int st;
      bit ok;
      bit [7:0] first;
      bit [7:0] fresh;
      int end_ok = 0;
      int end_refused = 0;
      int start_ok = 0;
      int start_busy = 0;
      int start_other = 0;
      int drained = 0;
      int cut_first;
      longint sent_first;
      longint t0;
      longint t_loop;
      longint released_before;
      int new_frames = 0;
      bit [31:0] next;

      used.delete();
      used.push_back(0);
      dc.enable = 1;
      dc.port = 0;
      dc.window = 512;
      dc.quota = 512;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
      env.servers[0].prev_epoch_ok = 1;
      env.sb.log_cuts = 1;
      env.sb.resume_ok = 1;
      // a first copy presented before the hold leaves after it with the time
      // field of its header insertion
      env.sb.time_slack_us = 400;
      env.src[0].idle_ppm = 0;
      start_block();
      first = dc.epoch;

      stream_events(0, 1400, 1400, 4);
      t0 = bru_cycle();
      repeat (300) @(posedge env.ctl.clk);
      env.mac[0].tx_ready_ppm = 0;
      repeat (400) @(posedge env.ctl.clk);
      while (cuts_of(0, first) < 4 && bru_cycle() - t0 < 6000) @(posedge env.ctl.clk);
      cut_first = cuts_of(0, first);
      sent_first = env.sb.dest_tx[0];
      need(cut_first == 4, $sformatf("%s: %0d of the four events cut within 6000 cycles", tag,
                                     cut_first));
      need(sent_first < cut_first, $sformatf(
           "%s: no first copy of the first session was still queued, the test did not reach its case",
           tag));
      if (fail_reason != "") return;

      // 256 session ends and starts with tready low
      t_loop = bru_cycle();
      for (int k = 0; k < 256; k++) begin
        session_end(0, reason);
        if (reason == 0) end_ok++;
        else begin
          end_refused++;
          bru_log::error($sformatf("%s: end %0d: commit clearing ENABLE refused, reason %0d", tag,
                                   k, reason));
        end
        if (k == 0) void'(mark_abandoned(0));
        poll_state(0, BRU_DEST_STATE_DISABLED, 300, 0, ok, st);
        if (ok) drained++;
        session_start(0, 8'(first + 1 + k % 255), 0, reason);
        if (reason == 0) start_ok++;
        else if (reason == BRU_REFUSE_DEST_BUSY) start_busy++;
        else begin
          start_other++;
          bru_log::error($sformatf("%s: start %0d under epoch %0d refused, reason %0d", tag, k,
                                   8'(first + 1 + k % 255), reason));
        end
      end
      $display("%s: first session epoch %0d, %0d frames cut and %0d sent in it before the hold; 256 ends (%0d accepted, %0d refused) and 256 starts (%0d accepted, %0d refused with DEST_BUSY, %0d otherwise) in %0d cycles, STATE read DISABLED within 300 cycles after %0d ends",
               tag, first, cut_first, sent_first, end_ok, end_refused, start_ok, start_busy,
               start_other, bru_cycle() - t_loop, drained);

      // tready returns; a session still enabled is ended
      env.mac[0].tx_ready_ppm = 1000000;
      repeat (2000) @(posedge env.ctl.clk);
      if (dc.enable) begin
        session_end(0, reason);
        expect_eq($sformatf("%s: refusal reason of the last session end", tag), reason, 0);
      end
      poll_state(0, BRU_DEST_STATE_DISABLED, 20000, 100, ok, st);
      need(ok, $sformatf("%s: destination 0 still in state %0d 20000 cycles after tready returned",
                         tag, st));
      if (fail_reason != "") return;

      // a fresh session and more events
      fresh = dc.epoch + 1;
      if (fresh == first) fresh++;
      void'(mark_abandoned(0));
      for (int tries = 0; ; tries++) begin
        session_start(0, fresh, 0, reason);
        if (reason == 0) break;
        bru_log::error($sformatf("%s: start under epoch %0d refused after STATE read DISABLED, reason %0d",
                                 tag, fresh, reason));
        if (reason != BRU_REFUSE_DEST_BUSY || tries >= 20) begin
          need(0, $sformatf("%s: destination 0 could not be enabled again", tag));
          return;
        end
        repeat (200) @(posedge env.ctl.clk);
      end
      released_before = env.sb.dest_frames[0];
      stream_events(0, 0, 4000, 8);
      wait_sources_or_fail(100000);
      if (fail_reason != "") return;
      env.wait_settled(100000, ok);
      need(ok, $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                         env.sb.unacked_total()));
      if (fail_reason != "") return;

      foreach (env.ref_model.order[0][i]) begin
        bru_exp e = env.ref_model.order[0][i];
        if (e.event_no >= 4) new_frames += e.frame_count(env.cfg.payload_size);
      end
      expect_eq($sformatf("%s: frames released by the server of the session under epoch %0d", tag,
                          fresh), env.sb.dest_frames[0] - released_before, new_frames);
      expect_eq($sformatf("%s: server epoch", tag), env.servers[0].epoch, fresh);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      expect_eq($sformatf("%s: SEQ_NEXT of the last session", tag), next, new_frames);
      check_sessions_end(tag);
      check_port_counters();
      check_link_counters();
    endtask
