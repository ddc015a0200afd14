    // HALT AT A READ GIVEN UP
    // A destination that needs a frame without a copy halts with
    // STATUS.NOCOPY set, and a read that fails for the last time is such a
    // need (DRAM errors). Each case below ends that way in a read given up:
    // a replay after a failover, a replay after a restart, and a resend that
    // waits behind a write that is given up. Destination 0 on port 0 at the
    // reduced size, 1,400-byte events of one frame each.
    localparam int HG_FRAMES = 16;
    // The halt passes from the read through the tracker to STATUS, so
    // 2,000 cycles (3.75 us) after the last error response is our bound. The
    // specification gives no latency for it.
    localparam int HG_HALT_BOUND = 2000;
    localparam int HG_LATE_US = 100;

    // Destination 0 on port 0 with stream 0, RTO fixed, no loss monitor
    function void hg_dest(int rto_us, int retry_limit, bit standby);
      bru_dest_cfg dc = env.cfg.dests[0];
      used.delete();
      used.push_back(0);
      dc.enable = 1;
      dc.port = 0;
      dc.region_fixed = 1;
      dc.region_base = 0;
      dc.region_log2 = 6;
      dc.window = 64;
      dc.quota = 64;
      dc.retry_limit = retry_limit;
      dc.standby_valid = standby;
      dc.loss_backoff = 0;
      dc.loss_dead = 0;
      set_rto(0, rto_us, rto_us);
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
    endfunction

    longint hg_err_at = -1;  // cycle the last tracked read burst ended

    // Sets hg_err_at at the cycle the last of attempts read bursts of frame
    // key ends, run beside the test from before the first read
    task hg_track_reads(bit [39:0] key, int attempts, longint cycles);
      longint t0 = bru_cycle();
      hg_err_at = -1;
      while (bru_cycle() - t0 < cycles) begin
        @(posedge env.ctl.clk);
        if (env.dram.rd_attempts.exists(key) && env.dram.rd_attempts[key] >= attempts &&
            env.dram.reads_of(key) == 0) begin
          hg_err_at = bru_cycle();
          return;
        end
      end
    endtask

    // Waits for hg_err_at, -1 after the given cycles
    task hg_wait_reads_end(longint cycles, output longint at);
      longint t0 = bru_cycle();
      while (hg_err_at < 0 && bru_cycle() - t0 < cycles) @(posedge env.ctl.clk);
      at = hg_err_at;
    endtask

    // Polls STATUS of destination 0 from cycle from on. ok is set when it
    // reads HALTED with NOCOPY within HG_HALT_BOUND cycles of from. Otherwise
    // the poll goes on for HG_LATE_US, so that the report tells a late halt
    // from none; late_st and late_raw are the last values read.
    task hg_watch_halt(longint from, output bit ok, output int st, output bit [31:0] raw,
                       output longint at, output int late_st, output bit [31:0] late_raw);
      int ep;
      ok = 0;
      at = -1;
      do begin
        env.regs.dest_status(0, st, ep, raw);
        if (st == BRU_DEST_STATE_HALTED && raw[BRU_DEST_STATUS_NOCOPY_LSB]) begin
          ok = 1;
          at = bru_cycle();
        end
      end while (!ok && bru_cycle() - from < HG_HALT_BOUND);
      late_st = st;
      late_raw = raw;
      if (ok) return;
      while (!(late_st == BRU_DEST_STATE_HALTED && late_raw[BRU_DEST_STATUS_NOCOPY_LSB]) &&
             bru_cycle() - from < HG_LATE_US * env.cfg.cycles_per_us) begin
        repeat (100) @(posedge env.ctl.clk);
        env.regs.dest_status(0, late_st, ep, late_raw);
      end
      if (late_st == BRU_DEST_STATE_HALTED && late_raw[BRU_DEST_STATUS_NOCOPY_LSB]) at = bru_cycle();
    endtask

    // One error line for the outcome, with the state read at the bound and
    // at the end of the late poll
    function void hg_report_halt(string tag, string cause, longint from, bit ok, int st,
                                 bit [31:0] raw, longint at, int late_st, bit [31:0] late_raw);
      if (ok) begin
        $display("%s: destination 0 HALTED with STATUS.NOCOPY %0d cycles after %s", tag,
                 at - from, cause);
        return;
      end
      bru_log::error($sformatf(
          "%s: destination 0 reads state %0d with STATUS.NOCOPY %0d (STATUS %08h) %0d cycles after %s, not HALTED with NOCOPY; %s (%0d us later: state %0d, NOCOPY %0d)",
          tag, st, raw[BRU_DEST_STATUS_NOCOPY_LSB], raw, HG_HALT_BOUND, cause,
          at >= 0 ? "it halted late" : "it never halted", HG_LATE_US, late_st,
          late_raw[BRU_DEST_STATUS_NOCOPY_LSB]));
    endfunction

    // Copies of destination 0 under the given epoch on the tap, per seq
    function void hg_copies(bit [7:0] epoch, output int copies[bit [31:0]]);
      copies.delete();
      foreach (fo_tap.notes[i]) begin
        bru_tx_note n = fo_tap.notes[i];
        if (n.dest != 0 || n.epoch != epoch) continue;
        if (!copies.exists(n.seq)) copies[n.seq] = 0;
        copies[n.seq]++;
      end
    endfunction

    // Every frame of the window but the last reaches the new server exactly
    // once under the new epoch, and the last one never does, because no read
    // of it returned its data
    task hg_check_replay(string tag, bit [7:0] epoch, bru_server srv, longint released_before,
                         longint dups_before);
      int copies[bit [31:0]];
      bit [31:0] base;
      bit [31:0] next;
      hg_copies(epoch, copies);
      for (int s = 0; s < HG_FRAMES - 1; s++) begin
        int n = copies.exists(s) ? copies[s] : 0;
        if (n != 1)
          bru_log::error($sformatf("%s: frame %0d sent %0d times under epoch %0d, expected once",
                                   tag, s, n, epoch));
      end
      if (copies.exists(HG_FRAMES - 1))
        bru_log::error($sformatf(
            "%s: frame %0d, whose every read failed, was sent %0d times under epoch %0d", tag,
            HG_FRAMES - 1, copies[HG_FRAMES-1], epoch));
      expect_eq($sformatf("%s: frames the server released under epoch %0d", tag, epoch),
                srv.released - released_before, HG_FRAMES - 1);
      expect_eq($sformatf("%s: duplicates at the server under epoch %0d", tag, epoch),
                srv.dups - dups_before, 0);
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      expect_eq($sformatf("%s: SEQ_BASE", tag), base, HG_FRAMES - 1);
      expect_eq($sformatf("%s: SEQ_NEXT", tag), next, HG_FRAMES);
    endtask

    // Counters and status bits of a read given up after four error responses
    task hg_check_read_fail(string tag, bit [39:0] key);
      bit [31:0] v;
      bit [63:0] c;
      expect_eq($sformatf("%s: read attempts of frame %0d", tag, HG_FRAMES - 1),
                env.dram.rd_attempts.exists(key) ? env.dram.rd_attempts[key] : 0, 4);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_READ_ERROR_LO, c);
      expect_eq($sformatf("%s: DRAM_READ_ERROR, four per read given up", tag), c, 4);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq($sformatf("%s: ERR_STATUS.READ_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB], 1);
      expect_eq($sformatf("%s: ERR_STATUS.WRITE_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB],
                0);
    endtask

    // Sixteen first copies under a silent server, every read of the last
    // one answered with an error 40 cycles after its AR. With RETRY_LIMIT 0
    // the first expiry reports the server dead, so no frame is read before
    // the replay.
    task hg_start(string tag, bit [39:0] key, output bit ok);
      longint t0;
      env.dram.rd_fail_lat[key] = 40;
      fo_attach(0);
      start_block();
      env.servers[0].silent = 1;
      env.regs.wr(BRU_GLOBAL_INT_MASK, 32'(1) << BRU_GLOBAL_INT_STATUS_HALTED_LSB);
      stream_events(0, 1400, 1400, HG_FRAMES);
      t0 = bru_cycle();
      while (env.sb.dest_tx[0] < HG_FRAMES && bru_cycle() - t0 < 20000) @(posedge env.ctl.clk);
      ok = env.sb.dest_tx[0] == HG_FRAMES && env.dram.reads == 0;
      need(ok, $sformatf(
           "%s: %0d of the %0d first copies sent and %0d DRAM reads within 20,000 cycles, the case needs all of them sent before the first expiry and no read",
           tag, env.sb.dest_tx[0], HG_FRAMES, env.dram.reads));
      if (ok)
        fork
          hg_track_reads(key, 4, 400 * env.cfg.cycles_per_us);
        join_none
    endtask

    // 1. REPLAY TO THE STANDBY
    // Destination 0 has a standby, its server never acknowledges and the
    // first expiry (RTO 20 us) reports it dead at RETRY_LIMIT 0. The replay
    // mark sets every frame of the window due and the pump resends them in
    // order to the standby, which acknowledges them. Every read of the last
    // frame fails, so the read is given up and the destination needs a frame
    // without a copy. It must read HALTED with NOCOPY within the bound of the
    // fourth error response, with INT_STATUS.HALTED and irq up. The other
    // fifteen frames reach the standby once each.
    task t_replay_read_giveup_halts();
      string tag = "replay_read_giveup_halts";
      bit [39:0] key = {8'd0, 32'(HG_FRAMES - 1)};
      bit ok;
      bit halted;
      int st;
      int ep;
      int late_st;
      bit [31:0] raw;
      bit [31:0] late_raw;
      bit [31:0] v;
      bit [63:0] c;
      bit [7:0] old_epoch;
      longint last_err;
      longint at;
      hg_dest(20, 0, 1);
      hg_start(tag, key, ok);
      if (!ok) return;
      old_epoch = env.cfg.dests[0].epoch;

      // failover and replay
      wait_failover(0, 60 * env.cfg.cycles_per_us, ok);
      need(ok, $sformatf("%s: nothing reached the standby within 60 us of the first copies", tag));
      if (!ok) return;
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq($sformatf("%s: INT_STATUS.FAILOVER after the dead report", tag),
                v[BRU_GLOBAL_INT_STATUS_FAILOVER_LSB], 1);
      hg_wait_reads_end(20000, last_err);
      need(last_err >= 0, $sformatf(
           "%s: four reads of frame %0d did not end within 20,000 cycles of the switch to the standby (%0d attempts)",
           tag, HG_FRAMES - 1, env.dram.rd_attempts.exists(key) ? env.dram.rd_attempts[key] : 0));
      if (last_err < 0) return;
      $display("%s: standby took over at cycle %0d, fourth error response to frame %0d at cycle %0d",
               tag, env.failover_cycle[0], HG_FRAMES - 1, last_err);

      // outcome
      hg_watch_halt(last_err, halted, st, raw, at, late_st, late_raw);
      hg_report_halt(tag, $sformatf("the fourth error response to the replay read of frame %0d",
                                    HG_FRAMES - 1), last_err, halted, st, raw, at, late_st, late_raw);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: epoch", tag), ep, 8'(old_epoch + 1));
      if (halted) begin
        env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
        expect_eq($sformatf("%s: INT_STATUS.HALTED", tag), v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
        expect_eq($sformatf("%s: irq with HALTED unmasked", tag), env.irq_level(), 1);
      end
      repeat (20 * env.cfg.cycles_per_us) @(posedge env.ctl.clk);
      hg_check_read_fail(tag, key);
      hg_check_replay(tag, 8'(old_epoch + 1), env.servers[0], 0, 0);
      env.regs.rd64(BRU_STAT_GLOBAL_DEAD_REPORTS_LO, c);
      expect_eq($sformatf("%s: DEAD_REPORTS", tag), c, 1);
      env.regs.rd64(BRU_STAT_GLOBAL_FAILOVERS_LO, c);
      expect_eq($sformatf("%s: FAILOVERS", tag), c, 1);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, c);
      expect_eq($sformatf("%s: HALTS, which counts halts by a dead report alone", tag), c, 0);
      env.sb.excused[0] = 1;
    endtask

    // 2. REPLAY AFTER A RESTART
    // The same window without a standby: the first expiry halts destination
    // 0 at RETRY_LIMIT 0 with NOCOPY clear. INT_STATUS.HALTED is cleared, the
    // server acknowledges again and software commits the row with ENABLE set,
    // which restarts the destination at the same server. The replay resends
    // the window, every read of the last frame fails, and the destination
    // must halt again, now with NOCOPY.
    task t_restart_read_giveup_halts();
      string tag = "restart_read_giveup_halts";
      bit [39:0] key = {8'd0, 32'(HG_FRAMES - 1)};
      bit ok;
      bit halted;
      int st;
      int ep;
      int late_st;
      int reason;
      bit [31:0] raw;
      bit [31:0] late_raw;
      bit [31:0] v;
      bit [63:0] c;
      bit [7:0] old_epoch;
      longint released_before;
      longint dups_before;
      longint restart_at;
      longint last_err;
      longint at;
      hg_dest(20, 0, 0);
      hg_start(tag, key, ok);
      if (!ok) return;
      old_epoch = env.cfg.dests[0].epoch;

      // halt at the retry limit
      wait_state(0, BRU_DEST_STATE_HALTED, 60 * env.cfg.cycles_per_us, ok);
      need(ok, $sformatf("%s: destination 0 did not halt at RETRY_LIMIT 0 within 60 us", tag));
      if (!ok) return;
      repeat (200) @(posedge env.ctl.clk);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: STATUS.NOCOPY of the halt at the retry limit", tag),
                raw[BRU_DEST_STATUS_NOCOPY_LSB], 0);
      expect_eq($sformatf("%s: epoch at the halt", tag), ep, old_epoch);
      need(env.dram.reads == 0, $sformatf(
           "%s: %0d DRAM reads before the restart, the case needs none", tag, env.dram.reads));
      if (fail_reason != "") return;
      env.regs.wr(BRU_GLOBAL_INT_STATUS, BRU_GLOBAL_INT_STATUS_HALTED_MASK);
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq($sformatf("%s: INT_STATUS.HALTED after its clear", tag),
                v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 0);

      // restart at the same server
      released_before = env.servers[0].released;
      dups_before = env.servers[0].dups;
      env.servers[0].silent = 0;
      env.cfg.dests[0].restart_same = 1;
      env.regs.wr(BRU_DEST_CTRL, env.regs.dest_ctrl(env.cfg.dests[0]));
      restart_at = bru_cycle();
      env.regs.commit(BRU_COMMIT_KIND_DEST, 0, reason);
      need(reason == 0, $sformatf("%s: the restart of destination 0 was refused, reason %0d", tag,
                                  reason));
      if (fail_reason != "") return;
      hg_wait_reads_end(20000, last_err);
      need(last_err >= 0, $sformatf(
           "%s: four reads of frame %0d did not end within 20,000 cycles of the restart (%0d attempts)",
           tag, HG_FRAMES - 1, env.dram.rd_attempts.exists(key) ? env.dram.rd_attempts[key] : 0));
      if (last_err < 0) return;
      need(env.failover_cycle[0] >= 0, $sformatf(
           "%s: no frame of the restarted session reached the server", tag));
      if (fail_reason != "") return;
      $display("%s: restart committed at cycle %0d, first frame under epoch %0d at cycle %0d, fourth error response to frame %0d at cycle %0d",
               tag, restart_at, 8'(old_epoch + 1), env.failover_cycle[0], HG_FRAMES - 1, last_err);

      // outcome
      hg_watch_halt(last_err, halted, st, raw, at, late_st, late_raw);
      hg_report_halt(tag, $sformatf("the fourth error response to the replay read of frame %0d",
                                    HG_FRAMES - 1), last_err, halted, st, raw, at, late_st, late_raw);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: epoch after the restart", tag), ep, 8'(old_epoch + 1));
      if (halted) begin
        env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
        expect_eq($sformatf("%s: INT_STATUS.HALTED", tag), v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
        expect_eq($sformatf("%s: irq with HALTED unmasked", tag), env.irq_level(), 1);
      end
      repeat (20 * env.cfg.cycles_per_us) @(posedge env.ctl.clk);
      hg_check_read_fail(tag, key);
      hg_check_replay(tag, 8'(old_epoch + 1), env.servers[0], released_before, dups_before);
      env.regs.rd64(BRU_STAT_GLOBAL_DEAD_REPORTS_LO, c);
      expect_eq($sformatf("%s: DEAD_REPORTS", tag), c, 1);
      env.regs.rd64(BRU_STAT_GLOBAL_FAILOVERS_LO, c);
      expect_eq($sformatf("%s: FAILOVERS", tag), c, 0);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, c);
      expect_eq($sformatf("%s: HALTS, which counts halts by a dead report alone", tag), c, 1);
      env.sb.excused[0] = 1;
    endtask

    // 3. RESEND BEHIND A WRITE THAT IS GIVEN UP
    // 64 cycles per us, RTO fixed at 10 us, RETRY_LIMIT 4, one 200-byte
    // event whose first copy is lost. Every write is answered with an error
    // 600 cycles after its last beat, so the four attempts take about 2,400
    // cycles and the frame expires at about 640 cycles, while its write is
    // still being retried. The pop of its resend waits for the write, which
    // is given up, and a resend of a frame whose write was given up ends at
    // once as a read given up, with no AR. The read has failed for the last
    // time, so the destination must halt with NOCOPY.
    task t_write_then_read_giveup_halts();
      string tag = "write_then_read_giveup_halts";
      int b_lat = 600;
      bit ok;
      bit halted;
      int st;
      int ep;
      int late_st;
      bit [31:0] raw;
      bit [31:0] late_raw;
      bit [31:0] v;
      bit [63:0] c;
      bit [63:0] expiries;
      longint first_at;
      longint t0;
      longint b_at_expiry;
      longint given_up;
      longint at;
      hg_dest(10, 4, 0);
      env.cfg.cycles_per_us = 64;
      env.sb.time_slack_us = 8;
      env.sb.probe = 1;
      env.dram.wr_err_ppm = 1000000;
      env.dram.b_lat_min = b_lat;
      env.dram.b_lat_max = b_lat;
      env.net[0].drop_first[{8'd0, 32'd0}] = 1;
      start_block();
      env.regs.wr(BRU_GLOBAL_INT_MASK, 32'(1) << BRU_GLOBAL_INT_STATUS_HALTED_LSB);
      stream_events(0, 200, 200, 1);
      t0 = bru_cycle();
      while (env.sb.dest_tx[0] < 1 && bru_cycle() - t0 < 5000) @(posedge env.ctl.clk);
      need(env.sb.dest_tx[0] == 1 && !env.net[0].drop_first.exists({8'd0, 32'd0}), $sformatf(
           "%s: the first copy of frame 0 was not sent and lost within 5,000 cycles", tag));
      if (fail_reason != "") return;
      first_at = env.sb.tx_probe[0][0].start;

      // the expiry comes while the write is retried
      while (bru_cycle() < first_at + 13 * env.cfg.cycles_per_us) @(posedge env.ctl.clk);
      env.regs.stat_dest(0, BRU_STAT_DEST_EXPIRIES_LO_OFFSET, expiries);
      b_at_expiry = env.dram.b_resps;
      $display("%s: first copy at cycle %0d, %0d expiries and %0d write responses by cycle %0d",
               tag, first_at, expiries, b_at_expiry, bru_cycle());
      need(expiries == 1 && b_at_expiry < 4, $sformatf(
           "%s: %0d expiries and %0d of the four write responses 13 us after the first copy, the case needs the expiry before the write is given up",
           tag, expiries, b_at_expiry));
      if (fail_reason != "") return;

      // the fourth error response gives the write up
      t0 = bru_cycle();
      while (env.dram.b_resps < 4 && bru_cycle() - t0 < 20000) @(posedge env.ctl.clk);
      given_up = bru_cycle();
      need(env.dram.b_resps == 4, $sformatf(
           "%s: %0d write responses within 20,000 cycles of the expiry, expected 4", tag,
           env.dram.b_resps));
      if (fail_reason != "") return;
      $display("%s: fourth write error response taken at cycle %0d", tag, given_up);

      // outcome
      hg_watch_halt(given_up, halted, st, raw, at, late_st, late_raw);
      hg_report_halt(tag, "the fourth write error response of frame 0, with its resend waiting for the write",
                     given_up, halted, st, raw, at, late_st, late_raw);
      if (halted) begin
        env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
        expect_eq($sformatf("%s: INT_STATUS.HALTED", tag), v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
        expect_eq($sformatf("%s: irq with HALTED unmasked", tag), env.irq_level(), 1);
      end
      repeat (40 * env.cfg.cycles_per_us) @(posedge env.ctl.clk);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: epoch", tag), ep, env.cfg.dests[0].epoch);
      expect_eq($sformatf("%s: transmissions of frame 0", tag), env.sb.dest_tx[0], 1);
      expect_eq($sformatf("%s: DRAM reads", tag), env.dram.reads, 0);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_READ_ERROR_LO, c);
      expect_eq($sformatf("%s: DRAM_READ_ERROR", tag), c, 0);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_FAIL_LO, c);
      expect_eq($sformatf("%s: DRAM_WRITE_FAIL", tag), c, 1);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO, c);
      expect_eq($sformatf("%s: DRAM_WRITE_RETRY", tag), c, 3);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq($sformatf("%s: ERR_STATUS.WRITE_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB],
                1);
      expect_eq($sformatf("%s: ERR_STATUS.READ_FAIL of the resend given up", tag),
                v[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB], 1);
      env.regs.stat_dest(0, BRU_STAT_DEST_EXPIRIES_LO_OFFSET, expiries);
      expect_eq($sformatf("%s: EXPIRIES", tag), expiries, 1);
      env.regs.rd64(BRU_STAT_GLOBAL_DEAD_REPORTS_LO, c);
      expect_eq($sformatf("%s: DEAD_REPORTS", tag), c, 0);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, c);
      expect_eq($sformatf("%s: HALTS, which counts halts by a dead report alone", tag), c, 0);
      env.sb.excused[0] = 1;
    endtask
