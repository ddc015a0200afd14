    // REDUCED SIZE
    // Eight frames of destination 1 on port 1 at the size of the top_small
    // build, the first copy of frame 3 lost. Ticks are 64 cycles, so its
    // 20 us timeout ends within a few thousand cycles.
    task t_small_slots_port1();
      bru_dest_cfg dc = env.cfg.dests[1];
      bru_stream_gen g;
      bit ok;
      bit [31:0] base;
      longint stats[5];
      longint dropped;
      longint late;
      env.cfg.cycles_per_us = 64;
      env.cfg.ports[0].enable = 1;
      dc.enable = 1;
      dc.port = 1;
      dc.region_fixed = 1;
      dc.region_base = 64;
      dc.region_log2 = 6;
      dc.window = 64;
      dc.quota = 8;
      set_rto(1, 20, 20);
      dc.loss_backoff = 0;
      dc.loss_dead = 0;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 1;
      env.attach_servers();
      env.net[1].delay_min = 0;
      env.net[1].delay_max = 0;
      env.net[1].ack_delay_min = 20;
      env.net[1].ack_delay_max = 60;
      env.net[1].drop_first[{8'd1, 32'd3}] = 1;
      env.sb.measure_latency = 1;
      // a frame waits a few ticks of 64 cycles between header insertion and its first beat
      env.sb.time_slack_us = 8;
      env.reset(20);
      dc.epoch = 2;  // enabled with EPOCH 3
      env.bring_up();

      g = gen_of(0);
      g.sizes = '{1400};
      g.count = 8;
      wait_sources_or_fail(20000);
      env.wait_settled(100 * env.cfg.cycles_per_us, ok);

      // frame 3 resent once, at its deadline
      if (env.sb.retx_lat_seq[1].size() == 0)
        bru_log::error("small_slots_port1: frame 3 not resent within 100 us");
      else if (env.sb.retx_lat_seq[1].size() != 1 || env.sb.retx_lat_seq[1][0] != 3)
        bru_log::error($sformatf("small_slots_port1: %0d resends on port 1, the first of frame %0d",
                                 env.sb.retx_lat_seq[1].size(), env.sb.retx_lat_seq[1][0]));
      else if (env.sb.retx_lat_ns[1][0] < -ns_of(4) || env.sb.retx_lat_ns[1][0] > 2000.0)
        bru_log::error($sformatf("small_slots_port1: frame 3 resent %0.0f ns after its deadline",
                                 env.sb.retx_lat_ns[1][0]));
      if (env.sb.tx_retx[1] > 1 || env.sb.tx_spurious[1] != 0)
        bru_log::error($sformatf("small_slots_port1: %0d retransmissions on port 1, %0d spurious",
                                 env.sb.tx_retx[1], env.sb.tx_spurious[1]));

      env.regs.rd(BRU_DEST_SEQ_BASE + 1 * BRU_DEST_STRIDE, base);
      if (base != 8) bru_log::error($sformatf("small_slots_port1: SEQ_BASE %0d, expected 8", base));

      // only frame 3's timer fires
      dest_stats(1, stats);
      global_stat(BRU_STAT_GLOBAL_EXPIRE_DROPPED_LO_OFFSET, dropped);
      global_stat(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO_OFFSET, late);
      expect_eq("small_slots_port1: dest 1 EXPIRIES", stats[0], 1);
      expect_eq("small_slots_port1: dest 1 RETX_FRAMES", stats[1], 1);
      expect_eq("small_slots_port1: EXPIRE_DROPPED", dropped, 0);
      expect_eq("small_slots_port1: LATE_EXPIRIES", late, 0);
      $display("small_slots_port1: %0d resends on port 1, SEQ_BASE %0d, EXPIRIES %0d, EXPIRE_DROPPED %0d",
               env.sb.tx_retx[1], base, stats[0], dropped);

      if (ok) begin
        check_dest_state();
        check_link_counters();
        check_port_counters();
      end
    endtask
