    // RETRANSMIT LATENCY TARGET
    // Full load of 8,192-byte events on all four ports, 1% loss of data
    // frames and of acks, RTO.MIN equal to RTO.MAX, and every resend must
    // leave within 2 us of its deadline. With slow_port set port 3 runs at
    // 10 Gb/s. The loss monitor keeps its register values, which do not back
    // off at 1% loss, and each port is checked to have run at full load.
    // Every resend is listed with its wait behind resends of its port that
    // fell due earlier.
    //
    // The target needs 200 resends at each rate over the seeds of tests.txt.
    // At 1% loss a 25 Gb/s port resends about 0.021 frames per us and a
    // 10 Gb/s port about 0.0083, so four 25 Gb/s ports give 200 in about
    // 2.6 ms, which three runs of retx_target of 1.2 ms give. The 10 Gb/s
    // port needs about 24 ms, and a run of 2.6 ms already takes 14 to 16
    // minutes in CI against the 20 minutes that scripts/run_tests.sh allows
    // a run, so ten seeds of retx_target_10g split it. Each run checks a
    // floor well below its expected count.
    task t_retx_target(bit slow_port);
      string tag = slow_port ? "retx_target_10g" : "retx_target";
      longint run = slow_port ? 1400000 : 640000;
      int min_fast = 60;
      int min_slow = 12;
      longint t0;
      void'($value$plusargs("rt_run=%d", run));
      void'($value$plusargs("rt_min_fast=%d", min_fast));
      void'($value$plusargs("rt_min_slow=%d", min_slow));
      full_load_map(1024);
      for (int d = 0; d < 4; d++) set_rto(d, 60, 60);
      if (slow_port) env.cfg.ports[3].rate_gbps = 10;
      set_rtt(20, 2);
      set_loss(10000, 10000);
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      full_load_start();
      t0 = bru_cycle();
      repeat (run) @(posedge env.ctl.clk);
      for (int p = 0; p < 4; p++)
        retx_breakdown($sformatf("%s port %0d (%0d Gb/s)", tag, p, env.cfg.ports[p].rate_gbps), p, -1, 0);
      $display("%s: %0.0f us measured, the network lost %0d %0d %0d %0d data frames and %0d %0d %0d %0d acks on ports 0 to 3",
               tag, ns_of(run) / 1000.0, env.net[0].lost, env.net[1].lost, env.net[2].lost,
               env.net[3].lost, env.net[0].acks_lost, env.net[1].acks_lost, env.net[2].acks_lost,
               env.net[3].acks_lost);
      full_load_check(tag, t0 + 100 * env.sb.cycles_per_us, bru_cycle());
      latency_report($sformatf("%s 25 Gb/s ports", tag), slow_port ? 4'b0111 : 4'b1111, -1, 2000.0,
                     min_fast, 0, 1);
      if (slow_port)
        latency_report($sformatf("%s 10 Gb/s port", tag), 4'b1000, -1, 2000.0, min_slow, 0, 1);
      drain(200000, tag);
    endtask

    // Each port must have run at full load over [t0, t1), its wire busy for
    // at least 95% of its line rate
    function void full_load_check(string tag, longint t0, longint t1);
      for (int p = 0; p < 4; p++) begin
        longint new_bytes, wire_bytes, idle, full;
        int retx, max_flight;
        real wire_pct;
        port_profile(p, p, t0, t1, new_bytes, retx, wire_bytes, idle, full, max_flight);
        wire_pct = 100.0 * real'(wire_bytes) / (real'(t1 - t0) * env.cfg.port_bytes_per_clk(p));
        $display("%s: port %0d at %0d Gb/s carried %0.2f Gb/s of new payload and %0d resends, wire %0.1f%% of the line, window full %0d cycles",
                 tag, p, env.cfg.ports[p].rate_gbps, gbps_of(new_bytes, t1 - t0), retx, wire_pct, full);
        if (wire_pct < 95.0)
          bru_log::error($sformatf("%s: port %0d was busy for %0.1f%% of its line rate, not at full load",
                                   tag, p, wire_pct));
      end
    endfunction

    // Last sequence number destination d has sent as a first copy
    function bit [31:0] last_new_seq(int d);
      if (env.sb.tx_order[d].size() == 0) return env.cfg.dests[d].init_seq - 1;
      return env.sb.tx_order[d][$];
    endfunction

    // Position of resend {d, seq} in the latency records of port p, -1 if
    // it was not measured
    function int resend_index(int p, int d, bit [31:0] seq);
      foreach (env.sb.retx_lat_seq[p][i])
        if (env.sb.retx_lat_dest[p][i] == d && env.sb.retx_lat_seq[p][i] == seq) return i;
      return -1;
    endfunction

    // SEVERAL DUE FRAMES OF ONE DESTINATION
    // Full load with one destination per port, port 3 at 10 Gb/s. Every
    // 40 us the network loses four consecutive frames of each destination,
    // so four of its resends fall due within 2 us (within 4 us at 10 Gb/s).
    // Every resend must leave within 2 us of its deadline, and every run of
    // lost frames planned early enough to fall due before the end must have
    // all four resends measured. Four resends per 40 us are 150 wire bytes
    // per us, above the reset RETX_SHARE of a 10 Gb/s port (127), so port 3
    // gets RETX_SHARE 80 (391 bytes per us) as in retx_latency_10g, and the
    // loss monitor is off, so the share keeps credit and the intake stays at
    // full load.
    task t_retx_due_run();
      longint run = 420000;
      bit running = 1;
      bit [31:0] first_lost[4][$];
      longint planned[$];
      longint cutoff;
      int missing = 0;
      int complete = 0;
      int bursts = 0;
      real spread_worst = 0.0;
      void'($value$plusargs("rt_run=%d", run));
      full_load_map(1024);
      for (int d = 0; d < 4; d++) begin
        set_rto(d, 60, 60);
        env.cfg.dests[d].loss_backoff = 0;
        env.cfg.dests[d].loss_dead = 0;
      end
      env.cfg.ports[3].rate_gbps = 10;
      env.cfg.ports[3].retx_share = 80;
      set_rtt(20, 2);
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      full_load_start();
      fork
        while (running) begin
          repeat (40 * 533) @(posedge env.ctl.clk);
          if (!running) break;
          planned.push_back(bru_cycle());
          for (int d = 0; d < 4; d++) begin
            bit [31:0] s = last_new_seq(d) + (d == 3 ? 6 : 12);
            for (int k = 0; k < 4; k++) env.net[d].drop_first[{8'(d), 32'(s + k)}] = 1;
            first_lost[d].push_back(s);
          end
        end
      join_none
      repeat (run) @(posedge env.ctl.clk);
      running = 0;
      // runs whose four resends were all measured, and how far apart they
      // left; a run planned 20 us more than RTO before the end is due in the
      // run
      cutoff = bru_cycle() - longint'(60 + 20) * env.sb.cycles_per_us;
      for (int d = 0; d < 4; d++)
        foreach (first_lost[d][r]) begin
          int idx[4];
          bit all = 1;
          for (int k = 0; k < 4; k++) begin
            idx[k] = resend_index(d, d, first_lost[d][r] + k);
            if (idx[k] < 0) all = 0;
          end
          bursts++;
          if (!all) begin
            if (planned[r] < cutoff) missing++;
            continue;
          end
          complete++;
          begin
            real spread = ns_of(env.sb.retx_lat_start[d][idx[3]] - env.sb.retx_lat_start[d][idx[0]]);
            if (spread > spread_worst) spread_worst = spread;
          end
        end
      $display("retx_due_run: %0d runs of four lost frames planned, %0d with all four resends measured, %0d due before the end without, first to last resend at most %0.0f ns apart",
               bursts, complete, missing, spread_worst);
      latency_report("retx_due_run 25 Gb/s ports", 4'b0111, -1, 2000.0, 150);
      latency_report("retx_due_run 10 Gb/s port", 4'b1000, -1, 2000.0, 40);
      need(missing == 0, $sformatf("retx_due_run: %0d runs of lost frames due before the end were not all resent and measured",
                                   missing));
      drain(200000, "retx_due_run");
    endtask

    // BACKLOGGED DESTINATION AT ITS INTAKE LIMIT
    // Port 0 carries destination 0, held to an INTAKE.RATE of 1,250 bytes per
    // us and always backlogged, so that its own grants keep its intake bucket
    // near zero, and destination 4, backlogged without a limit. Every 20 us
    // the network loses one frame of destination 0. Each resend must leave
    // within 2 us of its deadline.
    task t_retx_intake_limit();
      longint run = 260000;
      bit running = 1;
      int lost = 0;
      void'($value$plusargs("rt_run=%d", run));
      used.delete();
      foreach (env.cfg.dests[d])
        if (d == 0 || d == 4) begin
          env.cfg.dests[d].enable = 1;
          env.cfg.dests[d].port = 0;
          set_rto(d, 40, 40);
          env.cfg.dests[d].loss_backoff = 0;
          for (int k = 0; k < 4; k++) begin
            int s = k * 16 + d;
            used.push_back(s);
            env.cfg.streams[s].enable = 1;
            env.cfg.streams[s].dest = d;
          end
        end
      env.cfg.dests[0].intake_mbps = 10000;
      env.attach_servers();
      set_rtt(20, 2);
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      full_load_start();
      fork
        while (running) begin
          repeat (20 * 533) @(posedge env.ctl.clk);
          if (!running) break;
          env.net[0].drop_first[{8'd0, 32'(last_new_seq(0) + 4)}] = 1;
          lost++;
        end
      join_none
      repeat (run) @(posedge env.ctl.clk);
      running = 0;
      begin
        longint n0 = 0;
        longint n4 = 0;
        longint t0 = env.sb.tx_probe[0].size() != 0 ? env.sb.tx_probe[0][0].start : 0;
        foreach (env.sb.tx_probe[0][i]) begin
          if (env.sb.tx_probe[0][i].retx) continue;
          if (env.sb.tx_probe[0][i].dest == 0) n0 += env.sb.tx_probe[0][i].length + 98;
          else n4 += env.sb.tx_probe[0][i].length + 98;
        end
        $display("retx_intake_limit: %0d frames of destination 0 lost on purpose; new wire bytes per us: destination 0 %0.0f (INTAKE.RATE 1250), destination 4 %0.0f",
                 lost, real'(n0) * 1000.0 / ns_of(bru_cycle() - t0),
                 real'(n4) * 1000.0 / ns_of(bru_cycle() - t0));
        if (real'(n0) * 1000.0 / ns_of(bru_cycle() - t0) < 1000.0)
          bru_log::error("retx_intake_limit: destination 0 did not run at its intake limit");
      end
      retx_breakdown("retx_intake_limit destination 0", 0, 32'h1, 0);
      latency_report("retx_intake_limit destination 0", 4'b0001, 32'h1, 2000.0, 15);
      drain(200000, "retx_intake_limit");
    endtask

    // LAST FRAME OF A DESTINATION LOST
    // Four destinations on port 0 at the reset values of RETX_SHARE and
    // RETX_RATE. Destinations 0, 2 and 3 stay backlogged. Destination 1 sends
    // 20 events of 8,192 bytes (120 frames) and stops, and the network loses
    // its last frame. That frame must be resent within 2 us of its deadline
    // and acknowledged while the others keep the port busy.
    task t_retx_last_frame();
      int events = 10;  // per stream, two streams
      bit [31:0] last_seq;
      longint t0;
      bit ok = 0;
      used.delete();
      for (int d = 0; d < 4; d++) begin
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port = 0;
        env.cfg.dests[d].retx_rate = -1;
        set_rto(d, 50, 50);
        for (int k = 0; k < 2; k++) begin
          int s = k * 16 + d;
          used.push_back(s);
          env.cfg.streams[s].enable = 1;
          env.cfg.streams[s].dest = d;
        end
      end
      env.cfg.ports[0].retx_share = -1;
      env.attach_servers();
      last_seq = env.cfg.dests[1].init_seq + 32'(events * 2 * 6 - 1);
      env.net[0].drop_first[{8'd1, last_seq}] = 1;
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      full_load_start();
      stream_events(1, 8192, 8192, events);
      stream_events(17, 8192, 8192, events);
      // the last frame leaves, then it must be acknowledged within RTO and a
      // few us
      t0 = bru_cycle();
      while (bru_cycle() - t0 < 200000 && bru_seq_lt(last_new_seq(1), last_seq)) @(posedge env.ctl.clk);
      need(last_new_seq(1) == last_seq, "retx_last_frame: destination 1 did not send its last frame");
      if (fail_reason != "") return;
      t0 = bru_cycle();
      while (bru_cycle() - t0 < 60 * 533 + 20000 && !ok) begin
        @(posedge env.ctl.clk);
        ok = env.servers[1].cum == last_seq + 1 && env.sb.unacked[1].size() == 0;
      end
      begin
        string outcome = ok ? "acknowledged" : "not acknowledged";
        $display("retx_last_frame: destination 1 sent its last frame (seq %0h), %0d resends of it in all; %s %0.1f us after it left",
                 last_seq, env.sb.dest_retx[1], outcome, ns_of(bru_cycle() - t0) / 1000.0);
      end
      need(ok, "retx_last_frame: the lost last frame of destination 1 was not resent and acknowledged");
      if (resend_index(0, 1, last_seq) < 0)
        bru_log::error("retx_last_frame: no measured resend of the last frame");
      latency_report("retx_last_frame destination 1", 4'b0001, 32'h2, 2000.0, 1);
      latency_report("retx_last_frame all destinations", 4'b0001, -1, 2000.0, 1);
      drain(200000, "retx_last_frame");
    endtask

    // TWO RESENDS DUE TOGETHER ON A 10 GB/S PORT
    // Port 3 runs at 10 Gb/s and carries destinations 3 and 7, backlogged
    // with RTO fixed at 60 and 59 us, while ports 0 to 2 run at full load.
    // Every 25 us the network loses a frame of each of the two that leave
    // close together, so their resends fall due 0 to 2 us apart. Both must
    // leave within 2 us of their deadlines.
    task t_retx_10g_pair();
      longint run = 440000;
      bit running = 1;
      bit [31:0] pair_a[$];  // lost frames of destinations 3 and 7
      bit [31:0] pair_b[$];
      int k = 0;
      int close = 0;
      int measured = 0;
      real gap_worst = 0.0;
      void'($value$plusargs("rt_run=%d", run));
      full_load_map(1024);
      env.cfg.dests[7].enable = 1;
      env.cfg.dests[7].port = 3;
      env.cfg.dests[7].window = 1024;
      env.cfg.dests[7].quota = 1024;
      foreach (used[i])
        if (env.cfg.streams[used[i]].dest == 3 && (k++ % 2) == 1) env.cfg.streams[used[i]].dest = 7;
      env.attach_servers();
      for (int d = 0; d < 8; d++) set_rto(d, 60, 60);
      set_rto(7, 59, 59);
      env.cfg.ports[3].rate_gbps = 10;
      set_rtt(20, 2);
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      full_load_start();
      fork
        while (running) begin
          repeat (25 * 533) @(posedge env.ctl.clk);
          if (!running) break;
          pair_a.push_back(last_new_seq(3) + 4);
          pair_b.push_back(last_new_seq(7) + 4);
          env.net[3].drop_first[{8'd3, pair_a[$]}] = 1;
          env.net[3].drop_first[{8'd7, pair_b[$]}] = 1;
        end
      join_none
      repeat (run) @(posedge env.ctl.clk);
      running = 0;
      foreach (pair_a[i]) begin
        int a = resend_index(3, 3, pair_a[i]);
        int b = resend_index(3, 7, pair_b[i]);
        longint dd;
        if (a < 0 || b < 0) continue;
        measured++;
        dd = env.sb.retx_lat_deadline[3][b] - env.sb.retx_lat_deadline[3][a];
        if (dd < 0) dd = -dd;
        if (dd <= env.sb.cycles_per_us) begin
          real gap = ns_of(env.sb.retx_lat_start[3][b] - env.sb.retx_lat_start[3][a]);
          if (gap < 0) gap = -gap;
          close++;
          if (gap > gap_worst) gap_worst = gap;
          $display("retx_10g_pair: deadlines %0d ns apart, resends after %0.0f and %0.0f ns, %0.0f ns apart",
                   longint'(ns_of(dd)), env.sb.retx_lat_ns[3][a], env.sb.retx_lat_ns[3][b], gap);
        end
      end
      $display("retx_10g_pair: %0d pairs lost, %0d with both resends measured, %0d due within 1 us of each other, which left at most %0.0f ns apart",
               pair_a.size(), measured, close, gap_worst);
      latency_report("retx_10g_pair 10 Gb/s port", 4'b1000, -1, 2000.0, 20);
      need(close >= 4, "retx_10g_pair: fewer than four pairs of resends fell due within 1 us of each other");
      drain(200000, "retx_10g_pair");
    endtask

    // ACK WHILE THE FRAME WAITS READ AHEAD
    // As ack_at_expiry, one silent destination with RTO fixed at 30 us whose
    // first copies the test acks itself, but each offset is taken from the
    // frame's deadline tick, READ_AHEAD_US after its timer fires. The
    // offsets run from before the firing tick to past the end of the deadline
    // tick, so most acks arrive after the frame was read, while it waits in
    // the retransmit queue. The rule of ae_deadline_rule holds, RETX_FRAMES
    // must count exactly the resends on the port and EXPIRIES at least as
    // many, every resend must leave at its deadline tick or later and within
    // 2 us of it, and all slots must be free afterwards. The test fails if
    // fewer than ten frames were read, acknowledged ae_margin cycles or more
    // before their deadline and then dropped, since then the case was not
    // reached.
    task t_ack_during_readahead();
      int tick;
      int lo;
      int hi;
      int quota = 32;
      int swept;
      int probe_frames = 0;
      longint c0[5];
      longint c1[5];
      longint t0;
      bit [31:0] v;
      map_streams(1, 1, 1);
      set_rto(0, ae_rto, ae_rto);
      env.cfg.dests[0].window = 64;
      env.cfg.dests[0].quota = quota;
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].loss_backoff = 0;
      env.servers[0].silent = 1;
      env.mac[0].rx_line_rate = 0;
      env.net[0].delay_min = 100;
      env.net[0].delay_max = 100;
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      env.regs.rd(BRU_GLOBAL_TICK_PRESCALE, v);
      ae_tick_cycles = int'(v[15:0]) + 1;
      tick = env.sb.cycles_per_us;
      lo = -(env.cfg.read_ahead_us * tick + 250);
      hi = tick + 200;
      void'($value$plusargs("ae_lo=%d", lo));
      void'($value$plusargs("ae_hi=%d", hi));
      for (int o = lo; o <= hi; o += 5) ae_offsets.insert($urandom_range(ae_offsets.size(), 0), o);
      swept = ae_offsets.size();
      dest_stats(0, c0);
      ae_mode = 1;
      fork
        ae_acker();
        ae_watch();
      join_none
      stream_events(used[0], 64, 1400, 2 * swept, 700);
      gen_of(used[0]).jitter = 200;
      t0 = bru_cycle();
      while (ae_offsets.size() != 0 && bru_cycle() - t0 < longint'(swept) * 2000)
        @(posedge env.ctl.clk);
      gen_of(used[0]).count = 0;
      need(ae_offsets.size() == 0, "ack_during_readahead: the sweep did not use every offset");
      wait_sources_or_fail(50000);
      settle(100000, "ack_during_readahead sweep");
      if (fail_reason != "") return;
      dest_stats(0, c1);

      // COUNTERS AND THE RULE
      // The k-th last beat on s_mac_rx ends the k-th ack.
      begin
        longint beat_of[bit [31:0]];
        int read_dropped;
        if (ae_last_beats.size() < ae_sent.size())
          bru_log::error($sformatf("ack_during_readahead: %0d acks queued, %0d seen on s_mac_rx",
                                   ae_sent.size(), ae_last_beats.size()));
        foreach (ae_sent[k]) if (k < ae_last_beats.size()) beat_of[ae_sent[k]] = ae_last_beats[k];
        $display("ack_during_readahead: %0d frames, %0d acked at an offset from %0d to %0d cycles of the deadline tick (%0d placed behind the previous ack); EXPIRIES %0d, RETX_FRAMES %0d, ACKS %0d, ACKS_IGNORED %0d",
                 ae_order.size(), ae_off_of.size(), lo, hi, ae_unswept, c1[0] - c0[0],
                 c1[1] - c0[1], c1[4] - c0[4], c1[3] - c0[3]);
        ae_deadline_rule("ack_during_readahead", beat_of, c1[0] - c0[0], read_dropped);
        expect_eq("ack_during_readahead: RETX_FRAMES against the resends on the port", c1[1] - c0[1],
                  env.sb.dest_retx[0]);
        expect_eq("ack_during_readahead: ACKS against the acks sent", c1[4] - c0[4], ae_acks);
        expect_eq("ack_during_readahead: ACKS_IGNORED", c1[3] - c0[3], 0);
        if (env.sb.dest_retx[0] > c1[0] - c0[0])
          bru_log::error($sformatf("ack_during_readahead: %0d resends but %0d expiries counted",
                                   env.sb.dest_retx[0], c1[0] - c0[0]));
        foreach (ae_resent[s])
          if (ae_resent[s] > 1)
            bru_log::error($sformatf("ack_during_readahead: frame %0h resent %0d times", s, ae_resent[s]));
        if (read_dropped < 10)
          bru_log::error($sformatf("ack_during_readahead: %0d frames read, acknowledged ahead of their deadline and dropped, the case needs 10",
                                   read_dropped));
      end
      latency_report("ack_during_readahead resends", 4'b0001, 32'h1, 2000.0, 1);

      // NO SLOT LEFT BEHIND
      ae_mode = 2;
      t0 = bru_cycle();
      stream_events(used[0], 64, 1400, quota + 8, 0);
      repeat (20 * ae_tick_cycles) @(posedge env.ctl.clk);
      foreach (env.sb.tx_probe[0][n])
        if (env.sb.tx_probe[0][n].start >= t0 && !env.sb.tx_probe[0][n].retx) probe_frames++;
      $display("ack_during_readahead: %0d new frames left without acks, quota %0d", probe_frames, quota);
      expect_eq("ack_during_readahead: new frames sent with the quota free and no acks", probe_frames, quota);
      ae_mode = 0;
      env.mac[0].rx_send(ack_frame(0, env.servers[0].cum,
                                   32'((bru_cycle() - env.sb.time_origin) / ae_tick_cycles)));
      env.servers[0].silent = 0;
      wait_sources_or_fail(200000);
      settle(200000, "ack_during_readahead");
    endtask

    // REPLAYED FRAME LOST AGAIN
    // Destination 0 has INTAKE.RATE 1,250 bytes per us and RTO fixed at
    // 20 us. Its server goes silent, its frames reach the retry limit of 3
    // and the window (about 60 frames) is replayed to the standby, paced by
    // the intake bucket, whose credit the replay pops keep near zero. The
    // network loses every fourth replayed frame. Each frame it lost must be
    // resent within 2 us of its deadline and reach the standby. A frame
    // marked for loss that was replayed before the mark was set is not lost
    // and is left out.
    task t_replay_lost_standby();
      bit ok;
      bit [31:0] from;
      bit [31:0] upto;
      bit [31:0] lost[$];
      int dropped = 0;
      int got = 0;
      int resent = 0;
      failover_setup(3, 256);
      env.cfg.dests[0].intake_mbps = 10000;
      env.cfg.dests[0].loss_backoff = 0;
      env.cfg.dests[0].replay_first = 1;
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      foreach (used[i]) stream_events(used[i], 8192, 8192, 20);
      repeat (60000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_failover(0, 300000, ok);
      need(ok, "replay_lost_standby: no failover to the standby");
      if (!ok) return;
      from = env.sb.cum[0];
      upto = last_new_seq(0);
      for (bit [31:0] s = from + 2; bru_seq_lt(s, upto); s += 4) begin
        env.net[0].drop_first[{8'd0, s}] = 1;
        lost.push_back(s);
      end
      $display("replay_lost_standby: replay from %0h to %0h, %0d replayed frames to be lost",
               from, upto, lost.size());
      wait_sources_or_fail(400000);
      settle(300000, "replay_lost_standby");
      foreach (lost[i]) begin
        bit [39:0] key = {8'd0, lost[i]};
        if (env.net[0].drop_first.exists(key)) begin
          env.net[0].drop_first.delete(key);
          continue;
        end
        dropped++;
        if (resend_index(0, 0, lost[i]) >= 0) resent++;
        else bru_log::error($sformatf("replay_lost_standby: replayed frame %0h was lost and has no measured resend",
                                      lost[i]));
        if (env.servers[0].received(lost[i])) got++;
        else bru_log::error($sformatf("replay_lost_standby: replayed frame %0h was lost and never reached the standby",
                                      lost[i]));
      end
      $display("replay_lost_standby: %0d replayed frames marked for loss, %0d of them lost, %0d of those resent and measured, %0d received by the standby, %0d duplicates there",
               lost.size(), dropped, resent, got, env.servers[0].dups);
      need(dropped >= 5, "replay_lost_standby: the replay was too short to lose five frames");
      latency_report("replay_lost_standby resends to the standby", 4'b0001, 32'h1, 2000.0, 1,
                     env.failover_cycle[0]);
      check_after_failover("replay_lost_standby", 1);
    endtask

    // PAYLOAD BURST OF A FRAME FAILS
    // 8 KB slots and 6,000-byte payloads, so the metadata word and the first
    // 4,064 payload bytes of a frame are one burst and the rest a second.
    // For the third frame of destinations 0 and 1 the DRAM model answers the
    // second burst with an error every time, after the first was written
    // OKAY, and leaves the slot's old bytes in place, so the write is given
    // up. The network loses the first copy of both frames. Destination 0 gets
    // its error responses 8 us late, so its timer (RTO fixed at 10 us)
    // expires while the write is still retried; destination 1 gets them at
    // once, so the expiry finds the frame without a copy. Neither slot may be
    // read, no stale payload may reach a server, and both destinations must
    // halt with NOCOPY, INT_STATUS.HALTED, ERR_STATUS.WRITE_FAIL and irq.
    // Destinations 2 and 3 deliver everything.
    task t_dram_payload_fail();
      bit [31:0] target = 2;
      bit [31:0] v;
      bit [63:0] fails;
      bit [63:0] retry;
      bit [63:0] expiries[2];
      int slot_of_target[2];
      int st;
      int ep;
      bit ok;
      env.cfg.slot_log2 = 13;
      map_streams(4, 4, 4);
      foreach (used[i]) env.cfg.streams[used[i]].quota_bytes = 9600;
      for (int d = 0; d < 2; d++) begin
        set_rto(d, 10, 10);
        env.cfg.dests[d].loss_backoff = 0;
        env.cfg.dests[d].loss_dead = 0;
        env.dram.fail_payload_of[{8'(d), env.cfg.dests[d].init_seq + target}] = 1;
        env.net[d].drop_first[{8'(d), env.cfg.dests[d].init_seq + target}] = 1;
      end
      env.dram.fail_b_lat[{8'd0, env.cfg.dests[0].init_seq + target}] = 8 * 533;
      env.sb.probe = 1;
      start_block();
      env.regs.set_payload(6000);
      env.regs.wr(BRU_GLOBAL_INT_MASK, 32'(1) << BRU_GLOBAL_INT_STATUS_HALTED_LSB);
      repeat (500) @(posedge env.ctl.clk);
      // destinations 0 and 1 send two events (four frames), the others twenty
      foreach (used[i]) stream_events(used[i], 8192, 8192, env.cfg.streams[used[i]].dest < 2 ? 2 : 20);
      for (int d = 0; d < 2; d++) begin
        wait_state(d, BRU_DEST_STATE_HALTED, 200000, ok);
        need(ok, $sformatf("dram_payload_fail: destination %0d did not halt", d));
      end
      wait_sources_or_fail(300000);
      repeat (20000) @(posedge env.ctl.clk);
      for (int d = 0; d < 2; d++) begin
        env.regs.dest_status(d, st, ep, v);
        $display("dram_payload_fail: destination %0d state %0d, STATUS %08h, its server's cumulative point %0h",
                 d, st, v, env.servers[d].cum);
        expect_eq($sformatf("dram_payload_fail: destination %0d state", d), st, BRU_DEST_STATE_HALTED);
        expect_eq($sformatf("dram_payload_fail: destination %0d STATUS.NOCOPY", d),
                  v[BRU_DEST_STATUS_NOCOPY_LSB], 1);
        if (env.servers[d].received(env.cfg.dests[d].init_seq + target))
          bru_log::error($sformatf("dram_payload_fail: the frame without a copy reached server %0d", d));
        env.regs.stat_dest(d, BRU_STAT_DEST_EXPIRIES_LO_OFFSET, expiries[d]);
        slot_of_target[d] = -1;
        foreach (env.sb.slots[n])
          if (env.sb.slots[n].has_frame && env.sb.slots[n].dest == d &&
              env.sb.slots[n].seq == env.cfg.dests[d].init_seq + target)
            slot_of_target[d] = n;
        foreach (env.sb.rd_probe[i])
          if (slot_of_target[d] >= 0 && env.sb.rd_probe[i].slot == slot_of_target[d])
            bru_log::error($sformatf("dram_payload_fail: slot %0d, whose write was given up, was read at cycle %0d",
                                     slot_of_target[d], env.sb.rd_probe[i].ar));
      end
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_FAIL_LO, fails);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO, retry);
      $display("dram_payload_fail: %0d error responses to failing payloads, %0d bursts written again into their slots; DRAM_WRITE_FAIL %0d, DRAM_WRITE_RETRY %0d, EXPIRIES %0d and %0d, %0d DRAM reads in all",
               env.dram.payload_fails, env.dram.payload_rewrites, fails, retry, expiries[0],
               expiries[1], env.dram.reads);
      expect_eq("dram_payload_fail: DRAM_WRITE_FAIL", fails, 2);
      expect_eq("dram_payload_fail: DRAM_WRITE_RETRY against the bursts written again", retry,
                env.dram.payload_rewrites);
      if (env.dram.payload_fails < 8)
        bru_log::error($sformatf("dram_payload_fail: only %0d error responses, a write is given up after 4",
                                 env.dram.payload_fails));
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, v);
      expect_eq("dram_payload_fail: ERR_STATUS.WRITE_FAIL", v[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB], 1);
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq("dram_payload_fail: INT_STATUS.HALTED", v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
      expect_eq("dram_payload_fail: INT_STATUS.ERROR", v[BRU_GLOBAL_INT_STATUS_ERROR_LSB], 1);
      expect_eq("dram_payload_fail: irq with HALTED unmasked", env.irq_level(), 1);
      // the halted destinations are drained, their undelivered events excused
      env.sb.excused[0] = 1;
      env.sb.excused[1] = 1;
      env.disable_dest(0);
      env.disable_dest(1);
      settle(200000, "dram_payload_fail");
    endtask
