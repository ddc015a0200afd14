    // READS GIVEN UP AFTER THE END OF A SESSION
    // PAYLOAD_SIZE 64, the four ports at 25 Gb/s, one stream per
    // destination, LOSS_BACKOFF and LOSS_DEAD 0, silent servers, RTO fixed at
    // 50,000 us unless given, WINDOW.LIMIT and QUOTA equal to the region.
    //
    // Destinations 0 to 7 fill their windows, 16,256 frames in all: 0 on
    // port 0 (region 0/12, RETRY_LIMIT 0, RTO 300 us, no standby), 1 and 2 on
    // ports 1 and 2 (4096/12, 8192/12), 3 to 7 on port 3 (12288/11 down to
    // 16128/7). Port 1 is then held (tready low) and destination 9 (16320/6)
    // gets 48 frames of events and is ended 12 us later, so it stays
    // DRAINING behind its queued first copies; the same follows for
    // destination 10 on the held port 2 with the same region. Destination 8
    // (16256/6, window and quota 62) fills up, which leaves two slots free.
    //
    // Destination 11 (16320/6 on port 3, window and quota 2, RTO 30 us) gets
    // one 128-byte event, frames 0 and 1, whose first copies are lost. Every
    // read of them fails 40 cycles after its AR, and the fourth attempt of
    // each is held. With both held and destination 0 halted at its first
    // expiry, destination 11 is ended, a second 128-byte event waits in
    // staging, and destination 0 is restarted, so that the tracker walks its
    // replay mark over 4,096 entries. Once the epoch of destination 0 has
    // stepped the held reads fail, 20 cycles apart, and are given up.
    // Destination 11 is enabled again under a new epoch with START_SEQ 0 as
    // soon as it reads DISABLED. Its staged event becomes frames 0 and 1 of
    // the new session in the two free slots, and the first copy of frame 1 is
    // lost. The give-ups belong to the ended session, so frame 1 must be
    // resent from its copy and delivered, and destination 11 must stay ACTIVE.
    localparam int NC_DESTS = 12;
    localparam int NC_RTO_LONG = 50000;

    function bit [39:0] nc_key(int d, bit [31:0] seq);
      return {8'(d), seq};
    endfunction

    // Slot whose latest metadata word names frame seq of destination d cut
    // under the given epoch, or -1
    function int nc_slot(int d, bit [31:0] seq, bit [7:0] epoch);
      foreach (env.sb.slots[n]) begin
        bru_slot_st st = env.sb.slots[n];
        if (st.has_frame && st.dest == d && st.seq == seq && st.epoch == epoch) return n;
      end
      return -1;
    endfunction

    function int nc_slots_of(int d);
      int k = 0;
      foreach (env.sb.slots[n]) if (env.sb.slots[n].has_frame && env.sb.slots[n].dest == d) k++;
      return k;
    endfunction

    function int nc_slots_written();
      int k = 0;
      foreach (env.sb.slots[n]) if (env.sb.slots[n].has_frame) k++;
      return k;
    endfunction

    function bit nc_source_idle(int s);
      return env.src[s/16].cur[s%16] == null && env.src[s/16].gen[s%16].count == 0;
    endfunction

    task nc_wait_source(int s, longint cycles, output bit ok);
      longint t0 = bru_cycle();
      while (!nc_source_idle(s) && bru_cycle() - t0 < cycles) @(posedge env.ctl.clk);
      ok = nc_source_idle(s);
    endtask

    // Frames of destination d sent on port p from cycle from on, first copies
    // or retransmissions
    function int nc_sent(int p, int d, bit [31:0] seq, bit retx, longint from);
      int k = 0;
      foreach (env.sb.tx_probe[p][i]) begin
        bru_tx_probe t = env.sb.tx_probe[p][i];
        if (t.start >= from && t.dest == d && t.seq == seq && t.retx == retx) k++;
      end
      return k;
    endfunction

    task t_session_end_read_giveup();
      string tag = "session_end_read_giveup";
      int base_of[NC_DESTS] = '{0, 4096, 8192, 12288, 14336, 15360, 15872, 16128, 16256, 16320, 16320,
                                16320};
      int log2_of[NC_DESTS] = '{12, 12, 12, 11, 10, 9, 8, 7, 6, 6, 6, 6};
      int port_of[NC_DESTS] = '{0, 1, 2, 3, 3, 3, 3, 3, 3, 1, 2, 3};
      int strm[NC_DESTS];
      int in_flight = 0;
      int queued[NC_DESTS];
      int reason;
      int st;
      int ep;
      int ep0;
      int n;
      int written;
      int old_slot[2];
      int new_slot[2];
      int resends;
      bit ok;
      bit full;
      bit [31:0] raw;
      bit [31:0] v;
      bit [31:0] base;
      bit [31:0] next;
      bit [63:0] c;
      bit [39:0] key[2];
      bit [7:0] old_epoch;
      bit [7:0] new_epoch;
      bru_dest_cfg dc;
      bru_exp staged;
      longint t0;
      longint first0 = -1;
      longint halted_at;
      longint end_at;
      longint restart_at;
      longint stepped_at;
      longint given_up_at;
      longint disabled_at;
      longint start_at;
      longint copies_at;

      // SETTINGS
      used.delete();
      for (int d = 0; d < NC_DESTS; d++) begin
        dc = env.cfg.dests[d];
        dc.enable = d < 8;
        dc.port = port_of[d];
        dc.region_fixed = 1;
        dc.region_base = base_of[d];
        dc.region_log2 = log2_of[d];
        dc.window = 1 << log2_of[d];
        dc.quota = dc.window;
        dc.standby_valid = 0;
        dc.loss_backoff = 0;
        dc.loss_dead = 0;
        set_rto(d, NC_RTO_LONG, NC_RTO_LONG);
        strm[d] = spread_stream(d);
        used.push_back(strm[d]);
        env.cfg.streams[strm[d]].enable = 1;
        env.cfg.streams[strm[d]].dest = d;
      end
      env.cfg.dests[0].retry_limit = 0;
      set_rto(0, 300, 300);
      env.cfg.dests[8].window = 62;
      env.cfg.dests[8].quota = 62;
      env.cfg.dests[11].window = 2;
      env.cfg.dests[11].quota = 2;
      set_rto(11, 30, 30);
      env.attach_servers();
      env.sb.log_cuts = 1;
      env.sb.probe = 1;
      key[0] = nc_key(11, 0);
      key[1] = nc_key(11, 1);
      env.reset(20);
      env.cfg.payload_size = 64;
      env.bring_up();
      foreach (env.servers[d]) env.servers[d].silent = 1;
      // only destination 11 must deliver its events
      for (int d = 0; d < NC_DESTS - 1; d++) env.sb.excused[d] = 1;

      // 1. WINDOWS OF DESTINATIONS 0 TO 7 FULL
      for (int d = 0; d < 8; d++) stream_events(strm[d], 2048, 2048, env.cfg.dests[d].window / 32);
      t0 = bru_cycle();
      do begin
        repeat (500) @(posedge env.ctl.clk);
        full = 1;
        for (int d = 0; d < 8; d++) if (env.sb.dest_tx[d] < env.cfg.dests[d].window) full = 0;
      end while (!full && bru_cycle() - t0 < 200000);
      if (!full) begin
        string counts = "";
        for (int d = 0; d < 8; d++)
          counts = {counts, $sformatf(" %0d/%0d", env.sb.dest_tx[d], env.cfg.dests[d].window)};
        need(0, $sformatf("%s: the windows of destinations 0 to 7 were not filled within 200,000 cycles (frames sent against the window:%s)",
                          tag, counts));
        return;
      end
      for (int d = 0; d < 8; d++) in_flight += env.sb.dest_tx[d];
      foreach (env.sb.tx_probe[0][i])
        if (first0 < 0 && env.sb.tx_probe[0][i].dest == 0) first0 = env.sb.tx_probe[0][i].start;
      $display("%s: windows of destinations 0 to 7 full at cycle %0d, %0d frames in flight, the first frame of destination 0 left at cycle %0d",
               tag, bru_cycle(), in_flight, first0);

      // 2. DESTINATIONS 9 AND 10 DRAINING BEHIND HELD PORTS
      for (int d = 9; d <= 10; d++) begin
        int p = env.cfg.dests[d].port;
        env.mac[p].tx_ready_ppm = 0;
        env.enable_dest(d);
        stream_events(strm[d], 1024, 1024, 3);
        nc_wait_source(strm[d], 20000, ok);
        need(ok, $sformatf("%s: the 48 frames of events of destination %0d were not taken in", tag, d));
        if (fail_reason != "") return;
        repeat (12 * env.cfg.cycles_per_us) @(posedge env.ctl.clk);
        session_end(d, reason);
        need(reason == 0, $sformatf("%s: the commit that ends destination %0d was refused, reason %0d",
                                    tag, d, reason));
        if (fail_reason != "") return;
        poll_state(d, BRU_DEST_STATE_DRAINING, 400, 4, ok, st);
        need(ok, $sformatf(
             "%s: destination %0d reads state %0d after its session ended with its first copies held behind the low tready of port %0d, not DRAINING",
             tag, d, st, p));
        if (fail_reason != "") return;
        queued[d] = nc_slots_of(d) - int'(env.sb.dest_tx[d]);
        $display("%s: destination %0d DRAINING with %0d first copies queued at the held port %0d",
                 tag, d, queued[d], p);
      end

      // 3. DESTINATION 8 FILLED, TWO SLOTS LEFT
      env.enable_dest(8);
      stream_events(strm[8], 1984, 1984, 2);
      t0 = bru_cycle();
      while (env.sb.dest_tx[8] < 62 && bru_cycle() - t0 < 20000) @(posedge env.ctl.clk);
      repeat (500) @(posedge env.ctl.clk);
      written = nc_slots_written();
      $display("%s: destination 8 sent %0d frames, %0d of the %0d slots hold a frame", tag,
               env.sb.dest_tx[8], written, env.cfg.num_slots);
      need(env.sb.dest_tx[8] == 62 && written == env.cfg.num_slots - 2, $sformatf(
           "%s: %0d slots hold a frame after destination 8 sent %0d of its 62 frames, the case needs every slot but two in use, the test did not reach its case",
           tag, written, env.sb.dest_tx[8]));
      if (fail_reason != "") return;

      // 4. DESTINATION 11: FIRST COPIES LOST, READS FAIL, FOURTH ATTEMPTS HELD
      foreach (key[f]) begin
        env.net[3].drop_first[key[f]] = 1;
        env.dram.rd_fail_lat[key[f]] = 40;
        env.dram.rd_hold_from[key[f]] = 3;
      end
      env.enable_dest(11);
      old_epoch = env.cfg.dests[11].epoch;
      stream_events(strm[11], 128, 128, 1);
      t0 = bru_cycle();
      while (env.sb.dest_tx[11] < 2 && bru_cycle() - t0 < 20000) @(posedge env.ctl.clk);
      need(env.sb.dest_tx[11] == 2 && !env.net[3].drop_first.exists(key[0]) &&
           !env.net[3].drop_first.exists(key[1]), $sformatf(
           "%s: the first copies of frames 0 and 1 of destination 11 were not both sent and lost (%0d sent)",
           tag, env.sb.dest_tx[11]));
      if (fail_reason != "") return;
      repeat (200) @(posedge env.ctl.clk);
      foreach (old_slot[f]) old_slot[f] = nc_slot(11, f, old_epoch);
      $display("%s: frames 0 and 1 of destination 11 under epoch %0d in slots %0d and %0d at positions %0d and %0d, first copies lost",
               tag, old_epoch, old_slot[0], old_slot[1], env.cfg.dests[11].region_base,
               env.cfg.dests[11].region_base + 1);
      t0 = bru_cycle();
      while (!(env.dram.held_reads(key[0]) == 1 && env.dram.held_reads(key[1]) == 1) &&
             bru_cycle() - t0 < 60 * env.cfg.cycles_per_us)
        @(posedge env.ctl.clk);
      need(env.dram.held_reads(key[0]) == 1 && env.dram.held_reads(key[1]) == 1, $sformatf(
           "%s: the fourth reads of frames 0 and 1 of destination 11 were not both held within 60 us of their first copies (attempts %0d and %0d)",
           tag, env.dram.rd_attempts.exists(key[0]) ? env.dram.rd_attempts[key[0]] : 0,
           env.dram.rd_attempts.exists(key[1]) ? env.dram.rd_attempts[key[1]] : 0));
      if (fail_reason != "") return;
      foreach (key[f])
        expect_eq($sformatf("%s: read attempts of frame %0d of destination 11 when the fourth is held", tag, f),
                  env.dram.rd_attempts[key[f]], 4);
      env.regs.dest_status(11, st, ep, raw);
      expect_eq($sformatf("%s: state of destination 11 with its fourth reads out", tag), st,
                BRU_DEST_STATE_ACTIVE);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq($sformatf("%s: ERR_STATUS.READ_FAIL before any read was given up", tag),
                v[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB], 0);
      $display("%s: fourth reads of frames 0 and 1 of destination 11 held from cycle %0d", tag, bru_cycle());

      // 5. DESTINATION 0 HALTED, DESTINATION 11 ENDED WITH ITS READS OUT
      wait_state(0, BRU_DEST_STATE_HALTED, 200000, ok);
      need(ok, $sformatf("%s: destination 0 did not halt at its first expiry", tag));
      if (fail_reason != "") return;
      halted_at = bru_cycle();
      env.regs.dest_status(0, st, ep0, raw);
      expect_eq($sformatf("%s: STATUS.NOCOPY of destination 0 halted at the retry limit", tag),
                raw[BRU_DEST_STATUS_NOCOPY_LSB], 0);
      expect_eq($sformatf("%s: epoch of halted destination 0", tag), ep0, env.cfg.dests[0].epoch);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, c);
      expect_eq($sformatf("%s: HALTS after destination 0 halted", tag), c, 1);
      $display("%s: destination 0 HALTED by cycle %0d, %0d us after its first frame", tag, halted_at,
               (halted_at - first0) / env.cfg.cycles_per_us);
      need(env.dram.held_reads(key[0]) == 1 && env.dram.held_reads(key[1]) == 1, $sformatf(
           "%s: the fourth reads of destination 11 are no longer held when destination 0 halted", tag));
      if (fail_reason != "") return;
      session_end(11, reason);
      end_at = bru_cycle();
      need(reason == 0, $sformatf("%s: the commit that ends destination 11 was refused, reason %0d", tag,
                                  reason));
      if (fail_reason != "") return;
      poll_state(11, BRU_DEST_STATE_DRAINING, 400, 4, ok, st);
      need(ok, $sformatf(
           "%s: destination 11 reads state %0d after its session ended, not DRAINING, while reads of its two slots are out",
           tag, st));
      if (fail_reason != "") return;
      void'(env.sb.lose_ended_session(11));
      stream_events(strm[11], 128, 128, 1);
      nc_wait_source(strm[11], 5000, ok);
      need(ok, $sformatf("%s: the second event of destination 11 was not taken in", tag));
      if (fail_reason != "") return;
      staged = env.ref_model.order[strm[11]][$];
      repeat (1000) @(posedge env.ctl.clk);
      env.regs.dest_status(11, st, ep, raw);
      expect_eq($sformatf("%s: state of destination 11 with reads of its slots out", tag), st,
                BRU_DEST_STATE_DRAINING);
      need(env.dram.held_reads(key[0]) == 1 && env.dram.held_reads(key[1]) == 1, $sformatf(
           "%s: the fourth reads of destination 11 are no longer held after its session ended", tag));
      if (fail_reason != "") return;
      env.regs.wr(BRU_DEST_START_SEQ + 11 * BRU_DEST_STRIDE, 0);

      // 6. RESTART OF DESTINATION 0
      env.cfg.dests[0].restart_same = 1;
      env.regs.wr(BRU_DEST_CTRL, env.regs.dest_ctrl(env.cfg.dests[0]));
      restart_at = bru_cycle();
      env.regs.commit(BRU_COMMIT_KIND_DEST, 0, reason);
      need(reason == 0, $sformatf("%s: the restart of destination 0 was refused, reason %0d", tag,
                                  reason));
      if (fail_reason != "") return;

      // 7. HELD READS FAIL ONCE THE EPOCH OF DESTINATION 0 HAS STEPPED
      do env.regs.dest_status(0, st, ep, raw);
      while (ep == ep0 && bru_cycle() - restart_at < 4000);
      stepped_at = bru_cycle();
      need(ep == 8'(ep0 + 1), $sformatf(
           "%s: the epoch of destination 0 reads %0d %0d cycles after its restart, %0d before it", tag,
           ep, stepped_at - restart_at, ep0));
      if (fail_reason != "") return;
      n = env.dram.release_reads(key[0]);
      repeat (20) @(posedge env.ctl.clk);
      n += env.dram.release_reads(key[1]);
      given_up_at = bru_cycle();
      need(n == 2, $sformatf("%s: %0d held reads of destination 11 released, expected 2", tag, n));
      if (fail_reason != "") return;
      t0 = bru_cycle();
      while ((env.dram.reads_of(key[0]) != 0 || env.dram.reads_of(key[1]) != 0) &&
             bru_cycle() - t0 < 2000)
        @(posedge env.ctl.clk);
      need(env.dram.reads_of(key[0]) == 0 && env.dram.reads_of(key[1]) == 0, $sformatf(
           "%s: the released reads of destination 11 did not end", tag));
      if (fail_reason != "") return;
      foreach (key[f]) begin
        env.dram.rd_fail_lat.delete(key[f]);
        env.dram.rd_hold_from.delete(key[f]);
      end
      $display("%s: restart of destination 0 committed at cycle %0d, its epoch read %0d at cycle %0d, fourth reads of destination 11 failed by cycle %0d",
               tag, restart_at, ep, stepped_at, given_up_at);

      // 8. NEW SESSION OF DESTINATION 11 AS SOON AS IT READS DISABLED
      // The drain may outlast the replay mark, so DISABLED is polled.
      t0 = bru_cycle();
      do env.regs.dest_status(11, st, ep, raw);
      while (st != BRU_DEST_STATE_DISABLED && bru_cycle() - t0 < 40000);
      disabled_at = bru_cycle();
      need(st == BRU_DEST_STATE_DISABLED, $sformatf(
           "%s: destination 11 still reads state %0d 40,000 cycles after its reads were given up", tag,
           st));
      if (fail_reason != "") return;
      dc = env.cfg.dests[11];
      new_epoch = 8'(old_epoch + 1);
      env.net[3].drop_first[key[1]] = 1;
      env.servers[11].silent = 0;
      // the models take the session before the commit, so that no frame of
      // it can leave ahead of them
      dc.enable = 1;
      dc.epoch = new_epoch;
      dc.init_seq = 0;
      env.servers[11].start_session();
      env.sb.start_session(11);
      env.regs.wr(BRU_DEST_CTRL + 11 * BRU_DEST_STRIDE, env.regs.dest_ctrl(dc));
      start_at = bru_cycle();
      env.regs.commit(BRU_COMMIT_KIND_DEST, 11, reason);
      need(reason == 0, $sformatf(
           "%s: the new session of destination 11 under epoch %0d was refused, reason %0d", tag,
           new_epoch, reason));
      if (fail_reason != "") return;
      $display("%s: destination 11 DISABLED by cycle %0d (%0d cycles after the second give-up, %0d after the restart of destination 0), new session under epoch %0d committed at cycle %0d",
               tag, disabled_at, disabled_at - given_up_at, disabled_at - restart_at, new_epoch,
               start_at);
      t0 = bru_cycle();
      do begin
        repeat (10) @(posedge env.ctl.clk);
        foreach (new_slot[f]) new_slot[f] = nc_slot(11, f, new_epoch);
      end while ((new_slot[0] < 0 || new_slot[1] < 0) && bru_cycle() - t0 < 5000);
      copies_at = bru_cycle();
      need(new_slot[0] >= 0 && new_slot[1] >= 0, $sformatf(
           "%s: frames 0 and 1 of the new session of destination 11 were not written within 5,000 cycles",
           tag));
      if (fail_reason != "") return;
      $display("%s: new frames 0 and 1 written in slots %0d and %0d by cycle %0d, %0d cycles after the restart of destination 0",
               tag, new_slot[0], new_slot[1], copies_at, copies_at - restart_at);
      need((new_slot[0] == old_slot[0] && new_slot[1] == old_slot[1]) ||
           (new_slot[0] == old_slot[1] && new_slot[1] == old_slot[0]), $sformatf(
           "%s: the new frames took slots %0d and %0d, not the slots %0d and %0d of the ended session, the test did not reach its case",
           tag, new_slot[0], new_slot[1], old_slot[0], old_slot[1]));
      if (fail_reason != "") return;

      // OUTCOME
      t0 = bru_cycle();
      st = BRU_DEST_STATE_ACTIVE;
      while (!staged.done && st != BRU_DEST_STATE_HALTED &&
             bru_cycle() - t0 < 80 * env.cfg.cycles_per_us) begin
        repeat (500) @(posedge env.ctl.clk);
        env.regs.dest_status(11, st, ep, raw);
      end
      repeat (500) @(posedge env.ctl.clk);
      env.regs.dest_status(11, st, ep, raw);
      resends = nc_sent(3, 11, 1, 1, start_at);
      $display("%s: destination 11 STATUS %08h at cycle %0d, frame 1 of the new session sent %0d times as new and resent %0d times, server released %0d frames",
               tag, raw, bru_cycle(), nc_sent(3, 11, 1, 0, start_at), resends,
               env.servers[11].released);
      if (st != BRU_DEST_STATE_ACTIVE || raw[BRU_DEST_STATUS_NOCOPY_LSB])
        bru_log::error($sformatf(
            "%s: destination 11 reads state %0d with STATUS.NOCOPY %0d (STATUS %08h); frame 1 of its new session under epoch %0d has its DRAM copy in slot %0d, so the reads given up in the ended session must not leave it without a copy",
            tag, st, raw[BRU_DEST_STATUS_NOCOPY_LSB], raw, new_epoch, new_slot[1]));
      expect_eq($sformatf("%s: epoch of destination 11", tag), ep, new_epoch);
      if (resends == 0)
        bru_log::error($sformatf(
            "%s: frame 1 of the new session of destination 11 was never resent after its first copy was lost (RTO 30 us)",
            tag));
      env.regs.rd(BRU_DEST_SEQ_BASE + 11 * BRU_DEST_STRIDE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT + 11 * BRU_DEST_STRIDE, next);
      expect_eq($sformatf("%s: SEQ_NEXT of destination 11", tag), next, 2);
      expect_eq($sformatf("%s: SEQ_BASE of destination 11", tag), base, 2);
      expect_eq($sformatf("%s: frames released by the server of destination 11", tag),
                env.servers[11].released, 2);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq($sformatf("%s: ERR_STATUS.READ_FAIL after the give-ups", tag),
                v[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB], 1);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_READ_ERROR_LO, c);
      expect_eq($sformatf("%s: DRAM_READ_ERROR, four per read given up", tag), c, 8);
      expect_eq($sformatf("%s: error responses the DRAM model gave", tag), env.dram.rd_errors, 8);
      for (int d = 9; d <= 10; d++) begin
        env.regs.dest_status(d, st, ep, raw);
        expect_eq($sformatf("%s: state of destination %0d behind its held port", tag, d), st,
                  BRU_DEST_STATE_DRAINING);
      end
      need(staged.done, $sformatf(
           "%s: the event staged for the new session of destination 11 was not delivered (%0d of %0d bytes)",
           tag, staged.next_off, staged.ev.length));
    endtask
