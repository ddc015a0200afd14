typedef class bru_env_hook;
// TOP-LEVEL ENVIRONMENT
class bru_env;
  string              name;
  bru_cfg             cfg;
  virtual bru_ctl_if  ctl;
  virtual bru_link_if link_vif  [ 4];
  virtual bru_mac_if  mac_vif   [ 4];
  virtual bru_axi_if  axi_vif;
  virtual bru_axil_if axil_vif;

  bru_link_source     src       [ 4];
  bru_mac_model       mac       [ 4];
  bru_network         net       [ 4];
  bru_server          servers   [32];
  bru_server          standbys  [32];  // server that takes over at a failover
  int                 reads_at_failover[32];
  longint             failover_cycle[32];
  bru_dram_model      dram;
  bru_ref_model       ref_model;
  bru_scoreboard      sb;
  bru_reg_driver      regs;
  bru_pcap            pcap;
  longint             reset_end       = 0;
  bit                 check_xoff      = 1;
  longint             heartbeat       = 0;

  function new(string name);
    this.name = name;
    cfg = new();
  endfunction

  // Called once the virtual interfaces are set
  function void build(string pcap_prefix);
    bru_sb_mac_tap  tap;
    bru_sb_dram_tap dtap;
    ref_model = new(cfg);
    dram = new(axi_vif, cfg);
    sb = new(cfg, ref_model, dram);
    dtap = new(sb);
    dram.obs = dtap;
    tap = new(sb);
    pcap = new(pcap_prefix);
    regs = new(axil_vif, cfg, ref_model);
    foreach (src[l]) begin
      src[l] = new(link_vif[l], l);
      src[l].sink = ref_model;
    end
    foreach (mac[p]) begin
      mac[p] = new(mac_vif[p], p, cfg);
      sb.macs[p] = mac[p];
      net[p] = new(p, cfg, mac[p]);
      mac[p].sinks.push_back(pcap);
      mac[p].sinks.push_back(tap);
      mac[p].sinks.push_back(net[p]);
    end
    foreach (servers[d]) begin
      servers[d] = new(d, cfg);
      servers[d].sink = sb;
      sb.srv[d] = servers[d];
      standbys[d] = new(d, cfg);
      standbys[d].sink = sb;
      standbys[d].mac = cfg.dests[d].standby_mac;
      standbys[d].ip = cfg.dests[d].standby_ip;
      standbys[d].udp = cfg.dests[d].server_udp;
      failover_cycle[d] = -1;
    end
    attach_servers();
    begin
      bru_env_hook h = new(this);
      sb.hook = h;
    end
  endfunction

  // The block switched destination d to its standby address under a new
  // epoch, with base as the new server's first cumulative point
  function void failover(int d, bit [31:0] base);
    bru_dest_cfg dc = cfg.dests[d];
    bru_server old = servers[d];
    bru_server next = standbys[d];
    int reads = 0;
    if (dc.restart_same) begin
      restart_in_place(d, base);
      return;
    end
    foreach (dram.rd_q[i]) begin
      int n = sb.slot_of(dram.rd_q[i].addr);
      if (n >= 0 && sb.slots.exists(n) && sb.slots[n].dest == d) reads++;
    end
    reads_at_failover[d] = reads;
    failover_cycle[d] = bru_cycle();
    $display("[%0t] destination %0d switches to %s under epoch %0d at base %0h, %0d reads of it outstanding",
             $time, d, bru_ip_str(dc.standby_ip), 8'(dc.epoch + 1), base, reads);
    dc.prev_mac = dc.wire_mac();
    dc.prev_ip = dc.server_ip;
    dc.prev_open = 1;
    dc.server_mac = dc.standby_mac;
    dc.server_ip = dc.standby_ip;
    dc.standby_valid = 0;
    dc.restart_armed = 0;
    dc.epoch++;
    sb.failover(d, base);
    old.retire();
    next.net = old.net;
    servers[d] = next;
    sb.srv[d] = next;
    standbys[d] = new(d, cfg);
    standbys[d].sink = sb;
    standbys[d].ip = 0;
  endfunction

  // The block restarted halted destination d at its own server under the
  // next epoch. The server takes the window again from base, so what it
  // released from base on is taken back as at a failover.
  function void restart_in_place(int d, bit [31:0] base);
    bru_dest_cfg dc = cfg.dests[d];
    failover_cycle[d] = bru_cycle();
    $display("[%0t] destination %0d restarts at %s under epoch %0d at base %0h", $time, d,
             bru_ip_str(dc.server_ip), 8'(dc.epoch + 1), base);
    dc.restart_same = 0;
    dc.epoch++;
    sb.failover(d, base);
  endfunction

  // A new standby server at the given address, for the row's STANDBY fields
  function void new_standby(int d, bit [47:0] mac, bit [31:0] ip);
    bru_server s = new(d, cfg);
    s.sink = sb;
    cfg.dests[d].standby_mac = mac;
    cfg.dests[d].standby_ip = ip;
    s.start_standby(mac, ip, cfg.dests[d].server_udp);
    standbys[d] = s;
    s.net = net[cfg.dests[d].port];
    net[cfg.dests[d].port].servers.push_back(s);
  endfunction

  // One thread runs every model: handshakes at the rising edge, new
  // outputs at the falling edge, so no model races the design.
  task start();
    regs.idle();
    fork
      forever begin
        @(posedge ctl.clk);
        foreach (src[l]) src[l].sample();
        foreach (mac[p]) mac[p].sample();
        dram.sample();
        foreach (net[p]) net[p].tick();
        if (check_xoff && bru_cycle() % 256 == 0 && !ctl.rst) check_disabled_xoff();
        @(negedge ctl.clk);
        foreach (src[l]) src[l].drive();
        foreach (mac[p]) mac[p].drive();
        dram.drive();
        heartbeat = bru_cycle();
      end
    join_none
  endtask

  // A stream that is surely disabled has XOFF high
  function void check_disabled_xoff();
    for (int s = 0; s < 64; s++) begin
      int en[$];
      ref_model.values_at(ref_model.enable_log[s], ref_model.init_enable[s], bru_cycle(), en);
      if (en.size() == 1 && en[0] == 0 && link_vif[s/16].xoff[s%16] !== 1'b1)
        bru_log::error($sformatf("XOFF of disabled stream %0d is low", s));
    end
  endfunction

  // RESET
  // Holds rst for the given cycles. Every model clears itself while rst_next
  // is high, and the reference model, scoreboard and servers start over.
  task reset(int cycles = 16);
    @(negedge ctl.clk);
    ctl.rst_next = 1;
    repeat (cycles) @(negedge ctl.clk);
    ref_model.clear();
    sb.clear();
    foreach (servers[d]) servers[d].stop_session();
    foreach (servers[d]) sb.srv[d] = servers[d];
    // the block forgets every row; bring_up writes the wanted ones again
    foreach (cfg.dests[d]) cfg.dests[d].epoch = 0;
    cfg.payload_size = 1400;
    ref_model.init_psize = 1400;
    ctl.rst_next = 0;
    @(posedge ctl.clk);
    reset_end = bru_cycle();
    sb.time_origin = reset_end;
    sb.cycles_per_us = cfg.clk_mhz;
    cfg.time_origin = reset_end;
  endtask

  function logic irq_level();
    return ctl.irq;
  endfunction

  // CONFIGURATION
  task bring_up();
    regs.wait_fill_done();
    if (cfg.cycles_per_us != cfg.clk_mhz) set_tick();
    regs.config_global();
    for (int p = 0; p < 4; p++)
      if (port_used(p)) begin
        regs.config_port(p);
        sb.port_enabled[p] = 1;
      end
    for (int d = 0; d < 32; d++)
      if (cfg.dests[d].enable) begin
        cfg.dests[d].enable = 0;
        enable_dest(d);
      end
    for (int s = 0; s < 64; s++) if (cfg.streams[s].enable) regs.config_stream(s);
    regs.set_traffic(1);
    // events start only once every commit has surely taken effect
    repeat (ref_model.settle + 100) @(posedge ctl.clk);
  endtask

  // TICK_PRESCALE other than its reset value. The new period applies from
  // the next tick, so the second change of TIME_US after the write gives the
  // count's origin, to within one register read.
  task set_tick();
    bit [31:0] seen;
    bit [31:0] now;
    longint asked;
    longint t0 = bru_cycle();
    regs.wr(bru_regs_pkg::BRU_GLOBAL_TICK_PRESCALE, 32'(cfg.cycles_per_us - 1));
    regs.rd(bru_regs_pkg::BRU_GLOBAL_TIME_US, seen);
    for (int change = 0; change < 2; change++) begin
      do begin
        asked = bru_cycle();
        regs.rd(bru_regs_pkg::BRU_GLOBAL_TIME_US, now);
        if (bru_cycle() - t0 > 4 * cfg.clk_mhz) begin
          bru_log::error($sformatf("TIME_US still %0d %0d cycles after TICK_PRESCALE was written",
                                   now, bru_cycle() - t0));
          return;
        end
      end while (now == seen);
      seen = now;
    end
    cfg.time_origin = (asked + bru_cycle()) / 2 - longint'(now) * cfg.cycles_per_us;
    sb.time_origin = cfg.time_origin;
    sb.cycles_per_us = cfg.cycles_per_us;
  endtask

  function bit port_used(int p);
    if (cfg.ports[p].enable) return 1;
    foreach (cfg.dests[d]) if (cfg.dests[d].enable && cfg.dests[d].port == p) return 1;
    return 0;
  endfunction

  // A rising enable starts a session with a new epoch
  task enable_dest(int d);
    bru_dest_cfg dc = cfg.dests[d];
    if (!dc.enable) begin
      dc.enable = 1;
      dc.epoch++;
      // a server that keeps its state finds the new session from the epoch
      if (!servers[d].keep_state || !servers[d].active) servers[d].start_session();
      sb.start_session(d);
      if (dc.standby_valid)
        standbys[d].start_standby(dc.standby_mac, dc.standby_ip, dc.server_udp);
    end
    regs.config_dest(d);
  endtask

  task disable_dest(int d);
    cfg.dests[d].enable = 0;
    regs.config_dest(d);
    sb.end_session(d);
  endtask

  // Commits destination d with ENABLE set under the given epoch and starts
  // the models' session only when the block accepts the commit; reason is
  // the refusal reason, 0 when accepted. The models start after the commit's
  // response, so a test calls it only while no frame of the new session can
  // leave earlier (port held, or nothing staged for the destination).
  task try_enable_dest(int d, bit [7:0] epoch, output int reason);
    bru_dest_cfg dc = cfg.dests[d];
    bit was_enabled = dc.enable;
    bit [7:0] old_epoch = dc.epoch;
    dc.enable = 1;
    dc.epoch = epoch;
    regs.wr(bru_regs_pkg::BRU_DEST_START_SEQ + d * bru_regs_pkg::BRU_DEST_STRIDE, dc.init_seq);
    regs.wr(bru_regs_pkg::BRU_DEST_CTRL + d * bru_regs_pkg::BRU_DEST_STRIDE, regs.dest_ctrl(dc));
    regs.commit(bru_regs_pkg::BRU_COMMIT_KIND_DEST, d, reason);
    if (reason != 0) begin
      dc.enable = was_enabled;
      dc.epoch = old_epoch;
      return;
    end
    if (was_enabled) return;
    if (!servers[d].keep_state || !servers[d].active) servers[d].start_session();
    sb.start_session(d);
    if (dc.standby_valid) standbys[d].start_standby(dc.standby_mac, dc.standby_ip, dc.server_udp);
  endtask

  // Commits destination d with ENABLE clear and ends the models' session
  // when the block accepts the commit; reason as above
  task try_disable_dest(int d, output int reason);
    bru_dest_cfg dc = cfg.dests[d];
    bit was_enabled = dc.enable;
    dc.enable = 0;
    regs.wr(bru_regs_pkg::BRU_DEST_CTRL + d * bru_regs_pkg::BRU_DEST_STRIDE, regs.dest_ctrl(dc));
    regs.commit(bru_regs_pkg::BRU_COMMIT_KIND_DEST, d, reason);
    if (reason != 0) begin
      dc.enable = was_enabled;
      return;
    end
    if (was_enabled) sb.end_session(d);
  endtask

  task remap_stream(int s, int d);
    cfg.streams[s].dest = d;
    regs.config_stream(s);
  endtask

  // Map the destinations' servers to the networks of their ports
  function void attach_servers();
    foreach (net[p]) net[p].servers.delete();
    foreach (servers[d]) begin
      servers[d].net = net[cfg.dests[d].port];
      net[cfg.dests[d].port].servers.push_back(servers[d]);
      standbys[d].net = net[cfg.dests[d].port];
      net[cfg.dests[d].port].servers.push_back(standbys[d]);
    end
  endfunction

  // WAITING
  function bit sources_idle();
    foreach (src[l]) if (src[l].busy()) return 0;
    return 1;
  endfunction

  function bit settled();
    if (!sources_idle()) return 0;
    foreach (net[p]) if (net[p].busy() || mac[p].rx_busy()) return 0;
    if (!sb.all_delivered()) return 0;
    if (sb.unacked_live() != 0) return 0;
    return 1;
  endfunction

  // Waits until every event is delivered and acknowledged; 0 on timeout
  task wait_settled(longint max_cycles, output bit ok);
    longint t0 = bru_cycle();
    ok = 0;
    while (bru_cycle() - t0 < max_cycles) begin
      repeat (64) @(posedge ctl.clk);
      if (settled()) begin
        repeat (200) @(posedge ctl.clk);
        if (settled()) begin
          ok = 1;
          return;
        end
      end
    end
  endtask

  task wait_sources(longint max_cycles, output bit ok);
    longint t0 = bru_cycle();
    ok = 0;
    while (bru_cycle() - t0 < max_cycles) begin
      repeat (32) @(posedge ctl.clk);
      if (sources_idle()) begin
        ok = 1;
        return;
      end
    end
  endtask

  // REPORT
  function void report();
    $display("models last ran at cycle %0d, now %0d", heartbeat, bru_cycle());
    sb.print_unacked();
    foreach (mac[p])
    if (mac[p].tx_frame.size() != 0)
      $display(
          "port %0d: a frame is stuck after %0d bytes on m_mac_tx (tready credit %0.1f, tready %0d, ppm %0d, in reset %0d)",
          p,
          mac[p].tx_frame.size(),
          mac[p].tx_credit,
          mac[p].vif.tx_tready,
          mac[p].tx_ready_ppm,
          mac[p].in_reset
      );
    foreach (servers[d])
    if (servers[d].active && servers[d].pending.size() != 0)
      $display(
          "server %0d: cum %0h, %0d frames held behind a hole",
          d,
          servers[d].cum,
          servers[d].pending.size()
      );
    for (int p = 0; p < 4; p++)
    if (mac[p].tx_frames != 0 || sb.rel_frames[p] != 0)
      $display(
          "port %0d: %0d frames sent (%0d data, %0d retransmitted, %0d ARP), %0d released to servers, %0d acks in",
          p,
          sb.tx_frames[p],
          sb.tx_data[p],
          sb.tx_retx[p],
          sb.tx_arp[p],
          sb.rel_frames[p],
          sb.acks_in[p]
      );
    $display(
        "events: %0d expected, %0d dropped at a disabled stream; DRAM %0d writes (%0d errors), %0d reads (%0d errors), %0d slot copies checked",
        ref_model.events, ref_model.dropped, dram.writes, dram.wr_errors, dram.reads,
        dram.rd_errors, sb.slot_checked);
  endfunction
endclass

class bru_env_hook extends bru_failover_hook;
  bru_env env;
  function new(bru_env env);
    this.env = env;
  endfunction
  virtual function void failover(int d, bit [31:0] base);
    env.failover(d, base);
  endfunction
endclass
