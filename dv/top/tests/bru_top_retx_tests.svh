    // LOSS, TIMERS AND NETWORK SETTINGS
    // One-way delay of frames and acks, so the round trip is rtt_us with
    // jitter_us of spread, which also reorders frames.
    function void set_rtt(int rtt_us, int jitter_us);
      int half = rtt_us * 533 / 2;
      int spread = jitter_us * 533 / 4;
      foreach (env.net[p]) begin
        env.net[p].delay_min = half - spread;
        env.net[p].delay_max = half + spread;
        env.net[p].ack_delay_min = half - spread;
        env.net[p].ack_delay_max = half + spread;
      end
    endfunction

    function void set_loss(int data_ppm, int ack_ppm);
      foreach (env.net[p]) begin
        env.net[p].loss_ppm = data_ppm;
        env.net[p].ack_loss_ppm = ack_ppm;
      end
    endfunction

    function void set_rto(int d, int min_us, int max_us);
      env.cfg.dests[d].rto_min_us = min_us;
      env.cfg.dests[d].rto_max_us = max_us;
    endfunction

    // Backlogged 8,192-byte events from 64 streams to four destinations, one
    // per port, with a window sized for the round trip and the timeout
    function void full_load_map(int window = 1024);
      map_streams(64, 4, 4);
      for (int d = 0; d < 4; d++) begin
        env.cfg.dests[d].window = window;
        env.cfg.dests[d].quota  = window;
      end
    endfunction

    function void full_load_start();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 8192;
        g.size_max = 8192;
        g.count = 1000000;
      end
      foreach (env.src[l]) env.src[l].idle_ppm = 0;
    endfunction

    // Stops the sources, lets the network go lossless and waits for every
    // event to be delivered and acknowledged
    task drain(longint cycles, string what);
      set_loss(0, 0);
      foreach (env.net[p]) env.net[p].corrupt_ppm = 0;
      for (int s = 0; s < 64; s++) env.src[s/16].gen[s%16].count = 0;
      wait_sources_or_fail(cycles);
      settle(cycles, what);
    endtask

    // Payload goodput of each port over the next cycles
    task measure_goodput(longint cycles, output real gbps[4], output longint spurious[4],
                         output longint retx[4]);
      longint b0[4];
      longint s0[4];
      longint r0[4];
      longint t0 = bru_cycle();
      foreach (b0[p]) begin
        b0[p] = env.sb.rel_bytes[p];
        s0[p] = env.sb.tx_spurious[p];
        r0[p] = env.sb.tx_retx[p];
      end
      repeat (cycles) @(posedge env.ctl.clk);
      foreach (b0[p]) begin
        gbps[p] = real'(env.sb.rel_bytes[p] - b0[p]) * 8.0 /
            (real'(bru_cycle() - t0) * real'(BRU_CLK_PS) / 1000.0);
        spurious[p] = env.sb.tx_spurious[p] - s0[p];
        retx[p] = env.sb.tx_retx[p] - r0[p];
      end
    endtask

    // Time resend k of port p spent behind resends of the same port that
    // fell due before it: the part of their wire time inside its own wait
    function real behind_ns(int p, int k);
      longint due = env.sb.retx_lat_deadline[p][k];
      longint start = env.sb.retx_lat_start[p][k];
      longint t = 0;
      foreach (env.sb.retx_lat_deadline[p][j]) begin
        longint a;
        longint b;
        if (j == k || env.sb.retx_lat_deadline[p][j] > due) continue;
        if (env.sb.retx_lat_deadline[p][j] == due && env.sb.retx_lat_start[p][j] > start) continue;
        a = env.sb.retx_lat_start[p][j] > due ? env.sb.retx_lat_start[p][j] : due;
        b = env.sb.retx_lat_stop[p][j] + 1 < start ? env.sb.retx_lat_stop[p][j] + 1 : start;
        if (b > a) t += b - a;
      end
      return ns_of(t);
    endfunction

    // Figures of the last latency_report
    int rep_n;
    real rep_median;
    real rep_worst;
    real rep_worst_behind;
    real rep_worst_excess;

    // Latency distribution of the retransmissions measured on the given ports
    // and destinations, with the wait behind earlier-due resends of the same
    // port, checked against the bound. With each set, every resend gets a line
    // of its own.
    function void latency_report(string tag, int ports_mask, int dests_mask, real bound_ns,
                                 int min_samples, longint from_cycle = 0, bit each = 0);
      real v[$];
      real w[$];
      real x[$];
      real worst = -1.0e9;
      real worst_x = -1.0e9;
      int over = 0;
      int over_x = 0;
      int waited = 0;
      for (int p = 0; p < 4; p++)
        if (ports_mask[p])
          foreach (env.sb.retx_lat_ns[p][i])
            if (dests_mask[env.sb.retx_lat_dest[p][i]] && env.sb.retx_lat_start[p][i] >= from_cycle) begin
              real b = behind_ns(p, i);
              if (each)
                $display("%s: resend %0d port %0d dest %0d seq %0h, deadline TIME_US %0d, first beat %0.0f ns after it, %0.0f ns of that behind earlier-due resends of the port",
                         tag, v.size(), p, env.sb.retx_lat_dest[p][i], env.sb.retx_lat_seq[p][i],
                         (env.sb.retx_lat_deadline[p][i] - env.sb.time_origin) / env.sb.cycles_per_us,
                         env.sb.retx_lat_ns[p][i], b);
              v.push_back(env.sb.retx_lat_ns[p][i]);
              w.push_back(b);
              x.push_back(env.sb.retx_lat_ns[p][i] - b);
              if (b > 0.0) waited++;
            end
      rep_n = v.size();
      if (v.size() == 0) begin
        bru_log::error($sformatf("%s: no retransmission was measured", tag));
        return;
      end
      foreach (v[i]) begin
        if (v[i] > worst) worst = v[i];
        if (v[i] > bound_ns) over++;
        if (x[i] > worst_x) worst_x = x[i];
        if (x[i] > bound_ns) over_x++;
      end
      v.sort();
      w.sort();
      rep_median = pct(v, 50);
      rep_worst = worst;
      rep_worst_behind = w[$];
      rep_worst_excess = worst_x;
      $display(
          "%s: %0d resends, deadline to first beat median %0.0f ns, p90 %0.0f ns, p99 %0.0f ns, worst %0.0f ns, %0d over %0.0f ns (target 2 us); behind earlier-due resends of the port: %0d resends waited, median %0.0f ns, worst %0.0f ns; worst less that wait %0.0f ns, %0d over %0.0f ns",
          tag, v.size(), pct(v, 50), pct(v, 90), pct(v, 99), worst, over, bound_ns, waited,
          pct(w, 50), w[$], worst_x, over_x, bound_ns);
      if (v.size() < min_samples)
        bru_log::error($sformatf("%s: %0d retransmissions measured, the test needs %0d", tag,
                                 v.size(), min_samples));
      if (worst > bound_ns)
        bru_log::error($sformatf("%s: worst deadline to retransmission %0.0f ns above %0.0f ns",
                                 tag, worst, bound_ns));
      // a frame waits until TIME_US reaches its deadline, and the allowance
      // covers the cycle in which TIME_US starts counting
      if (v[0] < -ns_of(4))
        bru_log::error($sformatf("%s: a retransmission left %0.0f ns before its deadline", tag, v[0]));
    endfunction

    task read_dest_counters(int d, output bit [63:0] expiries, output bit [63:0] retx,
                            output bit [63:0] ignored);
      env.regs.stat_dest(d, BRU_STAT_DEST_EXPIRIES_LO_OFFSET, expiries);
      env.regs.stat_dest(d, BRU_STAT_DEST_RETX_FRAMES_LO_OFFSET, retx);
      env.regs.stat_dest(d, BRU_STAT_DEST_ACKS_IGNORED_LO_OFFSET, ignored);
    endtask

    task expect_state(int d, int state, string what);
      int st;
      int ep;
      bit [31:0] raw;
      env.regs.dest_status(d, st, ep, raw);
      if (st != state)
        bru_log::error($sformatf("%s: destination %0d in state %0d, expected %0d", what, d, st, state));
      if (ep != env.cfg.dests[d].epoch)
        bru_log::error($sformatf("%s: destination %0d epoch %0d, expected %0d", what, d, ep,
                                 env.cfg.dests[d].epoch));
    endtask

    // Waits up to the given cycles for a destination state, 0 on timeout
    task wait_state(int d, int state, longint cycles, output bit ok);
      int st;
      int ep;
      bit [31:0] raw;
      longint t0 = bru_cycle();
      ok = 0;
      while (bru_cycle() - t0 < cycles) begin
        env.regs.dest_status(d, st, ep, raw);
        if (st == state) begin
          ok = 1;
          return;
        end
        repeat (200) @(posedge env.ctl.clk);
      end
    endtask

    task wait_failover(int d, longint cycles, output bit ok);
      longint t0 = bru_cycle();
      ok = 0;
      while (bru_cycle() - t0 < cycles) begin
        if (env.failover_cycle[d] >= 0) begin
          ok = 1;
          return;
        end
        repeat (50) @(posedge env.ctl.clk);
      end
    endtask

    function void need(bit cond, string what);
      if (!cond && fail_reason == "") fail_reason = what;
    endfunction

    function void stream_events(int s, int size_min, int size_max, int count, int period = 0);
      bru_stream_gen g = gen_of(s);
      g.sizes.delete();
      g.size_min = size_min;
      g.size_max = size_max;
      g.count = count;
      g.period = period;
    endfunction

    // FIGURE PROBES
    // Counters of a destination read over AXI4-Lite: expiries,
    // retransmitted frames, backoffs, ignored acks and acks
    task dest_stats(int d, output longint c[5]);
      bit [63:0] v;
      env.regs.stat_dest(d, BRU_STAT_DEST_EXPIRIES_LO_OFFSET, v);
      c[0] = longint'(v);
      env.regs.stat_dest(d, BRU_STAT_DEST_RETX_FRAMES_LO_OFFSET, v);
      c[1] = longint'(v);
      env.regs.stat_dest(d, BRU_STAT_DEST_BACKOFFS_LO_OFFSET, v);
      c[2] = longint'(v);
      env.regs.stat_dest(d, BRU_STAT_DEST_ACKS_IGNORED_LO_OFFSET, v);
      c[3] = longint'(v);
      env.regs.stat_dest(d, BRU_STAT_DEST_ACKS_LO_OFFSET, v);
      c[4] = longint'(v);
    endtask

    task global_stat(int unsigned offset, output longint c);
      bit [63:0] v;
      env.regs.rd64(BRU_STAT_GLOBAL_BASE + offset, v);
      c = longint'(v);
    endtask

    function real ns_of(longint cycles);
      return real'(cycles) * real'(BRU_CLK_PS) / 1000.0;
    endfunction

    function real gbps_of(longint bytes, longint cycles);
      return real'(bytes) * 8.0 / ns_of(cycles);
    endfunction

    // Value at percentile q of a sorted queue
    function real pct(ref real v[$], input int q);
      if (v.size() == 0) return 0.0;
      return v[((v.size() - 1) * q) / 100];
    endfunction

    function string spread(string name, real v[$]);
      v.sort();
      if (v.size() == 0) return $sformatf("%s none", name);
      return $sformatf("%s p50 %0.0f p90 %0.0f max %0.0f", name, pct(v, 50), pct(v, 90), v[$]);
    endfunction

    // XOFF cycles of each stream while xoff_on is set
    longint xoff_count[64];
    bit xoff_on = 0;
    bit xoff_running = 0;

    function void xoff_monitor();
      foreach (xoff_count[s]) xoff_count[s] = 0;
      if (xoff_running) return;
      xoff_running = 1;
      fork
        forever begin
          @(posedge env.ctl.clk);
          if (xoff_on)
            for (int s = 0; s < 64; s++)
              if (env.link_vif[s/16].xoff[s%16] === 1'b1) xoff_count[s]++;
        end
      join_none
    endfunction

    // What port p did over cycles [t0, t1) for destination d, from the
    // frames on m_mac_tx: first-transmission payload, retransmissions, wire
    // bytes, cycles with no frame in progress, and cycles in which d's window
    // was full (from a new frame that took seq - base to the window until the
    // next new frame)
    function void port_profile(int p, int d, longint t0, longint t1, output longint new_bytes,
                               output int retx, output longint wire_bytes, output longint idle,
                               output longint full, output int max_flight);
      longint busy = 0;
      longint full_from = -1;
      new_bytes = 0;
      retx = 0;
      wire_bytes = 0;
      full = 0;
      max_flight = 0;
      foreach (env.sb.tx_probe[p][i]) begin
        bru_tx_probe t = env.sb.tx_probe[p][i];
        longint a = t.start < t0 ? t0 : t.start;
        longint b = t.stop >= t1 ? t1 - 1 : t.stop;
        if (b >= a) busy += b - a + 1;
        if (t.dest == d && !t.retx) begin
          int flight = int'(t.seq - t.base) + 1;
          if (full_from >= 0) begin
            longint fa = full_from < t0 ? t0 : full_from;
            longint fb = t.start > t1 ? t1 : t.start;
            if (fb > fa) full += fb - fa;
            full_from = -1;
          end
          if (t.start >= t0 && t.start < t1 && flight > max_flight) max_flight = flight;
          if (flight >= env.cfg.dests[d].window) full_from = t.stop;
        end
        if (t.start < t0 || t.start >= t1) continue;
        wire_bytes += t.bytes + 24;
        if (t.retx) retx++;
        else if (t.dest == d) new_bytes += t.length;
      end
      if (full_from >= 0 && full_from < t1) full += t1 - (full_from < t0 ? t0 : full_from);
      idle = (t1 - t0) - busy;
    endfunction

    int port_share[4] = '{26, 26, 26, 26};  // RETX_SHARE of each port

    // RETRANSMISSION LATENCY BREAKDOWN
    // For each retransmission on port p after from_cycle whose timeout is
    // fixed (RTO.MIN equal to RTO.MAX): deadline to the AR of its slot, AR to
    // the last R beat, and the first beat on m_mac_tx after the frame was
    // ready, which is the later of its deadline and its last R beat. A read
    // made ahead of the deadline gives a negative first part. The frame in
    // progress on the port when it became ready and the frames started after
    // that are what it waited for.
    function void retx_breakdown(string tag, int p, int dests_mask, longint from_cycle);
      bru_tx_probe last[bit [39:0]];
      int reads[bit [39:0]][$];
      real to_ar[$];
      real ar_to_r[$];
      real r_to_tx[$];
      real total[$];
      real left[$];
      real wait_after[$];
      int unmatched = 0;
      int overtaken = 0;
      int with_frame = 0;
      longint beats = 0;
      longint cycles = 0;
      string worst[$];
      real worst_v[$];
      real credit[$];
      real credit_over[$];
      int with_credit = 0;
      longint dest_ars[int][$];
      foreach (env.sb.rd_probe[i]) begin
        bru_rd_probe r = env.sb.rd_probe[i];
        if (r.dest >= 0) begin
          reads[{8'(r.dest), r.seq}].push_back(i);
          dest_ars[r.dest].push_back(r.ar);
        end
      end
      // The port's retransmit bucket rebuilt from the wire: empty after
      // reset, RETX_SHARE / 256 of the port rate earned every us up to two
      // maximum frames (18,076 bytes), a retransmission charged when it
      // starts with credit
      begin
        real share = real'(port_share[p]) / 256.0 * (env.cfg.ports[p].rate_gbps == 25 ? 3125.0 : 1250.0);
        real bucket = 0.0;
        longint ticks = 0;
        foreach (env.sb.tx_probe[p][i]) begin
          bru_tx_probe t = env.sb.tx_probe[p][i];
          longint now_ticks = (t.start - env.sb.time_origin) / env.sb.cycles_per_us;
          bucket += real'(now_ticks - ticks) * share;
          if (bucket > 18076.0) bucket = 18076.0;
          ticks = now_ticks;
          credit.push_back(bucket);
          if (t.retx && bucket > 0.0) bucket -= real'(t.length + 98);
        end
      end
      foreach (env.sb.tx_probe[p][i]) begin
        bru_tx_probe t = env.sb.tx_probe[p][i];
        bit [39:0] key = {8'(t.dest), t.seq};
        if (t.start >= from_cycle) begin
          beats += (t.bytes + 7) / 8;
          cycles += t.stop - t.start + 1;
        end
        if (t.retx && last.exists(key) && t.start >= from_cycle && dests_mask[t.dest] &&
            t.retries == last[key].retries + 1 &&
            env.cfg.dests[t.dest].rto_min_us == env.cfg.dests[t.dest].rto_max_us) begin
          bru_tx_probe prev = last[key];
          longint deadline = env.sb.retx_deadline(prev.time_us, env.cfg.dests[t.dest].rto_max_us);
          bru_rd_probe rd = null;
          if (reads.exists(key))
            foreach (reads[key][k]) begin
              bru_rd_probe r = env.sb.rd_probe[reads[key][k]];
              if (r.ar > prev.stop && r.ar <= t.start && r.rlast >= 0) rd = r;
            end
          if (rd == null) unmatched++;
          else begin
            bru_tx_probe busy = null;
            longint ready = rd.rlast > deadline ? rd.rlast : deadline;
            longint prev_ar = -1;
            int cuts_between = 0;
            int ahead = 0;
            int ahead_retx = 0;
            real first_credit = 0.0;
            longint rem = 0;
            foreach (env.sb.tx_probe[p][j]) begin
              bru_tx_probe o = env.sb.tx_probe[p][j];
              if (o.start <= ready && o.stop >= ready && o != t) busy = o;
              if (o.start > ready && o.start < t.start) begin
                if (ahead == 0) begin
                  credit_over.push_back(credit[j]);
                  if (credit[j] > 0.0) with_credit++;
                  first_credit = credit[j];
                end
                ahead++;
                if (o.retx) ahead_retx++;
              end
              if (o.start > t.start) break;
            end
            if (busy != null) begin
              with_frame++;
              rem = busy.stop - ready;
            end
            // the destination's read before this one, and its new frames
            // that started in between
            foreach (dest_ars[t.dest][k]) if (dest_ars[t.dest][k] < rd.ar) prev_ar = dest_ars[t.dest][k];
            if (prev_ar >= 0)
              foreach (env.sb.tx_probe[p][j]) begin
                bru_tx_probe o = env.sb.tx_probe[p][j];
                if (o.dest == t.dest && !o.retx && o.start > prev_ar && o.start < rd.ar) cuts_between++;
              end
            if (ahead != 0) overtaken++;
            to_ar.push_back(ns_of(rd.ar - deadline));
            ar_to_r.push_back(ns_of(rd.rlast - rd.ar));
            r_to_tx.push_back(ns_of(t.start - ready));
            total.push_back(ns_of(t.start - deadline));
            left.push_back(ns_of(rem));
            wait_after.push_back(ns_of(t.start - ready - rem));
            worst.push_back($sformatf(
                "%s: dest %0d seq %0h retry %0d: %0.0f ns from the deadline; deadline to AR %0.0f, AR to last R %0.0f, ready to first beat %0.0f; when ready %s, %0d frames started after it (%0d resent), share credit %0.0f bytes at the first of them and %0.0f at its own start; the destination's previous read %0.0f ns before its AR, %0d of its new frames started in between",
                tag, t.dest, t.seq, t.retries, ns_of(t.start - deadline), ns_of(rd.ar - deadline),
                ns_of(rd.rlast - rd.ar), ns_of(t.start - ready),
                busy == null ? "no frame in progress" :
                $sformatf("a %s frame of %0d bytes in progress for %0.0f ns more (%0d cycles for %0d beats)",
                          busy.retx ? "resent" : "new", busy.bytes, ns_of(rem),
                          busy.stop - busy.start + 1, (busy.bytes + 7) / 8),
                ahead, ahead_retx, first_credit, credit[i],
                prev_ar < 0 ? -1.0 : ns_of(rd.ar - prev_ar), cuts_between));
            worst_v.push_back(ns_of(t.start - deadline));
          end
        end
        last[key] = t;
      end
      $display("%s: %0d retransmissions broken down (%0d without a matching read); ns %s; %s; %s; %s",
               tag, total.size(), unmatched, spread("deadline to AR", to_ar),
               spread("AR to last R", ar_to_r), spread("ready to first beat", r_to_tx),
               spread("deadline to first beat", total));
      $display("%s: when ready a frame was in progress for %0d of %0d, %s; %s; %0d overtaken by a frame that started after it was ready",
               tag, with_frame, total.size(), spread("its remaining ns", left),
               spread("ns from its end to the first beat", wait_after), overtaken);
      $display("%s: the port's retransmit share had %s bytes of credit when the first overtaking frame started, above zero for %0d of %0d",
               tag, spread("", credit_over), with_credit, overtaken);
      $display("%s: frames on the port took %0.3f cycles per 64-bit beat (%0.1f Gb/s while a frame is in progress)",
               tag, beats == 0 ? 0.0 : real'(cycles) / real'(beats),
               cycles == 0 ? 0.0 : gbps_of(beats * 8, cycles));
      // the slowest five
      for (int n = 0; n < 5 && worst_v.size() != 0; n++) begin
        int k = 0;
        foreach (worst_v[i]) if (worst_v[i] > worst_v[k]) k = i;
        $display("%s", worst[k]);
        worst_v.delete(k);
        worst.delete(k);
      end
    endfunction

    // GOODPUT UNDER LOSS
    // 1% random loss of data frames and of acks, full load on all four
    // ports. Goodput is the payload the servers receive for the first time
    // (each byte once) per port over the measuring window. In-order release
    // is printed too, but a hole holds up to an RTO plus an RTT of payload at
    // either end of the window, so it is not the figure.
    //
    // The short run has a 50 us round trip (above 64 frame times of 0.48 us)
    // and a window of 1,024 frames. The long run has the round trip at the
    // limit of the window rule: a window of 4,096 frames must cover the rate
    // times 3 RTO + RTT + two resend latencies, with RTO equal to the round
    // trip. It uses a 470 us round trip, RTO.MIN 480 us and RTO.MAX 960 us,
    // so that a resend lost again waits RTO plus twice RTO, 1,914 us in all,
    // 3,993 frames at 2.09 frames per us.
    task t_goodput_loss(bit long_rtt);
      string tag = long_rtt ? "goodput_loss_long" : "goodput_loss";
      int rtt_us = long_rtt ? 470 : 50;
      int jitter_us = 4;
      int rto_min = long_rtt ? 480 : 100;
      int rto_max = long_rtt ? 960 : 200;
      int window = long_rtt ? 4096 : 1024;
      longint warm = long_rtt ? 266500 : 80000;  // 500 us or 150 us
      longint meas = long_rtt ? 320000 : 107000;  // 600 us or 200 us
      longint drain_cycles = long_rtt ? 1300000 : 200000;
      real frames_per_us = 3125.0 / (1400.0 + 98.0);
      real hold_us;
      int need_frames;
      longint rx0[4];
      longint rel0[4];
      longint sp0[4];
      longint idle0[4];
      longint c0[4][5];
      longint c1[4][5];
      longint late0, late1;
      longint t0, t1;
      void'($value$plusargs("gp_window=%d", window));
      void'($value$plusargs("gp_warm=%d", warm));
      void'($value$plusargs("gp_meas=%d", meas));
      // Short run: a hole holds base for RTO.MAX, a lost first retransmission
      // for RTO.MAX more, plus the round trip and two retransmit latencies.
      // Long run: RTO, then twice RTO after the backoff, plus the round trip
      // and two retransmit latencies.
      if (long_rtt) hold_us = 3.0 * rto_min + real'(rtt_us + jitter_us / 2) + 4.0;
      else hold_us = 2.0 * rto_max + real'(rtt_us + jitter_us / 2) + 4.0;
      need_frames = int'(frames_per_us * hold_us) + 1;
      $display("%s: window rule %0.2f frames/us x %0.0f us = %0d frames, window and quota %0d of the 4,096 per destination, round trip %0d us",
               tag, frames_per_us, hold_us, need_frames, window, rtt_us);
      if (need_frames > window)
        bru_log::error($sformatf("%s: window %0d below the %0d frames the rule needs", tag, window, need_frames));
      full_load_map(window);
      for (int d = 0; d < 4; d++) set_rto(d, rto_min, rto_max);
      set_rtt(rtt_us, jitter_us);
      set_loss(10000, 10000);
      env.sb.probe = 1;
      xoff_monitor();
      start_block();
      full_load_start();
      repeat (warm) @(posedge env.ctl.clk);
      for (int d = 0; d < 4; d++) dest_stats(d, c0[d]);
      global_stat(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO_OFFSET, late0);
      t0 = bru_cycle();
      xoff_on = 1;
      foreach (rx0[p]) begin
        rx0[p] = env.sb.rx_new_bytes[p];
        rel0[p] = env.sb.rel_bytes[p];
        sp0[p] = env.sb.tx_spurious[p];
        idle0[p] = env.mac[p].tx_idle_cycles;
      end
      repeat (meas) @(posedge env.ctl.clk);
      t1 = bru_cycle();
      xoff_on = 0;
      for (int p = 0; p < 4; p++) begin
        real g = gbps_of(env.sb.rx_new_bytes[p] - rx0[p], t1 - t0);
        longint new_bytes, wire_bytes, idle, full;
        int retx, max_flight;
        port_profile(p, p, t0, t1, new_bytes, retx, wire_bytes, idle, full, max_flight);
        $display("%s: port %0d payload goodput %0.2f Gb/s (target 22.5) over %0.0f us; in-order release %0.2f Gb/s",
                 tag, p, g, ns_of(t1 - t0) / 1000.0, gbps_of(env.sb.rel_bytes[p] - rel0[p], t1 - t0));
        $display("%s: port %0d first transmissions %0.2f Gb/s of payload, %0d retransmissions (%0d spurious), wire %0.1f%% of the line, %0d cycles with no frame in progress (%0d with valid low), window full %0d cycles, at most %0d frames in flight",
                 tag, p, gbps_of(new_bytes, t1 - t0), retx, env.sb.tx_spurious[p] - sp0[p],
                 100.0 * real'(wire_bytes) / (real'(t1 - t0) * env.cfg.port_bytes_per_clk(p)), idle,
                 env.mac[p].tx_idle_cycles - idle0[p], full, max_flight);
      end
      for (int d = 0; d < 4; d++) dest_stats(d, c1[d]);
      global_stat(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO_OFFSET, late1);
      for (int d = 0; d < 4; d++) begin
        longint xc = 0;
        int ns = 0;
        for (int s = 0; s < 64; s++)
          if (env.cfg.streams[s].enable && env.cfg.streams[s].dest == d) begin
            xc += xoff_count[s];
            ns++;
          end
        $display("%s: destination %0d EXPIRIES %0d, RETX_FRAMES %0d, BACKOFFS %0d, ACKS_IGNORED %0d, ACKS %0d in the window; XOFF high %0.1f%% of the time on its %0d streams",
                 tag, d, c1[d][0] - c0[d][0], c1[d][1] - c0[d][1], c1[d][2] - c0[d][2],
                 c1[d][3] - c0[d][3], c1[d][4] - c0[d][4],
                 100.0 * real'(xc) / (real'(t1 - t0) * real'(ns)), ns);
      end
      $display("%s: LATE_EXPIRIES %0d in the window; network lost %0d %0d %0d %0d frames and %0d %0d %0d %0d acks in all",
               tag, late1 - late0, env.net[0].lost, env.net[1].lost, env.net[2].lost, env.net[3].lost,
               env.net[0].acks_lost, env.net[1].acks_lost, env.net[2].acks_lost, env.net[3].acks_lost);
      for (int p = 0; p < 4; p++) begin
        real g = gbps_of(env.sb.rx_new_bytes[p] - rx0[p], t1 - t0);
        if (g < 22.5)
          bru_log::error($sformatf("%s: port %0d goodput %0.2f Gb/s below the 22.5 Gb/s target", tag, p, g));
      end
      need(env.net[0].lost != 0, $sformatf("%s: the network lost no frame", tag));
      drain(drain_cycles, tag);
      $display("%s: acks with their trigger before base in all, by destination: %0d %0d %0d %0d",
               tag, env.sb.acks_stale[0], env.sb.acks_stale[1], env.sb.acks_stale[2],
               env.sb.acks_stale[3]);
    endtask

    // RETRANSMISSION LATENCY
    // The same full load with RTO.MIN equal to RTO.MAX, so every deadline is
    // the time field of the previous transmission plus RTO. The run must
    // collect at least 100 retransmissions on the 25 Gb/s ports and 30 on a
    // 10 Gb/s port, which carries 0.83 frames per us against 2.09. The
    // 25 Gb/s ports lose 5% of their data frames and the 10 Gb/s port 15%.
    // The resends then take about half of each port's retransmit share:
    // RETX_SHARE 26 at 25 Gb/s (317 bytes per us against 156) and 80 on the
    // 10 Gb/s port (391 against 187), so the share keeps credit and does not
    // hold the resends back. The loss monitor is off, so the intake stays at
    // full load.
    task t_retx_latency(bit slow_port);
      string tag = slow_port ? "retx_latency_10g" : "retx_latency";
      longint run = 270000;
      int fifo = 0;
      int loss = 50000;
      int slow_loss = 150000;
      int slow_share = 80;
      void'($value$plusargs("rl_run=%d", run));
      void'($value$plusargs("mac_fifo=%d", fifo));
      void'($value$plusargs("rl_loss=%d", loss));
      void'($value$plusargs("rl_slow_loss=%d", slow_loss));
      void'($value$plusargs("rl_slow_share=%d", slow_share));
      full_load_map(1024);
      for (int d = 0; d < 4; d++) begin
        set_rto(d, 60, 60);
        env.cfg.dests[d].loss_backoff = 0;
        env.cfg.dests[d].loss_dead = 0;
      end
      if (slow_port) env.cfg.ports[3].rate_gbps = 10;
      set_rtt(20, 2);
      set_loss(loss, 10000);
      if (slow_port) env.net[3].loss_ppm = slow_loss;
      foreach (env.mac[p]) env.mac[p].tx_fifo_bytes = fifo;
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      if (slow_port) begin
        port_share[3] = slow_share;
        env.regs.wr(BRU_PORT_BASE + 3 * BRU_PORT_STRIDE + BRU_PORT_CTRL_OFFSET,
                    (32'd1 << BRU_PORT_CTRL_ENABLE_LSB) |
                    (32'(slow_share) << BRU_PORT_CTRL_RETX_SHARE_LSB));
        env.regs.commit_ok(BRU_COMMIT_KIND_PORT, 3);
      end
      full_load_start();
      repeat (run) @(posedge env.ctl.clk);
      for (int p = 0; p < 4; p++)
        retx_breakdown($sformatf("%s port %0d (%0d Gb/s)", tag, p, env.cfg.ports[p].rate_gbps), p, -1, 0);
      $display("%s: %0.0f us measured, the network lost %0d %0d %0d %0d data frames on ports 0 to 3",
               tag, ns_of(run) / 1000.0, env.net[0].lost, env.net[1].lost, env.net[2].lost,
               env.net[3].lost);
      latency_report($sformatf("%s 25 Gb/s ports", tag), slow_port ? 4'b0111 : 4'b1111, -1, 2000.0,
                     100);
      if (slow_port) latency_report($sformatf("%s 10 Gb/s port", tag), 4'b1000, -1, 2000.0, 30);
      drain(200000, tag);
    endtask

    // STALLED DESTINATION
    // Four destinations on port 0 with weights 2:1:1:1. Destination 1 stops
    // acknowledging and fills its quota. Its streams share links with the
    // healthy ones and stay backlogged. Each healthy destination offers 105%
    // of its weighted share among all four, which the port carries with room
    // to spare once the stalled one is blocked, so none of them may see XOFF.
    longint xoff_cycles[64];
    bit xoff_last[64];
    bit measuring = 0;
    bit [31:0] hole;

    task t_stalled_dest();
      int w[4] = '{2, 1, 1, 1};
      real cap = 25.0 * 8192.0 / (8192.0 + 6.0 * 98.0);
      real offer_gbps[4];
      longint b0[4];
      longint f0[4];
      longint wire0;
      int stalled = 1;
      longint t0;
      longint t1;
      used.delete();
      for (int d = 0; d < 4; d++) offer_gbps[d] = 1.05 * cap * real'(w[d]) / 5.0;
      for (int d = 0; d < 4; d++) begin
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port = 0;
        env.cfg.dests[d].weight = w[d];
        env.cfg.dests[d].window = 128;
        env.cfg.dests[d].quota = 64;
        set_rto(d, 50, 200);
        env.cfg.dests[d].retry_limit = 15;
        env.cfg.dests[d].loss_dead = 0;
      end
      // two streams per destination, on links 0 and 1, next to each other
      for (int d = 0; d < 4; d++)
        for (int k = 0; k < 2; k++) begin
          int s = k * 16 + d;
          used.push_back(s);
          env.cfg.streams[s].enable = 1;
          env.cfg.streams[s].dest = d;
          env.cfg.streams[s].quota_bytes = 12288;
        end
      env.attach_servers();
      start_block();
      foreach (used[i]) begin
        int s = used[i];
        int d = env.cfg.streams[s].dest;
        if (d == stalled) stream_events(s, 8192, 8192, 1000000);
        else stream_events(s, 8192, 8192, 1000000, int'(8192.0 * 8.0 / (offer_gbps[d] / 2.0) / 1.876));
      end
      foreach (env.src[l]) env.src[l].idle_ppm = 0;
      foreach (xoff_cycles[s]) xoff_cycles[s] = 0;
      fork
        forever begin
          @(posedge env.ctl.clk);
          if (measuring)
            foreach (used[i]) if (env.link_vif[used[i]/16].xoff[used[i]%16] === 1'b1) xoff_cycles[used[i]]++;
          if (measuring && bru_log::verbose > 0)
            foreach (used[i]) begin
              bit x = env.link_vif[used[i]/16].xoff[used[i]%16] === 1'b1;
              if (x != xoff_last[used[i]])
                $display("stalled_dest: cycle %0d stream %0d XOFF %0d, frames sent per destination %0d %0d %0d %0d, held %0d %0d %0d %0d",
                         bru_cycle(), used[i], x, env.sb.dest_tx[0], env.sb.dest_tx[1], env.sb.dest_tx[2],
                         env.sb.dest_tx[3], env.sb.unacked[0].size(), env.sb.unacked[1].size(),
                         env.sb.unacked[2].size(), env.sb.unacked[3].size());
              xoff_last[used[i]] = x;
            end
        end
      join_none
      repeat (30000) @(posedge env.ctl.clk);
      env.servers[stalled].silent_from = bru_cycle();
      // the stalled destination fills its quota of 64 slots before the measurement
      repeat (60000) @(posedge env.ctl.clk);
      foreach (b0[d]) b0[d] = env.sb.dest_bytes[d];
      foreach (f0[d]) f0[d] = env.sb.dest_tx[d];
      wire0 = env.sb.tx_data_bytes[0] + 24 * env.sb.tx_data[0];
      t0 = bru_cycle();
      measuring = 1;
      repeat (160000) @(posedge env.ctl.clk);
      measuring = 0;
      t1 = bru_cycle();
      $display("stalled_dest: port 0 carried %0.1f%% of its line rate, frames sent per destination %0d %0d %0d %0d",
               100.0 * real'(env.sb.tx_data_bytes[0] + 24 * env.sb.tx_data[0] - wire0) /
                   (real'(t1 - t0) * env.cfg.port_bytes_per_clk(0)),
               env.sb.dest_tx[0] - f0[0], env.sb.dest_tx[1] - f0[1], env.sb.dest_tx[2] - f0[2],
               env.sb.dest_tx[3] - f0[3]);
      for (int d = 0; d < 4; d++) begin
        real g = real'(env.sb.dest_bytes[d] - b0[d]) * 8.0 / (real'(t1 - t0) * 1.876);
        real share = cap * real'(w[d]) / 5.0;
        longint xc = xoff_cycles[d] + xoff_cycles[16 + d];
        if (d == stalled) begin
          $display("stalled_dest: destination %0d stalled, %0d slots held at most against a quota of %0d, %0d retransmissions",
                   d, env.sb.max_occupancy[d], env.cfg.dests[d].quota, env.sb.dest_retx[d]);
          if (env.sb.max_occupancy[d] > env.cfg.dests[d].quota)
            bru_log::error($sformatf("stalled destination held %0d slots, quota %0d",
                                     env.sb.max_occupancy[d], env.cfg.dests[d].quota));
          // the loss monitor may back its intake off before it reaches the quota
          if (env.sb.max_occupancy[d] < 16)
            bru_log::error($sformatf("stalled destination held only %0d slots, the case was not reached",
                                     env.sb.max_occupancy[d]));
          continue;
        end
        $display("stalled_dest: destination %0d goodput %0.2f Gb/s, %0.1f%% of its weighted share %0.2f Gb/s (target 95%%), offered %0.2f, share among the three healthy ones %0.2f, %0d cycles of XOFF on its streams",
                 d, g, 100.0 * g / share, share, offer_gbps[d], cap * real'(w[d]) / 4.0, xc);
        if (g < 0.95 * share)
          bru_log::error($sformatf("destination %0d kept %0.1f%% of its weighted share", d, 100.0 * g / share));
        if (xc != 0)
          bru_log::error($sformatf("a stream of healthy destination %0d saw XOFF for %0d cycles", d, xc));
      end
      env.servers[stalled].silent_from = -1;
      drain(300000, "stalled_dest");
    endtask

    // FAIRNESS
    // Eight backlogged destinations on port 0. Over every 64 consecutive
    // data frames each destination's wire bytes stay within one maximum frame
    // (1,400 + 98 bytes) of its weighted share of the run. Runs are taken from
    // the frames on the wire once 63 frames of the weight set have been sent.
    task check_fairness(string tag, int weights[8], longint from_cycle, longint to_cycle,
                        output int windows, output real worst_dev);
      int q_d[$];
      int q_b[$];
      real wsum = 0;
      real over = 0;
      real under = 0;
      int max_frame = env.cfg.payload_size + 98;
      worst_dev = 0;
      windows = 0;
      foreach (env.sb.grant_dest[0][i])
        if (env.sb.grant_cycle[0][i] >= from_cycle && env.sb.grant_cycle[0][i] < to_cycle) begin
          q_d.push_back(env.sb.grant_dest[0][i]);
          q_b.push_back(env.sb.grant_bytes[0][i]);
        end
      foreach (weights[k]) wsum += real'(weights[k]);
      for (int start = 0; start + 64 <= q_d.size(); start++) begin
        longint bytes[8];
        longint total = 0;
        foreach (bytes[k]) bytes[k] = 0;
        for (int i = start; i < start + 64; i++) begin
          bytes[q_d[i]] += q_b[i];
          total += q_b[i];
        end
        for (int k = 0; k < 8; k++) begin
          real dev = real'(bytes[k]) - real'(total) * real'(weights[k]) / wsum;
          if (dev > over) over = dev;
          if (dev < under) under = dev;
        end
        windows++;
      end
      worst_dev = over > -under ? over : -under;
      $display("fairness: weights %s, %0d frames, %0d windows of 64 frames, worst deviation %0.0f wire bytes (%0.0f over, %0.0f under) against a bound of %0d",
               tag, q_d.size(), windows, worst_dev, over, under, max_frame);
      if (windows < 100)
        bru_log::error($sformatf("fairness %s: only %0d windows measured", tag, windows));
      if (worst_dev > real'(max_frame))
        bru_log::error($sformatf("fairness %s: a destination is %0.0f wire bytes off its share, bound %0d",
                                 tag, worst_dev, max_frame));
    endtask

    task set_weights(int weights[8]);
      for (int d = 0; d < 8; d++) begin
        env.cfg.dests[d].weight = weights[d];
        env.regs.config_dest(d);
      end
    endtask

    // The first 63 frames after a weight commit are left out, and at least
    // 20,000 cycles (about 78 frames at 25 Gb/s) pass before a measurement.
    task fairness_span(string tag, int weights[8], longint commit_cycle, output real worst);
      int windows;
      longint t0;
      int sent = 0;
      repeat (20000) @(posedge env.ctl.clk);
      foreach (env.sb.grant_cycle[0][i]) if (env.sb.grant_cycle[0][i] >= commit_cycle) sent++;
      if (sent < 63) bru_log::error($sformatf("fairness %s: %0d frames before the measurement", tag, sent));
      t0 = bru_cycle();
      repeat (100000) @(posedge env.ctl.clk);
      check_fairness(tag, weights, t0, bru_cycle(), windows, worst);
    endtask

    task t_fairness();
      int w1[8] = '{3, 1, 1, 1, 1, 1, 1, 1};
      int w2[8] = '{8, 4, 2, 1, 1, 1, 1, 1};
      int w3[8] = '{16, 1, 1, 1, 1, 1, 1, 1};
      real worst[3];
      longint retx0;
      longint commit;
      used.delete();
      for (int d = 0; d < 8; d++) begin
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port = 0;
        env.cfg.dests[d].weight = w1[d];
        for (int k = 0; k < 2; k++) begin
          int s = (d % 4) * 16 + (d / 4) * 2 + k;
          used.push_back(s);
          env.cfg.streams[s].enable = 1;
          env.cfg.streams[s].dest = d;
          env.cfg.streams[s].quota_bytes = 12288;
        end
      end
      env.attach_servers();
      env.sb.log_grants = 1;
      start_block();
      full_load_start();
      retx0 = env.sb.tx_retx[0];
      fairness_span("3:1:1:1:1:1:1:1", w1, 0, worst[0]);
      commit = bru_cycle();
      set_weights(w2);
      fairness_span("8:4:2:1:1:1:1:1", w2, commit, worst[1]);
      commit = bru_cycle();
      set_weights(w3);
      fairness_span("16:1:1:1:1:1:1:1", w3, commit, worst[2]);
      $display("fairness: worst deviation 3:1:1:1:1:1:1:1 %0.0f, 8:4:2:1:1:1:1:1 %0.0f, 16:1:1:1:1:1:1:1 %0.0f wire bytes, bound %0d",
               worst[0], worst[1], worst[2], env.cfg.payload_size + 98);
      // the run has no loss, so every frame logged is a first copy
      if (env.sb.tx_retx[0] != retx0)
        bru_log::error($sformatf("fairness: %0d retransmissions among the measured frames",
                                 env.sb.tx_retx[0] - retx0));
      drain(200000, "fairness");
    endtask

    // ACK DURING THE RETRANSMISSION READ
    // Every ack is held back past the fixed 20 us timeout and DRAM reads take
    // 6 to 8 us, so acks keep arriving while the frame's own retransmission
    // read is in flight. The retransmission is still sent and discarded by
    // the server, and no slot is reused while its read is out.
    task t_ack_during_read();
      map_streams(2, 1, 1);
      set_rto(0, 20, 20);
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].loss_backoff = 0;
      env.servers[0].ack_delay_min = 21 * 533;
      env.servers[0].ack_delay_max = 25 * 533;
      env.dram.r_lat_min = 3200;
      env.dram.r_lat_max = 4300;
      start_block();
      foreach (used[i]) stream_events(used[i], 1, 6000, 25, 9000);
      wait_sources_or_fail(400000);
      settle(300000, "ack during read");
      $display("ack_during_read: %0d acks covered a frame with its read out, %0d DRAM reads, %0d retransmissions, %0d duplicates at the server",
               env.sb.ack_during_read, env.dram.reads, env.sb.dest_retx[0], env.servers[0].dups);
      need(env.sb.ack_during_read != 0, "ack_during_read: no ack arrived while a read of its frame was out");
    endtask

    // ACK AND EXPIRY IN THE SAME CYCLE
    // One destination with RTO.MIN = RTO.MAX = 30 us and single-frame events
    // 700 to 900 cycles apart, so every frame's timer expires at a tick of
    // its own: the firing tick, READ_AHEAD_US before the tick at which
    // TIME_US reaches the frame's time field plus 30, so cycle time_origin +
    // (time + 30 - READ_AHEAD_US) x (TICK_PRESCALE + 1). The server
    // stays silent and the test acks each first copy itself, with a
    // cumulative ack of that frame alone whose last beat enters s_mac_rx a
    // chosen number of cycles from the expiry tick. Each offset of the
    // range is used by one frame, in random order, so that for some offset
    // the ack reaches the window tracker in the cycle of the expiry, whatever
    // the receive and timer latencies are within the range. Either order is
    // allowed. The bound cover point of the meeting is counted and must hit.
    int ae_offsets[$];  // offsets still to use, in cycles from the reference tick
    int ae_mode = 0;  // 1 timed acks, 2 no acks, 0 stopped
    int ae_tick_cycles = 533;
    int ae_rto = 30;
    bit ae_at_firing = 0;  // offsets from the firing tick, else from the deadline tick
    longint ae_tick_of[bit [31:0]];  // reference tick of each first copy
    int ae_off_of[bit [31:0]];  // offset of each swept frame
    longint ae_beat_of[bit [31:0]];  // planned cycle of its ack's last beat
    bit [31:0] ae_time_of[bit [31:0]];
    int ae_resent[bit [31:0]];
    bit [31:0] ae_order[$];  // first copies in the order they left
    bit [31:0] ae_sent[$];  // acks in the order they were queued
    longint ae_last_beats[$];  // last beats on s_mac_rx of port 0
    longint ae_hits[$];  // cycles in which the cover point hit
    int ae_acks = 0;
    int ae_unswept = 0;  // acks placed behind the previous one instead of at an offset

    // Cumulative ack of every frame before cum, as destination d's server
    // would have sent it on receiving frame cum - 1
    function bytes_t ack_frame(int d, bit [31:0] cum, bit [31:0] echo);
      bru_ack a = new();
      bru_server s = env.servers[d];
      int p = env.cfg.dests[d].port;
      bytes_t pl;
      a.version = BRU_VERSION;
      a.ftype = BRU_TYPE_ACK;
      a.flags = 0;
      a.dest = 8'(d);
      a.epoch = env.cfg.dests[d].epoch;
      a.cum = cum;
      a.trigger = cum - 1;
      a.echo = echo;
      a.bitmap = '1;
      a.pack(pl);
      return bru_build_udp(env.cfg.ports[p].mac, s.mac, s.ip, env.cfg.ports[p].ip, s.ip_id++,
                           s.udp, env.cfg.local_udp, pl);
    endfunction

    // Places the ack of each first copy of destination 0 so that its last
    // beat is taken at the frame's reference tick plus the next offset. A
    // frame queued in cycle c has its first beat taken at c + 1 and its last
    // at c + beats, because s_mac_rx is always ready and the MAC model sends
    // without line-rate gaps in this test.
    task ae_acker();
      int next_probe = 0;
      int beats = (PAYLOAD_OFF + BRU_ACK_BYTES + 7) / 8;
      longint last_beat = 0;
      bit [31:0] plan[$];
      while (ae_mode != 0) begin
        @(posedge env.ctl.clk);
        while (next_probe < env.sb.tx_probe[0].size()) begin
          bru_tx_probe t = env.sb.tx_probe[0][next_probe++];
          longint at;
          if (t.dest != 0) continue;
          if (t.retx) begin
            ae_resent[t.seq] = ae_resent.exists(t.seq) ? ae_resent[t.seq] + 1 : 1;
            continue;
          end
          if (ae_mode != 1) continue;
          ae_order.push_back(t.seq);
          ae_time_of[t.seq] = t.time_us;
          ae_tick_of[t.seq] = ae_at_firing ? env.sb.firing_tick(t.time_us, ae_rto) :
              env.sb.retx_deadline(t.time_us, ae_rto);
          at = ae_offsets.size() != 0 ? ae_tick_of[t.seq] + ae_offsets[0] : ae_tick_of[t.seq] - 2000;
          // acks keep their order and the receive side its line rate
          if (at < last_beat + 40) begin
            at = last_beat + 40;
            ae_unswept++;
          end else if (ae_offsets.size() != 0) ae_off_of[t.seq] = ae_offsets.pop_front();
          ae_beat_of[t.seq] = at;
          last_beat = at;
          plan.push_back(t.seq);
        end
        while (plan.size() != 0 && ae_beat_of[plan[0]] - beats <= bru_cycle()) begin
          bit [31:0] s = plan.pop_front();
          if (ae_beat_of[s] - beats < bru_cycle() || env.mac[0].rx_busy()) begin
            bru_log::error($sformatf("ack_at_expiry: ack of %0h could not be placed at cycle %0d",
                                     s, ae_beat_of[s]));
            if (ae_off_of.exists(s)) ae_off_of.delete(s);
          end
          env.mac[0].rx_send(ack_frame(0, s + 1, ae_time_of[s]));
          ae_sent.push_back(s);
          ae_acks++;
        end
      end
    endtask

    task ae_watch();
      while (ae_mode != 0) begin
        @(posedge env.ctl.clk);
        if (tb_top.dut.u_window.window_cover.same_cycle === 1'b1) ae_hits.push_back(bru_cycle());
        if (env.mac[0].vif.rx_tvalid === 1'b1 && env.mac[0].vif.rx_tready === 1'b1 &&
            env.mac[0].vif.rx_tlast === 1'b1)
          ae_last_beats.push_back(bru_cycle());
      end
    endtask

    // READ-AHEAD RULE
    // Every acknowledged first copy is placed by the last beat of its ack on
    // s_mac_rx against its deadline tick. With at most 16 acks in the ack
    // FIFOs, which the test never exceeds, an ack 1 us or more before the
    // deadline drops the frame, so the frame is neither resent nor counted.
    // An ack that comes later may drop the frame or let it be
    // sent and counted, so EXPIRIES of the sweep can be no more than the
    // frames acked later. Such frames that were read before their ack are
    // the case of an ack while the frame waits read ahead; those acked
    // ae_margin cycles or more before the deadline are counted by outcome,
    // and how many of them were dropped is returned.
    int ae_sure_us = 1;
    int ae_margin = 400;

    function void ae_deadline_rule(string tag, ref longint beat_of[bit [31:0]],
                                   input longint expiries, output int read_dropped);
      longint ar_of[bit [31:0]];
      int sure = 0;
      int sure_resent = 0;
      int waiting = 0;
      int waiting_resent = 0;
      int later = 0;
      int resent = 0;
      read_dropped = 0;
      foreach (env.sb.rd_probe[i]) begin
        bru_rd_probe r = env.sb.rd_probe[i];
        if (r.dest == 0 && !ar_of.exists(r.seq)) ar_of[r.seq] = r.ar;
      end
      foreach (ae_order[n]) begin
        bit [31:0] s = ae_order[n];
        longint off;
        if (!beat_of.exists(s)) continue;
        off = beat_of[s] - env.sb.retx_deadline(ae_time_of[s], ae_rto);
        if (ae_resent.exists(s)) resent++;
        if (off <= -longint'(ae_sure_us) * env.sb.cycles_per_us) begin
          sure++;
          if (ae_resent.exists(s)) begin
            if (sure_resent == 0)
              bru_log::error($sformatf("%s: frame %0h acknowledged %0d cycles before its deadline tick and resent",
                                       tag, s, -off));
            sure_resent++;
          end
          continue;
        end
        later++;
        if (!ar_of.exists(s) || ar_of[s] >= beat_of[s] || off > -ae_margin) continue;
        waiting++;
        if (ae_resent.exists(s)) waiting_resent++;
        else read_dropped++;
      end
      $display("%s: acks against the deadline tick (READ_AHEAD_US %0d): %0d frames acked %0d us or more ahead (%0d resent), %0d later; of these %0d read before an ack %0d cycles or more ahead of the deadline, %0d of them dropped and %0d resent; %0d resent in all, EXPIRIES %0d",
               tag, env.cfg.read_ahead_us, sure, ae_sure_us, sure_resent, later, waiting, ae_margin,
               read_dropped, waiting_resent, resent, expiries);
      if (sure_resent != 0)
        bru_log::error($sformatf("%s: %0d frames acknowledged %0d us or more before their deadline were resent",
                                 tag, sure_resent, ae_sure_us));
      if (expiries > later)
        bru_log::error($sformatf("%s: EXPIRIES %0d, but only %0d frames were acknowledged less than %0d us before their deadline",
                                 tag, expiries, later, ae_sure_us));
    endfunction

    task t_ack_at_expiry();
      int lo = -200;
      int hi = 300;
      int quota = 32;
      int swept;
      int resent_frames = 0;
      int first_resent = 1 << 30;
      int last_clean = -(1 << 30);
      int probe_frames = 0;
      longint c0[5];
      longint c1[5];
      longint drop0, drop1, late0, late1;
      longint t0;
      bit [31:0] v;
      bit [63:0] v64;
      void'($value$plusargs("ae_lo=%d", lo));
      void'($value$plusargs("ae_hi=%d", hi));
      map_streams(1, 1, 1);
      set_rto(0, ae_rto, ae_rto);
      env.cfg.dests[0].window = 64;
      env.cfg.dests[0].quota = quota;
      // every frame may expire, so the loss monitor must not act on it
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].loss_backoff = 0;
      env.servers[0].silent = 1;
      env.mac[0].rx_line_rate = 0;
      env.net[0].delay_min = 100;
      env.net[0].delay_max = 100;
      env.sb.probe = 1;
      start_block();
      env.regs.rd(BRU_GLOBAL_TICK_PRESCALE, v);
      ae_tick_cycles = int'(v[15:0]) + 1;
      if (ae_tick_cycles != env.sb.cycles_per_us)
        bru_log::error($sformatf("ack_at_expiry: TICK_PRESCALE reads %0d, expected %0d", v[15:0],
                                 env.sb.cycles_per_us - 1));
      for (int o = lo; o <= hi; o++) ae_offsets.insert($urandom_range(ae_offsets.size(), 0), o);
      swept = ae_offsets.size();
      ae_at_firing = 1;
      dest_stats(0, c0);
      env.regs.rd64(BRU_STAT_GLOBAL_EXPIRE_DROPPED_LO, v64);
      drop0 = longint'(v64);
      global_stat(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO_OFFSET, late0);
      ae_mode = 1;
      fork
        ae_acker();
        ae_watch();
      join_none
      // a frame whose ack had to follow the previous one uses no offset, so
      // events go on until every offset is used
      stream_events(used[0], 64, 1400, 2 * swept, 700);
      gen_of(used[0]).jitter = 200;
      t0 = bru_cycle();
      while (ae_offsets.size() != 0 && bru_cycle() - t0 < longint'(swept) * 2000)
        @(posedge env.ctl.clk);
      gen_of(used[0]).count = 0;
      need(ae_offsets.size() == 0, "ack_at_expiry: the sweep did not use every offset");
      wait_sources_or_fail(50000);
      settle(100000, "ack_at_expiry sweep");
      if (fail_reason != "") return;

      // COUNTERS OF THE SWEEP
      dest_stats(0, c1);
      env.regs.rd64(BRU_STAT_GLOBAL_EXPIRE_DROPPED_LO, v64);
      drop1 = longint'(v64);
      global_stat(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO_OFFSET, late1);
      foreach (ae_resent[s]) resent_frames++;
      $display("ack_at_expiry: %0d frames, %0d acked at an offset from %0d to %0d cycles of the expiry tick (%0d placed behind the previous ack), %0d resent; EXPIRIES %0d, RETX_FRAMES %0d, ACKS %0d, ACKS_IGNORED %0d, EXPIRE_DROPPED %0d, LATE_EXPIRIES %0d",
               ae_order.size(), ae_off_of.size(), lo, hi, ae_unswept, resent_frames,
               c1[0] - c0[0], c1[1] - c0[1], c1[4] - c0[4], c1[3] - c0[3], drop1 - drop0,
               late1 - late0);
      expect_eq("ack_at_expiry: RETX_FRAMES against the resends on the port", c1[1] - c0[1],
                env.sb.dest_retx[0]);
      expect_eq("ack_at_expiry: ACKS against the acks sent", c1[4] - c0[4], ae_acks);
      expect_eq("ack_at_expiry: ACKS_IGNORED", c1[3] - c0[3], 0);
      if (env.sb.dest_retx[0] > c1[0] - c0[0])
        bru_log::error($sformatf("ack_at_expiry: %0d resends but %0d expiries counted",
                                 env.sb.dest_retx[0], c1[0] - c0[0]));
      if ((c1[0] - c0[0]) + (drop1 - drop0) > ae_order.size())
        bru_log::error($sformatf("ack_at_expiry: %0d expiries and %0d dropped ones for %0d frames",
                                 c1[0] - c0[0], drop1 - drop0, ae_order.size()));
      if (env.sb.max_tx_count[0] > 2)
        bru_log::error($sformatf("ack_at_expiry: a frame was sent %0d times", env.sb.max_tx_count[0]));
      foreach (ae_resent[s])
        if (ae_resent[s] > 1)
          bru_log::error($sformatf("ack_at_expiry: frame %0h resent %0d times", s, ae_resent[s]));

      // OFFSETS AND MEETINGS
      // The k-th last beat on s_mac_rx ends the k-th ack. Offsets are taken
      // from the beats seen, and each cycle of the cover point is put down
      // to the last ack taken before it.
      begin
        longint beat_of[bit [31:0]];
        int by_off[int];
        int count_in[int];
        int count_resent[int];
        int moved = 0;
        string line = "";
        if (ae_last_beats.size() < ae_sent.size())
          bru_log::error($sformatf("ack_at_expiry: %0d acks queued, %0d seen on s_mac_rx",
                                   ae_sent.size(), ae_last_beats.size()));
        foreach (ae_sent[k]) begin
          bit [31:0] s = ae_sent[k];
          if (k >= ae_last_beats.size()) break;
          beat_of[s] = ae_last_beats[k];
          if (beat_of[s] != ae_beat_of[s]) begin
            if (moved == 0)
              bru_log::error($sformatf("ack_at_expiry: the ack of %0h ended at cycle %0d, planned %0d",
                                       s, beat_of[s], ae_beat_of[s]));
            moved++;
          end
          if (!ae_off_of.exists(s)) continue;
          ae_off_of[s] = int'(beat_of[s] - ae_tick_of[s]);
          count_in[ae_off_of[s] >>> 5]++;
          if (ae_resent.exists(s)) begin
            count_resent[ae_off_of[s] >>> 5]++;
            if (ae_off_of[s] < first_resent) first_resent = ae_off_of[s];
          end else if (ae_off_of[s] > last_clean) last_clean = ae_off_of[s];
        end
        foreach (count_in[b])
          line = {line, $sformatf(" [%0d,%0d] %0d/%0d", b * 32, b * 32 + 31,
                                  count_resent.exists(b) ? count_resent[b] : 0, count_in[b])};
        $display("ack_at_expiry: %0d acks off their planned cycle; frames resent per offset range:%s",
                 moved, line);
        $display("ack_at_expiry: lowest offset with a resend %0d, highest without %0d",
                 first_resent, last_clean);
        begin
          int read_dropped;
          ae_deadline_rule("ack_at_expiry", beat_of, c1[0] - c0[0], read_dropped);
        end
        foreach (ae_hits[h]) begin
          bit [31:0] best = 0;
          bit any = 0;
          foreach (ae_sent[k])
            if (beat_of.exists(ae_sent[k]) && beat_of[ae_sent[k]] <= ae_hits[h]) begin
              best = ae_sent[k];
              any = 1;
            end
          if (!any) continue;
          $display("ack_at_expiry: meeting at cycle %0d: frame %0h, ack offset %0s, %0d cycles after its last beat and %0d after the expiry tick, %0s",
                   ae_hits[h], best,
                   ae_off_of.exists(best) ? $sformatf("%0d", ae_off_of[best]) : "none",
                   ae_hits[h] - beat_of[best], ae_hits[h] - ae_tick_of[best],
                   ae_resent.exists(best) ? "resent" : "not resent");
          if (ae_off_of.exists(best)) by_off[ae_off_of[best]]++;
          // Acks are at least 40 cycles apart, so an ack that ended fewer
          // cycles before the meeting is the one that met the expiry. With
          // read-ahead the frame is read and dropped at its deadline.
          if (env.cfg.read_ahead_us > 0 && ae_hits[h] - beat_of[best] < 40 && ae_resent.exists(best))
            bru_log::error($sformatf("ack_at_expiry: frame %0h, whose ack met its expiry in the same cycle, was resent",
                                     best));
        end
        $display("ack_at_expiry: ack and expiry met in the same cycle %0d times, at %0d offsets",
                 ae_hits.size(), by_off.size());
      end
      if (ae_hits.size() == 0)
        bru_log::error($sformatf("ack_at_expiry: no ack met its frame's expiry in the same cycle over offsets %0d to %0d",
                                 lo, hi));

      // NO SLOT LEFT BEHIND
      // With no acks, exactly QUOTA new frames may leave, which holds only
      // if the sweep left no slot held. The count is taken before the first
      // timeout, then acks resume.
      ae_mode = 2;
      t0 = bru_cycle();
      stream_events(used[0], 64, 1400, quota + 8, 0);
      repeat (20 * ae_tick_cycles) @(posedge env.ctl.clk);
      foreach (env.sb.tx_probe[0][n])
        if (env.sb.tx_probe[0][n].start >= t0 && !env.sb.tx_probe[0][n].retx) probe_frames++;
      $display("ack_at_expiry: %0d new frames left without acks, quota %0d", probe_frames, quota);
      expect_eq("ack_at_expiry: new frames sent with the quota free and no acks", probe_frames, quota);
      ae_mode = 0;
      env.mac[0].rx_send(ack_frame(0, env.servers[0].cum,
                                   32'((bru_cycle() - env.sb.time_origin) / ae_tick_cycles)));
      env.servers[0].silent = 0;
      wait_sources_or_fail(200000);
      settle(200000, "ack_at_expiry");
    endtask

    // ACKS ACROSS THE SEQUENCE WRAP WITH FRAMES BEING RESENT
    task t_retx_seq_wrap();
      map_streams(8, 4, 2);
      env.cfg.dests[0].init_seq = 32'hffff_ffe8;
      env.cfg.dests[1].init_seq = 32'hffff_ffc0;
      env.cfg.dests[2].init_seq = 32'hffff_fff0;
      env.cfg.dests[3].init_seq = 32'h7fff_ffe0;
      for (int d = 0; d < 4; d++) begin
        env.cfg.dests[d].window = 64;
        env.cfg.dests[d].quota = 64;
        set_rto(d, 20, 200);
      end
      set_loss(40000, 40000);
      foreach (env.net[p]) begin
        env.net[p].dup_ppm = 30000;
        env.net[p].ack_dup_ppm = 30000;
      end
      start_block();
      foreach (used[i]) stream_events(used[i], 1, 6000, 30);
      wait_sources_or_fail(400000);
      $display("retx_seq_wrap: %0d frames lost, %0d retransmissions so far", env.net[0].lost + env.net[1].lost,
               env.sb.tx_retx[0] + env.sb.tx_retx[1]);
      drain(300000, "retx_seq_wrap");
      // each session starts below 2^32 or 2^31 and must pass it
      for (int d = 0; d < 4; d++) begin
        bit [31:0] init = env.cfg.dests[d].init_seq;
        bit [31:0] edge_seq = init[31] ? 32'h0 : 32'h8000_0000;
        need(env.servers[d].cum - init > edge_seq - init,
             $sformatf("retx_seq_wrap: destination %0d did not cross the wrap", d));
      end
    endtask

    // PORT CHANGE WITH READS IN FLIGHT
    // Destination 0 moves from port 0 to port 1 while a retransmission read
    // of it is out. The change waits, and port 0 keeps resending for
    // destination 4.
    task t_port_change_reads();
      longint t0;
      longint retx4;
      bit ok = 0;
      bit [31:0] st;
      map_streams(6, 6, 4);
      for (int d = 0; d < 6; d++) set_rto(d, 20, 200);
      set_loss(50000, 20000);
      env.dram.r_lat_min = 2000;
      env.dram.r_lat_max = 4000;
      start_block();
      foreach (used[i]) stream_events(used[i], 1, 8192, 40);
      t0 = bru_cycle();
      while (!ok && bru_cycle() - t0 < 200000) begin
        @(posedge env.ctl.clk);
        foreach (env.dram.rd_q[i]) begin
          int n = env.sb.slot_of(env.dram.rd_q[i].addr);
          if (n >= 0 && env.sb.slots.exists(n) && env.sb.slots[n].dest == 0) ok = 1;
        end
      end
      need(ok, "port_change_reads: no retransmission read of destination 0 was ever out");
      if (ok) begin
        env.cfg.dests[0].prev_port = 0;
        env.cfg.dests[0].port_moving = 1;
        env.cfg.dests[0].port = 1;
        env.net[1].servers.push_back(env.servers[0]);
        env.regs.config_dest(0);
        $display("port_change_reads: commit status %08h", env.regs.last_commit_status);
        if (!env.regs.last_commit_status[BRU_GLOBAL_COMMIT_STATUS_DEFERRED_LSB])
          bru_log::error("port change with a read in flight was not deferred");
        env.regs.rd(BRU_DEST_STATUS + 0 * BRU_DEST_STRIDE, st);
        repeat (20) begin
          if (!st[BRU_DEST_STATUS_PORT_PENDING_LSB]) break;
          repeat (2000) @(posedge env.ctl.clk);
          env.regs.rd(BRU_DEST_STATUS + 0 * BRU_DEST_STRIDE, st);
        end
        if (st[BRU_DEST_STATUS_PORT_PENDING_LSB])
          bru_log::error("destination 0 port change still pending 40,000 cycles after the commit");
      end
      retx4 = env.sb.dest_retx[4];
      wait_sources_or_fail(400000);
      $display("port_change_reads: destination 4 on port 0 resent %0d frames after the change",
               env.sb.dest_retx[4] - retx4);
      need(env.sb.dest_retx[4] != retx4, "port_change_reads: port 0 resent nothing after the change");
      drain(300000, "port_change_reads");
    endtask

    // RTO BACKOFF TO THE CAP AND THE RETRY LIMIT
    // With RTO.MIN 20 us and a round trip far below it, RTO is 20 us. The
    // server then stops acknowledging. Each silent frame is sent at most
    // RETRY_LIMIT + 1 times, with gaps of min(RTO << min(retries, cap),
    // RTO.MAX) from one transmission to the next, then the destination halts
    // because it has no standby.
    task t_backoff_limit();
      int limit = 4;
      int cap = 2;
      int rto = 20;
      bit [31:0] first_silent;
      bit found = 0;
      bit ok;
      bit [31:0] v;
      bit [63:0] expiries;
      bit [63:0] retx;
      bit [63:0] ignored;
      map_streams(1, 1, 1);
      set_rto(0, rto, 1000);
      env.cfg.dests[0].retry_limit = limit;
      env.cfg.dests[0].backoff_cap = cap;
      env.cfg.dests[0].loss_dead = 0;
      env.cfg.dests[0].loss_backoff = 0;
      env.sb.log_tx_times = 1;
      start_block();
      env.regs.wr(BRU_GLOBAL_INT_MASK, 32'h30);
      stream_events(used[0], 3000, 3000, 10);
      wait_sources_or_fail(100000);
      repeat (20000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      first_silent = env.servers[0].cum;
      stream_events(used[0], 2000, 2000, 2);
      wait_state(0, BRU_DEST_STATE_HALTED, 500 * 533, ok);
      need(ok, "backoff_limit: the destination did not halt at the retry limit");
      for (int k = 0; k < 4; k++) begin
        bit [31:0] s = first_silent + k;
        bit [31:0] t[$];
        if (!env.sb.tx_times[0].exists(s)) continue;
        t = env.sb.tx_times[0][s];
        found = 1;
        $display("backoff_limit: seq %0h sent %0d times at %p us", s, t.size(), t);
        if (t.size() > limit + 1)
          bru_log::error($sformatf("seq %0h sent %0d times, retry limit %0d", s, t.size(), limit));
        if (k == 0 && t.size() != limit + 1)
          bru_log::error($sformatf("first silent frame sent %0d times, expected %0d", t.size(), limit + 1));
        for (int i = 1; i < t.size(); i++) begin
          int sh = (i - 1) < cap ? i - 1 : cap;
          int gap = (rto << sh) < 1000 ? (rto << sh) : 1000;
          int seen = int'(t[i] - t[i-1]);
          if (seen < gap || seen > gap + 3)
            bru_log::error($sformatf("seq %0h: transmission %0d came %0d us after the previous, expected %0d",
                                     s, i, seen, gap));
        end
      end
      need(found, "backoff_limit: no frame was sent after the server went silent");
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq("INT_STATUS.FAILOVER", v[BRU_GLOBAL_INT_STATUS_FAILOVER_LSB], 1);
      expect_eq("INT_STATUS.HALTED", v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
      expect_eq("irq with HALTED unmasked", env.irq_level(), 1);
      read_dest_counters(0, expiries, retx, ignored);
      $display("backoff_limit: EXPIRIES %0d, RETX_FRAMES %0d", expiries, retx);
      if (expiries < limit + 1) bru_log::error($sformatf("EXPIRIES %0d, expected at least %0d", expiries, limit + 1));
      env.sb.excused[0] = 1;
    endtask

    // FAILOVER
    // The server of destination 0 stops acknowledging, its frames reach the
    // retry limit, and the standby takes over with a new epoch. The standby
    // must deliver every byte the old server had not acknowledged, once.
    function void failover_setup(int retry_limit, int window);
      map_streams(2, 1, 1);
      env.cfg.dests[0].standby_valid = 1;
      env.cfg.dests[0].retry_limit = retry_limit;
      env.cfg.dests[0].window = window;
      env.cfg.dests[0].quota = window;
      env.cfg.dests[0].loss_dead = 0;
      set_rto(0, 20, 20);
    endfunction

    task check_after_failover(string tag, int epochs);
      bit [31:0] ip;
      bit [31:0] ctrl;
      bit [31:0] v;
      env.regs.rd(BRU_DEST_SERVER_IP + 0 * BRU_DEST_STRIDE, ip);
      env.regs.rd(BRU_DEST_CTRL + 0 * BRU_DEST_STRIDE, ctrl);
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq($sformatf("%s: SERVER_IP read back", tag), ip, env.cfg.dests[0].server_ip);
      expect_eq($sformatf("%s: STANDBY_VALID read back", tag), ctrl[BRU_DEST_CTRL_STANDBY_VALID_LSB],
                env.cfg.dests[0].standby_valid);
      expect_eq($sformatf("%s: INT_STATUS.FAILOVER", tag), v[BRU_GLOBAL_INT_STATUS_FAILOVER_LSB], 1);
      expect_eq($sformatf("%s: epoch", tag), env.cfg.dests[0].epoch, 1 + epochs);
      expect_state(0, BRU_DEST_STATE_STANDBY, tag);
    endtask

    task t_failover_full_window();
      bit ok;
      int unacked;
      failover_setup(2, 64);
      start_block();
      foreach (used[i]) stream_events(used[i], 8192, 8192, 20);
      repeat (8000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_failover(0, 200000, ok);
      need(ok, "failover_full_window: no failover to the standby");
      if (!ok) return;
      unacked = env.sb.unacked[0].size();
      $display("failover_full_window: %0d frames unacknowledged at the switch, window %0d", unacked,
               env.cfg.dests[0].window);
      // frames whose DRAM write is still open are not counted yet
      if (unacked < env.cfg.dests[0].window - 8)
        bru_log::error($sformatf("window not full at the failover: %0d of %0d", unacked,
                                 env.cfg.dests[0].window));
      wait_sources_or_fail(300000);
      settle(200000, "failover_full_window");
      check_after_failover("failover_full_window", 1);
    endtask

    task t_failover_read_inflight();
      bit ok;
      failover_setup(3, 256);
      set_loss(100000, 0);
      env.dram.r_lat_min = 4000;
      env.dram.r_lat_max = 6000;
      start_block();
      foreach (used[i]) stream_events(used[i], 8192, 8192, 30);
      repeat (40000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_failover(0, 300000, ok);
      need(ok, "failover_read_inflight: no failover to the standby");
      if (!ok) return;
      need(env.reads_at_failover[0] != 0, "failover_read_inflight: no read of the destination was out at the failover");
      set_loss(0, 0);
      wait_sources_or_fail(300000);
      settle(200000, "failover_read_inflight");
      check_after_failover("failover_read_inflight", 1);
    endtask

    // The standby is silent too. A new standby is set during the replay, so
    // the destination fails over a second time.
    task t_failover_twice();
      bit ok;
      failover_setup(2, 128);
      start_block();
      env.standbys[0].silent_from = 0;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 20);
      repeat (10000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_failover(0, 200000, ok);
      need(ok, "failover_twice: no first failover");
      if (!ok) return;
      env.new_standby(0, 48'h02_53_58_00_00_00, 32'h0a00_0363);
      env.cfg.dests[0].standby_valid = 1;
      env.failover_cycle[0] = -1;
      env.regs.config_dest(0);
      wait_failover(0, 200000, ok);
      need(ok, "failover_twice: no second failover");
      if (!ok) return;
      wait_sources_or_fail(300000);
      settle(200000, "failover_twice");
      check_after_failover("failover_twice", 2);
    endtask

    // A silent standby with no other left: the destination halts, and
    // software restarts it on a third server by committing the row.
    task t_silent_standby();
      bit ok;
      bit [31:0] v;
      bit [47:0] mac_b;
      bit [31:0] ip_b;
      failover_setup(2, 128);
      start_block();
      env.standbys[0].silent_from = 0;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 20);
      repeat (10000) @(posedge env.ctl.clk);
      env.servers[0].silent_from = bru_cycle();
      wait_failover(0, 200000, ok);
      need(ok, "silent_standby: no failover to the standby");
      if (!ok) return;
      wait_state(0, BRU_DEST_STATE_HALTED, 200000, ok);
      need(ok, "silent_standby: the destination did not halt with a silent standby");
      env.regs.rd(BRU_GLOBAL_INT_STATUS, v);
      expect_eq("INT_STATUS.HALTED", v[BRU_GLOBAL_INT_STATUS_HALTED_LSB], 1);
      if (!ok) return;
      // restart on server C through the SERVER fields of the row
      mac_b = env.cfg.dests[0].server_mac;
      ip_b = env.cfg.dests[0].server_ip;
      env.new_standby(0, 48'h02_53_59_00_00_00, 32'h0a00_0364);
      env.cfg.dests[0].restart_armed = 1;
      env.failover_cycle[0] = -1;
      env.cfg.dests[0].server_mac = env.cfg.dests[0].standby_mac;
      env.cfg.dests[0].server_ip = env.cfg.dests[0].standby_ip;
      env.regs.config_dest(0);
      if (env.failover_cycle[0] < 0) begin
        env.cfg.dests[0].server_mac = mac_b;
        env.cfg.dests[0].server_ip = ip_b;
      end
      wait_failover(0, 100000, ok);
      need(ok, "silent_standby: the restarted destination sent nothing to the new server");
      if (!ok) return;
      wait_sources_or_fail(300000);
      settle(200000, "silent_standby");
      begin
        int st;
        int ep;
        bit [31:0] raw;
        env.regs.dest_status(0, st, ep, raw);
        if (st != BRU_DEST_STATE_ACTIVE && st != BRU_DEST_STATE_STANDBY)
          bru_log::error($sformatf("silent_standby: restarted destination in state %0d", st));
        expect_eq("silent_standby: epoch after the restart", ep, env.cfg.dests[0].epoch);
        expect_eq("silent_standby: epochs in all", env.cfg.dests[0].epoch, 3);
      end
    endtask

    // Frame s is lost and the old server selectively acknowledges s+1 to
    // s+10 before it dies. The standby must still receive s to s+10.
    task t_sack_hole_failover();
      bit ok;
      failover_setup(1, 64);
      set_rto(0, 30, 30);
      start_block();
      hole = env.cfg.dests[0].init_seq + 20;
      env.net[0].drop_first[{8'd0, hole}] = 1;
      foreach (used[i]) stream_events(used[i], 8192, 8192, 6, 3000);
      // the server stops acknowledging once it holds ten frames past the hole
      fork
        begin
          longint t0 = bru_cycle();
          while (!(env.servers[0].pending.exists(hole + 10)) && bru_cycle() - t0 < 100000)
            @(posedge env.ctl.clk);
          env.servers[0].silent_from = bru_cycle() + 1;
        end
      join_none
      wait_failover(0, 200000, ok);
      need(ok, "sack_hole_failover: no failover to the standby");
      if (!ok) return;
      wait_sources_or_fail(300000);
      settle(200000, "sack_hole_failover");
      need(env.servers[0].released > 11, "sack_hole_failover: the standby did not receive the frames behind the hole");
      check_after_failover("sack_hole_failover", 1);
    endtask

    // LOSS BACKOFF AND RECOVERY
    // Loss of 25% takes the loss rate of destination 0 past LOSS_BACKOFF, so
    // its intake rate is halved down to the floor, and once the loss stops
    // and the loss rate has fallen below LOSS_BACKOFF the rate comes back.
    // The loss rate falls only by transmissions (1/64 each), and at the floor
    // of INTAKE.RATE >> 6 they are rare: at 1,250 bytes per us the floor
    // sends one 1,400-byte frame per 77 us, and the 20 to 50 samples that the
    // recovery needs take 1.5 to 4 ms. INTAKE.RATE is therefore 60,000 bytes
    // per us, above the port rate, so the floor (937 bytes per us) is a
    // third of the port and the recovery fits into the run.
    //
    // The loss rate rebuilt from the port, for the report and to check that
    // the run is long enough: every transmission a sample of 0, and an expiry
    // (a sample of 1) at the deadline of every transmission that was resent.
    // The deadline is the time field plus min(RTO.MIN << retries, RTO.MAX),
    // which holds while SRTT + 4 x RTTVAR stays below RTO.MIN.
    function void loss_model(int d, ref longint marks[$], output int at_marks[$],
                             output longint below_at);
      int l = 0;
      int i = 0;
      int k = 0;
      int m = 0;
      int p = env.cfg.dests[d].port;
      bru_tx_probe tx[$];
      bru_tx_probe last[bit [31:0]];
      longint exp_at[$];
      at_marks.delete();
      below_at = -1;
      foreach (env.sb.tx_probe[p][n]) begin
        bru_tx_probe t = env.sb.tx_probe[p][n];
        if (t.dest != d) continue;
        tx.push_back(t);
        if (t.retx && last.exists(t.seq)) begin
          int r = last[t.seq].retries;
          longint rto = longint'(env.cfg.dests[d].rto_min_us) << (r < env.cfg.dests[d].backoff_cap ? r : env.cfg.dests[d].backoff_cap);
          if (rto > env.cfg.dests[d].rto_max_us) rto = env.cfg.dests[d].rto_max_us;
          exp_at.push_back(env.sb.retx_deadline(last[t.seq].time_us, int'(rto)));
        end
        last[t.seq] = t;
      end
      exp_at.sort();
      while (i < tx.size() || k < exp_at.size()) begin
        bit take_exp = k < exp_at.size() && (i >= tx.size() || exp_at[k] <= tx[i].start);
        longint t = take_exp ? exp_at[k] : tx[i].start;
        while (m < marks.size() && marks[m] <= t) begin
          at_marks.push_back(l);
          m++;
        end
        if (take_exp) begin
          l += ((1 << 16) - l) >>> 6;
          k++;
        end else begin
          l += (0 - l) >>> 6;
          i++;
        end
        if ((l >> 8) >= env.cfg.dests[d].loss_backoff) below_at = -1;
        else if (below_at < 0) below_at = t;
      end
      while (m < marks.size()) begin
        at_marks.push_back(l);
        m++;
      end
    endfunction

    task t_loss_backoff();
      real r[3];
      longint lens[3] = '{60000, 150000, 150000};
      longint ends[$];
      longint bo[4];
      longint ex[4];
      longint tx_n[3];
      longint retx_n[3];
      longint c[5];
      int at_marks[$];
      longint below_at;
      longint t_start;
      longint meas = 50000;
      void'($value$plusargs("lb_after=%d", lens[2]));
      map_streams(4, 1, 1);
      env.cfg.dests[0].intake_mbps = 480000;
      void'($value$plusargs("lb_intake=%d", env.cfg.dests[0].intake_mbps));
      env.cfg.dests[0].loss_dead = 0;
      set_rto(0, 20, 200);
      env.sb.probe = 1;
      start_block();
      full_load_start();
      t_start = bru_cycle();
      dest_stats(0, c);
      bo[0] = c[2];
      ex[0] = c[0];
      for (int ph = 0; ph < 3; ph++) begin
        longint b0;
        longint t0;
        longint n0 = env.sb.dest_tx[0];
        longint x0 = env.sb.dest_retx[0];
        set_loss(ph == 1 ? 250000 : 0, 0);
        repeat (lens[ph] - meas) @(posedge env.ctl.clk);
        b0 = env.sb.dest_tx_new_bytes[0];
        t0 = bru_cycle();
        repeat (meas) @(posedge env.ctl.clk);
        r[ph] = gbps_of(env.sb.dest_tx_new_bytes[0] - b0, bru_cycle() - t0);
        ends.push_back(bru_cycle());
        tx_n[ph] = env.sb.dest_tx[0] - n0;
        retx_n[ph] = env.sb.dest_retx[0] - x0;
        dest_stats(0, c);
        bo[ph+1] = c[2];
        ex[ph+1] = c[0];
      end
      loss_model(0, ends, at_marks, below_at);
      for (int ph = 0; ph < 3; ph++)
        $display("loss_backoff: phase %0d (%s): %0d transmissions, %0d of them resent, EXPIRIES %0d, BACKOFFS %0d, loss rate from the port %0d/256 at its end",
                 ph, ph == 1 ? "25% loss" : "no loss", tx_n[ph], retx_n[ph], ex[ph+1] - ex[ph],
                 bo[ph+1] - bo[ph], at_marks[ph] >> 8);
      begin
        string line = "";
        longint bin_bytes[$];
        int bin_us = 20;
        foreach (env.sb.tx_probe[0][i]) begin
          bru_tx_probe t = env.sb.tx_probe[0][i];
          int b;
          if (t.dest != 0 || t.retx || t.start < ends[0]) continue;
          b = int'(ns_of(t.start - ends[0]) / 1000.0) / bin_us;
          while (bin_bytes.size() <= b) bin_bytes.push_back(0);
          bin_bytes[b] += t.length;
        end
        foreach (bin_bytes[b]) line = {line, $sformatf(" %0.1f", gbps_of(bin_bytes[b], longint'(real'(bin_us) * 1000.0 / 1.876)))};
        $display("loss_backoff: new payload in Gb/s per %0d us from the start of the loss:%s", bin_us, line);
      end
      $display("loss_backoff: new-frame payload rate %0.2f Gb/s before the loss, %0.2f Gb/s at 25%% loss, %0.2f Gb/s after it",
               r[0], r[1], r[2]);
      if (below_at >= 0)
        $display("loss_backoff: the loss rate from the port fell below LOSS_BACKOFF (%0d/256) %0.0f us after the loss stopped, the rate is measured from %0.0f us",
                 env.cfg.dests[0].loss_backoff, ns_of(below_at - ends[1]) / 1000.0,
                 ns_of(lens[2] - meas) / 1000.0);
      // 16 steps of INTAKE.RATE >> 4 at an SRTT below 2 us bring the rate back
      if (below_at < 0 || below_at + 32 * 533 > ends[1] + lens[2] - meas)
        bru_log::error("loss_backoff: the loss rate is not below LOSS_BACKOFF early enough for the recovery to be measured");
      if (bo[2] == bo[1]) bru_log::error("loss_backoff: BACKOFFS did not count under 25% loss");
      if (r[1] > 0.6 * r[0]) bru_log::error("the intake rate was not backed off under 25% loss");
      if (r[2] < 0.9 * r[0]) bru_log::error("the intake rate did not recover after the loss stopped");
      drain(300000, "loss_backoff");
    endtask

    // BLOCK RESET WITH SERVERS THAT KEEP THEIR STATE
    // The servers keep their sessions across the block's reset. Software
    // writes DEST.CTRL.EPOCH one past the epoch each destination used before
    // the reset, so the servers start new sessions instead of taking the new
    // frames for duplicates of the old ones.
    task t_reset_keep_state();
      int old_epoch[4];
      int st;
      int ep;
      bit [31:0] raw;
      map_streams(8, 4, 4);
      for (int d = 0; d < 4; d++) env.servers[d].keep_state = 1;
      start_block();
      foreach (used[i]) stream_events(used[i], 0, 8192, 1000);
      repeat (bru_urange(30000, 50000)) @(posedge env.ctl.clk);
      for (int d = 0; d < 4; d++) old_epoch[d] = env.cfg.dests[d].epoch;
      for (int s = 0; s < 64; s++) env.src[s/16].gen[s%16].count = 0;
      env.reset(30);
      map_streams(8, 4, 4);
      // enable_dest adds one to the epoch it writes
      for (int d = 0; d < 4; d++) env.cfg.dests[d].epoch = old_epoch[d];
      env.bring_up();
      for (int d = 0; d < 4; d++) begin
        env.regs.dest_status(d, st, ep, raw);
        $display("reset_keep_state: destination %0d epoch %0d before the reset, %0d after", d,
                 old_epoch[d], ep);
        expect_eq($sformatf("destination %0d epoch after the reset", d), ep, 8'(old_epoch[d] + 1));
        if (env.servers[d].epoch != old_epoch[d])
          bru_log::error($sformatf("server %0d did not keep its session across the reset", d));
      end
      foreach (used[i]) stream_events(used[i], 0, 8192, 20);
      wait_sources_or_fail(300000);
      settle(200000, "reset_keep_state");
    endtask

    // A commit that enables a disabled destination with its current epoch
    // is refused (EPOCH_REUSED) and leaves the destination disabled.
    task t_epoch_reused();
      int reason;
      int st;
      int ep;
      bit ok;
      bit [31:0] raw;
      map_streams(2, 2, 2);
      start_block();
      foreach (used[i]) stream_events(used[i], 0, 4000, 10);
      wait_sources_or_fail(100000);
      settle(100000, "epoch_reused");
      env.disable_dest(1);
      wait_state(1, BRU_DEST_STATE_DISABLED, 20000, ok);
      need(ok, "epoch_reused: destination 1 did not drain");
      env.cfg.dests[1].enable = 1;
      env.regs.wr(BRU_DEST_CTRL + 1 * BRU_DEST_STRIDE, env.regs.dest_ctrl(env.cfg.dests[1]));
      env.regs.commit(BRU_COMMIT_KIND_DEST, 1, reason);
      expect_eq("enable with the current epoch, refusal reason", reason, BRU_REFUSE_EPOCH_REUSED);
      env.regs.dest_status(1, st, ep, raw);
      expect_eq("destination 1 state after the refused enable", st, BRU_DEST_STATE_DISABLED);
      env.cfg.dests[1].enable = 0;
      env.enable_dest(1);
      env.regs.dest_status(1, st, ep, raw);
      expect_eq("destination 1 epoch after a new enable", ep, env.cfg.dests[1].epoch);
      foreach (used[i]) stream_events(used[i], 0, 4000, 10);
      wait_sources_or_fail(100000);
      settle(100000, "epoch_reused");
    endtask

    // A STALLED SERVER'S RETRANSMISSIONS DO NOT DELAY ANOTHER SERVER'S
    // Four destinations on port 0 with a fixed 50 us timeout. Destination 3
    // stops acknowledging with 512 frames in flight, which all expire every
    // timeout. The retransmissions of destinations 0 to 2, which lose 4% of
    // their frames, must still leave within 2 us of their deadlines.
    // Without limited, RETX_SHARE and every RETX_RATE keep their reset
    // values: the test reads those registers and writes their fields back
    // unchanged. WEIGHT, INTAKE, WINDOW and LOSS_BACKOFF are at their
    // reset values too. RTO is fixed at 50 us so that each deadline is known,
    // and RETRY_LIMIT 15 and LOSS_DEAD 0 keep the stalled server from being
    // declared dead during the run. With limited set, every destination's
    // RETX_RATE is a quarter of the port's retransmit share, so no
    // destination can take the whole share.
    task t_stalled_retx_isolation(bit limited);
      longint run = 280000;
      longint t_stall;
      longint c[4][5];
      void'($value$plusargs("si_run=%d", run));
      used.delete();
      for (int d = 0; d < 4; d++) begin
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port = 0;
        env.cfg.dests[d].window = 512;
        env.cfg.dests[d].quota = 512;
        env.cfg.dests[d].retry_limit = 15;
        env.cfg.dests[d].loss_dead = 0;
        set_rto(d, 50, 50);
        env.cfg.dests[d].retx_rate = limited ? 26 * 3125 / 256 / 4 : -1;
        for (int k = 0; k < 2; k++) begin
          int s = k * 16 + d;
          used.push_back(s);
          env.cfg.streams[s].enable = 1;
          env.cfg.streams[s].dest = d;
        end
      end
      void'($value$plusargs("si_threshold=%d", env.cfg.dests[3].loss_backoff));
      void'($value$plusargs("si_retx_rate=%d", env.cfg.dests[3].retx_rate));
      if (!limited) env.cfg.ports[0].retx_share = -1;
      env.attach_servers();
      env.net[0].loss_ppm = 40000;
      env.sb.measure_latency = 1;
      env.sb.probe = 1;
      start_block();
      if (!limited) begin
        bit [31:0] v;
        env.regs.rd(BRU_PORT_BASE + BRU_PORT_CTRL_OFFSET, v);
        port_share[0] = int'((v & BRU_PORT_CTRL_RETX_SHARE_MASK) >> BRU_PORT_CTRL_RETX_SHARE_LSB);
        env.regs.rd(BRU_DEST_STANDBY_MAC_HI, v);
        $display("stalled_retx_isolation: RETX_SHARE %0d and RETX_RATE %0d as left by reset",
                 port_share[0], v >> BRU_DEST_STANDBY_MAC_HI_RETX_RATE_LSB);
      end
      full_load_start();
      repeat (20000) @(posedge env.ctl.clk);
      t_stall = bru_cycle();
      env.servers[3].silent_from = t_stall;
      repeat (run) @(posedge env.ctl.clk);
      for (int d = 0; d < 4; d++) dest_stats(d, c[d]);
      $display("stalled_retx_isolation: stalled destination 3 resent %0d frames, held at most %0d slots; EXPIRIES %0d %0d %0d %0d, BACKOFFS %0d %0d %0d %0d",
               env.sb.dest_retx[3], env.sb.max_occupancy[3], c[0][0], c[1][0], c[2][0], c[3][0],
               c[0][2], c[1][2], c[2][2], c[3][2]);
      retx_breakdown("stalled_retx_isolation healthy destinations", 0, 32'h7, t_stall);
      retx_breakdown("stalled_retx_isolation stalled destination", 0, 32'h8, t_stall);
      latency_report("stalled_retx_isolation healthy destinations", 4'b0001, 32'h7, 2000.0, 20);
      // The server comes back with its loss rate far above LOSS_BACKOFF, so
      // its intake stays at the floor (INTAKE.RATE >> 6, 48 bytes per us)
      // until some 90 more frames have lowered the rate. Its last pops leave
      // the intake bucket near -9,038, and two streams' events and staging
      // then drain at that floor, which takes about 400,000 cycles.
      env.servers[3].silent_from = -1;
      drain(1000000, "stalled_retx_isolation");
    endtask

    // RESET WITH RETRANSMISSIONS OUTSTANDING
    // Like reset_traffic, but the network loses frames and DRAM reads are
    // slow, and the reset comes while a retransmission read is out.
    task t_reset_retx();
      bit ok = 0;
      longint t0;
      bit [31:0] id;
      bit [ 1:0] resp;
      map_streams(16, 8, 4);
      for (int d = 0; d < 8; d++) set_rto(d, 20, 200);
      set_loss(30000, 10000);
      env.dram.r_lat_min = 1000;
      env.dram.r_lat_max = 3000;
      start_block();
      foreach (used[i]) stream_events(used[i], 0, 8192, 1000);
      t0 = bru_cycle();
      while (!ok && bru_cycle() - t0 < 150000) begin
        @(posedge env.ctl.clk);
        if (env.dram.rd_q.size() != 0 && bru_cycle() - t0 > 20000) ok = 1;
      end
      need(ok, "reset_retx: no retransmission read was ever out");
      fork
        env.reset(30);
        begin
          repeat (5) @(posedge env.ctl.clk);
          for (int l = 0; l < 4; l++) for (int t = 0; t < 16; t++) env.src[l].gen[t].count = 0;
          foreach (env.mac[p]) env.mac[p].rx_send(junk_ack(p));
          env.dram.stray_r = 1;
        end
      join
      env.regs.gap_max = 0;
      env.regs.read(BRU_GLOBAL_ID, id, resp);
      env.regs.gap_max = 3;
      expect_eq("ID read in the first cycle after reset", id, BRU_GLOBAL_ID_RESET);
      set_loss(30000, 10000);
      map_streams(16, 8, 4);
      env.bring_up();
      foreach (used[i]) stream_events(used[i], 0, 8192, 12);
      wait_sources_or_fail(300000);
      drain(300000, "reset_retx");
    endtask
