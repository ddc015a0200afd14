    // ARP
    // Destinations with a zero server MAC address are resolved by ARP. The
    // servers answer requests for their own addresses through the network
    // model, and the scoreboard checks every ARP frame the block sends.
    function void arp_dest(int d);
      env.cfg.dests[d].resolved_mac = env.cfg.dests[d].server_mac;
      env.cfg.dests[d].server_mac = 0;
    endfunction

    task expect_resolved(int d, bit resolved, string what);
      bit [31:0] st;
      env.regs.rd(BRU_DEST_STATUS + d * BRU_DEST_STRIDE, st);
      expect_eq($sformatf("%s: destination %0d STATUS.RESOLVED", what, d),
                st[BRU_DEST_STATUS_RESOLVED_LSB], resolved);
    endtask

    function bytes_t arp_request(int p, bit [47:0] mac, bit [31:0] ip, bit [31:0] target);
      bytes_t f = bru_build_arp(1, MAC_BROADCAST, mac, ip, 48'h0, target);
      return f;
    endfunction

    // Rate window of the current cycle, 1,024 us of TIME_US
    function int rate_window();
      return int'(((bru_cycle() - env.cfg.time_origin) / env.cfg.cycles_per_us) >> 10);
    endfunction

    function int us_in_window();
      return int'(((bru_cycle() - env.cfg.time_origin) / env.cfg.cycles_per_us) % 1024);
    endfunction

    // Resolution at start, and a lost reply: the server of destination 2
    // loses its first reply, so it resolves from the next request, which
    // comes ARP_TIMING.RETRY_US (100 us here) later.
    task t_arp_resolve();
      map_streams(6, 3, 2);
      for (int d = 0; d < 3; d++) arp_dest(d);
      env.cfg.arp_retry_us = 100;
      env.servers[2].arp_drop = 1;
      start_block();
      foreach (used[i]) stream_events(used[i], 1, 6000, 10);
      wait_sources_or_fail(800000);
      settle(200000, "arp_resolve");
      for (int d = 0; d < 3; d++) expect_resolved(d, 1, "arp_resolve");
      $display("arp_resolve: %0d ARP requests on port 0, %0d on port 1, %0d replies lost",
               env.sb.arp_requests[0], env.sb.arp_requests[1], 1 - env.servers[2].arp_drop);
      if (env.sb.arp_requests[0] < 3)
        bru_log::error($sformatf("port 0 sent %0d ARP requests, a lost reply needs a second one",
                                 env.sb.arp_requests[0]));
    endtask

    // The server's MAC changes and it announces the new one with a
    // gratuitous ARP reply, which the block takes at once. Frames still in
    // the builder may leave with the old MAC, and those are lost and resent.
    // Then the server moves to a new IPv4 and MAC address, and software
    // commits the new IPv4 address with a zero MAC, so the block resolves it
    // again.
    task t_arp_mac_change();
      bit [47:0] new_mac = 48'h02_53_56_00_01_00;
      bit [31:0] new_ip = 32'h0a00_0163;
      bit [47:0] nic_mac = 48'h02_53_56_00_02_00;
      longint requests;
      bytes_t g;
      map_streams(2, 1, 1);
      arp_dest(0);
      env.cfg.arp_retry_us = 100;
      set_rto(0, 20, 200);
      start_block();
      foreach (used[i]) stream_events(used[i], 1, 6000, 40, 4000);
      repeat (30000) @(posedge env.ctl.clk);
      env.cfg.dests[0].prev_ip = env.cfg.dests[0].server_ip;
      env.cfg.dests[0].prev_mac = env.cfg.dests[0].resolved_mac;
      env.cfg.dests[0].prev_until = 64'h7fff_ffff_ffff_ffff;
      env.servers[0].mac = nic_mac;
      env.cfg.dests[0].resolved_mac = nic_mac;
      g = bru_build_arp(2, env.cfg.ports[0].mac, nic_mac, env.cfg.dests[0].server_ip,
                        env.cfg.ports[0].mac, env.cfg.ports[0].ip);
      env.mac[0].rx_send(g);
      repeat (2000) @(posedge env.ctl.clk);
      env.cfg.dests[0].prev_until = bru_cycle();
      repeat (30000) @(posedge env.ctl.clk);
      $display("arp_mac_change: %0d frames reached the server at its old MAC after the gratuitous reply",
               env.servers[0].misaddressed);
      requests = env.sb.arp_requests[0];
      env.net[0].stray_ok = 1;
      env.cfg.dests[0].prev_ip = env.cfg.dests[0].server_ip;
      env.cfg.dests[0].prev_mac = env.cfg.dests[0].resolved_mac;
      env.cfg.dests[0].prev_until = 64'h7fff_ffff_ffff_ffff;
      env.servers[0].ip = new_ip;
      env.servers[0].mac = new_mac;
      env.cfg.dests[0].server_ip = new_ip;
      env.cfg.dests[0].resolved_mac = new_mac;
      env.regs.config_dest(0);
      env.cfg.dests[0].prev_until = bru_cycle() + 3000;
      wait_sources_or_fail(800000);
      settle(200000, "arp_mac_change");
      expect_resolved(0, 1, "arp_mac_change");
      if (env.sb.arp_requests[0] == requests)
        bru_log::error("no ARP request after the server address changed");
      $display("arp_mac_change: %0d ARP requests before the change, %0d after, %0d frames lost on the way to the old address",
               requests, env.sb.arp_requests[0] - requests, env.net[0].stray);
    endtask

    // Requests for the block's own address under traffic. RATE_LIMIT.ARP is
    // 5, so five of the eight requests in one rate window are answered on
    // each port, and a request for another address gets no reply.
    task t_arp_own_ip();
      bit [63:0] v;
      bit [63:0] dropped;
      int limit = 5;
      int window;
      map_streams(8, 4, 4);
      start_block();
      env.regs.wr(BRU_GLOBAL_RATE_LIMIT, 32'd1024 | (32'(limit) << BRU_GLOBAL_RATE_LIMIT_ARP_LSB));
      foreach (used[i]) stream_events(used[i], 0, 8192, 25);
      repeat (5000) @(posedge env.ctl.clk);
      while (us_in_window() > 900) @(posedge env.ctl.clk);
      window = rate_window();
      for (int k = 0; k < 8; k++) begin
        for (int p = 0; p < 4; p++) begin
          bit [47:0] mac = {40'h02_aa_00_00_00, 8'(16 * p + k)};
          bit [31:0] ip = {8'd10, 8'(p), 8'd5, 8'(k + 1)};
          env.mac[p].rx_send(arp_request(p, mac, ip, env.cfg.ports[p].ip));
          if (k == 3) env.mac[p].rx_send(arp_request(p, mac, ip, env.cfg.ports[p].ip + 7));
        end
        // an answer may wait for the frame in progress, and a request that
        // comes before it starts is dropped
        repeat (bru_urange(700, 900)) @(posedge env.ctl.clk);
      end
      repeat (5000) @(posedge env.ctl.clk);
      need(rate_window() == window, "arp_own_ip: the requests crossed a rate window");
      for (int p = 0; p < 4; p++) begin
        int replies = 0;
        foreach (env.sb.arp_out[p][i]) begin
          bru_pkt a = env.sb.arp_out[p][i];
          if (a.arp_op != 2) continue;
          replies++;
          if (a.arp_tpa[31:8] != {8'd10, 8'(p), 8'd5} || a.arp_tha != {40'h02_aa_00_00_00, 8'(16 * p + a.arp_tpa[7:0] - 1)})
            bru_log::error($sformatf("port %0d: ARP reply to %012h %s", p, a.arp_tha, bru_ip_str(a.arp_tpa)));
        end
        $display("arp_own_ip: port %0d answered %0d of 8 requests for its address (RATE_LIMIT.ARP %0d)",
                 p, replies, limit);
        expect_eq($sformatf("port %0d ARP replies", p), replies, limit);
      end
      env.regs.rd64(BRU_STAT_GLOBAL_ARP_ANSWERED_LO, v);
      expect_eq("ARP_ANSWERED", v, 4 * limit);
      env.regs.rd64(BRU_STAT_GLOBAL_ARP_LIMITED_LO, v);
      expect_eq("ARP_LIMITED", v, 4 * (8 - limit));
      wait_sources_or_fail(300000);
      settle(200000, "arp_own_ip");
      for (int p = 0; p < 4; p++) begin
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_LO_OFFSET, v);
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_DROPPED_LO_OFFSET, dropped);
        expect_eq($sformatf("port %0d ACKS + ACKS_DROPPED", p), v + dropped, env.sb.acks_in[p]);
        env.regs.stat_port(p, BRU_STAT_PORT_JUNK_LO_OFFSET, v);
        expect_eq($sformatf("port %0d JUNK", p), v, 0);
      end
    endtask

    // An ARP flood on port 0 under traffic on all four ports. The acks of
    // the other ports are all taken, none is dropped, and nothing is resent
    // there.
    task t_arp_flood();
      bit [63:0] v;
      bit [63:0] dropped;
      int sent = 0;
      int first_window;
      int last_window;
      map_streams(16, 4, 4);
      set_rto(0, 100, 1000);
      for (int d = 1; d < 4; d++) set_rto(d, 20, 200);
      start_block();
      foreach (used[i]) stream_events(used[i], 2000, 8192, 20);
      repeat (5000) @(posedge env.ctl.clk);
      first_window = rate_window();
      while (env.sources_idle() == 0 && sent < 3000) begin
        bit [47:0] mac = {32'h02_bb_00_00, 16'(sent)};
        bit [31:0] ip = {8'd10, 8'd0, 8'd6, 8'(sent)};
        env.mac[0].rx_send(arp_request(0, mac, ip, env.cfg.ports[0].ip));
        sent++;
        repeat (20) @(posedge env.ctl.clk);
      end
      last_window = rate_window();
      wait_sources_or_fail(300000);
      settle(200000, "arp_flood");
      $display("arp_flood: %0d requests on port 0, %0d replies", sent, env.sb.arp_replies[0]);
      need(sent > 500, "arp_flood: the traffic ended before the flood built up");
      if (env.sb.arp_replies[0] < 16 || env.sb.arp_replies[0] > 16 * (last_window - first_window + 1))
        bru_log::error($sformatf("port 0 answered %0d requests in %0d rate windows, RATE_LIMIT.ARP is 16",
                                 env.sb.arp_replies[0], last_window - first_window + 1));
      for (int p = 1; p < 4; p++) begin
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_LO_OFFSET, v);
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_DROPPED_LO_OFFSET, dropped);
        expect_eq($sformatf("port %0d ACKS", p), v, env.sb.acks_in[p]);
        expect_eq($sformatf("port %0d ACKS_DROPPED", p), dropped, 0);
        expect_eq($sformatf("port %0d retransmissions", p), env.sb.tx_retx[p], 0);
      end
    endtask
