    // NO-COPY REPORTS LATE BEHIND A REPLAY MARK
    // Destination 0 has a region of 64 entries at 16,320 and fillers 1 to 9
    // take the other 16,320 entries, each with a window as large as its
    // region and a server that never acknowledges. Once the fillers are
    // full, only the 64 slots of destination 0's region are free. Filler 1
    // has RETRY_LIMIT 0 and no standby, so it halts at its first expiry with
    // a full window, and its restart runs a replay mark over 4,096 entries
    // (1,024 cycles at four entries per cycle).
    localparam int NV_DEST = 0;
    localparam int NV_FILLERS = 9;
    localparam int NV_REGION_BASE = 16320;

    bru_epoch_tap nv_tap;
    bru_epoch_tap nv_tap1;

    function int nv_filler_log2(int i);
      int sizes[NV_FILLERS] = '{12, 12, 12, 11, 10, 9, 8, 7, 6};
      return sizes[i];
    endfunction

    // Fillers 1 to 9: the first three on ports 1 to 3, the rest on port 0.
    // Filler 1 halts at its first expiry, after NV_HALT_US.
    localparam int NV_HALT_US = 2400;

    function void nv_fillers();
      int base = 0;
      for (int i = 0; i < NV_FILLERS; i++) begin
        int d = i + 1;
        int s = spread_stream(d);
        bru_dest_cfg dc = env.cfg.dests[d];
        dc.enable = 1;
        dc.port = i < 3 ? i + 1 : 0;
        dc.region_fixed = 1;
        dc.region_base = base;
        dc.region_log2 = nv_filler_log2(i);
        dc.window = 1 << nv_filler_log2(i);
        dc.quota = dc.window;
        dc.loss_backoff = 0;
        dc.loss_dead = 0;
        dc.standby_valid = 0;
        if (d == 1) begin
          dc.retry_limit = 0;
          set_rto(d, NV_HALT_US, NV_HALT_US);
        end else begin
          dc.retry_limit = 15;
          set_rto(d, 60000, 60000);
        end
        base += dc.window;
        env.cfg.streams[s].enable = 1;
        env.cfg.streams[s].dest = d;
        env.servers[d].silent = 1;
      end
    endfunction

    // Destination 0 on port 0 with stream 0, its region at the top of the
    // frame-state entries
    function void nv_dest(int rto_us);
      bru_dest_cfg dc = env.cfg.dests[NV_DEST];
      dc.enable = 1;
      dc.port = 0;
      dc.region_fixed = 1;
      dc.region_base = NV_REGION_BASE;
      dc.region_log2 = 6;
      dc.window = 64;
      dc.quota = 64;
      dc.loss_backoff = 0;
      dc.loss_dead = 0;
      dc.standby_valid = 0;
      set_rto(NV_DEST, rto_us, rto_us);
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = NV_DEST;
      env.net[0].delay_min = 20;
      env.net[0].delay_max = 100;
      env.net[0].ack_delay_min = 20;
      env.net[0].ack_delay_max = 100;
    endfunction

    // Latest metadata burst of {d, seq} in the DRAM model's log
    function int nv_meta(int d, bit [31:0] seq, output bru_dram_meta m);
      for (int i = env.dram.meta_log.size() - 1; i >= 0; i--)
        if (env.dram.meta_log[i].dest == d && env.dram.meta_log[i].seq == seq) begin
          m = env.dram.meta_log[i];
          return 1;
        end
      m = null;
      return 0;
    endfunction

    function int nv_attempts(int d, bit [31:0] seq);
      int k = 0;
      foreach (env.dram.meta_log[i]) if (env.dram.meta_log[i].dest == d && env.dram.meta_log[i].seq == seq) k++;
      return k;
    endfunction

    task nv_wait_meta(int d, bit [31:0] seq, longint cycles, output bru_dram_meta m);
      longint t0 = bru_cycle();
      while (!nv_meta(d, seq, m) && bru_cycle() - t0 < cycles) @(posedge env.ctl.clk);
    endtask

    // Fills every filler's window; 0 when one is short after the given cycles
    task nv_fill(longint cycles, output bit ok);
      longint t0 = bru_cycle();
      for (int i = 0; i < NV_FILLERS; i++) begin
        int d = i + 1;
        stream_events(spread_stream(d), 8192, 8192, env.cfg.dests[d].window / 128 + 2);
      end
      ok = 0;
      while (!ok && bru_cycle() - t0 < cycles) begin
        repeat (500) @(posedge env.ctl.clk);
        ok = 1;
        for (int i = 0; i < NV_FILLERS; i++)
          if (env.sb.unacked[i+1].size() < env.cfg.dests[i+1].window) ok = 0;
      end
    endtask

    // Restart of halted filler d at its own server, which never acknowledges
    task nv_restart(int d, output int reason);
      bru_dest_cfg dc = env.cfg.dests[d];
      int unsigned a = BRU_DEST_BASE + d * BRU_DEST_STRIDE;
      env.new_standby(d, dc.wire_mac(), dc.server_ip);
      env.standbys[d].silent = 1;
      dc.restart_armed = 1;
      env.failover_cycle[d] = -1;
      env.regs.wr(a + BRU_DEST_CTRL_OFFSET, env.regs.dest_ctrl(dc));
      env.regs.commit(BRU_COMMIT_KIND_DEST, d, reason);
    endtask

    // Transmissions of {d, seq} under the given epoch on port 0
    function int nv_sent(int d, bit [31:0] seq, bit [7:0] epoch, output int resends);
      int n = 0;
      resends = 0;
      foreach (nv_tap.notes[i])
        if (nv_tap.notes[i].dest == d && nv_tap.notes[i].seq == seq && nv_tap.notes[i].epoch == epoch) begin
          n++;
          if (nv_tap.notes[i].retx) resends++;
        end
      return n;
    endfunction

    // First resend of filler 1 under the given epoch on port 1, or -1
    function longint nv_first_resend(bit [7:0] epoch);
      foreach (nv_tap1.notes[i])
        if (nv_tap1.notes[i].dest == 1 && nv_tap1.notes[i].epoch == epoch && nv_tap1.notes[i].retx)
          return nv_tap1.notes[i].start;
      return -1;
    endfunction

    // SESSION END WITH TWO WRITES GIVEN UP
    // Frames E and F of destination 0 have all four write attempts answered
    // with errors, and the B responses of their fourth attempts are held.
    // Frames G cut behind them take the other free slots of the pool, and
    // their write responses wait behind F's. The session ends while these
    // writes are out. Filler 1 is restarted, and once its epoch has stepped,
    // so that its replay mark over 4,096 entries has begun, the held
    // responses are released, E's first and F's NV_GAP cycles later. The
    // report of E then waits behind the mark, and the report of F waits
    // behind that of E. Once the destination reads DISABLED a new session
    // starts under the next epoch, with START_SEQ such that the frame that
    // takes F's slot lands at F's position: the slots of the free list ahead
    // of F's are those left free by G and E's (FIFO) or those of G (stack).
    // Which order the free list keeps is learnt from two frames of the first
    // session, each acknowledged before the next is cut. The first copy of
    // that frame F' is lost. Only E and F were written without success
    // (Sessions and epochs, DRAM errors), so F' has its copy and must be
    // resent once from DRAM, and the destination must stay ACTIVE.
    localparam int NV_GAP = 30;

    task t_session_end_write_giveup();
      string tag = "session_end_write_giveup";
      int reason;
      int st;
      int ep;
      int sent;
      int resends;
      int released;
      int b_lat_min;
      int b_lat_max;
      bit ok;
      bit lifo;
      bit [31:0] raw;
      bit [31:0] v;
      bit [31:0] seq_e;
      bit [31:0] seq_f;
      bit [31:0] start2;
      bit [31:0] seq_f2;
      bit [39:0] key_e;
      bit [39:0] key_f;
      bit [63:0] c;
      bit [7:0] ep_old;
      bit [7:0] ep1_old;
      bru_dram_meta m;
      bru_dram_meta m_e;
      bru_dram_meta m_f;
      int slot_a;
      int slot_b;
      int n_g;
      int k_f;
      longint t0;
      longint t_fill;
      longint t_restart;
      longint t_stepped;
      longint t_release_e;
      longint t_release_f;
      longint t_disabled;
      longint t_enable;
      longint t_cut;
      longint t_resend1;
      nv_fillers();
      nv_dest(20);
      env.attach_servers();
      env.dram.log_meta = 1;
      // the writes of G are all taken while the responses of E and F are held
      env.dram.max_writes = 128;
      env.sb.log_cuts = 1;
      // G's event goes on in the next session from its first fragment not cut
      env.sb.resume_ok = 1;
      nv_tap = new(env.mac[0]);
      env.mac[0].sinks.push_back(nv_tap);
      nv_tap1 = new(env.mac[1]);
      env.mac[1].sinks.push_back(nv_tap1);
      env.reset(20);
      fast_tick(63);
      env.bring_up();
      env.regs.set_payload(64);
      for (int i = 0; i < NV_FILLERS; i++) env.sb.excused[i+1] = 1;
      ep_old = env.cfg.dests[NV_DEST].epoch;

      // FILLERS
      t0 = bru_cycle();
      nv_fill(400000, ok);
      t_fill = bru_cycle();
      need(ok, $sformatf("%s: the fillers did not fill their windows within 400,000 cycles", tag));
      if (fail_reason != "") return;
      $display("%s: fillers hold 16,320 slots after %0d cycles", tag, t_fill - t0);
      wait_state(1, BRU_DEST_STATE_HALTED, longint'(NV_HALT_US) * 64 + 40000, ok);
      need(ok, $sformatf("%s: filler 1 did not halt at its first expiry", tag));
      if (fail_reason != "") return;
      env.regs.dest_status(1, st, ep, raw);
      ep1_old = 8'(ep);
      $display("%s: filler 1 halted at cycle %0d under epoch %0d", tag, bru_cycle(), ep1_old);

      // ORDER OF THE FREE LIST
      stream_events(0, 64, 64, 1);
      nv_wait_meta(NV_DEST, env.cfg.dests[NV_DEST].init_seq, 5000, m);
      need(m != null, $sformatf("%s: the first frame of destination 0 was not written", tag));
      if (fail_reason != "") return;
      slot_a = m.slot;
      t0 = bru_cycle();
      while (env.servers[NV_DEST].cum != env.cfg.dests[NV_DEST].init_seq + 1 && bru_cycle() - t0 < 5000)
        @(posedge env.ctl.clk);
      repeat (1000) @(posedge env.ctl.clk);
      stream_events(0, 64, 64, 1);
      nv_wait_meta(NV_DEST, env.cfg.dests[NV_DEST].init_seq + 1, 5000, m);
      need(m != null, $sformatf("%s: the second frame of destination 0 was not written", tag));
      if (fail_reason != "") return;
      slot_b = m.slot;
      lifo = slot_b == slot_a;
      t0 = bru_cycle();
      while (env.servers[NV_DEST].cum != env.cfg.dests[NV_DEST].init_seq + 2 && bru_cycle() - t0 < 5000)
        @(posedge env.ctl.clk);
      repeat (1000) @(posedge env.ctl.clk);
      $display("%s: frames 0 and 1 took slots %0d and %0d, so the free list hands out %s", tag, slot_a,
               slot_b, lifo ? "the slot freed last" : "slots in the order they were freed");

      // FRAMES E AND F, THEIR WRITES GIVEN UP
      seq_e = env.cfg.dests[NV_DEST].init_seq + 2;
      seq_f = seq_e + 1;
      key_e = {8'(NV_DEST), seq_e};
      key_f = {8'(NV_DEST), seq_f};
      env.dram.fail_writes_of[key_e] = 4;
      env.dram.fail_writes_of[key_f] = 4;
      env.dram.hold_b_attempt[key_e] = 4;
      env.dram.hold_b_attempt[key_f] = 4;
      // A write response slower than the lag of F behind E puts each
      // attempt of F ahead of E's next, so F's fourth attempt is out while
      // E's response is held.
      b_lat_min = env.dram.b_lat_min;
      b_lat_max = env.dram.b_lat_max;
      env.dram.b_lat_min = 80;
      env.dram.b_lat_max = 80;
      stream_events(0, 128, 128, 1);
      t0 = bru_cycle();
      while (!(env.dram.held_b_of(key_e) != 0 && env.dram.held_b_of(key_f) != 0) && bru_cycle() - t0 < 20000)
        @(posedge env.ctl.clk);
      need(env.dram.held_b_of(key_e) != 0 && env.dram.held_b_of(key_f) != 0, $sformatf(
           "%s: the fourth write attempts of frames %0h and %0h did not both come (attempts %0d and %0d)", tag,
           seq_e, seq_f, nv_attempts(NV_DEST, seq_e), nv_attempts(NV_DEST, seq_f)));
      if (fail_reason != "") return;
      env.dram.b_lat_min = b_lat_min;
      env.dram.b_lat_max = b_lat_max;
      expect_eq($sformatf("%s: write attempts of frame %0h", tag, seq_e), nv_attempts(NV_DEST, seq_e), 4);
      expect_eq($sformatf("%s: write attempts of frame %0h", tag, seq_f), nv_attempts(NV_DEST, seq_f), 4);
      void'(nv_meta(NV_DEST, seq_e, m_e));
      void'(nv_meta(NV_DEST, seq_f, m_f));
      need(m_e.t < m_f.t, $sformatf(
           "%s: the fourth write attempt of frame %0h started before that of frame %0h, so the B response of F would be released first, the test did not reach its case",
           tag, seq_f, seq_e));
      if (fail_reason != "") return;
      $display("%s: frames %0h and %0h in slots %0d and %0d at positions %0d and %0d, the B responses of their fourth attempts held at cycle %0d",
               tag, seq_e, seq_f, m_e.slot, m_f.slot, m_e.pos, m_f.pos, bru_cycle());
      // frames G behind F, whose write responses wait behind F's
      stream_events(0, 62 * 64, 62 * 64, 1);
      t0 = bru_cycle();
      n_g = 0;
      while (bru_cycle() - t0 < 6000) begin
        bit [31:0] next;
        env.regs.rd(BRU_DEST_SEQ_NEXT, next);
        n_g = int'(next - seq_f - 1);
        if (n_g >= 62) break;
      end
      // first copies still waiting at the end are discarded with the session
      t0 = bru_cycle();
      while (env.servers[NV_DEST].cum != seq_f + 1 + n_g && bru_cycle() - t0 < 3000) @(posedge env.ctl.clk);
      $display("%s: %0d frames cut behind frame %0h, %0d B responses held, the server at %0h", tag, n_g,
               seq_f, env.dram.held_b(), env.servers[NV_DEST].cum);

      // END OF THE SESSION, WRITES STILL OUT
      env.try_disable_dest(NV_DEST, reason);
      need(reason == 0, $sformatf("%s: the commit that clears ENABLE was refused with reason %0d", tag, reason));
      if (fail_reason != "") return;
      repeat (300) @(posedge env.ctl.clk);
      begin
        bit [31:0] next;
        env.regs.rd(BRU_DEST_SEQ_NEXT, next);
        n_g = int'(next - seq_f - 1);
      end
      env.regs.dest_status(NV_DEST, st, ep, raw);
      expect_eq($sformatf("%s: state with the writes of frames %0h and %0h out", tag, seq_e, seq_f), st,
                BRU_DEST_STATE_DRAINING);
      // the next session's event waits in staging
      stream_events(0, 4096, 4096, 1);
      repeat (500) @(posedge env.ctl.clk);

      // RESTART OF FILLER 1, THEN THE LAST ERROR RESPONSES
      nv_restart(1, reason);
      t_restart = bru_cycle();
      need(reason == 0, $sformatf("%s: restart of filler 1 refused with reason %0d", tag, reason));
      if (fail_reason != "") return;
      do env.regs.dest_status(1, st, ep, raw);
      while (8'(ep) == ep1_old && bru_cycle() - t_restart < 4000);
      t_stepped = bru_cycle();
      need(8'(ep) == 8'(ep1_old + 1), $sformatf("%s: the epoch of filler 1 reads %0d %0d cycles after its restart, %0d before it",
                                                 tag, ep, t_stepped - t_restart, ep1_old));
      if (fail_reason != "") return;
      released = env.dram.release_held_b_of(key_e);
      t_release_e = bru_cycle();
      repeat (NV_GAP) @(posedge env.ctl.clk);
      released += env.dram.release_held_b_of(key_f);
      t_release_f = bru_cycle();
      need(released == 2, $sformatf("%s: %0d held B responses released, expected 2", tag, released));
      if (fail_reason != "") return;
      $display("%s: restart of filler 1 committed at cycle %0d, its epoch read %0d %0d cycles later, B responses of frames %0h and %0h released %0d and %0d cycles after the restart",
               tag, t_restart, ep, t_stepped - t_restart, seq_e, seq_f, t_release_e - t_restart,
               t_release_f - t_restart);

      // DISABLED, NEW SESSION
      t0 = bru_cycle();
      do env.regs.dest_status(NV_DEST, st, ep, raw);
      while (st != BRU_DEST_STATE_DISABLED && bru_cycle() - t0 < 4000);
      t_disabled = bru_cycle();
      need(st == BRU_DEST_STATE_DISABLED, $sformatf(
           "%s: destination 0 still reads state %0d 4,000 cycles after the last write responses of frames %0h and %0h",
           tag, st, seq_e, seq_f));
      if (fail_reason != "") return;
      void'(env.sb.lose_ended_session(NV_DEST));
      // free slots ahead of F's: those G left free and E's, or those of G
      k_f = lifo ? n_g : 63 - n_g;
      seq_f2 = seq_f + 1024;
      start2 = seq_f2 - k_f;
      env.cfg.dests[NV_DEST].init_seq = start2;
      env.net[0].drop_first[{8'(NV_DEST), seq_f2}] = 1;
      env.mac[0].tx_ready_ppm = 0;
      env.try_enable_dest(NV_DEST, 8'(ep_old + 1), reason);
      t_enable = bru_cycle();
      env.mac[0].tx_ready_ppm = 1000000;
      need(reason == 0, $sformatf("%s: the enable of the DISABLED destination was refused with reason %0d", tag,
                                  reason));
      if (fail_reason != "") return;
      $display("%s: DISABLED read %0d cycles after the restart, new session committed %0d cycles after it with START_SEQ %0h",
               tag, t_disabled - t_restart, t_enable - t_restart, start2);

      // F' TAKES F'S SLOT AT F'S POSITION
      nv_wait_meta(NV_DEST, seq_f2, 20000, m);
      need(m != null, $sformatf("%s: frame %0h of the new session was not written", tag, seq_f2));
      if (fail_reason != "") return;
      t_cut = m.t;
      t0 = bru_cycle();
      do begin
        t_resend1 = nv_first_resend(8'(ep1_old + 1));
        if (t_resend1 < 0) @(posedge env.ctl.clk);
      end while (t_resend1 < 0 && bru_cycle() - t0 < 20000);
      $display("%s: frame %0h of the new session written to slot %0d at position %0d %0d cycles after the restart, the first resend of filler 1 %0d cycles after it",
               tag, seq_f2, m.slot, m.pos, t_cut - t_restart, t_resend1 - t_restart);
      need(m.pos == m_f.pos, $sformatf(
           "%s: frame %0h of the new session took position %0d, not position %0d of frame %0h, the test did not reach its case",
           tag, seq_f2, m.pos, m_f.pos, seq_f));
      // A slot still held by a given-up write goes to no new frame, so the new frame may take
      // another slot. The race needs F's slot reused while the mark runs.
      if (m.slot == m_f.slot) begin
        // pops wait for the mark to finish, so a resend of filler 1 marks its end
        need(t_resend1 < 0 || t_cut < t_resend1, $sformatf(
             "%s: frame %0h of the new session was written after the replay mark of filler 1 had ended, the test did not reach its case",
             tag, seq_f2));
      end else begin
        $display("%s: slot %0d of frame %0h was still held, so frame %0h of the new session took slot %0d",
                 tag, m_f.slot, seq_f, seq_f2, m.slot);
      end
      if (fail_reason != "") return;

      // DELIVERY
      t0 = bru_cycle();
      ok = 0;
      while (!ok && bru_cycle() - t0 < 60000) begin
        repeat (250) @(posedge env.ctl.clk);
        env.regs.dest_status(NV_DEST, st, ep, raw);
        if (st != BRU_DEST_STATE_ACTIVE) break;
        begin
          bit [31:0] next;
          env.regs.rd(BRU_DEST_SEQ_NEXT, next);
          ok = env.src[0].cur[0] == null && env.src[0].gen[0].count == 0 && bru_seq_lt(seq_f2, next) && env.servers[NV_DEST].cum == next &&
              env.sb.unacked[NV_DEST].size() == 0;
        end
      end
      if (st != BRU_DEST_STATE_ACTIVE)
        bru_log::error($sformatf(
            "%s: destination 0 reads state %0d with NOCOPY %0d at cycle %0d; only frames %0h and %0h of the ended session were written without success, so frame %0h of the new session in the slot and position of %0h has its copy and must be resent",
            tag, st, raw[BRU_DEST_STATUS_NOCOPY_LSB], bru_cycle(), seq_e, seq_f, seq_f2, seq_f));
      else
        need(ok, $sformatf("%s: the new session did not complete within 60,000 cycles (server at %0h)",
                           tag, env.servers[NV_DEST].cum));
      sent = nv_sent(NV_DEST, seq_f2, 8'(ep_old + 1), resends);
      $display("%s: frame %0h sent %0d times (%0d resends), state %0d, STATUS %08h", tag, seq_f2, sent,
               resends, st, raw);
      expect_eq($sformatf("%s: resends of frame %0h", tag, seq_f2), resends, 1);
      expect_eq($sformatf("%s: NOCOPY", tag), raw[BRU_DEST_STATUS_NOCOPY_LSB], 0);
      expect_eq($sformatf("%s: epoch", tag), ep, 8'(ep_old + 1));
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_FAIL_LO, c);
      expect_eq($sformatf("%s: DRAM_WRITE_FAIL", tag), c, 2);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO, c);
      expect_eq($sformatf("%s: DRAM_WRITE_RETRY", tag), c, 6);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq($sformatf("%s: ERR_STATUS.WRITE_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB], 1);
      expect_eq($sformatf("%s: ERR_STATUS.READ_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB], 0);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, c);
      expect_eq($sformatf("%s: HALTS (filler 1 alone)", tag), c, 1);
      if (ok) begin
        bit [31:0] base;
        bit [31:0] next;
        env.regs.rd(BRU_DEST_SEQ_BASE, base);
        env.regs.rd(BRU_DEST_SEQ_NEXT, next);
        expect_eq($sformatf("%s: SEQ_NEXT against the server", tag), next, env.servers[NV_DEST].cum);
        expect_eq($sformatf("%s: SEQ_BASE", tag), base, next);
      end
    endtask
