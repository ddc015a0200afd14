    // SESSIONS BY SOFTWARE
    // A session is ended and started by a commit of the destination row with
    // CTRL (and START_SEQ) written. The models follow a commit only once
    // COMMIT_STATUS has shown that it was accepted.
    task session_end(int d, output int reason);
      bru_dest_cfg dc = env.cfg.dests[d];
      env.regs.wr(BRU_DEST_CTRL + d * BRU_DEST_STRIDE,
                  env.regs.dest_ctrl(dc) & ~BRU_DEST_CTRL_ENABLE_MASK);
      env.regs.commit(BRU_COMMIT_KIND_DEST, d, reason);
      if (reason == 0 && dc.enable) begin
        dc.enable = 0;
        env.sb.end_session(d);
      end
    endtask

    task session_start(int d, bit [7:0] epoch, bit [31:0] start_seq, output int reason);
      bru_dest_cfg dc = env.cfg.dests[d];
      bit [31:0] ctrl = env.regs.dest_ctrl(dc);
      ctrl = (ctrl & ~BRU_DEST_CTRL_EPOCH_MASK) | BRU_DEST_CTRL_ENABLE_MASK |
          (32'(epoch) << BRU_DEST_CTRL_EPOCH_LSB);
      env.regs.wr(BRU_DEST_START_SEQ + d * BRU_DEST_STRIDE, start_seq);
      env.regs.wr(BRU_DEST_CTRL + d * BRU_DEST_STRIDE, ctrl);
      env.regs.commit(BRU_COMMIT_KIND_DEST, d, reason);
      if (reason != 0) return;
      dc.enable = 1;
      dc.epoch = epoch;
      dc.init_seq = start_seq;
      env.servers[d].start_session();
      env.sb.start_session(d);
    endtask

    // Reads STATE of destination d every gap cycles until it reads state,
    // for at most the given cycles
    task poll_state(int d, int state, longint cycles, int gap, output bit ok, output int last);
      int ep;
      bit [31:0] raw;
      longint t0 = bru_cycle();
      ok = 0;
      forever begin
        env.regs.dest_status(d, last, ep, raw);
        if (last == state) begin
          ok = 1;
          return;
        end
        if (bru_cycle() - t0 >= cycles) return;
        repeat (gap) @(posedge env.ctl.clk);
      end
    endtask

    // Events with a fragment cut in an ended session of destination d may be
    // lost with it unless they have arrived whole. The epochs of the ended
    // sessions differ from the current one, so the cut epoch tells them apart.
    function int mark_abandoned(int d);
      int n = 0;
      foreach (env.sb.cut_epoch[key]) begin
        int s = int'(key[71:64]);
        bru_exp e;
        if (s >= 64 || env.cfg.streams[s].dest != d) continue;
        if (env.cfg.dests[d].enable && env.sb.cut_epoch[key] == env.cfg.dests[d].epoch) continue;
        e = env.ref_model.lookup(s, key[63:32]);
        if (e == null || e.done || e.may_lose) continue;
        e.may_lose = 1;
        n++;
      end
      return n;
    endfunction

    // Frames cut for destination d under the given epoch, from the metadata
    // words seen so far
    function int cuts_of(int d, bit [7:0] epoch);
      int n = 0;
      foreach (env.sb.cut_epoch[key]) begin
        int s = int'(key[71:64]);
        if (s < 64 && env.cfg.streams[s].dest == d && env.sb.cut_epoch[key] == epoch) n++;
      end
      return n;
    endfunction

    function int all_cuts_of(int d);
      int n = 0;
      foreach (env.sb.cut_epoch[key]) begin
        int s = int'(key[71:64]);
        if (s < 64 && env.cfg.streams[s].dest == d) n++;
      end
      return n;
    endfunction

    // Every fragment of every closed event of the test's streams was cut, and
    // each one cut in the current session of its destination has arrived.
    // Fragments cut in an ended session may be missing. Counts the events cut
    // in more than one session and the fragments of ended sessions that did
    // not arrive.
    function void check_fragments(string tag, output int resumed, output int lost);
      int p = env.cfg.payload_size;
      resumed = 0;
      lost = 0;
      foreach (used[i]) begin
        int s = used[i];
        int d = env.cfg.streams[s].dest;
        foreach (env.ref_model.order[s][k]) begin
          bru_exp e = env.ref_model.order[s][k];
          bit [7:0] first_epoch;
          bit mixed = 0;
          if (e.dropped || !e.ev.complete) continue;
          for (int f = 0; f < e.frame_count(p); f++) begin
            bit [71:0] key = env.sb.cut_key(s, e.event_no, f * p);
            bit arrived = e.done || e.next_off > f * p;
            if (!env.sb.cut_epoch.exists(key)) begin
              bru_log::error($sformatf("%s: %s fragment at offset %0d was never cut", tag,
                                       e.sprint(), f * p));
              continue;
            end
            if (f == 0) first_epoch = env.sb.cut_epoch[key];
            else if (env.sb.cut_epoch[key] != first_epoch) mixed = 1;
            if (env.cfg.dests[d].enable && env.sb.cut_epoch[key] == env.cfg.dests[d].epoch) begin
              if (!arrived)
                bru_log::error($sformatf(
                    "%s: %s fragment at offset %0d, cut in the current session of destination %0d (epoch %0d), never arrived",
                    tag, e.sprint(), f * p, d, env.cfg.dests[d].epoch));
            end else if (!arrived) lost++;
          end
          if (mixed) resumed++;
        end
      end
    endfunction

    // Every destination of the test ends ACTIVE under the epoch of its last
    // session, with base equal to next, next one past the last frame its
    // server released, and one cut counted per metadata word seen
    task check_sessions_end(string tag);
      int st;
      int ep;
      bit [31:0] raw;
      bit [31:0] base;
      bit [31:0] next;
      bit [63:0] frames;
      for (int d = 0; d < 4; d++) begin
        bru_server srv = env.servers[d];
        bit [31:0] cum;
        if (!env.cfg.dests[d].enable) continue;
        cum = srv.epoch_seen && srv.epoch == env.cfg.dests[d].epoch ? srv.cum :
            env.cfg.dests[d].init_seq;
        env.regs.dest_status(d, st, ep, raw);
        expect_eq($sformatf("%s: dest %0d state", tag, d), st, BRU_DEST_STATE_ACTIVE);
        expect_eq($sformatf("%s: dest %0d epoch", tag, d), ep, env.cfg.dests[d].epoch);
        env.regs.rd(BRU_DEST_SEQ_BASE + d * BRU_DEST_STRIDE, base);
        env.regs.rd(BRU_DEST_SEQ_NEXT + d * BRU_DEST_STRIDE, next);
        env.regs.stat_dest(d, BRU_STAT_DEST_FRAMES_LO_OFFSET, frames);
        expect_eq($sformatf("%s: dest %0d SEQ_NEXT against its server", tag, d), next, cum);
        expect_eq($sformatf("%s: dest %0d SEQ_BASE", tag, d), base, next);
        expect_eq($sformatf("%s: dest %0d FRAMES against the frames cut in all its sessions", tag,
                            d), frames, all_cuts_of(d));
      end
    endtask

    // SESSION CHURN
    // Destinations 0 to 3 on ports 0 and 1, three streams each, with steady
    // traffic, 1% loss of frames and of acks, and tready holds of 300 to
    // 4,000 cycles at random on both ports. At random times software ends the
    // session of a random destination, polls STATE until DISABLED and starts
    // the next session under the next epoch with a random START_SEQ, retrying
    // on DEST_BUSY. Four in ten session ends fall inside a hold of the port
    // and four in ten inside an event of the destination that is partly cut.
    // When first copies of the ended session are still held behind tready,
    // the destination stays DRAINING until the hold ends, so an enabling
    // commit at once must be refused with DEST_BUSY. Other session ends try
    // one at once half of the time.
    //
    // Epochs rise by one per session and repeat within no run, so the cut
    // epoch in each metadata word names the session a fragment was cut in.
    // Every data frame must leave under the epoch of that session, no frame
    // of an ended session may leave once a later session of its destination
    // has started, and each session's server releases its frames once and in
    // order from START_SEQ. An event cut partly in an ended session goes on
    // in the next one from the fragment after the last one cut, and only the
    // fragments cut in ended sessions may be missing at the end.
    bru_epoch_tap churn_tap[2];
    longint churn_hold_until[2];
    int churn_holds;
    int churn_ends;
    int churn_held_ends;
    int churn_early_tries;
    int churn_early_taken;
    int churn_busy;
    int churn_sessions[4];

    function void churn_dest(int d, int p);
      bru_dest_cfg dc = env.cfg.dests[d];
      dc.enable = 1;
      dc.port = p;
      dc.region_fixed = 1;
      dc.region_base = d * 256;
      dc.region_log2 = 8;
      dc.window = 128;
      dc.quota = 128;
      dc.retry_limit = 15;
      dc.loss_backoff = 0;
      dc.loss_dead = 0;
      set_rto(d, 20, 100);
    endfunction

    // First copies of destination d under the given epoch that have left
    function int first_copies_sent(int d, bit [7:0] epoch);
      int n = 0;
      foreach (churn_tap[i])
        foreach (churn_tap[i].notes[k]) begin
          bru_tx_note t = churn_tap[i].notes[k];
          if (t.dest == d && t.epoch == epoch && !t.retx) n++;
        end
      return n;
    endfunction

    task churn_hold_port(int p, longint stop_at);
      while (bru_cycle() < stop_at && fail_reason == "") begin
        int len;
        repeat (bru_urange(3000, 15000)) @(posedge env.ctl.clk);
        len = bru_urange(300, 4000);
        churn_hold_until[p] = bru_cycle() + len;
        env.mac[p].tx_ready_ppm = 0;
        repeat (len) @(posedge env.ctl.clk);
        env.mac[p].tx_ready_ppm = 1000000;
        churn_holds++;
      end
    endtask

    // Ends the session of destination d and starts the next one
    task churn_restart(string tag, int d);
      bru_dest_cfg dc = env.cfg.dests[d];
      int p = dc.port;
      bit [7:0] old_epoch = dc.epoch;
      bit [7:0] epoch = dc.epoch + 1;
      bit [31:0] start_seq = $urandom;
      int reason;
      int st;
      int cut;
      int sent;
      bit held;
      bit ok;
      longint t_end;
      session_end(d, reason);
      if (reason != 0) begin
        bru_log::error($sformatf("%s: commit clearing ENABLE of destination %0d refused, reason %0d",
                                 tag, d, reason));
        need(0, $sformatf("%s: a session end was refused", tag));
        return;
      end
      t_end = bru_cycle();
      churn_ends++;
      cut = cuts_of(d, old_epoch);
      sent = first_copies_sent(d, old_epoch);
      held = churn_hold_until[p] > bru_cycle() + 300 && cut > sent;
      if (held) churn_held_ends++;

      // an enabling commit at once
      if (held || bru_chance(500000)) begin
        void'(mark_abandoned(d));
        churn_early_tries++;
        session_start(d, epoch, start_seq, reason);
        if (reason == BRU_REFUSE_DEST_BUSY) churn_busy++;
        else if (reason == 0) begin
          churn_early_taken++;
          churn_sessions[d]++;
          if (held)
            bru_log::error($sformatf(
                "%s: destination %0d took an enabling commit %0d cycles after its session of epoch %0d ended, while %0d of the %0d frames cut in it had not left behind the tready hold of port %0d (until cycle %0d)",
                tag, d, bru_cycle() - t_end, old_epoch, cut - sent, cut, p, churn_hold_until[p]));
          return;
        end else begin
          bru_log::error($sformatf("%s: enabling commit of destination %0d refused, reason %0d",
                                   tag, d, reason));
          need(0, $sformatf("%s: an enabling commit was refused other than with DEST_BUSY", tag));
          return;
        end
      end

      // drain watchdog: the longest hold and a few thousand cycles
      poll_state(d, BRU_DEST_STATE_DISABLED, 30000, 100, ok, st);
      if (!ok) begin
        need(0, $sformatf(
             "%s: destination %0d still in state %0d 30000 cycles after its session of epoch %0d ended",
             tag, d, st, old_epoch));
        return;
      end
      repeat (bru_urange(0, 500)) @(posedge env.ctl.clk);
      void'(mark_abandoned(d));
      for (int tries = 0; ; tries++) begin
        session_start(d, epoch, start_seq, reason);
        if (reason == 0) break;
        if (reason == BRU_REFUSE_DEST_BUSY)
          bru_log::error($sformatf(
              "%s: enabling commit of destination %0d refused with DEST_BUSY after STATE read DISABLED",
              tag, d));
        else
          bru_log::error($sformatf("%s: enabling commit of destination %0d refused, reason %0d", tag,
                                   d, reason));
        if (reason != BRU_REFUSE_DEST_BUSY || tries >= 20) begin
          need(0, $sformatf("%s: destination %0d could not be enabled again", tag, d));
          return;
        end
        repeat (200) @(posedge env.ctl.clk);
      end
      churn_sessions[d]++;
    endtask

    // A stream of destination d is inside an event of which at least one
    // fragment is surely cut and more is still to come
    function bit mid_event(int d);
      foreach (used[i]) begin
        int s = used[i];
        bru_link_source src = env.src[s/16];
        if (env.cfg.streams[s].dest == d && src.cur[s%16] != null &&
            src.pos[s%16] > 3 * env.cfg.payload_size && src.pos[s%16] < src.cur[s%16].length - 256)
          return 1;
      end
      return 0;
    endfunction

    task churn_software(string tag, longint stop_at);
      while (bru_cycle() < stop_at && fail_reason == "") begin
        int d;
        int p;
        int how = bru_urange(0, 9);
        longint t0;
        repeat (bru_urange(3000, 15000)) @(posedge env.ctl.clk);
        d = bru_urange(0, 3);
        p = env.cfg.dests[d].port;
        t0 = bru_cycle();
        // four in ten session ends fall inside a hold of the port, four in
        // ten inside an event that is partly cut
        if (how < 4) begin
          while (churn_hold_until[p] < bru_cycle() + 1600 && bru_cycle() - t0 < 40000)
            @(posedge env.ctl.clk);
          repeat (bru_urange(300, 1100)) @(posedge env.ctl.clk);
        end else if (how < 8) begin
          while (!mid_event(d) && bru_cycle() - t0 < 40000) @(posedge env.ctl.clk);
        end
        churn_restart(tag, d);
      end
    endtask

    task t_session_churn();
      string tag = "session_churn";
      longint stop_at;
      bit ok;
      int resumed;
      int lost;
      int abandoned = 0;
      for (int d = 0; d < 4; d++) churn_dest(d, d % 2);
      used.delete();
      for (int i = 0; i < 12; i++) begin
        int s = spread_stream(i);
        used.push_back(s);
        env.cfg.streams[s].enable = 1;
        env.cfg.streams[s].dest = i % 4;
      end
      env.attach_servers();
      // frames of the session before reach the server after the next start
      for (int d = 0; d < 4; d++) env.servers[d].prev_epoch_ok = 1;
      set_loss(10000, 10000);
      env.sb.log_cuts = 1;
      env.sb.resume_ok = 1;
      env.sb.time_slack_us = 20;
      foreach (churn_tap[p]) begin
        churn_tap[p] = new(env.mac[p]);
        env.mac[p].sinks.push_back(churn_tap[p]);
        churn_hold_until[p] = 0;
      end
      start_block();
      for (int d = 0; d < 4; d++) churn_sessions[d] = 1;

      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        stream_events(used[i], 0, 8000, 1000000, 8000);
        g.jitter = 4000;
      end
      stop_at = bru_cycle() + 250000;
      fork
        churn_hold_port(0, stop_at);
        churn_hold_port(1, stop_at);
        churn_software(tag, stop_at);
      join
      env.mac[0].tx_ready_ppm = 1000000;
      env.mac[1].tx_ready_ppm = 1000000;
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.count = 0;
      end
      wait_sources_or_fail(100000);
      set_loss(0, 0);
      if (fail_reason != "") return;
      for (int d = 0; d < 4; d++) void'(mark_abandoned(d));
      foreach (used[i])
        foreach (env.ref_model.order[used[i]][k]) if (env.ref_model.order[used[i]][k].may_lose) abandoned++;
      env.wait_settled(150000, ok);
      need(ok, $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                         env.sb.unacked_total()));
      if (fail_reason != "") return;

      check_fragments(tag, resumed, lost);
      check_sessions_end(tag);
      check_port_counters();
      check_link_counters();
      $display("%s: %0d sessions (%0d, %0d, %0d, %0d per destination), %0d ended, %0d of them with first copies held behind tready; %0d enabling commits at once, %0d taken and %0d refused with DEST_BUSY; %0d holds",
               tag, churn_sessions[0] + churn_sessions[1] + churn_sessions[2] + churn_sessions[3],
               churn_sessions[0], churn_sessions[1], churn_sessions[2], churn_sessions[3],
               churn_ends, churn_held_ends, churn_early_tries, churn_early_taken, churn_busy,
               churn_holds);
      $display("%s: %0d events with a fragment cut in an ended session, %0d fragments of ended sessions missing, %0d events cut in more than one session; %0d frames and %0d acks lost",
               tag, abandoned, lost, resumed,
               env.net[0].lost + env.net[1].lost, env.net[0].acks_lost + env.net[1].acks_lost);
      need(churn_ends >= 8, $sformatf("%s: only %0d sessions ended, the test did not reach its case",
                                      tag, churn_ends));
      need(churn_held_ends > 0, $sformatf(
           "%s: no session ended with first copies held behind tready, the test did not reach its case",
           tag));
      need(resumed > 0, $sformatf(
           "%s: no event was cut in two sessions, the test did not reach its case", tag));
    endtask
