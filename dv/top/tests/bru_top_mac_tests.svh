    // SERVER MAC AT A SESSION START
    // Destinations 0 and 1 on port 0, stream d bound to destination d, a
    // fixed 20 us timeout and 64 cycles per us. Destination 0 has a static
    // server MAC, destination 1 a zero MAC in its row that ARP resolves. Each
    // round ends the session of one of them, waits for DISABLED, stages one
    // 1,000-byte event of its stream and then commits ENABLE with the next
    // epoch and the same server address, so the first frame of the new
    // session is cut at once. The commit is written with no gap on the bus, at
    // a cycle whose offset from the TIME_US origin, modulo 64, is the round's
    // offset, so the 64 offsets put it at every phase of a microsecond. Every
    // frame of the new session must carry the server's MAC (Sessions and
    // epochs, ARP). The case needs a first frame within about 70 cycles of its
    // commit, and the run fails when none left within 100 cycles. The
    // plusargs mac_payload, mac_event_bytes and mac_hold (tready low across
    // the commit) vary the staged event in search of a faster first frame.
    localparam int MAC_ROUNDS = 64;
    localparam int MAC_PERIOD = 64;
    localparam int MAC_EVENT_BYTES = 1000;

    bru_epoch_tap mac_tap;

    // Writes START_SEQ and CTRL of the new session and commits the row at a
    // cycle with the given offset. The models follow before the commit,
    // because the first frame can leave before COMMIT_STATUS is read, and
    // nothing of the destination can leave while it is DISABLED.
    task mac_commit_at(int d, int offset, bit [7:0] epoch, bit [31:0] start_seq,
                       output longint commit_at, output int reason);
      bru_dest_cfg dc = env.cfg.dests[d];
      bit [31:0] ctrl;
      dc.enable = 1;
      dc.epoch = epoch;
      dc.init_seq = start_seq;
      ctrl = env.regs.dest_ctrl(dc);
      env.regs.wr(BRU_DEST_START_SEQ + d * BRU_DEST_STRIDE, start_seq);
      env.regs.wr(BRU_DEST_CTRL + d * BRU_DEST_STRIDE, ctrl);
      env.servers[d].start_session();
      env.sb.start_session(d);
      // the enable sends an ARP request at once, which is no repeat
      env.sb.arp_last_us.delete({32'(dc.port), dc.server_ip});
      while (((bru_cycle() - env.cfg.time_origin) % MAC_PERIOD) != offset) @(posedge env.ctl.clk);
      env.regs.gap_max = 0;
      commit_at = bru_cycle();
      env.regs.commit(BRU_COMMIT_KIND_DEST, d, reason);
      env.regs.gap_max = 3;
    endtask

    task t_session_start_mac();
      string tag = "session_start_mac";
      int reason;
      int st;
      bit ok;
      int bad_offsets[2][$];
      int first_delay[2][MAC_ROUNDS];
      int fast_rounds = 0;
      bit [47:0] expect_mac[2];
      bit [31:0] expect_ip[2];
      string kind[2] = '{"static", "ARP"};
      bit [7:0] epoch;
      bit [31:0] start_seq;
      longint commit_at;
      int event_bytes = MAC_EVENT_BYTES;
      int payload = 0;
      int hold = 0;
      void'($value$plusargs("mac_event_bytes=%d", event_bytes));
      void'($value$plusargs("mac_payload=%d", payload));
      void'($value$plusargs("mac_hold=%d", hold));

      used.delete();
      for (int d = 0; d < 2; d++) begin
        used.push_back(d);
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port = 0;
        env.cfg.dests[d].loss_backoff = 0;
        env.cfg.dests[d].loss_dead = 0;
        set_rto(d, 20, 20);
        env.cfg.streams[d].enable = 1;
        env.cfg.streams[d].dest = d;
      end
      arp_dest(1);
      env.attach_servers();
      env.src[0].idle_ppm = 0;
      // every failing round prints two error lines
      bru_log::max_print = 4 * 2 * MAC_ROUNDS + 30;
      mac_tap = new(env.mac[0]);
      env.mac[0].sinks.push_back(mac_tap);
      env.reset(20);
      fast_tick(MAC_PERIOD - 1);
      env.bring_up();
      if (payload != 0) env.regs.set_payload(payload);
      for (int d = 0; d < 2; d++) begin
        expect_mac[d] = env.cfg.dests[d].wire_mac();
        expect_ip[d] = env.cfg.dests[d].server_ip;
      end

      // FIRST SESSIONS, ADDRESSES KNOWN
      for (int d = 0; d < 2; d++) stream_events(d, MAC_EVENT_BYTES, MAC_EVENT_BYTES, 4);
      wait_sources_or_fail(100000);
      settle(100000, tag);
      if (fail_reason != "") return;
      expect_resolved(0, 1, tag);
      expect_resolved(1, 1, tag);

      for (int k = 0; k < MAC_ROUNDS; k++)
      for (int d = 0; d < 2; d++) begin
        int first = -1;
        int wrong = 0;
        int frames = 0;
        bru_tx_note w;

        // SESSION ENDS
        session_end(d, reason);
        need(reason == 0, $sformatf(
             "%s offset %0d: the commit that clears ENABLE of destination %0d was refused, reason %0d", tag,
             k, d, reason));
        if (fail_reason != "") return;
        poll_state(d, BRU_DEST_STATE_DISABLED, 20000, 20, ok, st);
        need(ok, $sformatf(
             "%s offset %0d: destination %0d still reads state %0d 20,000 cycles after its session ended",
             tag, k, d, st));
        if (fail_reason != "") return;

        // EVENT STAGED WHILE DISABLED
        stream_events(d, event_bytes, event_bytes, 1);
        wait_sources_or_fail(20000);
        if (fail_reason != "") return;
        repeat (200) @(posedge env.ctl.clk);

        // NEW SESSION, SAME SERVER
        epoch = 8'(env.cfg.dests[d].epoch + 1);
        start_seq = 32'h0010_0000 * (k + 1);
        if (hold) env.mac[0].tx_ready_ppm = 0;
        mac_commit_at(d, k, epoch, start_seq, commit_at, reason);
        env.mac[0].tx_ready_ppm = 1000000;
        need(reason == 0, $sformatf(
             "%s offset %0d: the new session of destination %0d under epoch %0d was refused, reason %0d",
             tag, k, d, epoch, reason));
        if (fail_reason != "") return;

        env.wait_settled(20000, ok);
        need(ok, $sformatf(
             "%s offset %0d: traffic of destination %0d did not settle within 20,000 cycles (%0d frames unacknowledged)",
             tag, k, d, env.sb.unacked_total()));
        if (fail_reason != "") return;

        // FRAMES OF THE NEW SESSION
        foreach (mac_tap.notes[i]) begin
          bru_tx_note n = mac_tap.notes[i];
          if (n.dest != d || n.epoch != epoch || n.start < commit_at) continue;
          frames++;
          if (first < 0) first = int'(n.start - commit_at);
          if (n.mac != expect_mac[d] || n.ip != expect_ip[d]) begin
            if (wrong == 0) w = n;
            wrong++;
          end
        end
        first_delay[d][k] = first;
        if (first >= 0 && first <= 100) fast_rounds++;
        need(frames > 0, $sformatf("%s offset %0d: no frame of destination %0d under epoch %0d was sent",
                                   tag, k, d, epoch));
        if (fail_reason != "") return;
        if (wrong != 0) begin
          bad_offsets[d].push_back(k);
          bru_log::error($sformatf(
              "%s offset %0d: %0s %0h of destination %0d (%0s MAC), session of epoch %0d, left %0d cycles after the commit with destination MAC %012h IP %s, the server's MAC is %012h IP %s (%0d of %0d frames of the session wrong)",
              tag, k, w.retx ? "resend of seq" : "first copy of seq", w.seq, d, kind[d], epoch,
              w.start - commit_at, w.mac, bru_ip_str(w.ip), expect_mac[d], bru_ip_str(expect_ip[d]),
              wrong, frames));
        end
      end

      // SUMMARY
      for (int d = 0; d < 2; d++) begin
        string list = "";
        foreach (first_delay[d][k]) list = {list, $sformatf(" %0d", first_delay[d][k])};
        $display("%s: destination %0d (%0s MAC), cycles from the commit to the first frame at offsets 0 to %0d:%s",
                 tag, d, kind[d], MAC_ROUNDS - 1, list);
        list = "";
        foreach (bad_offsets[d][i]) list = {list, $sformatf(" %0d", bad_offsets[d][i])};
        if (bad_offsets[d].size() != 0)
          bru_log::error($sformatf(
              "%s: destination %0d (%0s MAC), %0d of %0d commit offsets sent a frame of the new session with a wrong destination MAC, offsets%s",
              tag, d, kind[d], bad_offsets[d].size(), MAC_ROUNDS, list));
        else
          $display("%s: destination %0d (%0s MAC), every frame of its %0d sessions carried the server's MAC",
                   tag, d, kind[d], MAC_ROUNDS);
      end
      need(fast_rounds > 0, $sformatf(
           "%s: no first frame left within 100 cycles of its commit, the test did not reach its case", tag));
      check_dest_state();
    endtask
