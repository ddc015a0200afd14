    // FAST MICROSECOND TICK
    // Writes TICK_PRESCALE and finds, from reads of TIME_US, the cycle at
    // which TIME_US would have been zero at the new period. Each read lies
    // between the cycles before and after its call, so every step of the
    // count bounds that origin, and the bounds of many steps must agree.
    task fast_tick(int prescale);
      int period = prescale + 1;
      longint lo = -(longint'(1) << 60);
      longint hi = longint'(1) << 60;
      longint t_before;
      longint t_after;
      longint prev_before;
      bit [31:0] v;
      bit [31:0] prev;
      int steps = 0;
      env.regs.wr(BRU_GLOBAL_TICK_PRESCALE, 32'(prescale));
      // the old period runs to its next tick
      repeat (2 * env.cfg.clk_mhz) @(posedge env.ctl.clk);
      env.regs.gap_max = 0;
      prev_before = bru_cycle();
      env.regs.rd(BRU_GLOBAL_TIME_US, prev);
      while (steps < 24) begin
        t_before = bru_cycle();
        env.regs.rd(BRU_GLOBAL_TIME_US, v);
        t_after = bru_cycle();
        if (v == prev + 1) begin
          longint a = prev_before + 1 - longint'(period) * longint'(v);
          longint b = t_after - longint'(period) * longint'(v);
          if (a > lo) lo = a;
          if (b < hi) hi = b;
          steps++;
        end
        prev = v;
        prev_before = t_before;
      end
      env.regs.gap_max = 3;
      if (lo > hi) begin
        bru_log::error($sformatf("TICK_PRESCALE %0d: TIME_US does not advance every %0d cycles",
                                 prescale, period));
        return;
      end
      env.sb.time_origin = (lo + hi) / 2;
      env.cfg.time_origin = env.sb.time_origin;
      env.sb.cycles_per_us = period;
      env.cfg.cycles_per_us = period;
      $display("TICK_PRESCALE %0d: TIME_US counts from cycle %0d (bounds %0d to %0d)", prescale,
               env.sb.time_origin, lo, hi);
    endtask

    // One port, one destination with a fixed timeout, stream 0 bound to it
    function void single_dest(int rto_us, int retry_limit);
      used.delete();
      used.push_back(0);
      env.cfg.dests[0].enable = 1;
      env.cfg.dests[0].port = 0;
      env.cfg.dests[0].retry_limit = retry_limit;
      set_rto(0, rto_us, rto_us);
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
    endfunction

    // RESENDS DURING A WRITE STALL
    // With 64 cycles per us and a fixed 10 us timeout, ten 1,000-byte
    // events go out and the first copies of frames 3, 5 and 7 are lost. Once
    // all ten are written, AWREADY and WREADY stay low for 60 us while 20 more
    // events are cut, so new writes wait in the write buffer. The reads of
    // the lost frames must not wait for them: every resend leaves within
    // 2 us of its deadline.
    task t_write_stall_reads();
      int stall = 3840;
      bit [31:0] lost[3] = '{3, 5, 7};
      int in_stall = 0;
      single_dest(10, 10);
      // round trip well below the timeout
      env.net[0].delay_min = 20;
      env.net[0].delay_max = 100;
      env.net[0].ack_delay_min = 20;
      env.net[0].ack_delay_max = 100;
      foreach (lost[k]) env.net[0].drop_first[{8'd0, lost[k]}] = 1;
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      env.reset(20);
      fast_tick(63);
      env.bring_up();
      stream_events(0, 1000, 1000, 10);
      begin
        longint t0 = bru_cycle();
        while (env.dram.b_resps < 10 && bru_cycle() - t0 < 40000) @(posedge env.ctl.clk);
      end
      need(env.dram.b_resps >= 10, "write_stall_reads: the ten frames were not written");
      if (fail_reason != "") return;
      env.dram.wr_hold_from = bru_cycle();
      env.dram.wr_hold_until = bru_cycle() + stall;
      $display("write_stall_reads: AWREADY and WREADY low from cycle %0d to %0d", env.dram.wr_hold_from,
               env.dram.wr_hold_until);
      stream_events(0, 1000, 1000, 20);
      wait_sources_or_fail(40000);
      settle(60000, "write_stall_reads");
      foreach (lost[k])
        if (resend_index(0, 0, lost[k]) < 0)
          bru_log::error($sformatf("write_stall_reads: no measured resend of frame %0d", lost[k]));
      foreach (env.sb.retx_lat_ns[0][i]) begin
        bit [31:0] seq = env.sb.retx_lat_seq[0][i];
        longint due = env.sb.retx_lat_deadline[0][i];
        longint ar = -1;
        string where;
        foreach (env.sb.rd_probe[j])
          if (env.sb.rd_probe[j].dest == 0 && env.sb.rd_probe[j].seq == seq &&
              env.sb.rd_probe[j].ar <= env.sb.retx_lat_start[0][i])
            ar = env.sb.rd_probe[j].ar;
        if (due >= env.dram.wr_hold_from && due < env.dram.wr_hold_until) begin
          in_stall++;
          where = $sformatf("%0d cycles into the write stall", due - env.dram.wr_hold_from);
        end else where = "outside the write stall";
        $display("write_stall_reads: frame %0d fell due %s, AR %0d cycles and first beat %0d cycles (%0.0f ns) after its deadline",
                 seq, where, ar < 0 ? -1 : ar - due, env.sb.retx_lat_start[0][i] - due,
                 env.sb.retx_lat_ns[0][i]);
        if (env.sb.retx_lat_ns[0][i] > 2000.0)
          bru_log::error($sformatf(
              "write_stall_reads: frame %0d resent %0.0f ns (%0d cycles) after its deadline, above 2000 ns; it fell due %s and its AR came %0d cycles after the deadline",
              seq, env.sb.retx_lat_ns[0][i], env.sb.retx_lat_start[0][i] - due, where,
              ar < 0 ? -1 : ar - due));
      end
      if (in_stall == 0)
        bru_log::error("write_stall_reads: no resend fell due during the write stall, the test did not reach its case");
    endtask

    // FIRST COPIES QUEUED ACROSS THE END OF A SESSION
    // Four 1,400-byte events are cut while the MAC holds tready low, so
    // their first copies wait in the new-frame queue, and the session ends
    // (ENABLE clear) while they wait. A queued first copy keeps its slot, so
    // the destination stays DRAINING until tready returns. Meanwhile the row
    // is committed again and again, with ENABLE set under a new epoch, which
    // is refused (DEST_BUSY), and with ENABLE clear, which is accepted. Once
    // tready returns the queued copies are discarded, and only a frame whose
    // header was inserted before the stop may still leave, under the old
    // epoch. Then the destination reads DISABLED with an empty window, a new
    // session starts under the next epoch with the same START_SEQ, and
    // everything cut there arrives once and in order.
    task stale_commit_ctrl(bit enable, bit [7:0] epoch, output bit [31:0] status);
      int reason;
      bit [31:0] ctrl = env.regs.dest_ctrl(env.cfg.dests[0]);
      ctrl &= ~(BRU_DEST_CTRL_ENABLE_MASK | BRU_DEST_CTRL_EPOCH_MASK);
      ctrl |= (32'(enable) << BRU_DEST_CTRL_ENABLE_LSB) | (32'(epoch) << BRU_DEST_CTRL_EPOCH_LSB);
      env.regs.wr(BRU_DEST_CTRL, ctrl);
      env.regs.commit(BRU_COMMIT_KIND_DEST, 0, reason);
      status = env.regs.last_commit_status;
    endtask

    function int stale_reason(bit [31:0] status);
      return int'((status & BRU_GLOBAL_COMMIT_STATUS_REASON_MASK) >> BRU_GLOBAL_COMMIT_STATUS_REASON_LSB);
    endfunction

    function int stale_queued(bit [7:0] epoch);
      int cut = 0;
      foreach (env.sb.cut_epoch[key]) if (env.sb.cut_epoch[key] == epoch) cut++;
      return cut - int'(env.sb.dest_tx[0]);
    endfunction

    task t_stale_session_frames();
      string tag = "stale_session_frames";
      bit ok;
      int st;
      int ep;
      int lost;
      int queued;
      int attempts = 0;
      int left_after_stop = 0;
      bit [31:0] raw;
      bit [31:0] status;
      bit [31:0] v;
      bit [31:0] base;
      bit [31:0] next;
      bit [63:0] frames;
      bit [7:0] old_epoch;
      bit [7:0] epoch_try;
      longint t0;
      longint stop_commit;
      longint stop_seen = -1;
      longint stop_us;
      longint ready_back;
      longint disabled_at;
      longint cut_old = 0;
      used.delete();
      used.push_back(0);
      env.cfg.dests[0].enable = 1;
      env.cfg.dests[0].port = 0;
      set_rto(0, 20, 400);
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].loss_dead = 0;
      // window, slot quota and region at their reset values
      env.cfg.dests[0].window = 512;
      env.cfg.dests[0].quota = 512;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
      // the server learns the new session from its epoch, and frames of the
      // old epoch still in the network finish the old session
      env.servers[0].keep_state = 1;
      env.servers[0].prev_epoch_ok = 1;
      env.sb.log_cuts = 1;
      env.sb.probe = 1;
      // a frame inserted before the stop leaves about 7 us later
      env.sb.time_slack_us = 10;
      env.src[0].idle_ppm = 0;
      start_block();
      old_epoch = env.cfg.dests[0].epoch;
      stream_events(0, 1400, 1400, 4);
      t0 = bru_cycle();
      repeat (300) @(posedge env.ctl.clk);
      env.mac[0].tx_ready_ppm = 0;
      repeat (400) @(posedge env.ctl.clk);

      // END OF THE SESSION
      // CTRL alone is written, so the models end the session only once the
      // block has taken the commit
      stale_commit_ctrl(0, old_epoch, status);
      stop_commit = bru_cycle();
      need(!status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB],
           $sformatf("%s: the commit that clears ENABLE was refused, COMMIT_STATUS %08h", tag, status));
      if (fail_reason != "") return;
      env.cfg.dests[0].enable = 0;
      env.sb.end_session(0);
      do begin
        env.regs.dest_status(0, st, ep, raw);
        if (st == BRU_DEST_STATE_DRAINING) stop_seen = bru_cycle();
      end while (stop_seen < 0 && st != BRU_DEST_STATE_DISABLED && bru_cycle() < stop_commit + 400);
      queued = stale_queued(old_epoch);
      if (st == BRU_DEST_STATE_DISABLED)
        need(0, $sformatf(
             "%s: destination 0 reads DISABLED at cycle %0d, %0d cycles after the stop, with %0d first copies of the ended session held behind the low tready; it must stay DRAINING until they are sent or discarded",
             tag, bru_cycle(), bru_cycle() - stop_commit, queued));
      else
        need(stop_seen >= 0, $sformatf("%s: destination 0 still reads state %0d 400 cycles after the stop",
                                       tag, st));
      if (fail_reason != "") return;
      stop_us = (stop_seen - env.sb.time_origin) / env.sb.cycles_per_us;

      // ENABLE REFUSED WHILE DRAINING
      // The row alternates between an enable under a new epoch and ENABLE
      // clear, as software that does not wait for DISABLED would commit it.
      while (bru_cycle() < t0 + 4300) begin
        epoch_try = 8'(old_epoch + 1 + attempts % 255);
        env.regs.wr(BRU_GLOBAL_INT_STATUS, BRU_GLOBAL_INT_STATUS_REFUSED_MASK);
        env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
        expect_eq($sformatf("%s: INT_STATUS.REFUSED after its clear", tag),
                  v[BRU_GLOBAL_INT_STATUS_REFUSED_LSB], 0);
        stale_commit_ctrl(1, epoch_try, status);
        env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
        env.regs.dest_status(0, st, ep, raw);
        if (!status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB]) begin
          need(0, $sformatf(
               "%s: enable %0d under epoch %0d accepted at cycle %0d while first copies of the ended session wait behind the low tready (COMMIT_STATUS %08h, state %0d, epoch %0d)",
               tag, attempts, epoch_try, bru_cycle(), status, st, ep));
          return;
        end
        expect_eq($sformatf("%s: COMMIT_STATUS.REASON of the enable while DRAINING", tag),
                  stale_reason(status), BRU_REFUSE_DEST_BUSY);
        expect_eq($sformatf("%s: COMMIT_STATUS.KIND of the refused enable", tag),
                  (status & BRU_GLOBAL_COMMIT_STATUS_KIND_MASK) >> BRU_GLOBAL_COMMIT_STATUS_KIND_LSB,
                  BRU_COMMIT_KIND_DEST);
        expect_eq($sformatf("%s: COMMIT_STATUS.INDEX of the refused enable", tag),
                  (status & BRU_GLOBAL_COMMIT_STATUS_INDEX_MASK) >> BRU_GLOBAL_COMMIT_STATUS_INDEX_LSB, 0);
        expect_eq($sformatf("%s: INT_STATUS.REFUSED after the refused enable", tag),
                  v[BRU_GLOBAL_INT_STATUS_REFUSED_LSB], 1);
        expect_eq($sformatf("%s: state after the refused enable", tag), st, BRU_DEST_STATE_DRAINING);
        expect_eq($sformatf("%s: epoch after the refused enable", tag), ep, old_epoch);

        stale_commit_ctrl(0, old_epoch, status);
        env.regs.dest_status(0, st, ep, raw);
        expect_eq($sformatf("%s: COMMIT_STATUS.REFUSED of ENABLE clear while DRAINING", tag),
                  status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB], 0);
        expect_eq($sformatf("%s: COMMIT_STATUS.REASON of ENABLE clear while DRAINING", tag),
                  stale_reason(status), 0);
        expect_eq($sformatf("%s: state after ENABLE clear while DRAINING", tag), st,
                  BRU_DEST_STATE_DRAINING);
        attempts++;
        if (st != BRU_DEST_STATE_DRAINING) break;
        repeat (100) @(posedge env.ctl.clk);
      end
      queued = stale_queued(old_epoch);
      $display("%s: session of epoch %0d ended at cycle %0d (DRAINING read at cycle %0d, TIME_US %0d), %0d enables refused, %0d first copies still queued when tready returns",
               tag, old_epoch, stop_commit, stop_seen, stop_us, attempts, queued);
      need(queued > 0, $sformatf(
           "%s: no first copy of the ended session was still queued, the test did not reach its case", tag));
      if (fail_reason != "") return;
      env.mac[0].tx_ready_ppm = 1000000;
      ready_back = bru_cycle();

      // DRAIN ENDS
      wait_state(0, BRU_DEST_STATE_DISABLED, 20000, ok);
      need(ok, $sformatf("%s: destination 0 did not drain to DISABLED within 20,000 cycles after tready returned",
                         tag));
      if (fail_reason != "") return;
      disabled_at = bru_cycle();
      foreach (env.sb.cut_epoch[key]) if (env.sb.cut_epoch[key] == old_epoch) cut_old++;
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      expect_eq($sformatf("%s: SEQ_NEXT at DISABLED against the frames cut in the ended session", tag),
                next, 32'(env.cfg.dests[0].init_seq + cut_old));
      expect_eq($sformatf("%s: SEQ_BASE at DISABLED", tag), base, next);
      foreach (env.sb.tx_probe[0][i]) begin
        bru_tx_probe t = env.sb.tx_probe[0][i];
        if (t.dest != 0 || t.stop < stop_commit) continue;
        left_after_stop++;
        if (t.time_us > stop_us + 1)
          bru_log::error($sformatf(
              "%s: seq %0h of the ended session left at cycle %0d with time field %0d, so its header was inserted after the stop (TIME_US %0d), when the destination was DRAINING",
              tag, t.seq, t.start, t.time_us, stop_us));
      end
      // frames that left after the stop reach the server before the rest is excused
      while (env.net[0].busy() && bru_cycle() - ready_back < 40000) @(posedge env.ctl.clk);
      lost = env.sb.lose_ended_session(0);
      $display("%s: DISABLED %0d cycles after tready returned; of %0d frames cut in the ended session %0d left after the stop, %0d events lost with it",
               tag, disabled_at - ready_back, cut_old, left_after_stop, lost);

      // NEW SESSION, NEXT EPOCH, SAME START_SEQ
      env.regs.wr(BRU_GLOBAL_INT_STATUS, BRU_GLOBAL_INT_STATUS_REFUSED_MASK);
      env.enable_dest(0);
      status = env.regs.last_commit_status;
      need(!status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB],
           $sformatf("%s: enable of the DISABLED destination refused, COMMIT_STATUS %08h", tag, status));
      if (fail_reason != "") return;
      expect_eq($sformatf("%s: COMMIT_STATUS.REASON of the new enable", tag), stale_reason(status), 0);
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq($sformatf("%s: INT_STATUS.REFUSED after the accepted enable", tag),
                v[BRU_GLOBAL_INT_STATUS_REFUSED_LSB], 0);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: state after the new enable", tag), st, BRU_DEST_STATE_ACTIVE);
      expect_eq($sformatf("%s: epoch after the new enable", tag), ep, 8'(old_epoch + 1));

      repeat (2000) @(posedge env.ctl.clk);
      stream_events(0, 0, 4000, 8);
      wait_sources_or_fail(100000);
      if (fail_reason != "") return;
      env.wait_settled(100000, ok);
      need(ok, $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                         env.sb.unacked_total()));
      if (fail_reason != "") return;

      $display("%s: the server saw %0d frames of an older epoch", tag, env.servers[0].old_epoch);
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      env.regs.stat_dest(0, BRU_STAT_DEST_FRAMES_LO_OFFSET, frames);
      expect_eq($sformatf("%s: SEQ_NEXT against the server", tag), next, env.servers[0].cum);
      expect_eq($sformatf("%s: SEQ_BASE", tag), base, next);
      expect_eq($sformatf("%s: server epoch", tag), env.servers[0].epoch, 8'(old_epoch + 1));
      expect_eq($sformatf("%s: FRAMES against the frames cut in both sessions", tag), frames,
                env.sb.cut_epoch.size());
      check_link_counters();
      check_port_counters();
    endtask

    // HALT WITH AND WITHOUT A COPY
    // With 64 cycles per us, a fixed 10 us timeout, RETRY_LIMIT 1 and no
    // standby, one 200-byte event is sent and every transmission is lost.
    // With every DRAM access answered OKAY the frame has its copy, so the
    // destination halts by the dead report at the retry limit with NOCOPY
    // clear. With every write answered with an error the write is given up,
    // and the first expiry finds the frame without a copy and halts the
    // destination with NOCOPY set, without a resend and without a read.
    task nocopy_run(bit lose_copy);
      string tag = lose_copy ? "nocopy_lost_copy" : "nocopy_dead_report";
      bit ok;
      int st;
      int ep;
      bit [31:0] raw;
      bit [31:0] v;
      bit [63:0] c;
      single_dest(10, 1);
      env.cfg.dests[0].standby_valid = 0;
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].loss_dead = 0;
      env.net[0].loss_ppm = 1000000;
      if (lose_copy) env.dram.wr_err_ppm = 1000000;
      env.sb.probe = 1;
      env.reset(20);
      fast_tick(63);
      env.bring_up();
      env.regs.wr(BRU_GLOBAL_INT_MASK, 32'(1) << BRU_GLOBAL_INT_STATUS_HALTED_LSB);
      stream_events(0, 200, 200, 1);
      wait_state(0, BRU_DEST_STATE_HALTED, 40000, ok);
      need(ok, $sformatf("%s: destination 0 did not halt", tag));
      if (!ok) return;
      // the halted destination keeps its timers, and nothing more may leave
      repeat (40 * env.sb.cycles_per_us) @(posedge env.ctl.clk);
      env.regs.dest_status(0, st, ep, raw);
      $display("%s: destination 0 STATUS %08h, %0d transmissions, %0d DRAM reads, %0d write error responses",
               tag, raw, env.sb.dest_tx[0], env.dram.reads, env.dram.wr_errors);
      if (raw[BRU_DEST_STATUS_NOCOPY_LSB] != lose_copy)
        bru_log::error($sformatf(
            "%s: destination 0 STATUS reads %08h, HALTED with NOCOPY %0d; %s, so NOCOPY must read %0d",
            tag, raw, raw[BRU_DEST_STATUS_NOCOPY_LSB],
            lose_copy ? "its frame's write was given up" : "it halted at the retry limit and its frame has a DRAM copy",
            lose_copy));
      expect_eq($sformatf("%s: state", tag), st, BRU_DEST_STATE_HALTED);
      expect_eq($sformatf("%s: epoch", tag), ep, env.cfg.dests[0].epoch);
      expect_eq($sformatf("%s: transmissions of the frame", tag), env.sb.dest_tx[0], lose_copy ? 1 : 2);
      expect_eq($sformatf("%s: DRAM reads", tag), env.dram.reads, lose_copy ? 0 : 1);
      env.regs.rd64(BRU_STAT_GLOBAL_DEAD_REPORTS_LO, c);
      expect_eq($sformatf("%s: DEAD_REPORTS", tag), c, lose_copy ? 0 : 1);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, c);
      expect_eq($sformatf("%s: HALTS", tag), c, lose_copy ? 0 : 1);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_FAIL_LO, c);
      expect_eq($sformatf("%s: DRAM_WRITE_FAIL", tag), c, lose_copy ? 1 : 0);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO, c);
      expect_eq($sformatf("%s: DRAM_WRITE_RETRY", tag), c, lose_copy ? 3 : 0);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq($sformatf("%s: ERR_STATUS.WRITE_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB], lose_copy);
      expect_eq($sformatf("%s: ERR_STATUS.READ_FAIL", tag), v[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB], 0);
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq($sformatf("%s: INT_STATUS.HALTED", tag), v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
      expect_eq($sformatf("%s: INT_STATUS.FAILOVER", tag), v[BRU_GLOBAL_INT_STATUS_FAILOVER_LSB], !lose_copy);
      expect_eq($sformatf("%s: irq with HALTED unmasked", tag), env.irq_level(), 1);
      // the halted destination is drained, its event excused
      env.sb.excused[0] = 1;
      env.disable_dest(0);
      settle(50000, tag);
    endtask

    task t_nocopy_dead_report();
      nocopy_run(0);
    endtask

    task t_nocopy_lost_copy();
      nocopy_run(1);
    endtask

    // STAGING HELD BY A DISABLED STREAM
    // Stream 0 of link 0 takes the whole staging RAM under the quota rule
    // (QUOTA 65,024 + 512) while its destination is disabled, so nothing is
    // cut, and it fills up to its XOFF. Then stream 0 is disabled, which
    // truncates its open event and keeps its closed events in staging, and
    // stream 1 of the link is committed with the same quota and sends eight
    // events while honouring XOFF. Either the commit is refused (QUOTA_SUM)
    // and stream 1 sends nothing, or it is accepted and staging must hold
    // both streams: STAGING_FULL stays clear and TRUNCATED counts only the
    // event of stream 0 open at its disable. Once destination 0 is enabled
    // every closed event of both streams arrives once.
    task t_staging_quota_disabled();
      int quota = 65024;
      int size = 8128;
      int reason;
      int high = 0;
      bit accepted;
      bit open_event;
      bit ok;
      bit [31:0] v;
      bit [63:0] c;
      longint t0;
      longint sent0;
      bru_exp cut_short = null;
      used.delete();
      used.push_back(0);
      env.cfg.dests[0].port = 0;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.cfg.streams[0].quota_bytes = quota;
      env.cfg.streams[1].dest = 0;
      env.cfg.streams[1].quota_bytes = quota;
      env.attach_servers();
      env.reset(20);
      // port 0, the row of destination 0 left disabled, stream 0
      env.regs.wait_fill_done();
      env.regs.config_global();
      env.regs.config_port(0);
      env.sb.port_enabled[0] = 1;
      env.regs.config_dest(0);
      env.regs.config_stream(0);
      env.regs.set_traffic(1);
      repeat (env.ref_model.settle + 100) @(posedge env.ctl.clk);

      stream_events(0, size, size, 8);
      t0 = bru_cycle();
      while (high < 200 && bru_cycle() - t0 < 40000) begin
        @(posedge env.ctl.clk);
        if (env.link_vif[0].xoff[0] === 1'b1) high++;
        else high = 0;
      end
      need(high >= 200, "staging_quota_disabled: stream 0 never reached its XOFF");
      if (fail_reason != "") return;
      open_event = env.src[0].cur[0] != null && env.src[0].pos[0] > 0;
      if (open_event) cut_short = env.ref_model.order[0][$];
      $display("staging_quota_disabled: stream 0 in XOFF after %0d bytes, %0s", env.src[0].bytes_sent,
               open_event ? $sformatf("event %0d open at byte %0d", cut_short.event_no, env.src[0].pos[0]) :
               "no event open");

      // disabling stream 0 truncates its open event, whose rest the front end drops
      env.cfg.streams[0].enable = 0;
      env.regs.config_stream(0);
      if (env.src[0].cur[0] != null) begin
        env.src[0].cur[0].aborted = 1;
        env.src[0].cur[0] = null;
        env.src[0].pos[0] = 0;
      end
      env.src[0].gen[0].count = 0;
      if (open_event) cut_short.may_trunc = 1;

      // stream 1 with the same quota, the only enabled stream of the link
      env.cfg.streams[1].enable = 1;
      env.regs.wr(BRU_STREAM_QUOTA + BRU_STREAM_STRIDE, 32'(quota));
      env.regs.wr(BRU_STREAM_CTRL + BRU_STREAM_STRIDE, BRU_STREAM_CTRL_ENABLE_MASK);
      env.ref_model.note_stream(1, 1, 0);
      env.regs.commit(BRU_COMMIT_KIND_STREAM, 1, reason);
      accepted = reason == 0;
      if (!accepted) begin
        expect_eq("staging_quota_disabled: refusal reason of the stream 1 commit", reason,
                  BRU_REFUSE_QUOTA_SUM);
        env.cfg.streams[1].enable = 0;
        env.ref_model.note_stream(1, 0, 0);
      end
      $display("staging_quota_disabled: the commit of stream 1 was %s", accepted ? "accepted" :
               $sformatf("refused with reason %0d", reason));
      repeat (env.ref_model.settle + 100) @(posedge env.ctl.clk);
      sent0 = env.src[0].bytes_sent;
      if (accepted) stream_events(1, size, size, 8);
      t0 = bru_cycle();
      while (env.src[0].busy() && bru_cycle() - t0 < 20000) @(posedge env.ctl.clk);
      repeat (200) @(posedge env.ctl.clk);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      env.regs.stat_link(0, BRU_STAT_LINK_TRUNCATED_LO_OFFSET, c);
      $display("staging_quota_disabled: %0d bytes of stream 1 sent, ERR_STATUS %02h, link 0 TRUNCATED %0d",
               env.src[0].bytes_sent - sent0, v, c);
      if (v[BRU_GLOBAL_ERR_STATUS_STAGING_FULL_LSB])
        bru_log::error("staging_quota_disabled: ERR_STATUS.STAGING_FULL set while stream 1, committed beside the staged events of disabled stream 0, honoured XOFF");
      if (v[BRU_GLOBAL_ERR_STATUS_QUOTA_OVERRUN_LSB])
        bru_log::error("staging_quota_disabled: ERR_STATUS.QUOTA_OVERRUN set, every stream honoured XOFF");
      if (c != longint'(open_event))
        bru_log::error($sformatf(
            "staging_quota_disabled: link 0 TRUNCATED %0d, expected %0d (the event of stream 0 open at its disable)",
            c, open_event));

      // destination 0 takes the staged events
      env.enable_dest(0);
      wait_sources_or_fail(200000);
      settle(200000, "staging_quota_disabled");
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq("staging_quota_disabled: ERR_STATUS.STAGING_FULL at the end",
                v[BRU_GLOBAL_ERR_STATUS_STAGING_FULL_LSB], 0);
      env.regs.stat_link(0, BRU_STAT_LINK_TRUNCATED_LO_OFFSET, c);
      expect_eq("staging_quota_disabled: link 0 TRUNCATED at the end", c, open_event);
      env.regs.stat_link(0, BRU_STAT_LINK_EVENTS_LO_OFFSET, c);
      expect_eq("staging_quota_disabled: link 0 EVENTS", c, 8 + (accepted ? 8 : 0));
      env.regs.stat_link(0, BRU_STAT_LINK_DISABLED_BEATS_LO_OFFSET, c);
      expect_eq("staging_quota_disabled: link 0 DISABLED_BEATS", c, 0);
      if (open_event && !(cut_short.done && cut_short.truncated))
        bru_log::error($sformatf("staging_quota_disabled: event %0d of stream 0, truncated by the disable, did not arrive as a truncated event",
                                 cut_short.event_no));
      if (!accepted && env.ref_model.order[1].size() != 0)
        bru_log::error("staging_quota_disabled: stream 1 sent events although its commit was refused");
    endtask
