    // FAILOVER ADDRESS SWITCH AND RESTART
    // A tap on the destination's port keeps the address, epoch and sequence
    // fields of every data frame. The checks below are taken from the
    // interface note (Failover, Sessions and epochs, ARP) and applied to the
    // tap after the run.
    bru_epoch_tap fo_tap;
    longint       fo_epoch_cycle = -1;  // read that first showed the new epoch
    bit    [31:0] fo_next_before;  // last SEQ_NEXT read under the old epoch

    function void fo_attach(int p);
      fo_tap = new(env.mac[p]);
      env.mac[p].sinks.push_back(fo_tap);
    endfunction

    // Polls SEQ_NEXT and STATUS of d until STATUS.EPOCH reads epoch. SEQ_NEXT
    // is read first, so a value kept under the old epoch was recorded before
    // the epoch changed.
    task fo_poll_epoch(int d, bit [7:0] epoch, longint cycles, output bit ok);
      int st;
      int ep;
      bit [31:0] raw;
      bit [31:0] nx;
      longint t0 = bru_cycle();
      ok = 0;
      fo_epoch_cycle = -1;
      while (bru_cycle() - t0 < cycles) begin
        env.regs.rd(BRU_DEST_SEQ_NEXT + d * BRU_DEST_STRIDE, nx);
        env.regs.dest_status(d, st, ep, raw);
        if (8'(ep) == epoch) begin
          fo_epoch_cycle = bru_cycle();
          ok = 1;
          return;
        end
        fo_next_before = nx;
        repeat (8) @(posedge env.ctl.clk);
      end
    endtask

    // Every data frame of d carries the old server's address with the old
    // epoch or the new server's with the new epoch. Old-epoch frames that
    // left after the epoch read as new are counted in late_old.
    function void fo_check_pairing(string tag, int d, bit [31:0] old_ip, bit [47:0] old_mac,
                                   bit [7:0] old_epoch, bit [31:0] new_ip, bit [47:0] new_mac,
                                   output int n_old, output int n_new, output int late_old);
      bit [7:0] new_epoch = old_epoch + 1;
      int bad = 0;
      n_old = 0;
      n_new = 0;
      late_old = 0;
      foreach (fo_tap.notes[i]) begin
        bru_tx_note n = fo_tap.notes[i];
        if (n.dest != d) continue;
        if (n.ip == old_ip && n.mac == old_mac && n.epoch == old_epoch) begin
          n_old++;
          if (fo_epoch_cycle >= 0 && n.start > fo_epoch_cycle) late_old++;
        end else if (n.ip == new_ip && n.mac == new_mac && n.epoch == new_epoch) begin
          n_new++;
        end else if (bad++ < 8) begin
          bru_log::error($sformatf(
                         "%s: seq %0h of epoch %0d sent to %012h %s, old server %012h %s with epoch %0d, new server %012h %s with epoch %0d",
                         tag, n.seq, n.epoch, n.mac, bru_ip_str(n.ip), old_mac, bru_ip_str(old_ip),
                         old_epoch, new_mac, bru_ip_str(new_ip), new_epoch));
        end
      end
      if (bad > 8) bru_log::error($sformatf("%s: %0d frames with a mixed address and epoch", tag, bad));
      $display("%s: %0d frames to the old server, %0d to the new one, %0d of the old epoch after the epoch read as changed",
               tag, n_old, n_new, late_old);
    endfunction

    // First copies of the new epoch with a sequence number recorded before
    // the epoch changed
    function int fo_queued_at_switch(int d, bit [7:0] new_epoch);
      int n = 0;
      foreach (fo_tap.notes[i]) begin
        bru_tx_note t = fo_tap.notes[i];
        if (t.dest == d && t.epoch == new_epoch && !t.retx && bru_seq_lt(t.seq, fo_next_before)) n++;
      end
      return n;
    endfunction

    // Sequence numbers of the new epoch sent first as a retransmission and
    // later as a first copy
    function int fo_first_copy_after_replay(int d, bit [7:0] new_epoch);
      bit replayed[bit [31:0]];
      int n = 0;
      foreach (fo_tap.notes[i]) begin
        bru_tx_note t = fo_tap.notes[i];
        if (t.dest != d || t.epoch != new_epoch) continue;
        if (t.retx) replayed[t.seq] = 1;
        else if (replayed.exists(t.seq)) n++;
      end
      return n;
    endfunction

    task fo_global_counts(output bit [63:0] dead, output bit [63:0] failovers,
                          output bit [63:0] halts);
      env.regs.rd64(BRU_STAT_GLOBAL_DEAD_REPORTS_LO, dead);
      env.regs.rd64(BRU_STAT_GLOBAL_FAILOVERS_LO, failovers);
      env.regs.rd64(BRU_STAT_GLOBAL_HALTS_LO, halts);
    endtask

    // SWITCH PAIRING
    // Destination 0 shares port 0 with destination 1. Its server keeps
    // receiving but its acks are lost, so frames reach the retry limit and
    // the standby takes over while new frames wait in the new-frame queue and
    // retransmission reads are out (DRAM reads take 3 to 6 us).
    task t_switch_pairing();
      bit ok;
      int n_old;
      int n_new;
      int late_old;
      int queued;
      bit [31:0] old_ip;
      bit [47:0] old_mac;
      bit [7:0] old_epoch;
      bit [63:0] dead;
      bit [63:0] failovers;
      bit [63:0] halts;
      bit [63:0] v;
      map_streams(4, 2, 1);
      env.cfg.dests[0].standby_valid = 1;
      env.cfg.dests[0].retry_limit = 1;
      env.cfg.dests[0].window = 512;
      env.cfg.dests[0].quota = 512;
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].loss_backoff = 0;
      set_rto(0, 20, 20);
      env.dram.r_lat_min = 1500;
      env.dram.r_lat_max = 3000;
      env.cfg.dests[0].replay_first = 1;
      fo_attach(0);
      start_block();
      old_ip = env.cfg.dests[0].server_ip;
      old_mac = env.cfg.dests[0].wire_mac();
      old_epoch = env.cfg.dests[0].epoch;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 24);
      repeat (15000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      fo_poll_epoch(0, old_epoch + 1, 300000, ok);
      need(ok, "switch_pairing: the epoch of destination 0 did not change");
      if (!ok) return;
      wait_failover(0, 100000, ok);
      need(ok, "switch_pairing: no frame of the new epoch left");
      if (!ok) return;
      wait_sources_or_fail(400000);
      settle(300000, "switch_pairing");
      fo_check_pairing("switch_pairing", 0, old_ip, old_mac, old_epoch,
                       env.cfg.dests[0].server_ip, env.cfg.dests[0].wire_mac(), n_old, n_new,
                       late_old);
      queued = fo_queued_at_switch(0, old_epoch + 1);
      $display("switch_pairing: %0d first copies recorded before the epoch change left under the new epoch, %0d reads out at the first new frame",
               queued, env.reads_at_failover[0]);
      need(queued + late_old > 0,
           "switch_pairing: no first copy was queued at the switch, the test did not reach its case");
      need(env.reads_at_failover[0] != 0,
           "switch_pairing: no read of the destination was out at the switch");
      if (env.servers[0].old_epoch != 0)
        bru_log::error($sformatf("switch_pairing: the standby received %0d frames of an older epoch",
                                 env.servers[0].old_epoch));
      check_after_failover("switch_pairing", 1);
      fo_global_counts(dead, failovers, halts);
      expect_eq("switch_pairing: DEAD_REPORTS", dead, 1);
      expect_eq("switch_pairing: FAILOVERS", failovers, 1);
      expect_eq("switch_pairing: HALTS", halts, 0);
      env.regs.stat_dest(0, BRU_STAT_DEST_FAILOVERS_LO_OFFSET, v);
      expect_eq("switch_pairing: destination FAILOVERS", v, 1);
    endtask

    // DIRECTED CASES OF THE DESIGN REVIEW
    // Server A's acks are delayed beyond two timeouts, so with a retry limit
    // of 1 its first late frame reports it dead while its acks are still on
    // the way. Every frame that reaches B must carry the new epoch, and B
    // starts one session.
    task t_model_switch_before_epoch();
      bit ok;
      int n_old;
      int n_new;
      int late_old;
      bit [31:0] old_ip;
      bit [47:0] old_mac;
      bit [7:0] old_epoch;
      failover_setup(1, 16);
      env.cfg.dests[0].replay_first = 1;
      fo_attach(0);
      start_block();
      old_ip = env.cfg.dests[0].server_ip;
      old_mac = env.cfg.dests[0].wire_mac();
      old_epoch = env.cfg.dests[0].epoch;
      foreach (used[i]) stream_events(used[i], 1000, 6000, 30);
      repeat (6000) @(posedge env.ctl.clk);
      env.servers[0].ack_delay_min = 24000;
      env.servers[0].ack_delay_max = 26000;
      fo_poll_epoch(0, old_epoch + 1, 300000, ok);
      need(ok, "model_switch_before_epoch: the epoch did not change");
      if (!ok) return;
      wait_failover(0, 100000, ok);
      need(ok, "model_switch_before_epoch: no frame of the new epoch left");
      if (!ok) return;
      wait_sources_or_fail(400000);
      settle(300000, "model_switch_before_epoch");
      fo_check_pairing("model_switch_before_epoch", 0, old_ip, old_mac, old_epoch,
                       env.cfg.dests[0].server_ip, env.cfg.dests[0].wire_mac(), n_old, n_new,
                       late_old);
      need(n_new > 0, "model_switch_before_epoch: the standby received nothing");
      if (env.servers[0].old_epoch != 0)
        bru_log::error($sformatf(
                       "model_switch_before_epoch: B received %0d frames of the old epoch",
                       env.servers[0].old_epoch));
      check_after_failover("model_switch_before_epoch", 1);
    endtask

    // NEW FRAME ACROSS A FAILOVER
    // Cycle at which the acknowledged point of the destination's current
    // server first passed each sequence number, from the failover on
    longint    nf_acked_at[bit [31:0]];
    bit        nf_watch_on;
    bit        nf_queued[bit [31:0]];  // first copy not yet sent at the failover
    int        nf_slot_of[bit [31:0]];
    bit        nf_first_left[bit [31:0]];
    int        nf_reused = 0;

    // Runs every cycle while nf_watch_on is set. From the failover of d on it
    // notes when the acknowledged point passes each sequence number, and it
    // reports a DRAM write to the slot of a first copy that was queued at the
    // failover and has not left yet.
    task nf_watch(int d);
      bit [31:0] point;
      bit started = 0;
      int seen = 0;
      bit flagged[int];
      while (nf_watch_on) begin
        @(posedge env.ctl.clk);
        while (seen < fo_tap.notes.size()) begin
          if (fo_tap.notes[seen].dest == d && !fo_tap.notes[seen].retx)
            nf_first_left[fo_tap.notes[seen].seq] = 1;
          seen++;
        end
        if (env.failover_cycle[d] < 0 || !env.sb.cum_valid[d]) continue;
        if (!started) begin
          int open_slots[bit [31:0]] = env.sb.unacked[d];
          started = 1;
          point = env.sb.cum[d];
          foreach (open_slots[s])
          if (!nf_first_left.exists(s)) begin
            nf_queued[s] = 1;
            nf_slot_of[s] = open_slots[s];
          end
        end
        while (point != env.sb.cum[d] && bru_seq_lt(point, env.sb.cum[d])) begin
          nf_acked_at[point] = bru_cycle();
          point++;
        end
        foreach (env.dram.aw_q[i]) begin
          int n = env.sb.slot_of(env.dram.aw_q[i].addr);
          if (n < 0 || flagged.exists(n)) continue;
          foreach (nf_slot_of[s])
          if (nf_slot_of[s] == n && !nf_first_left.exists(s)) begin
            flagged[n] = 1;
            nf_reused++;
            bru_log::error($sformatf(
                           "model_new_frame_across_failover: slot %0d written while the first copy of seq %0h in it is still queued",
                           n, s));
          end
        end
      end
    endtask

    // Small frames (256-byte payload), so the new-frame queue holds 32 first
    // copies, and retransmissions go first (RETX_SHARE 255). Server A never
    // acknowledges. Destination 0 has 160 frames of data, and port 0 is held
    // (tready low) as soon as SEQ_NEXT shows every one of them recorded, so
    // the last frames cut stay in the new-frame queue and the destination
    // wants no further cut, so its pops never wait for one. The hold ends
    // after the first frame's deadline, with the port at half rate, so the
    // resends of the frames sent before the hold outlast one timeout and the
    // queued copies are still waiting when the retry limit reports A dead.
    // The replay from base resends the whole window to B, the queued frames
    // last, and B acknowledges each replay within a round trip, which is
    // shorter than the replay of the queued frames. Once the replay is out
    // the queued first copies leave, some of them after B's ack of their
    // replay has entered the block. Each must leave under the old epoch to A
    // or the new one to B, B must drop it as a duplicate, its slot must not
    // be written again while it is queued, and the allocator checker must
    // see no timer armed on a free slot.
    task t_model_new_frame_across_failover();
      bit ok;
      int n_old;
      int n_new;
      int late_old;
      int again;
      int queued = 0;
      int after_ack = 0;
      int never = 0;
      bit [31:0] old_ip;
      bit [47:0] old_mac;
      bit [7:0] old_epoch;
      int frames = 160;  // five events of 8,192 bytes
      int sent_at_hold = 0;
      bit [31:0] next_seq;
      longint first_start = -1;
      failover_setup(1, 512);
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].intake_mbps = 50000;
      env.cfg.dests[0].retx_rate = 6250;
      env.cfg.dests[0].replay_first = 1;
      // frames in progress at the hold carry a time field from before it
      env.sb.time_slack_us = 50;
      fo_attach(0);
      start_block();
      env.regs.set_payload(256);
      env.regs.wr(BRU_PORT_BASE + BRU_PORT_CTRL_OFFSET,
                  (32'd1 << BRU_PORT_CTRL_ENABLE_LSB) | (32'd1 << BRU_PORT_CTRL_RATE_25G_LSB) |
                  (32'd255 << BRU_PORT_CTRL_RETX_SHARE_LSB));
      env.regs.commit_ok(BRU_COMMIT_KIND_PORT, 0);
      repeat (500) @(posedge env.ctl.clk);
      old_ip = env.cfg.dests[0].server_ip;
      old_mac = env.cfg.dests[0].wire_mac();
      old_epoch = env.cfg.dests[0].epoch;
      env.servers[0].silent = 1;
      nf_acked_at.delete();
      nf_queued.delete();
      nf_slot_of.delete();
      nf_first_left.delete();
      nf_reused = 0;
      nf_watch_on = 1;
      fork
        nf_watch(0);
      join_none
      stream_events(used[0], 8192, 8192, 3);
      stream_events(used[1], 8192, 8192, 2);

      // hold the port once every frame is recorded
      ok = 0;
      for (int k = 0; k < 4000 && !ok; k++) begin
        env.regs.rd(BRU_DEST_SEQ_NEXT, next_seq);
        if (next_seq - env.cfg.dests[0].init_seq >= frames) ok = 1;
      end
      need(ok, "model_new_frame_across_failover: the frames of the destination were not all recorded");
      if (!ok) begin
        nf_watch_on = 0;
        return;
      end
      env.mac[0].tx_ready_ppm = 0;
      foreach (fo_tap.notes[i]) begin
        if (fo_tap.notes[i].dest != 0) continue;
        if (first_start < 0) first_start = fo_tap.notes[i].start;
        sent_at_hold++;
      end
      $display("model_new_frame_across_failover: port held at cycle %0d with %0d of %0d frames sent",
               bru_cycle(), sent_at_hold, frames);
      while (bru_cycle() < first_start + 22 * env.cfg.cycles_per_us) @(posedge env.ctl.clk);
      env.mac[0].tx_ready_ppm = 500000;

      fo_poll_epoch(0, old_epoch + 1, 300000, ok);
      need(ok, "model_new_frame_across_failover: the epoch did not change");
      if (!ok) begin
        nf_watch_on = 0;
        return;
      end
      wait_failover(0, 100000, ok);
      need(ok, "model_new_frame_across_failover: no frame of the new epoch left");
      if (!ok) begin
        nf_watch_on = 0;
        return;
      end
      wait_sources_or_fail(400000);
      settle(300000, "model_new_frame_across_failover");

      // every first copy queued at the failover must still leave
      for (int k = 0; k < 40000; k += 100) begin
        bit all = 1;
        foreach (nf_queued[s]) if (!nf_first_left.exists(s)) all = 0;
        if (all) break;
        repeat (100) @(posedge env.ctl.clk);
      end
      nf_watch_on = 0;
      repeat (2) @(posedge env.ctl.clk);

      fo_check_pairing("model_new_frame_across_failover", 0, old_ip, old_mac, old_epoch,
                       env.cfg.dests[0].server_ip, env.cfg.dests[0].wire_mac(), n_old, n_new,
                       late_old);
      foreach (nf_queued[s]) begin
        queued++;
        if (!nf_first_left.exists(s)) never++;
      end
      foreach (fo_tap.notes[i]) begin
        bru_tx_note t = fo_tap.notes[i];
        if (t.dest != 0 || t.retx || !nf_queued.exists(t.seq)) continue;
        if (nf_acked_at.exists(t.seq) && t.start > nf_acked_at[t.seq]) begin
          after_ack++;
          if (after_ack <= 4)
            $display("model_new_frame_across_failover: first copy of seq %0h under epoch %0d left at cycle %0d, its replay acknowledged at cycle %0d",
                     t.seq, t.epoch, t.start, nf_acked_at[t.seq]);
        end
      end
      again = fo_first_copy_after_replay(0, old_epoch + 1);
      $display("model_new_frame_across_failover: %0d first copies queued at the failover, %0d left after their replay, %0d after its ack, %0d never left; B dropped %0d duplicates",
               queued, again, after_ack, never, env.servers[0].dups);
      if (after_ack > 0) $display("model_new_frame_across_failover: case reached");
      else $display("model_new_frame_across_failover: case not reached");
      need(queued > 0, "model_new_frame_across_failover: no first copy was queued at the failover");
      need(after_ack > 0,
           "model_new_frame_across_failover: no queued first copy left after its replay was acknowledged, the test did not reach its case");
      if (never != 0)
        bru_log::error($sformatf(
                       "model_new_frame_across_failover: %0d first copies queued at the failover never left",
                       never));
      if (env.servers[0].dups < after_ack)
        bru_log::error($sformatf(
                       "model_new_frame_across_failover: B dropped %0d duplicates, %0d first copies reached it after their ack",
                       env.servers[0].dups, after_ack));
      if (env.servers[0].old_epoch != 0)
        bru_log::error($sformatf("model_new_frame_across_failover: B received %0d frames of the old epoch",
                                 env.servers[0].old_epoch));
      check_after_failover("model_new_frame_across_failover", 1);
    endtask

    // RESTART OF A HALTED DESTINATION
    // Destination 0 has no standby. Its server B goes silent, the second copy
    // of a frame reaches the retry limit and the destination halts. Port 0 is
    // held (tready low) from that second copy on, so first copies are still
    // queued when software commits server C with ENABLE set and new standby
    // fields that stay invalid.
    task t_restart_halted();
      bit ok;
      int st;
      int ep;
      int reason;
      int n_old;
      int n_new;
      int late_old;
      int queued = 0;
      int replays = 0;
      bit [31:0] raw;
      bit [31:0] v;
      bit [31:0] base_h;
      bit [31:0] next_h;
      bit [31:0] last_replay;
      bit [63:0] dead;
      bit [63:0] failovers;
      bit [63:0] halts;
      bit [63:0] c;
      bit covered[bit [31:0]];
      bit [31:0] ip_b;
      bit [47:0] mac_b;
      bit [7:0] ep_old;
      bit [31:0] ip_c = 32'h0a00_0365;
      bit [47:0] mac_c = 48'h02_53_5a_00_00_00;
      bit [31:0] ip_x = 32'h0a00_0366;
      bit [47:0] mac_x = 48'h02_53_5b_00_00_00;
      int unsigned a = BRU_DEST_BASE;
      longint silent;
      longint commit_cycle;
      map_streams(2, 1, 1);
      env.cfg.dests[0].retry_limit = 1;
      env.cfg.dests[0].window = 256;
      env.cfg.dests[0].quota = 256;
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].loss_backoff = 0;
      set_rto(0, 20, 20);
      // frames wait at the held port well past their header time
      env.sb.time_slack_us = 1000;
      env.cfg.dests[0].replay_first = 1;
      fo_attach(0);
      start_block();
      ip_b = env.cfg.dests[0].server_ip;
      mac_b = env.cfg.dests[0].wire_mac();
      ep_old = env.cfg.dests[0].epoch;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 24);
      repeat (15000) @(posedge env.ctl.clk);
      silent = bru_cycle();
      env.servers[0].silent_from = silent;

      // hold the port once a second copy has left
      ok = 0;
      for (int k = 0; k < 4000 && !ok; k++) begin
        @(posedge env.ctl.clk);
        foreach (fo_tap.notes[i])
        if (fo_tap.notes[i].start >= silent && fo_tap.notes[i].retries >= 1) ok = 1;
      end
      for (int k = 0; k < 200000 && !ok; k += 50) begin
        repeat (50) @(posedge env.ctl.clk);
        for (int i = fo_tap.notes.size() - 1; i >= 0 && !ok; i--)
        if (fo_tap.notes[i].start >= silent && fo_tap.notes[i].retries >= 1) ok = 1;
      end
      need(ok, "restart_halted: no frame of the silent server was sent a second time");
      if (!ok) return;
      env.mac[0].tx_ready_ppm = 0;
      wait_state(0, BRU_DEST_STATE_HALTED, 100000, ok);
      need(ok, "restart_halted: the destination did not halt at the retry limit");
      if (!ok) return;
      env.regs.rd(BRU_DEST_SEQ_BASE, base_h);
      env.regs.rd(BRU_DEST_SEQ_NEXT, next_h);
      fo_global_counts(dead, failovers, halts);
      expect_eq("restart_halted: DEAD_REPORTS at the halt", dead, 1);
      expect_eq("restart_halted: HALTS at the halt", halts, 1);
      $display("restart_halted: halted with base %0h next %0h", base_h, next_h);

      // restart on server C, standby fields X left invalid
      env.new_standby(0, mac_c, ip_c);
      env.cfg.dests[0].restart_armed = 1;
      env.failover_cycle[0] = -1;
      env.regs.wr(a + BRU_DEST_SERVER_IP_OFFSET, ip_c);
      env.regs.wr(a + BRU_DEST_SERVER_MAC_LO_OFFSET, mac_c[31:0]);
      env.regs.wr(a + BRU_DEST_SERVER_MAC_HI_OFFSET,
                  32'(mac_c[47:32]) | (32'(env.cfg.dests[0].server_udp) << BRU_DEST_SERVER_MAC_HI_UDP_PORT_LSB));
      env.regs.wr(a + BRU_DEST_STANDBY_IP_OFFSET, ip_x);
      env.regs.wr(a + BRU_DEST_STANDBY_MAC_LO_OFFSET, mac_x[31:0]);
      env.regs.wr(a + BRU_DEST_STANDBY_MAC_HI_OFFSET,
                  32'(mac_x[47:32]) | (32'(env.cfg.dests[0].retx_rate) << BRU_DEST_STANDBY_MAC_HI_RETX_RATE_LSB));
      env.regs.wr(a + BRU_DEST_CTRL_OFFSET, env.regs.dest_ctrl(env.cfg.dests[0]));
      commit_cycle = bru_cycle();
      env.regs.commit(BRU_COMMIT_KIND_DEST, 0, reason);
      expect_eq("restart_halted: commit refusal reason", reason, 0);
      env.mac[0].tx_ready_ppm = 1000000;
      fo_poll_epoch(0, ep_old + 1, 100000, ok);
      need(ok, "restart_halted: the epoch did not change after the restart commit");
      if (!ok) return;
      wait_failover(0, 100000, ok);
      need(ok, "restart_halted: nothing was sent to the new server");
      if (!ok) return;
      env.cfg.dests[0].standby_ip = ip_x;
      env.cfg.dests[0].standby_mac = mac_x;
      wait_sources_or_fail(400000);
      settle(300000, "restart_halted");

      // pairing, queued first copies and the replay order
      fo_check_pairing("restart_halted", 0, ip_b, mac_b, ep_old, ip_c, mac_c, n_old, n_new,
                       late_old);
      foreach (fo_tap.notes[i]) begin
        bru_tx_note t = fo_tap.notes[i];
        if (t.dest != 0) continue;
        if (!t.retx && t.start > commit_cycle && bru_seq_lt(t.seq, next_h)) queued++;
        if (t.epoch != 8'(ep_old + 1)) continue;
        covered[t.seq] = 1;
        if (t.retx && t.retries == 0) begin
          if (replays != 0 && !bru_seq_lt(last_replay, t.seq))
            bru_log::error($sformatf("restart_halted: replay of seq %0h after seq %0h", t.seq,
                                     last_replay));
          if (replays == 0 && bru_seq_lt(t.seq, base_h))
            bru_log::error($sformatf("restart_halted: replay starts at seq %0h, base %0h", t.seq,
                                     base_h));
          last_replay = t.seq;
          replays++;
        end
      end
      for (bit [31:0] s = base_h; s != next_h; s++)
      if (!covered.exists(s)) begin
        bru_log::error($sformatf("restart_halted: seq %0h of the window was not sent to the new server", s));
        break;
      end
      $display("restart_halted: %0d replayed frames, %0d first copies left after the restart commit",
               replays, queued);
      need(queued > 0,
           "restart_halted: no first copy was queued at the restart commit, the test did not reach its case");

      // state, counters and the row
      env.regs.dest_status(0, st, ep, raw);
      expect_eq("restart_halted: state", st, BRU_DEST_STATE_ACTIVE);
      expect_eq("restart_halted: epoch", ep, 8'(ep_old + 1));
      expect_eq("restart_halted: NOCOPY", raw[BRU_DEST_STATUS_NOCOPY_LSB], 0);
      fo_global_counts(dead, failovers, halts);
      expect_eq("restart_halted: DEAD_REPORTS", dead, 1);
      expect_eq("restart_halted: FAILOVERS", failovers, 0);
      expect_eq("restart_halted: HALTS", halts, 1);
      env.regs.stat_dest(0, BRU_STAT_DEST_FAILOVERS_LO_OFFSET, c);
      expect_eq("restart_halted: destination FAILOVERS", c, 0);
      env.regs.rd(a + BRU_DEST_SERVER_IP_OFFSET, v);
      expect_eq("restart_halted: SERVER_IP", v, ip_c);
      env.regs.rd(a + BRU_DEST_STANDBY_IP_OFFSET, v);
      expect_eq("restart_halted: STANDBY_IP", v, ip_x);
      env.regs.rd(a + BRU_DEST_STANDBY_MAC_LO_OFFSET, v);
      expect_eq("restart_halted: STANDBY_MAC_LO", v, mac_x[31:0]);
      env.regs.rd(a + BRU_DEST_STANDBY_MAC_HI_OFFSET, v);
      expect_eq("restart_halted: STANDBY_MAC_HI.MAC", v[15:0], mac_x[47:32]);
      env.regs.rd(a + BRU_DEST_CTRL_OFFSET, v);
      expect_eq("restart_halted: CTRL.STANDBY_VALID", v[BRU_DEST_CTRL_STANDBY_VALID_LSB], 0);
      expect_eq("restart_halted: CTRL.ENABLE", v[BRU_DEST_CTRL_ENABLE_LSB], 1);
    endtask

    // FAILOVER REFILL
    // INTAKE.RATE is 100 bytes per us with a 16,384-byte burst, and the
    // backlogged streams keep the bucket empty until the server dies. After
    // the take the bucket is full again, so the new epoch's frames in the
    // first 20 us come to at least the burst less one frame, and at most
    // INTAKE.BURST + rate x (t + 1) + 6F.
    task t_failover_refill();
      bit ok;
      int rate = 100;
      int burst = 16384;
      int window_us = 20;
      int frames = 0;
      longint t0 = -1;
      longint bytes = 0;
      bit [7:0] new_epoch;
      failover_setup(1, 64);
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].intake_mbps = rate * 8;
      env.cfg.dests[0].intake_burst = burst;
      env.cfg.dests[0].replay_first = 1;
      fo_attach(0);
      start_block();
      new_epoch = env.cfg.dests[0].epoch + 1;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 8);
      repeat (40000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_failover(0, 300000, ok);
      need(ok, "failover_refill: no failover to the standby");
      if (!ok) return;
      repeat (window_us * 533 + 4000) @(posedge env.ctl.clk);
      foreach (fo_tap.notes[i]) begin
        bru_tx_note t = fo_tap.notes[i];
        if (t.dest != 0 || t.epoch != new_epoch) continue;
        if (t0 < 0) t0 = t.start;
        if (t.start - t0 < window_us * env.cfg.cycles_per_us) begin
          bytes += t.length + 98;
          frames++;
        end
      end
      $display("failover_refill: %0d frames, %0d wire bytes of the new epoch in its first %0d us",
               frames, bytes, window_us);
      if (bytes < burst - 1498)
        bru_log::error($sformatf(
                       "failover_refill: %0d wire bytes in the first %0d us after the failover, a full bucket gives at least %0d",
                       bytes, window_us, burst - 1498));
      if (bytes > burst + rate * (window_us + 1) + 6 * 1498)
        bru_log::error($sformatf("failover_refill: %0d wire bytes in %0d us, above the bucket bound",
                                 bytes, window_us));
      // full rate again to finish the traffic
      env.cfg.dests[0].intake_mbps = 25000;
      env.regs.config_dest(0);
      wait_sources_or_fail(400000);
      settle(300000, "failover_refill");
      check_after_failover("failover_refill", 1);
    endtask

    // FAILOVER TO AN UNRESOLVED STANDBY
    // The standby's MAC is zero in the row and it ignores ARP requests, so
    // its address is unknown at the failover. No frame of the new epoch may
    // leave until a gratuitous ARP reply from the standby arrives, and then
    // every one goes to the standby's MAC. The traffic stops before the
    // failover, so no first copy is queued at the take.
    task t_failover_unresolved_standby();
      bit ok;
      int n_old;
      int n_new;
      int late_old;
      int early = 0;
      bit [31:0] raw;
      bit [31:0] old_ip;
      bit [47:0] old_mac;
      bit [7:0] old_epoch;
      bit [47:0] sb_mac;
      bit [31:0] sb_ip;
      longint arp_cycle;
      failover_setup(1, 64);
      sb_mac = env.cfg.dests[0].standby_mac;
      sb_ip = env.cfg.dests[0].standby_ip;
      env.cfg.dests[0].resolved_mac = sb_mac;
      env.cfg.dests[0].standby_mac = 0;
      env.standbys[0].arp_ignore = 1;
      fo_attach(0);
      start_block();
      env.standbys[0].mac = sb_mac;
      old_ip = env.cfg.dests[0].server_ip;
      old_mac = env.cfg.dests[0].wire_mac();
      old_epoch = env.cfg.dests[0].epoch;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 4);
      repeat (8000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_sources_or_fail(100000);
      // The swapped row makes the standby address the server address, which
      // the block may ask for at once. The scoreboard's RETRY_US spacing is
      // kept for repeats, so the standby's earlier request is forgotten.
      env.sb.arp_last_us.delete({32'd0, sb_ip});
      fo_poll_epoch(0, old_epoch + 1, 300000, ok);
      need(ok, "failover_unresolved_standby: the epoch did not change");
      if (!ok) return;
      env.regs.rd(BRU_DEST_STATUS, raw);
      expect_eq("failover_unresolved_standby: RESOLVED after the take",
                raw[BRU_DEST_STATUS_RESOLVED_LSB], 0);
      repeat (30000) @(posedge env.ctl.clk);
      env.regs.rd(BRU_DEST_STATUS, raw);
      expect_eq("failover_unresolved_standby: RESOLVED before the ARP reply",
                raw[BRU_DEST_STATUS_RESOLVED_LSB], 0);

      // gratuitous reply from the standby
      arp_cycle = bru_cycle();
      env.mac[0].rx_send(bru_build_arp(2, env.cfg.ports[0].mac, sb_mac, sb_ip, env.cfg.ports[0].mac,
                                       env.cfg.ports[0].ip));
      env.standbys[0].arp_ignore = 0;
      wait_failover(0, 100000, ok);
      need(ok, "failover_unresolved_standby: nothing was sent to the standby after its ARP reply");
      if (!ok) return;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 4);
      wait_sources_or_fail(300000);
      settle(300000, "failover_unresolved_standby");
      fo_check_pairing("failover_unresolved_standby", 0, old_ip, old_mac, old_epoch, sb_ip, sb_mac,
                       n_old, n_new, late_old);
      foreach (fo_tap.notes[i])
      if (fo_tap.notes[i].dest == 0 && fo_tap.notes[i].epoch == 8'(old_epoch + 1) &&
          fo_tap.notes[i].start < arp_cycle)
        early++;
      if (early != 0)
        bru_log::error($sformatf("failover_unresolved_standby: %0d frames of the new epoch left before the standby was resolved",
                                 early));
      need(n_new > 0, "failover_unresolved_standby: the standby received nothing");
      env.regs.rd(BRU_DEST_STATUS, raw);
      expect_eq("failover_unresolved_standby: RESOLVED at the end",
                raw[BRU_DEST_STATUS_RESOLVED_LSB], 1);
      check_after_failover("failover_unresolved_standby", 1);
    endtask
