    // SESSIONS ENDED WHILE FRAMES WAIT
    // Destination 0 on port 0 with its static server and stream 0 bound to
    // it, the row otherwise at its reset values. The tap keeps every data
    // frame of port 0 with the event it carries.
    bru_epoch_tap ss_tap;
    bit           ss_first_events[bit [31:0]];  // events of stream 0 cut in the first session
    bit           ss_ended_events[bit [31:0]];  // events of stream 0 cut before the last session

    function void ss_setup();
      used.delete();
      used.push_back(0);
      env.cfg.ports[0].retx_share = -1;
      env.cfg.dests[0].enable = 1;
      env.cfg.dests[0].port = 0;
      env.cfg.dests[0].window = 512;
      env.cfg.dests[0].quota = 512;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
      // the server learns each session from its epoch
      env.servers[0].keep_state = 1;
      env.servers[0].prev_epoch_ok = 1;
      env.sb.log_cuts = 1;
      env.sb.stale_first_ok = 1;
      env.sb.stale_cut_ok = 1;
      env.src[0].idle_ppm = 0;
      ss_tap = new(env.mac[0]);
      env.mac[0].sinks.push_back(ss_tap);
    endfunction

    // Polls DEST.STATUS of destination 0 until it reads DISABLED or the
    // cycles pass; state is the last value read
    task ss_poll_disabled(longint cycles, output int state);
      int ep;
      bit [31:0] raw;
      longint t0 = bru_cycle();
      do begin
        env.regs.dest_status(0, state, ep, raw);
      end while (state != BRU_DEST_STATE_DISABLED && bru_cycle() - t0 < cycles);
    endtask

    // Waits until port 0 has offered no frame for 100 cycles and the network
    // carries nothing
    task ss_wait_port_idle(longint cycles, output bit ok);
      longint t0 = bru_cycle();
      int quiet = 0;
      while (quiet < 100 && bru_cycle() - t0 < cycles) begin
        @(posedge env.ctl.clk);
        if (env.mac_vif[0].tx_tvalid === 1'b1 || env.mac[0].tx_frame.size() != 0 || env.net[0].busy())
          quiet = 0;
        else quiet++;
      end
      ok = quiet >= 100;
    endtask

    // Events of stream 0 with a fragment cut so far, from the metadata words
    // the block wrote: under the first session's epoch, and under any epoch
    function void ss_note_cut_events(bit [7:0] first_epoch);
      ss_first_events.delete();
      ss_ended_events.delete();
      foreach (env.sb.cut_epoch[key])
        if (key[71:64] == 0) begin
          ss_ended_events[key[63:32]] = 1;
          if (env.sb.cut_epoch[key] == first_epoch) ss_first_events[key[63:32]] = 1;
        end
    endfunction

    // Data frames of destination 0 on the wire under the given epoch that
    // began after the given cycle, first copies and resends apart
    function void ss_sent_after(bit [7:0] epoch, longint after, output int first_copies,
                                output int resends);
      first_copies = 0;
      resends = 0;
      foreach (ss_tap.notes[i]) begin
        bru_tx_note n = ss_tap.notes[i];
        if (n.dest != 0 || n.epoch != epoch || n.start <= after) continue;
        if (n.retx) resends++;
        else first_copies++;
      end
    endfunction

    // Events of ended sessions that have not arrived may be lost with them
    function int ss_lose_ended_events();
      int lost = 0;
      foreach (ss_ended_events[no]) begin
        bru_exp e = env.ref_model.lookup(0, no);
        if (e == null || e.done || e.may_lose) continue;
        e.may_lose = 1;
        lost++;
      end
      return lost;
    endfunction

    // No frame carrying data cut in the first session leaves under any other
    // epoch
    function void ss_check_old_data(string tag, bit [7:0] first_epoch);
      foreach (ss_tap.notes[i]) begin
        bru_tx_note n = ss_tap.notes[i];
        string kind = n.retx ? "resend" : "first copy";
        if (n.dest != 0 || n.stream != 0 || !ss_first_events.exists(n.event_no)) continue;
        if (n.epoch != first_epoch)
          bru_log::error($sformatf(
              "%s: port 0 TX at cycle %0d: stream 0 event %0d offset %0d, cut in the first session under epoch %0d, left as seq %0h (%s) under epoch %0d",
              tag, n.start, n.event_no, n.offset, first_epoch, n.seq, kind, n.epoch));
      end
    endfunction

    // Enables destination 0 under the given epoch as software would, trying
    // again while the commit is refused with DEST_BUSY
    task ss_enable_again(string tag, bit [7:0] epoch, output bit ok);
      int reason;
      int st;
      int ep;
      bit [31:0] raw;
      int tries = 0;
      ok = 0;
      do begin
        if (tries != 0) repeat (500) @(posedge env.ctl.clk);
        env.try_enable_dest(0, epoch, reason);
        tries++;
      end while (reason == BRU_REFUSE_DEST_BUSY && tries < 40);
      if (reason != 0) begin
        bru_log::error($sformatf("%s: enable under epoch %0d refused %0d times, last reason %0d",
                                 tag, epoch, tries, reason));
        return;
      end
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: state after the last enable", tag), st, BRU_DEST_STATE_ACTIVE);
      expect_eq($sformatf("%s: epoch after the last enable", tag), ep, epoch);
      $display("%s: destination 0 enabled under epoch %0d at cycle %0d after %0d commits", tag,
               epoch, bru_cycle(), tries);
      ok = st == BRU_DEST_STATE_ACTIVE;
    endtask

    // The last session: its first frame carries START_SEQ, every event of
    // stream 0 not cut before it arrives, and its server took each of their
    // frames once and in order from START_SEQ
    task ss_check_last_session(string tag, bit [7:0] last_epoch, int notes_from,
                               longint released_from);
      bit [31:0] seq0 = env.cfg.dests[0].init_seq;
      int frames = 0;
      int copies[bit [31:0]];
      bit first = 1;
      bit [31:0] base;
      bit [31:0] next;
      foreach (env.ref_model.order[0][i]) begin
        bru_exp e = env.ref_model.order[0][i];
        if (ss_ended_events.exists(e.event_no)) continue;
        frames += e.frame_count(env.cfg.payload_size);
        if (!e.done)
          bru_log::error($sformatf("%s: %s of the last session did not arrive", tag, e.sprint()));
      end
      for (int i = notes_from; i < ss_tap.notes.size(); i++) begin
        bru_tx_note n = ss_tap.notes[i];
        string kind = n.retx ? "resend" : "first copy";
        if (n.dest != 0 || n.epoch != last_epoch) continue;
        if (first && (n.seq != seq0 || n.retx))
          bru_log::error($sformatf(
              "%s: first frame of the last session at cycle %0d is seq %0h (%s), START_SEQ is %0h",
              tag, n.start, n.seq, kind, seq0));
        first = 0;
        if (n.retx) continue;
        if (copies.exists(n.seq)) copies[n.seq]++;
        else copies[n.seq] = 1;
      end
      for (int k = 0; k < frames; k++)
        if (!copies.exists(seq0 + k) || copies[seq0+k] != 1)
          bru_log::error($sformatf("%s: seq %0h of the last session left as a first copy %0d times",
                                   tag, seq0 + k, copies.exists(seq0 + k) ? copies[seq0+k] : 0));
      expect_eq($sformatf("%s: first copies of the last session", tag), copies.size(), frames);
      expect_eq($sformatf("%s: server epoch", tag), env.servers[0].epoch, last_epoch);
      expect_eq($sformatf("%s: frames the server released in the last session", tag),
                env.servers[0].released - released_from, frames);
      expect_eq($sformatf("%s: server cumulative point", tag), env.servers[0].cum, seq0 + frames);
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      expect_eq($sformatf("%s: SEQ_NEXT", tag), next, seq0 + frames);
      expect_eq($sformatf("%s: SEQ_BASE", tag), base, next);
      $display("%s: last session of epoch %0d took %0d frames from seq %0h, its server released %0d",
               tag, last_epoch, frames, seq0, env.servers[0].released - released_from);
    endtask

    // SESSION STARTS WHILE FIRST COPIES WAIT
    // Four 1,400-byte events on stream 0, tready of port 0 low 300 cycles
    // later, and 400 cycles after that the row committed with ENABLE clear
    // and then with ENABLE set under a new epoch, starts times in a row. The
    // epochs step from the first session's by 1 + (k mod 255), so the last
    // of 256 starts is one past it. Each commit's outcome is read back. A
    // refused enable must be DEST_BUSY while the destination is DRAINING.
    // Then tready returns, the destination ends up DISABLED and is enabled
    // again under a fresh epoch, and six more events are sent. No data cut
    // in the first session may leave under another epoch, and the last
    // session's server must take its frames once and in order from
    // START_SEQ.
    task session_starts_run(string tag, int starts);
      bit ok;
      int reason;
      int st;
      int ep;
      int st_before;
      int first_copies;
      int resends;
      int queued;
      int lost;
      int dis_refused = 0;
      int en_accepted = 0;
      int en_busy = 0;
      int en_other = 0;
      int st_low;
      int st_high;
      bit [31:0] raw;
      bit [7:0] first_epoch;
      bit [7:0] last_epoch;
      bit [63:0] frames;
      longint t0;
      longint t_end = -1;
      longint t_high;
      longint released_from;
      longint offered;
      longint t_low;
      int notes_from;
      ss_setup();
      start_block();
      first_epoch = env.cfg.dests[0].epoch;
      last_epoch = 8'(first_epoch + 2);

      // first session, port held
      stream_events(0, 1400, 1400, 4);
      t0 = bru_cycle();
      repeat (300) @(posedge env.ctl.clk);
      env.mac[0].tx_ready_ppm = 0;
      t_low = bru_cycle();
      offered = env.mac[0].tx_stall_cycles;
      ss_sent_after(first_epoch, -1, first_copies, resends);
      $display("%s: four events from cycle %0d, tready low at cycle %0d after %0d first copies",
               tag, t0, bru_cycle(), first_copies);
      repeat (400) @(posedge env.ctl.clk);

      // session ends and starts
      for (int k = 0; k < starts; k++) begin
        bit [7:0] epoch = 8'(first_epoch + 1 + (k % 255));
        env.try_disable_dest(0, reason);
        if (k == 0) t_end = bru_cycle();
        if (reason != 0) begin
          dis_refused++;
          bru_log::error($sformatf("%s: commit %0d with ENABLE clear refused, reason %0d", tag, k,
                                   reason));
        end
        ss_poll_disabled(200, st_before);
        env.try_enable_dest(0, epoch, reason);
        if (reason == 0) begin
          en_accepted++;
          if (st_before != BRU_DEST_STATE_DISABLED)
            bru_log::error($sformatf("%s: enable %0d under epoch %0d accepted in state %0d", tag,
                                     k, epoch, st_before));
          env.regs.dest_status(0, st, ep, raw);
          if (st != BRU_DEST_STATE_ACTIVE || ep != epoch)
            bru_log::error($sformatf(
                "%s: enable %0d under epoch %0d accepted, then state %0d epoch %0d", tag, k, epoch,
                st, ep));
        end else if (reason == BRU_REFUSE_DEST_BUSY) begin
          en_busy++;
          if (st_before != BRU_DEST_STATE_DRAINING)
            bru_log::error($sformatf(
                "%s: enable %0d under epoch %0d refused with DEST_BUSY in state %0d", tag, k,
                epoch, st_before));
        end else begin
          en_other++;
          bru_log::error($sformatf("%s: enable %0d under epoch %0d refused, reason %0d", tag, k,
                                   epoch, reason));
        end
      end
      env.regs.dest_status(0, st_low, ep, raw);
      ss_note_cut_events(first_epoch);
      ss_sent_after(first_epoch, -1, first_copies, resends);
      queued = 0;
      foreach (env.sb.cut_epoch[key]) if (env.sb.cut_epoch[key] == first_epoch) queued++;
      queued -= first_copies;
      $display("%s: %0d session starts from cycle %0d to %0d (%0d cycles into the tready stall); ENABLE clear: %0d accepted, %0d refused; ENABLE set: %0d accepted, %0d refused with DEST_BUSY, %0d refused otherwise; state %0d epoch %0d",
               tag, starts, t_end, bru_cycle(), bru_cycle() - t0 - 300, starts - dis_refused,
               dis_refused, en_accepted, en_busy, en_other, st_low, ep);
      $display("%s: the first session under epoch %0d cut %0d events, %0d of its first copies still queued",
               tag, first_epoch, ss_first_events.size(), queued);
      need(queued > 0, $sformatf(
           "%s: no first copy of the first session was queued, the test did not reach its case", tag));
      lost = ss_lose_ended_events();

      // port released; a frame stamped before the stall may leave with an old time field
      env.sb.time_slack_us = int'((bru_cycle() - t0) / env.sb.cycles_per_us) + 10;
      env.mac[0].tx_ready_ppm = 1000000;
      t_high = bru_cycle();
      $display("%s: tready low for %0d cycles, tvalid high in %0d of them", tag, t_high - t_low,
               env.mac[0].tx_stall_cycles - offered);
      repeat (2000) @(posedge env.ctl.clk);
      env.regs.dest_status(0, st_high, ep, raw);
      ss_sent_after(first_epoch, t_end, first_copies, resends);
      $display("%s: tready back at cycle %0d; 2,000 cycles later state %0d epoch %0d, %0d first copies and %0d resends under epoch %0d began after the session ended",
               tag, t_high, st_high, ep, first_copies, resends, first_epoch);
      if (env.cfg.dests[0].enable) begin
        $display("%s: the last session start was accepted, so it is ended too", tag);
        env.try_disable_dest(0, reason);
        if (reason != 0)
          bru_log::error($sformatf("%s: commit with ENABLE clear refused, reason %0d", tag, reason));
      end
      wait_state(0, BRU_DEST_STATE_DISABLED, 20000, ok);
      need(ok, $sformatf("%s: destination 0 did not drain to DISABLED after tready returned", tag));
      if (fail_reason != "") return;
      ss_wait_port_idle(20000, ok);
      need(ok, $sformatf("%s: port 0 still sends after destination 0 read DISABLED", tag));
      if (fail_reason != "") return;
      env.sb.time_slack_us = 10;
      ss_note_cut_events(first_epoch);
      lost += ss_lose_ended_events();

      // last session
      released_from = env.servers[0].released;
      notes_from = ss_tap.notes.size();
      ss_enable_again(tag, last_epoch, ok);
      need(ok, $sformatf("%s: destination 0 could not be enabled again", tag));
      if (fail_reason != "") return;
      stream_events(0, 1400, 1400, 6);
      wait_sources_or_fail(100000);
      if (fail_reason != "") return;
      env.wait_settled(100000, ok);
      need(ok, $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                         env.sb.unacked_total()));

      $display("%s: %0d events of the first session lost with it; the server saw %0d frames of an older epoch",
               tag, lost, env.servers[0].old_epoch);
      ss_check_old_data(tag, first_epoch);
      ss_check_last_session(tag, last_epoch, notes_from, released_from);
      env.regs.stat_dest(0, BRU_STAT_DEST_FRAMES_LO_OFFSET, frames);
      expect_eq($sformatf("%s: FRAMES against the frames cut in every session", tag), frames,
                env.sb.cut_epoch.size());
      check_link_counters();
      check_port_counters();
    endtask

    task t_session_starts_held();
      session_starts_run("session_starts_held", 256);
    endtask

    task t_session_starts_held_one();
      session_starts_run("session_starts_held_one", 1);
    endtask

    // RESEND HELD ACROSS THE END OF A SESSION
    // With 64 cycles per us and a fixed 20 us timeout, four 1,400-byte events
    // go out and the first copy of frame 1 is lost. Every DRAM read takes
    // 1,000 cycles. tready of port 0 goes low at the AR of frame 1's resend.
    // With read_in_flight the session ends at once, while that read is out.
    // Otherwise a fifth event is cut first, so that its first copy waits at
    // the head of the port, and the session ends once the read has returned,
    // so that the resend waits behind it. tready returns 4,000 cycles after
    // the AR. The resend never leaves, the destination drains to DISABLED once
    // tready is back, and a new session under the next epoch takes four more
    // events from START_SEQ.
    task session_resend_run(string tag, bit read_in_flight);
      bit ok;
      int reason;
      int st;
      int ep;
      int st_low;
      int first_copies;
      int resends;
      int lost;
      int probe_at = -1;
      bit [31:0] raw;
      bit [7:0] first_epoch;
      longint t0;
      longint t_ar;
      longint t_end;
      longint t_high;
      longint t_disabled;
      longint released_from;
      longint offered;
      int notes_from;
      ss_setup();
      env.cfg.cycles_per_us = 64;
      set_rto(0, 20, 20);
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].loss_dead = 0;
      env.net[0].drop_first[{8'd0, 32'd1}] = 1;
      env.dram.r_lat_min = 1000;
      env.dram.r_lat_max = 1000;
      env.sb.probe = 1;
      env.sb.time_slack_us = 8;
      start_block();
      first_epoch = env.cfg.dests[0].epoch;

      // frame 1 lost, its resend read issued
      stream_events(0, 1400, 1400, 4);
      t0 = bru_cycle();
      while (probe_at < 0 && bru_cycle() - t0 < 40 * env.cfg.cycles_per_us) begin
        @(posedge env.ctl.clk);
        foreach (env.sb.rd_probe[i])
          if (env.sb.rd_probe[i].dest == 0 && env.sb.rd_probe[i].seq == 1) probe_at = i;
      end
      need(probe_at >= 0, $sformatf("%s: no read of frame 1 within 40 us", tag));
      if (fail_reason != "") return;
      env.mac[0].tx_ready_ppm = 0;
      offered = env.mac[0].tx_stall_cycles;
      t_ar = env.sb.rd_probe[probe_at].ar;
      need(env.sb.tx_retx[0] == 0, $sformatf(
           "%s: a resend left before tready went low, the test did not reach its case", tag));
      if (!read_in_flight) begin
        stream_events(0, 1400, 1400, 1);
        while (env.sb.rd_probe[probe_at].rlast < 0 && bru_cycle() - t_ar < 3000)
          @(posedge env.ctl.clk);
        repeat (100) @(posedge env.ctl.clk);
        need(env.mac_vif[0].tx_tvalid === 1'b1, $sformatf(
             "%s: no frame waits at the head of port 0, the test did not reach its case", tag));
      end

      // end of the session
      env.try_disable_dest(0, reason);
      t_end = bru_cycle();
      if (reason != 0)
        bru_log::error($sformatf("%s: commit with ENABLE clear refused, reason %0d", tag, reason));
      $display("%s: read of frame 1 issued at cycle %0d, session ended at cycle %0d with the read %s",
               tag, t_ar, t_end,
               env.sb.rd_probe[probe_at].rlast < 0 ? "in flight" :
               $sformatf("returned at cycle %0d", env.sb.rd_probe[probe_at].rlast));
      if (read_in_flight)
        need(env.sb.rd_probe[probe_at].rlast < 0, $sformatf(
             "%s: the read of frame 1 returned before the session ended, the test did not reach its case",
             tag));
      while (bru_cycle() < t_ar + 4000) @(posedge env.ctl.clk);
      env.regs.dest_status(0, st_low, ep, raw);
      need(env.sb.rd_probe[probe_at].rlast >= 0, $sformatf(
           "%s: the read of frame 1 did not return while tready was low", tag));

      // port released
      env.sb.time_slack_us = int'((bru_cycle() - t0) / env.sb.cycles_per_us) + 8;
      env.mac[0].tx_ready_ppm = 1000000;
      t_high = bru_cycle();
      $display("%s: tready low from the AR for %0d cycles, tvalid high in %0d of them", tag,
               t_high - t_ar, env.mac[0].tx_stall_cycles - offered);
      wait_state(0, BRU_DEST_STATE_DISABLED, 4000, ok);
      t_disabled = bru_cycle();
      need(ok, $sformatf("%s: destination 0 did not drain to DISABLED within 4,000 cycles of tready's return", tag));
      if (fail_reason != "") return;
      ss_wait_port_idle(20000, ok);
      need(ok, $sformatf("%s: port 0 still sends after destination 0 read DISABLED", tag));
      if (fail_reason != "") return;
      env.sb.time_slack_us = 8;
      ss_sent_after(first_epoch, t_end, first_copies, resends);
      $display("%s: state %0d before tready returned at cycle %0d, DISABLED read by cycle %0d; %0d first copies and %0d resends of the ended session began after it ended",
               tag, st_low, t_high, t_disabled, first_copies, resends);
      if (resends != 0)
        bru_log::error($sformatf("%s: %0d resends of the ended session left after it ended", tag,
                                 resends));
      foreach (ss_tap.notes[i])
        if (ss_tap.notes[i].dest == 0 && ss_tap.notes[i].epoch != first_epoch)
          bru_log::error($sformatf("%s: port 0 TX at cycle %0d: seq %0h under epoch %0d st_before a new session started",
                                   tag, ss_tap.notes[i].start, ss_tap.notes[i].seq,
                                   ss_tap.notes[i].epoch));
      ss_note_cut_events(first_epoch);
      lost = ss_lose_ended_events();

      // next session
      released_from = env.servers[0].released;
      notes_from = ss_tap.notes.size();
      ss_enable_again(tag, 8'(first_epoch + 1), ok);
      need(ok, $sformatf("%s: destination 0 could not be enabled again", tag));
      if (fail_reason != "") return;
      stream_events(0, 1400, 1400, 4);
      wait_sources_or_fail(100000);
      if (fail_reason != "") return;
      env.wait_settled(100000, ok);
      need(ok, $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                         env.sb.unacked_total()));
      $display("%s: %0d events of the ended session lost with it", tag, lost);
      ss_check_last_session(tag, 8'(first_epoch + 1), notes_from, released_from);
      check_link_counters();
      check_port_counters();
    endtask

    task t_session_resend_inflight();
      session_resend_run("session_resend_inflight", 1);
    endtask

    task t_session_resend_queued();
      session_resend_run("session_resend_queued", 0);
    endtask
