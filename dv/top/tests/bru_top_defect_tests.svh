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
