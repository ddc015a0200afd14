// Self-test of the top-level models with the transmit reference in place of the design.
module tb_selftest;
  import bru_tb_pkg::*;

  logic clk = 0;
  always #(BRU_CLK_PS / 2) clk = ~clk;

  bru_ctl_if ctl (.clk(clk));
  initial begin
    ctl.rst = 1;
    ctl.rst_next = 1;
  end
  always @(posedge clk) ctl.rst <= ctl.rst_next;

  bru_link_if link_if[4] (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  bru_mac_if mac_if[4] (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  bru_axi_if axi_if (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  bru_axil_if axil_if (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  for (genvar i = 0; i < 4; i++) begin : g_link
    assign link_if[i].tready = 1'b1;
    assign link_if[i].xoff   = '0;
  end

  bru_env        env;
  bru_axi_master axi;
  bru_ref_tx     tx;
  int            checks = 0;
  int            failed = 0;
  string         first_failed = "";

  function automatic void check(bit ok, string what);
    checks++;
    if (ok) $display("selftest: ok   %s", what);
    else begin
      failed++;
      if (first_failed == "") first_failed = what;
      $display("selftest: FAIL %s", what);
    end
  endfunction

  // Errors the models reported since the last call, then cleared
  function automatic int take_errors();
    int n = bru_log::errors;
    bru_log::clear();
    return n;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // DRAM MODEL
  task automatic dram_selftest();
    bit [255:0] shadow[longint];
    bit known[longint];
    bru_axi_wr writes[$];
    bru_axi_rd reads[$];
    longint regions[$];
    int lens[$];
    int mismatches = 0;
    int wr_err = 0;
    int rd_err = 0;
    longint t0;
    longint beats0;
    real rate;
    env.sb.check_slots = 0;
    env.dram.aw_ready_ppm = 500000;
    env.dram.w_ready_ppm = 500000;
    env.dram.ar_ready_ppm = 500000;
    env.dram.r_lat_min = 10;
    env.dram.r_lat_max = 300;
    env.dram.bw_bytes = 16.0;
    env.dram.wr_err_ppm = 30000;
    env.dram.rd_err_ppm = 30000;
    t0 = bru_cycle();
    beats0 = env.dram.w_beats + env.dram.r_beats;
    for (int i = 0; i < 300; i++) begin
      int slot = bru_urange(0, 1023);
      int off = bru_urange(0, 63);
      int len = bru_urange(1, 64 - off);
      longint a = env.cfg.slot_addr(slot) + off * 32;
      bit [255:0] data[$];
      if ((a % 4096) / 32 + len > 128) len = 128 - (a % 4096) / 32;
      for (int k = 0; k < len; k++) data.push_back({8{$urandom}});
      writes.push_back(axi.write(a, data));
      regions.push_back(a);
      lens.push_back(len);
    end
    while (!axi.idle()) wait_cycles(16);
    foreach (writes[i])
      for (int k = 0; k < writes[i].data.size(); k++) begin
        longint w = (writes[i].addr >> 5) + k;
        if (writes[i].resp == 0) begin
          shadow[w] = writes[i].data[k];
          known[w]  = 1;
        end else if (known.exists(w)) known.delete(w);
      end
    foreach (writes[i]) if (writes[i].resp != 0) wr_err++;
    for (int i = 0; i < 300; i++) begin
      int k = bru_urange(0, regions.size() - 1);
      reads.push_back(axi.read(regions[k], lens[k] - 1));
    end
    while (!axi.idle()) wait_cycles(16);
    rate = real'(env.dram.w_beats + env.dram.r_beats - beats0) * 32.0 / real'(bru_cycle() - t0);
    foreach (reads[i]) begin
      if (reads[i].resp != 0) begin
        rd_err++;
        continue;
      end
      foreach (reads[i].data[k]) begin
        longint w = (reads[i].addr >> 5) + k;
        if (known.exists(w) && reads[i].data[k] != shadow[w]) mismatches++;
      end
    end
    check(take_errors() == 0, "DRAM model reports no protocol error for legal traffic");
    check(mismatches == 0, $sformatf(
          "DRAM read data matches the written data (%0d mismatches)", mismatches));
    check(axi.out_of_order > 0, $sformatf("DRAM reads complete out of order (%0d)", axi.out_of_order
          ));
    check(axi.interleaved > 0, $sformatf(
          "DRAM read bursts of different IDs interleave (%0d)", axi.interleaved));
    check(wr_err > 0 && rd_err > 0, $sformatf(
          "DRAM error injection (%0d write, %0d read errors)", wr_err, rd_err));
    check(rate <= 16.5, $sformatf(
          "DRAM shared bandwidth %0.2f bytes per cycle within the budget of 16", rate));
    // a burst outside the slots area and one across 4 KB are reported
    begin
      bit [255:0] one[$] = '{256'd1};
      bit [255:0] two[$] = '{256'd1, 256'd2};
      void'(axi.write(env.cfg.slots_end(), one));
      while (!axi.idle()) wait_cycles(8);
      check(take_errors() != 0, "DRAM write outside the slots area is flagged");
      void'(axi.write(env.cfg.dram_base + 4096 - 32, two));
      while (!axi.idle()) wait_cycles(8);
      check(take_errors() != 0, "DRAM burst across 4 KB is flagged");
    end
    env.dram.aw_ready_ppm = 800000;
    env.dram.w_ready_ppm = 800000;
    env.dram.ar_ready_ppm = 800000;
    env.dram.bw_bytes = 32.0;
    env.dram.wr_err_ppm = 0;
    env.dram.rd_err_ppm = 0;
    env.sb.check_slots = 1;
  endtask

  // TRANSPORT THROUGH MAC, NETWORK AND SERVERS
  task automatic transport_selftest();
    int sizes[$] = '{0, 1, 7, 8, 1399, 1400, 1401, 2800, 2801, 4200, 8192, 64};
    longint t0 = bru_cycle();
    bit ok;
    for (int d = 0; d < 6; d++) begin
      env.cfg.dests[d].enable = 1;
      env.cfg.dests[d].port = d % 3;
      env.cfg.dests[d].epoch = 1;
      env.cfg.dests[d].window = (d == 1) ? 32 : 256;
      env.cfg.dests[d].region_base = d * 512;
      env.cfg.dests[d].region_log2 = 9;
    end
    env.cfg.dests[1].init_seq = 32'hffff_fff0;
    env.cfg.dests[2].init_seq = 32'h7fff_fff8;
    env.attach_servers();
    foreach (env.sb.port_enabled[p]) env.sb.port_enabled[p] = 1;
    for (int d = 0; d < 6; d++) begin
      env.servers[d].start_session();
      env.sb.start_session(d);
      tx.start_session(d);
    end
    for (int s = 0; s < 12; s++) begin
      env.cfg.streams[s].enable = 1;
      env.cfg.streams[s].dest   = s % 6;
      env.ref_model.note_stream(s, 1, s % 6);
    end
    foreach (env.net[p]) begin
      env.net[p].dup_ppm = 50000;
      env.net[p].ack_dup_ppm = 50000;
      env.net[p].ack_loss_ppm = 100000;
    end
    env.mac[0].tx_ready_ppm = 500000;
    env.cfg.ports[2].rate_gbps = 10;
    for (int r = 0; r < 6; r++)
      for (int s = 0; s < 12; s++)
        tx.add_event(s, r < 2 ? sizes[(r*12+s)%sizes.size()] : bru_urange(0, 9000), bru_chance(
                     100000));
    while (tx.busy() && bru_cycle() - t0 < 400000) begin
      wait_cycles(64);
      if (tx.evq[0].size() == 0) foreach (env.net[p]) env.net[p].ack_loss_ppm = 0;
    end
    // the last acks go without loss
    foreach (env.net[p]) env.net[p].ack_loss_ppm = 0;
    for (int s = 0; s < 12; s++) tx.add_event(s, 100, 0);
    env.wait_settled(200000, ok);
    check(ok && !tx.busy(), $sformatf(
          "every event delivered and acknowledged (%0d frames, %0d acks, %0d unacknowledged)",
          tx.frames,
          tx.acks,
          env.sb.unacked_total()
          ));
    env.sb.final_check();
    check(take_errors() == 0, "servers and scoreboard accept frames that follow the interface rules");
    begin
      longint dups = 0;
      longint rel = 0;
      foreach (env.servers[d]) begin
        dups += env.servers[d].dups;
        rel += env.servers[d].released;
      end
      check(dups > 0, $sformatf(
            "duplicated frames reached the servers and were discarded (%0d)", dups));
      check(rel == tx.frames, $sformatf(
            "servers released each frame once (%0d of %0d)", rel, tx.frames));
    end
    check(env.sb.slot_checked == tx.frames, $sformatf(
          "every DRAM slot copy checked (%0d)", env.sb.slot_checked));
    check(env.servers[1].cum - 32'hffff_fff0 < 32'h1000 && env.servers[1].cum < 32'h1000, $sformatf(
          "destination 1 acknowledged across the wrap (cum %0h)", env.servers[1].cum));
  endtask

  // THE SCOREBOARD CATCHES FAULTS
  task automatic fault_selftest();
    bit ok;
    // a wrong payload byte with correct checksums
    tx.corrupt_next = 1;
    tx.add_event(0, 3000, 0);
    env.wait_settled(100000, ok);
    check(take_errors() != 0, "a wrong payload byte is flagged");
    // a bad IPv4 header checksum
    begin
      bytes_t f;
      bytes_t pl;
      bru_data_hdr h = new();
      h.version = BRU_VERSION;
      h.ftype   = BRU_TYPE_DATA;
      h.pack(pl);
      f = bru_build_udp(
          env.cfg.dests[0].server_mac,
          env.cfg.ports[0].mac,
          env.cfg.ports[0].ip,
          env.cfg.dests[0].server_ip,
          tx.ip_id[0]++,
          env.cfg.local_udp,
          env.cfg.dests[0].server_udp,
          pl
      );
      f[IP_OFF+10] ^= 8'h40;
      tx.txq[0].push_back(f);
      wait_cycles(3000);
      check(take_errors() != 0, "a bad IPv4 header checksum is flagged");
    end
    // a slot written again while its frame is unacknowledged
    env.servers[3].silent = 1;
    tx.add_event(3, 500, 0);
    wait_cycles(3000);
    begin
      int slot = -1;
      bit [255:0] one[$] = '{256'd0};
      foreach (tx.slot_of[3][s]) slot = tx.slot_of[3][s];
      check(slot >= 0 && take_errors() == 0, "silent server leaves its frame unacknowledged");
      if (slot >= 0) begin
        void'(axi.write(env.cfg.slot_addr(slot), one));
        while (!axi.idle()) wait_cycles(8);
        check(take_errors() != 0, "a slot written while its frame is unacknowledged is flagged");
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int rc;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new("selftest");
    env.ctl = ctl;
    env.link_vif[0] = link_if[0];
    env.link_vif[1] = link_if[1];
    env.link_vif[2] = link_if[2];
    env.link_vif[3] = link_if[3];
    env.mac_vif[0] = mac_if[0];
    env.mac_vif[1] = mac_if[1];
    env.mac_vif[2] = mac_if[2];
    env.mac_vif[3] = mac_if[3];
    env.axi_vif = axi_if;
    env.axil_vif = axil_if;
    void'($system("mkdir -p build/top_selftest"));
    env.build("build/top_selftest/selftest");
    env.check_xoff = 0;
    axi = new(axi_if);
    tx = new(env.cfg, env.ref_model, axi);
    tx.vif[0] = mac_if[0];
    tx.vif[1] = mac_if[1];
    tx.vif[2] = mac_if[2];
    tx.vif[3] = mac_if[3];
    env.start();
    fork
      forever begin
        @(posedge clk);
        axi.sample();
        tx.sample();
        @(negedge clk);
        axi.drive();
        tx.drive();
      end
    join_none
    env.reset(10);
    dram_selftest();
    transport_selftest();
    env.pcap.close();
    rc = $system("scripts/pcap_check.sh build/top_selftest/selftest");
    check(rc == 0, "tshark accepts every frame in the pcap files");
    fault_selftest();
    begin
      // tshark must reject a frame with a bad checksum
      bru_pcap bad = new("build/top_selftest/bad");
      bytes_t pl = '{1, 2, 3};
      bytes_t f = bru_build_udp(
          48'h0200_0000_0001, 48'h0200_0000_0002, 32'h0a00_0001, 32'h0a00_0002, 0, 1, 2, pl
      );
      f[PAYLOAD_OFF] ^= 8'h10;
      bad.frame_tx(0, f);
      bad.close();
      rc = $system("scripts/pcap_check.sh build/top_selftest/bad_port0.pcap > /dev/null");
      check(rc != 0, "pcap check rejects a bad UDP checksum");
    end
    if (failed == 0) $display("TEST selftest PASS");
    else $display("TEST selftest FAIL %s", first_failed);
    $finish;
  end

  initial begin
    #(longint'(BRU_CLK_PS) * 2000000);
    $display("TEST selftest FAIL watchdog");
    $finish;
  end
endmodule
