    // PORT DISABLED WHILE A SESSION DRAINS
    // Destination 0 on port 0 with stream 0, four 1,400-byte events, tready
    // of port 0 low from 300 cycles after they start. 400 cycles later the
    // session ends (ENABLE clear), so the destination stays DRAINING while
    // its first copies wait behind tready. Port 0 is then disabled, which is
    // accepted because no enabled destination uses it, and 500 cycles later
    // tready returns. The queued first copies must be discarded, the disabled
    // port sends nothing whose header was inserted after the stop, and the
    // destination reads DISABLED within the bound below. An enable on the
    // disabled port is refused with PORT_DISABLED. Then the port is enabled
    // again, a session starts under the next epoch, and eight new events
    // arrive once and in order.
    //
    // The bound on the drain counts five frames at 25 Gb/s (the four queued
    // first copies and one on the wire when tready fell, 1,498 wire bytes at
    // 5.86 bytes per cycle each, 1,278 cycles), as if none were discarded
    // faster than it is sent, and 1,200 cycles for the last DRAM responses,
    // the slot releases and the STATUS poll.
    localparam int EDGE_DRAIN_BOUND = 2500;

    function bit [31:0] edge_port_ctrl(int p, bit enable);
      bru_port_cfg pc = env.cfg.ports[p];
      return (32'(enable) << BRU_PORT_CTRL_ENABLE_LSB) |
          (32'(pc.rate_gbps == 25) << BRU_PORT_CTRL_RATE_25G_LSB) |
          (32'(pc.retx_share) << BRU_PORT_CTRL_RETX_SHARE_LSB);
    endfunction

    task t_port_disabled_drain();
      string tag = "port_disabled_drain";
      bit ok;
      int st;
      int ep;
      int reason;
      int queued;
      int lost;
      int cut_old = 0;
      int sent_while_off = 0;
      int left_after_stop = 0;
      bit [31:0] raw;
      bit [31:0] status;
      bit [31:0] v;
      bit [31:0] base;
      bit [31:0] next;
      bit [63:0] frames;
      bit [7:0] old_epoch;
      longint stop_commit;
      longint stop_seen;
      longint stop_us;
      longint port_off;
      longint ready_back;
      longint disabled_at;
      longint arp_before;
      used.delete();
      used.push_back(0);
      env.cfg.dests[0].enable = 1;
      env.cfg.dests[0].port = 0;
      set_rto(0, 20, 400);
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].window = 512;
      env.cfg.dests[0].quota = 512;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
      env.servers[0].keep_state = 1;
      env.servers[0].prev_epoch_ok = 1;
      env.sb.log_cuts = 1;
      env.sb.probe = 1;
      env.sb.time_slack_us = 10;
      env.src[0].idle_ppm = 0;
      start_block();
      old_epoch = env.cfg.dests[0].epoch;
      stream_events(0, 1400, 1400, 4);
      repeat (300) @(posedge env.ctl.clk);
      env.mac[0].tx_ready_ppm = 0;
      repeat (400) @(posedge env.ctl.clk);

      // END OF THE SESSION
      stale_commit_ctrl(0, old_epoch, status);
      stop_commit = bru_cycle();
      need(!status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB],
           $sformatf("%s: the commit that clears ENABLE was refused, COMMIT_STATUS %08h", tag, status));
      if (fail_reason != "") return;
      env.cfg.dests[0].enable = 0;
      env.sb.end_session(0);
      poll_state(0, BRU_DEST_STATE_DRAINING, 400, 4, ok, st);
      stop_seen = bru_cycle();
      queued = stale_queued(old_epoch);
      need(ok, $sformatf(
           "%s: destination 0 reads state %0d and never DRAINING in the 400 cycles after the stop, with %0d first copies of the ended session held behind the low tready",
           tag, st, queued));
      if (fail_reason != "") return;
      stop_us = (stop_seen - env.sb.time_origin) / env.sb.cycles_per_us;

      // PORT 0 DISABLED
      arp_before = env.sb.tx_arp[0];
      env.regs.wr(BRU_PORT_CTRL, edge_port_ctrl(0, 0));
      env.regs.commit(BRU_COMMIT_KIND_PORT, 0, reason);
      port_off = bru_cycle();
      need(reason == 0, $sformatf(
           "%s: the commit that clears ENABLE of port 0 was refused with reason %0d, although its only destination has ENABLE clear",
           tag, reason));
      if (fail_reason != "") return;
      env.sb.port_enabled[0] = 0;
      env.regs.rd(BRU_PORT_CTRL, v);
      expect_eq($sformatf("%s: port 0 CTRL.ENABLE after its disable", tag), v[BRU_PORT_CTRL_ENABLE_LSB], 0);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: state after the port disable", tag), st, BRU_DEST_STATE_DRAINING);
      queued = stale_queued(old_epoch);
      need(queued > 0, $sformatf(
           "%s: no first copy of the ended session was queued when port 0 was disabled, the test did not reach its case",
           tag));
      if (fail_reason != "") return;
      repeat (500) @(posedge env.ctl.clk);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: state with port 0 disabled and tready low", tag), st,
                BRU_DEST_STATE_DRAINING);
      env.mac[0].tx_ready_ppm = 1000000;
      ready_back = bru_cycle();

      // DRAIN ENDS
      poll_state(0, BRU_DEST_STATE_DISABLED, EDGE_DRAIN_BOUND, 20, ok, st);
      disabled_at = bru_cycle();
      if (!ok) begin
        bru_log::error($sformatf(
            "%s: destination 0 still reads state %0d %0d cycles after tready returned with port 0 disabled, above the bound of %0d cycles",
            tag, st, disabled_at - ready_back, EDGE_DRAIN_BOUND));
        poll_state(0, BRU_DEST_STATE_DISABLED, 40000, 200, ok, st);
        disabled_at = bru_cycle();
        need(ok, $sformatf(
             "%s: destination 0 did not drain to DISABLED within 40,000 cycles after tready returned with port 0 disabled",
             tag));
        if (fail_reason != "") return;
      end
      foreach (env.sb.cut_epoch[key]) if (env.sb.cut_epoch[key] == old_epoch) cut_old++;
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      expect_eq($sformatf("%s: SEQ_NEXT at DISABLED against the frames cut in the ended session", tag),
                next, 32'(env.cfg.dests[0].init_seq + cut_old));
      expect_eq($sformatf("%s: SEQ_BASE at DISABLED", tag), base, next);

      // WHAT LEFT AFTER THE STOP
      // frames that left reach the server before the rest is excused
      while (env.net[0].busy() && bru_cycle() - ready_back < 40000) @(posedge env.ctl.clk);
      foreach (env.sb.tx_probe[0][i]) begin
        bru_tx_probe t = env.sb.tx_probe[0][i];
        if (t.stop < stop_commit) continue;
        left_after_stop++;
        if (t.start >= port_off) sent_while_off++;
        if (t.time_us > stop_us + 1)
          bru_log::error($sformatf(
              "%s: seq %0h of destination %0d left at cycle %0d with time field %0d (port 0 %0s), so its header was inserted after the stop (TIME_US %0d), when the destination was DRAINING",
              tag, t.seq, t.dest, t.start, t.time_us, t.start >= port_off ? "disabled" : "enabled",
              stop_us));
      end
      lost = env.sb.lose_ended_session(0);
      $display("%s: session of epoch %0d ended at cycle %0d, port 0 disabled at cycle %0d with %0d first copies queued, tready back at cycle %0d, DISABLED %0d cycles later (bound %0d)",
               tag, old_epoch, stop_commit, port_off, queued, ready_back, disabled_at - ready_back,
               EDGE_DRAIN_BOUND);
      $display("%s: while disabled port 0 sent %0d data frames and %0d ARP frames; of %0d frames cut in the ended session %0d left after the stop, %0d events lost with it",
               tag, sent_while_off, env.sb.tx_arp[0] - arp_before, cut_old, left_after_stop, lost);

      // ENABLE REFUSED ON THE DISABLED PORT
      stale_commit_ctrl(1, 8'(old_epoch + 1), status);
      expect_eq($sformatf("%s: COMMIT_STATUS.REFUSED of an enable on disabled port 0", tag),
                status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB], 1);
      expect_eq($sformatf("%s: COMMIT_STATUS.REASON of an enable on disabled port 0", tag),
                stale_reason(status), BRU_REFUSE_PORT_DISABLED);
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: state after the refused enable", tag), st, BRU_DEST_STATE_DISABLED);
      expect_eq($sformatf("%s: epoch after the refused enable", tag), ep, old_epoch);
      if (!status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB]) begin
        need(0, $sformatf("%s: destination 0 was enabled on disabled port 0", tag));
        return;
      end

      // PORT 0 AGAIN, NEW SESSION
      env.regs.config_port(0);
      env.sb.port_enabled[0] = 1;
      env.enable_dest(0);
      status = env.regs.last_commit_status;
      need(!status[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB], $sformatf(
           "%s: enable of the DISABLED destination on the enabled port refused, COMMIT_STATUS %08h", tag,
           status));
      if (fail_reason != "") return;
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

    // EPOCH REUSED AFTER A FAILOVER
    // Destination 0 with a standby, RTO fixed at 10 us, RETRY_LIMIT 1 and 64
    // cycles per us. Its session starts under epoch E with server A, and
    // one 1,000-byte frame (sequence number S) goes to A, whose acks the
    // network holds. The frame reaches the retry limit and the standby takes
    // over under E + 1, receives the replay and acknowledges it. Software
    // ends the session, waits for DISABLED and starts a new one under E with
    // server A and START_SEQ S, which EPOCH_REUSED does not refuse, because
    // E is not the current epoch. The new session's frame S is lost in the
    // network, and then the held acks of A (epoch E, cum S + 1, trigger S)
    // reach the block. The requirement that every byte arrives exactly once
    // needs them ignored, so that S is resent after its timeout of 100 us.
    // The interface names this case as one the block does not guard, so the
    // test is expected to fail.
    localparam int EDGE_HOLD = 100000000;  // cycles an ack of A is held

    task t_epoch_reuse_after_failover();
      string tag = "epoch_reuse_after_failover";
      bru_server a;
      bru_epoch_tap tap;
      bru_net_item late[$];
      bit ok;
      int reason;
      int st;
      int ep;
      int resends = 0;
      bit [31:0] raw;
      bit [31:0] base;
      bit [31:0] next;
      bit [31:0] seq;
      bit [31:0] a_ip;
      bit [47:0] a_mac;
      bit [7:0] epoch;
      bit [63:0] acks0;
      bit [63:0] acks1;
      bit [63:0] ignored0;
      bit [63:0] ignored1;
      longint t0;
      longint start_at;
      longint sent_at = -1;
      longint acks_before;
      single_dest(10, 1);
      env.cfg.dests[0].standby_valid = 1;
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].loss_dead = 0;
      env.net[0].delay_min = 20;
      env.net[0].delay_max = 100;
      env.net[0].ack_delay_min = 20;
      env.net[0].ack_delay_max = 100;
      a = env.servers[0];
      a.ack_delay_min = EDGE_HOLD;
      a.ack_delay_max = EDGE_HOLD;
      tap = new(env.mac[0]);
      env.mac[0].sinks.push_back(tap);
      env.reset(20);
      fast_tick(63);
      env.bring_up();
      epoch = env.cfg.dests[0].epoch;
      seq = env.cfg.dests[0].init_seq;
      a_ip = env.cfg.dests[0].server_ip;
      a_mac = env.cfg.dests[0].server_mac;

      // FAILOVER UNDER E + 1
      stream_events(0, 1000, 1000, 1);
      wait_failover(0, 40000, ok);
      need(ok, $sformatf("%s: destination 0 did not fail over to its standby", tag));
      if (fail_reason != "") return;
      wait_state(0, BRU_DEST_STATE_STANDBY, 40000, ok);
      need(ok, $sformatf("%s: destination 0 did not reach STANDBY after the failover", tag));
      if (fail_reason != "") return;
      t0 = bru_cycle();
      do begin
        repeat (50) @(posedge env.ctl.clk);
        env.regs.rd(BRU_DEST_SEQ_BASE, base);
      end while (base != seq + 1 && bru_cycle() - t0 < 20000);
      need(base == seq + 1, $sformatf(
           "%s: SEQ_BASE reads %0h after the failover, the standby's ack of the replayed frame %0h did not arrive",
           tag, base, seq));
      if (fail_reason != "") return;
      foreach (env.net[0].rev[i])
        if (env.net[0].rev[i].t > bru_cycle() + EDGE_HOLD / 2) late.push_back(env.net[0].rev[i]);
      need(late.size() > 0, $sformatf(
           "%s: no ack of server A is held in the network, the test did not reach its case", tag));
      if (fail_reason != "") return;

      // SESSION ENDS
      session_end(0, reason);
      need(reason == 0, $sformatf("%s: the commit that clears ENABLE was refused, reason %0d", tag, reason));
      if (fail_reason != "") return;
      poll_state(0, BRU_DEST_STATE_DISABLED, 20000, 50, ok, st);
      need(ok, $sformatf("%s: destination 0 still reads state %0d 20,000 cycles after its session ended",
                         tag, st));
      if (fail_reason != "") return;

      // NEW SESSION UNDER E WITH SERVER A
      env.cfg.dests[0].server_ip = a_ip;
      env.cfg.dests[0].server_mac = a_mac;
      env.cfg.dests[0].prev_open = 0;
      env.cfg.dests[0].standby_valid = 0;
      env.cfg.dests[0].retry_limit = 8;
      set_rto(0, 100, 100);
      env.regs.wr(BRU_DEST_SERVER_IP, a_ip);
      env.regs.wr(BRU_DEST_SERVER_MAC_LO, a_mac[31:0]);
      env.regs.wr(BRU_DEST_SERVER_MAC_HI, 32'(a_mac[47:32]) |
                  (32'(env.cfg.dests[0].server_udp) << BRU_DEST_SERVER_MAC_HI_UDP_PORT_LSB));
      env.regs.wr(BRU_DEST_RTO, 32'(100) | (32'(100) << BRU_DEST_RTO_MAX_LSB));
      a.retired = 0;
      a.ack_delay_min = 0;
      a.ack_delay_max = 0;
      env.servers[0] = a;
      env.sb.srv[0] = a;
      env.regs.stat_dest(0, BRU_STAT_DEST_ACKS_LO_OFFSET, acks0);
      env.regs.stat_dest(0, BRU_STAT_DEST_ACKS_IGNORED_LO_OFFSET, ignored0);
      session_start(0, epoch, seq, reason);
      need(reason == 0, $sformatf(
           "%s: the new session under epoch %0d was refused with reason %0d, although the current epoch is %0d",
           tag, epoch, reason, 8'(epoch + 1)));
      if (fail_reason != "") return;
      env.regs.dest_status(0, st, ep, raw);
      expect_eq($sformatf("%s: state of the new session", tag), st, BRU_DEST_STATE_ACTIVE);
      expect_eq($sformatf("%s: epoch of the new session", tag), ep, epoch);

      // NEW FRAME S LOST
      env.net[0].drop_first[{8'd0, seq}] = 1;
      start_at = bru_cycle();
      stream_events(0, 1000, 1000, 1);
      while (sent_at < 0 && bru_cycle() - start_at < 20000) begin
        @(posedge env.ctl.clk);
        foreach (tap.notes[i])
          if (tap.notes[i].start >= start_at && tap.notes[i].dest == 0 && tap.notes[i].seq == seq &&
              !tap.notes[i].retx)
            sent_at = tap.notes[i].start;
      end
      need(sent_at >= 0, $sformatf("%s: frame %0h of the new session was not sent", tag, seq));
      need(!env.net[0].drop_first.exists({8'd0, seq}), $sformatf(
           "%s: frame %0h of the new session was not lost, the test did not reach its case", tag, seq));
      if (fail_reason != "") return;

      // LATE ACKS OF E
      for (int i = env.net[0].rev.size() - 1; i >= 0; i--)
        if (env.net[0].rev[i].t > bru_cycle() + EDGE_HOLD / 2) env.net[0].rev.delete(i);
      acks_before = env.sb.acks_in[0];
      foreach (late[i]) begin
        late[i].t = bru_cycle() + 100 + 200 * i;
        env.net[0].insert(env.net[0].rev, late[i]);
      end
      t0 = bru_cycle();
      while (env.sb.acks_in[0] < acks_before + late.size() && bru_cycle() - t0 < 5000)
        @(posedge env.ctl.clk);
      need(env.sb.acks_in[0] >= acks_before + late.size(), $sformatf(
           "%s: the %0d held acks of server A did not enter s_mac_rx", tag, late.size()));
      need(!a.received(seq), $sformatf(
           "%s: server A received frame %0h before the held acks arrived, the test did not reach its case",
           tag, seq));
      if (fail_reason != "") return;
      repeat (500) @(posedge env.ctl.clk);
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      env.regs.stat_dest(0, BRU_STAT_DEST_ACKS_LO_OFFSET, acks1);
      env.regs.stat_dest(0, BRU_STAT_DEST_ACKS_IGNORED_LO_OFFSET, ignored1);
      $display("%s: frame %0h of the new session sent at cycle %0d and lost, %0d acks of epoch %0d held from before the failover entered by cycle %0d; SEQ_BASE %0h, SEQ_NEXT %0h, ACKS +%0d, ACKS_IGNORED +%0d",
               tag, seq, sent_at, late.size(), epoch, bru_cycle() - 500, base, next, acks1 - acks0,
               ignored1 - ignored0);
      if (base != seq)
        bru_log::error($sformatf(
            "%s: SEQ_BASE reads %0h after %0d acks of epoch %0d from before the failover (server A's answers to the old frame %0h) arrived, so they acknowledged frame %0h of the new session under the reused epoch, which server A never received",
            tag, base, late.size(), epoch, seq, seq));

      // FRAME S RESENT
      t0 = bru_cycle();
      while (!env.sb.all_delivered() && bru_cycle() - t0 < 20000) @(posedge env.ctl.clk);
      foreach (tap.notes[i])
        if (tap.notes[i].start >= start_at && tap.notes[i].dest == 0 && tap.notes[i].seq == seq &&
            tap.notes[i].retx)
          resends++;
      if (!env.sb.all_delivered()) begin
        string what = $sformatf(
            "%s: frame %0h of the new session was never resent (%0d resends in the %0d cycles after the late acks, RTO 100 us at 64 cycles per us) and its event was not delivered",
            tag, seq, resends, bru_cycle() - t0);
        need(0, what);
        return;
      end
      env.wait_settled(40000, ok);
      need(ok, $sformatf("%s: traffic did not settle (%0d frames unacknowledged)", tag,
                         env.sb.unacked_total()));
      if (fail_reason != "") return;
      env.regs.rd(BRU_DEST_SEQ_BASE, base);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next);
      expect_eq($sformatf("%s: SEQ_NEXT against server A", tag), next, a.cum);
      expect_eq($sformatf("%s: SEQ_BASE", tag), base, next);
      expect_eq($sformatf("%s: resends of frame %0h", tag, seq), resends, 1);
    endtask
