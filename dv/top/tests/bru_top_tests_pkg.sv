// Top-level tests, selected by name.
package bru_top_tests_pkg;
  import bru_tb_pkg::*;
  import bru_regs_pkg::*;

  // Ticks a timer fires before the retransmission deadline, so that the frame
  // can be read ahead. The RTL has no read-ahead yet, so it is 0; a plusarg
  // sets it for an RTL that has one.
  localparam int READ_AHEAD_US = 0;

  class bru_top_tests;
    bru_env env;
    string  fail_reason = "";
    int     read_ahead_us = READ_AHEAD_US;

    function new(bru_env env);
      this.env = env;
      void'($value$plusargs("read_ahead_us=%d", read_ahead_us));
      env.cfg.read_ahead_us = read_ahead_us;
    endfunction

    function longint max_cycles(string name);
      case (name)
        "throughput": return 600000;
        "streams64", "reset_traffic", "reg_traffic": return 600000;
        "random_traffic": return 900000;
        "payload_change": return 600000;
        "goodput_loss", "retx_latency", "retx_latency_10g": return 900000;
        "goodput_loss_long": return 3000000;
        "retx_target": return 1200000;
        "retx_target_10g": return 1900000;
        "retx_due_run", "retx_intake_limit", "retx_last_frame", "retx_10g_pair": return 900000;
        "ack_during_readahead", "replay_lost_standby", "dram_payload_fail": return 900000;
        "stalled_dest": return 900000;
        "stalled_retx_isolation", "stalled_retx_isolation_limited": return 1700000;
        "fairness", "loss_backoff": return 900000;
        "arp_resolve", "arp_mac_change": return 1300000;
        "reset_keep_state", "reset_retx", "port_change_reads", "retx_seq_wrap": return 900000;
        "ack_during_read", "ack_at_expiry", "arp_own_ip", "arp_flood": return 800000;
        "failover_full_window", "failover_read_inflight", "failover_twice": return 900000;
        "silent_standby", "sack_hole_failover", "backoff_limit": return 900000;
        "switch_pairing", "model_switch_before_epoch", "model_new_frame_across_failover": return 900000;
        "restart_halted", "failover_refill", "failover_unresolved_standby": return 900000;
        "write_stall_reads": return 150000;
        "stale_session_frames": return 200000;
        "nocopy_dead_report", "nocopy_lost_copy": return 100000;
        "staging_quota_disabled": return 200000;
        "small_random_loss": return 400000;
        "small_session_starts_held": return 400000;
        "session_churn": return 800000;
        "port_disabled_drain", "epoch_reuse_after_failover": return 200000;
        "session_end_read_giveup": return 400000;
        "replay_read_giveup_halts", "restart_read_giveup_halts": return 200000;
        "write_then_read_giveup_halts": return 100000;
        "session_end_write_giveup": return 600000;
        "session_start_mac": return 900000;
        default: return 300000;
      endcase
    endfunction

    task run(string name);
      case (name)
        "basic": t_basic();
        "streams64": t_streams64();
        "backpressure": t_backpressure();
        "reset_traffic": t_reset_traffic();
        "corner_sizes": t_corner_sizes();
        "seq_wrap": t_seq_wrap();
        "remap_mid_event": t_remap_mid_event();
        "payload_change": t_payload_change();
        "ignore_xoff": t_ignore_xoff();
        "reg_traffic": t_reg_traffic();
        "dram_errors": t_dram_errors();
        "throughput": t_throughput();
        "rx_junk": t_rx_junk();
        "random_traffic": t_random_traffic();
        "goodput_loss": t_goodput_loss(0);
        "retx_latency": t_retx_latency(0);
        "retx_latency_10g": t_retx_latency(1);
        "retx_target": t_retx_target(0);
        "retx_target_10g": t_retx_target(1);
        "retx_due_run": t_retx_due_run();
        "retx_intake_limit": t_retx_intake_limit();
        "retx_last_frame": t_retx_last_frame();
        "retx_10g_pair": t_retx_10g_pair();
        "ack_during_readahead": t_ack_during_readahead();
        "replay_lost_standby": t_replay_lost_standby();
        "dram_payload_fail": t_dram_payload_fail();
        "goodput_loss_long": t_goodput_loss(1);
        "stalled_dest": t_stalled_dest();
        "fairness": t_fairness();
        "ack_during_read": t_ack_during_read();
        "ack_at_expiry": t_ack_at_expiry();
        "retx_seq_wrap": t_retx_seq_wrap();
        "port_change_reads": t_port_change_reads();
        "backoff_limit": t_backoff_limit();
        "failover_full_window": t_failover_full_window();
        "failover_read_inflight": t_failover_read_inflight();
        "failover_twice": t_failover_twice();
        "silent_standby": t_silent_standby();
        "sack_hole_failover": t_sack_hole_failover();
        "loss_backoff": t_loss_backoff();
        "reset_keep_state": t_reset_keep_state();
        "epoch_reused": t_epoch_reused();
        "session_starts_held": t_session_starts_held();
        "session_starts_held_one": t_session_starts_held_one();
        "session_resend_inflight": t_session_resend_inflight();
        "session_resend_queued": t_session_resend_queued();
        "small_slots_port1": t_small_slots_port1();
        "small_lost_port0": t_small_lost_port(0);
        "small_lost_port1": t_small_lost_port(1);
        "small_lost_port2": t_small_lost_port(2);
        "small_lost_port3": t_small_lost_port(3);
        "small_four_ports": t_small_four_ports();
        "small_random_loss": t_small_random_loss();
        "small_session_starts_held": t_small_session_starts_held();
        "session_churn": t_session_churn();
        "stalled_retx_isolation": t_stalled_retx_isolation(0);
        "stalled_retx_isolation_limited": t_stalled_retx_isolation(1);
        "reset_retx": t_reset_retx();
        "arp_resolve": t_arp_resolve();
        "arp_mac_change": t_arp_mac_change();
        "arp_own_ip": t_arp_own_ip();
        "arp_flood": t_arp_flood();
        "switch_pairing": t_switch_pairing();
        "model_switch_before_epoch": t_model_switch_before_epoch();
        "model_new_frame_across_failover": t_model_new_frame_across_failover();
        "restart_halted": t_restart_halted();
        "failover_refill": t_failover_refill();
        "failover_unresolved_standby": t_failover_unresolved_standby();
        "write_stall_reads": t_write_stall_reads();
        "stale_session_frames": t_stale_session_frames();
        "nocopy_dead_report": t_nocopy_dead_report();
        "nocopy_lost_copy": t_nocopy_lost_copy();
        "staging_quota_disabled": t_staging_quota_disabled();
        "port_disabled_drain": t_port_disabled_drain();
        "epoch_reuse_after_failover": t_epoch_reuse_after_failover();
        "session_end_read_giveup": t_session_end_read_giveup();
        "replay_read_giveup_halts": t_replay_read_giveup_halts();
        "restart_read_giveup_halts": t_restart_read_giveup_halts();
        "write_then_read_giveup_halts": t_write_then_read_giveup_halts();
        "session_end_write_giveup": t_session_end_write_giveup();
        "session_start_mac": t_session_start_mac();
        default: fail_reason = $sformatf("unknown test %s", name);
      endcase
    endtask

    // HELPERS
    int used[$];  // streams of the test

    // Stream i of the test to destination i % dests, destination d on port
    // d % ports. The streams are spread over the four links.
    function void map_streams(int streams, int dests, int ports, bit one_link = 0);
      used.delete();
      for (int d = 0; d < dests; d++) begin
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port   = d % ports;
      end
      for (int i = 0; i < streams; i++) begin
        int s = one_link ? i : spread_stream(i);
        used.push_back(s);
        env.cfg.streams[s].enable = 1;
        env.cfg.streams[s].dest   = i % dests;
      end
      env.attach_servers();
    endfunction

    // Spreads n streams over the four links, TDEST 0 up
    function int spread_stream(int i);
      return (i % 4) * 16 + i / 4;
    endfunction

    function bru_stream_gen gen_of(int s);
      return env.src[s/16].gen[s%16];
    endfunction

    task settle(longint max_cycles, string what);
      bit ok;
      // traffic that is already stuck will not settle either
      if (fail_reason != "") return;
      env.wait_settled(max_cycles, ok);
      if (!ok && fail_reason == "")
        fail_reason = $sformatf(
            "%s: traffic did not settle within %0d cycles (%0d frames unacknowledged)",
            what,
            max_cycles,
            env.sb.unacked_total()
        );
      if (ok) check_dest_state();
    endtask

    task start_block();
      env.reset(20);
      env.bring_up();
    endtask

    task expect_eq(string what, longint got, longint expected);
      if (got != expected)
        bru_log::error($sformatf("%s: read %0d, expected %0d", what, got, expected));
    endtask

    // Link counters against what the sources closed
    task check_link_counters();
      bit [63:0] v;
      for (int l = 0; l < 4; l++) begin
        longint events = 0;
        longint tuser = 0;
        foreach (env.ref_model.order[s])
        if (s / 16 == l)
          foreach (env.ref_model.order[s][i]) begin
            bru_exp e = env.ref_model.order[s][i];
            if (e.ev.complete) begin
              events++;
              if (e.ev.tuser_error) tuser++;
            end
          end
        env.regs.stat_link(l, BRU_STAT_LINK_EVENTS_LO_OFFSET, v);
        expect_eq($sformatf("link %0d EVENTS", l), v, events);
        env.regs.stat_link(l, BRU_STAT_LINK_TUSER_ERRORS_LO_OFFSET, v);
        expect_eq($sformatf("link %0d TUSER_ERRORS", l), v, tuser);
      end
    endtask

    task check_port_counters();
      bit [63:0] v;
      for (int p = 0; p < 4; p++) begin
        env.regs.stat_port(p, BRU_STAT_PORT_TX_FRAMES_LO_OFFSET, v);
        expect_eq($sformatf("port %0d TX_FRAMES", p), v, env.sb.tx_data[p]);
        env.regs.stat_port(p, BRU_STAT_PORT_TX_BYTES_LO_OFFSET, v);
        expect_eq($sformatf("port %0d TX_BYTES", p), v, env.sb.tx_data_bytes[p]);
      end
    endtask

    // Every destination ends with base equal to next, next one past the
    // last frame its server received, and one cut counted per frame
    task check_dest_state();
      bit [31:0] base;
      bit [31:0] next;
      bit [63:0] frames;
      for (int d = 0; d < 32; d++) begin
        if (!env.cfg.dests[d].enable) continue;
        env.regs.rd(BRU_DEST_SEQ_BASE + d * BRU_DEST_STRIDE, base);
        env.regs.rd(BRU_DEST_SEQ_NEXT + d * BRU_DEST_STRIDE, next);
        env.regs.stat_dest(d, BRU_STAT_DEST_FRAMES_LO_OFFSET, frames);
        expect_eq($sformatf("dest %0d SEQ_NEXT", d), next,
                  env.servers[d].epoch_seen ? env.servers[d].cum : env.cfg.dests[d].init_seq);
        expect_eq($sformatf("dest %0d SEQ_BASE", d), base, next);
        expect_eq($sformatf("dest %0d FRAMES", d), frames, env.sb.dest_frames[d]);
      end
    endtask

    // BASIC
    // One stream to one destination, sizes from empty to several frames.
    task t_basic();
      bru_stream_gen g;
      env.cfg.dests[0].enable = 1;
      env.cfg.dests[0].port = 0;
      env.cfg.streams[0].enable = 1;
      env.cfg.streams[0].dest = 0;
      env.attach_servers();
      start_block();
      g = gen_of(0);
      g.sizes = '{0, 1, 7, 8, 9, 100, 1399, 1400, 1401, 2800, 4000, 8192};
      g.count = 12;
      wait_sources_or_fail(100000);
      g.sizes.delete();
      g.size_min = 0;
      g.size_max = 6000;
      g.count = 40;
      wait_sources_or_fail(200000);
      settle(100000, "basic");
      check_link_counters();
      check_port_counters();
    endtask

    task wait_sources_or_fail(longint cycles);
      bit ok;
      if (fail_reason != "") return;
      env.wait_sources(cycles, ok);
      if (!ok && fail_reason == "")
        fail_reason = $sformatf("sources still busy after %0d cycles", cycles);
    endtask

    // 64 STREAMS, 32 DESTINATIONS, 4 PORTS
    // The workload: 2 KB events at 300 kevents/s per stream.
    task t_streams64();
      map_streams(64, 32, 4);
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 2048;
        g.size_max = 2048;
        g.period = 1777;  // 300 kevents/s at 533 MHz
        g.jitter = 200;
        g.count = 8;
      end
      wait_sources_or_fail(400000);
      settle(200000, "streams64");
      check_link_counters();
    endtask

    // MAC AND DRAM BACKPRESSURE
    task t_backpressure();
      map_streams(8, 4, 4);
      foreach (env.mac[p]) env.mac[p].tx_ready_ppm = 400000;
      env.dram.aw_ready_ppm = 300000;
      env.dram.w_ready_ppm = 400000;
      env.dram.ar_ready_ppm = 300000;
      env.dram.b_lat_min = 50;
      env.dram.b_lat_max = 600;
      env.dram.bw_bytes = 12.0;
      env.sb.time_slack_us = 40;
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 0;
        g.size_max = 6000;
        g.count = 25;
      end
      wait_sources_or_fail(250000);
      settle(150000, "backpressure");
      check_link_counters();
    endtask

    // RESET IN MID-TRAFFIC
    // Traffic, a reset in the middle of it, and on every port an access in the
    // first cycle after reset: a link beat on each link (dropped and counted,
    // every stream is disabled), a frame on each MAC receive side (dropped
    // uncounted), one B response and one R beat nobody asked for (counted as
    // unexpected) and an AXI4-Lite read of ID. Then traffic again.
    task t_reset_traffic();
      bit [31:0] id;
      bit [ 1:0] resp;
      bit [63:0] v;
      map_streams(16, 8, 4);
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 0;
        g.size_max = 8192;
        g.count = 1000;
      end
      repeat (bru_urange(20000, 40000)) @(posedge env.ctl.clk);
      // first-cycle accesses are set up while rst is high
      fork
        env.reset(30);
        begin
          repeat (5) @(posedge env.ctl.clk);
          for (int l = 0; l < 4; l++) begin
            for (int t = 0; t < 16; t++) env.src[l].gen[t].count = 0;
            env.src[l].gen[0].sizes = '{8};
            env.src[l].gen[0].count = 1;
            env.src[l].gen[0].period = 0;
            env.src[l].idle_ppm = 0;
          end
          foreach (env.mac[p]) env.mac[p].rx_send(junk_ack(p));
          env.dram.stray_b = 1;
          env.dram.stray_r = 1;
        end
      join
      env.regs.gap_max = 0;
      env.regs.read(BRU_GLOBAL_ID, id, resp);
      env.regs.gap_max = 3;
      expect_eq("ID read in the first cycle after reset", id, BRU_GLOBAL_ID_RESET);
      expect_eq("ID read response", resp, 0);
      for (int l = 0; l < 4; l++) env.src[l].idle_ppm = 50000;
      repeat (100) @(posedge env.ctl.clk);
      for (int l = 0; l < 4; l++) begin
        env.regs.stat_link(l, BRU_STAT_LINK_DISABLED_BEATS_LO_OFFSET, v);
        expect_eq($sformatf("link %0d DISABLED_BEATS", l), v, 1);
      end
      for (int p = 0; p < 4; p++) begin
        env.regs.stat_port(p, BRU_STAT_PORT_JUNK_LO_OFFSET, v);
        expect_eq($sformatf("port %0d JUNK", p), v, 0);
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_LO_OFFSET, v);
        expect_eq($sformatf("port %0d ACKS", p), v, 0);
      end
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_UNEXPECTED_LO, v);
      expect_eq("DRAM_UNEXPECTED", v, 2);
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, id);
      expect_eq("ERR_STATUS.UNEXPECTED", id[BRU_GLOBAL_ERR_STATUS_UNEXPECTED_LSB], 1);
      env.regs.rd(BRU_GLOBAL_INT_STATUS, id);
      expect_eq("INT_STATUS.DISABLED_BEAT", id[BRU_GLOBAL_INT_STATUS_DISABLED_BEAT_LSB], 1);
      // traffic again after reset
      map_streams(16, 8, 4);
      env.bring_up();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.sizes.delete();
        g.size_min = 0;
        g.size_max = 8192;
        g.count = 15;
      end
      wait_sources_or_fail(300000);
      settle(150000, "after reset");
    endtask

    // A well-formed ack for destination 0 of the port
    function bytes_t junk_ack(int p);
      bru_ack a = new();
      bytes_t pl;
      a.version = BRU_VERSION;
      a.ftype = BRU_TYPE_ACK;
      a.dest = 8'(p);
      a.pack(pl);
      return bru_build_udp(
          env.cfg.ports[p].mac,
          env.cfg.dests[p].server_mac,
          env.cfg.dests[p].server_ip,
          env.cfg.ports[p].ip,
          0,
          env.cfg.dests[p].server_udp,
          env.cfg.local_udp,
          pl
      );
    endfunction

    // ZERO-LENGTH AND EXACT-MULTIPLE EVENTS, TUSER ERRORS
    task t_corner_sizes();
      string path = "dv/tests/cases/top_corner_sizes.txt";
      map_streams(4, 2, 2);
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        if (!g.load(path)) begin
          fail_reason = $sformatf("cannot read %s", path);
          return;
        end
        g.next_size = i;  // each stream starts at another line
        g.count = 2 * g.sizes.size();
      end
      wait_sources_or_fail(200000);
      settle(100000, "corner sizes");
      check_link_counters();
    endtask

    // SEQUENCE WRAP
    // Sessions start just below 2^32 with a small window, so acks straddle
    // the wrap. The network reorders and duplicates frames and drops acks,
    // and the last events go without ack loss so the final acks arrive.
    task t_seq_wrap();
      map_streams(8, 4, 2);
      env.cfg.dests[0].init_seq = 32'hffff_ff00;
      env.cfg.dests[1].init_seq = 32'hffff_ffc0;
      env.cfg.dests[2].init_seq = 32'hffff_fff0;
      env.cfg.dests[3].init_seq = 32'h7fff_ffe0;
      for (int d = 0; d < 4; d++) env.cfg.dests[d].window = 64;
      foreach (env.net[p]) begin
        env.net[p].dup_ppm = 50000;
        env.net[p].ack_loss_ppm = 100000;
        env.net[p].ack_dup_ppm = 50000;
      end
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 1;
        g.size_max = 5000;
        g.count = 30;
      end
      wait_sources_or_fail(200000);
      foreach (env.net[p]) env.net[p].ack_loss_ppm = 0;
      foreach (used[i]) env.src[used[i]/16].gen[used[i]%16].count = 3;
      wait_sources_or_fail(100000);
      settle(100000, "sequence wrap");
    endtask

    // STREAM REMAPPED IN MID-EVENT
    task t_remap_mid_event();
      int targets[$] = '{5, 2, 7, 0, 6};
      map_streams(4, 8, 4);
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 4000;
        g.size_max = 8192;
        g.count = 40;
      end
      foreach (targets[k]) begin
        // wait until stream 0 is inside an event
        int n = 0;
        do begin
          @(posedge env.ctl.clk);
          n++;
        end while (n < 100000 && !(env.src[0].cur[0] != null && env.src[0].pos[0] > 1000 &&
                                   env.src[0].pos[0] < env.src[0].cur[0].length - 1000));
        env.remap_stream(0, targets[k]);
        repeat (bru_urange(2000, 6000)) @(posedge env.ctl.clk);
      end
      wait_sources_or_fail(300000);
      settle(100000, "remap");
    endtask

    // PAYLOAD SIZE CHANGED UNDER TRAFFIC
    task t_payload_change();
      int sizes[$] = '{4000, 700, 2048, 64, 8000, 1400};
      int reason;
      bit [31:0] v;
      map_streams(8, 4, 4);
      env.cfg.slot_log2 = 13;
      // an open event needs more than one payload staged, so the quota less
      // skid and hysteresis must cover the largest payload size
      foreach (used[i]) env.cfg.streams[used[i]].quota_bytes = 9600;
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 0;
        g.size_max = 12000;
        g.count = 200;
      end
      foreach (sizes[k]) begin
        repeat (bru_urange(5000, 15000)) @(posedge env.ctl.clk);
        env.regs.set_payload(sizes[k]);
      end
      // refused settings keep the old value
      env.regs.wr_checked(BRU_GLOBAL_PAYLOAD_SIZE, 9000, reason);
      expect_eq("PAYLOAD_SIZE 9000 refusal reason", reason, BRU_REFUSE_PAYLOAD_RANGE);
      env.regs.wr_checked(BRU_GLOBAL_PAYLOAD_SIZE, 8161, reason);
      expect_eq("PAYLOAD_SIZE 8161 refusal reason", reason, BRU_REFUSE_PAYLOAD_SLOT);
      env.regs.rd(BRU_GLOBAL_PAYLOAD_SIZE, v);
      expect_eq("PAYLOAD_SIZE after refusals", v, 1400);
      foreach (used[i]) env.src[used[i]/16].gen[used[i]%16].count = 0;
      wait_sources_or_fail(300000);
      settle(150000, "payload change");
    endtask

    // SOURCE THAT IGNORES XOFF
    // Stream 0 ignores XOFF, its destination drains slowly, so its events are
    // truncated. Its neighbours on the same link honour XOFF and must lose
    // nothing.
    task t_ignore_xoff();
      bit [63:0] v;
      bit [31:0] st;
      map_streams(4, 4, 4, 1);
      for (int s = 0; s < 4; s++) env.cfg.streams[s].quota_bytes = 4096;
      env.cfg.dests[0].intake_mbps = 2000;
      env.mac[0].tx_ready_ppm = 50000;
      env.sb.time_slack_us = 40;
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 500;
        g.size_max = 8192;
        g.count = 30;
      end
      env.src[0].gen[0].ignore_xoff = 1;
      wait_sources_or_fail(400000);
      settle(200000, "ignore XOFF");
      env.regs.stat_link(0, BRU_STAT_LINK_TRUNCATED_LO_OFFSET, v);
      if (v == 0) bru_log::error("no event truncated although stream 0 ignored XOFF");
      if (env.src[0].xoff_violations == 0)
        bru_log::error("stream 0 never sent under XOFF, the test did not reach its case");
      env.regs.rd(BRU_GLOBAL_ERR_STATUS, st);
      expect_eq("ERR_STATUS.QUOTA_OVERRUN", st[BRU_GLOBAL_ERR_STATUS_QUOTA_OVERRUN_LSB], 1);
      $display("ignore_xoff: %0d beats sent under XOFF, %0d events truncated",
               env.src[0].xoff_violations, v);
    endtask

    // REGISTER READS AND COMMITS DURING TRAFFIC
    task t_reg_traffic();
      bit [31:0] v;
      bit [31:0] t0;
      bit [1:0] resp;
      int reason;
      map_streams(16, 8, 4);
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 0;
        g.size_max = 8192;
        g.count = 20;
      end
      env.regs.rd(BRU_GLOBAL_TIME_US, t0);
      repeat (20) begin
        int d = bru_urange(0, 7);
        int s = bru_urange(0, 15);
        env.regs.rd(BRU_GLOBAL_ID, v);
        expect_eq("ID", v, BRU_GLOBAL_ID_RESET);
        env.regs.rd(BRU_GLOBAL_VERSION, v);
        expect_eq("VERSION", v, BRU_GLOBAL_VERSION_RESET);
        // an unchanged row committed under traffic starts no session
        env.regs.config_dest(d);
        env.regs.rd(BRU_DEST_STATUS + d * BRU_DEST_STRIDE, v);
        expect_eq($sformatf("dest %0d epoch", d),
                  (v & BRU_DEST_STATUS_EPOCH_MASK) >> BRU_DEST_STATUS_EPOCH_LSB,
                  env.cfg.dests[d].epoch);
        expect_eq($sformatf("dest %0d state", d),
                  (v & BRU_DEST_STATUS_STATE_MASK) >> BRU_DEST_STATUS_STATE_LSB,
                  BRU_DEST_STATE_ACTIVE);
        env.regs.config_stream(s);
        env.regs.rd(BRU_DEST_SEQ_NEXT + d * BRU_DEST_STRIDE, v);
        env.regs.rd(BRU_DEST_SEQ_BASE + d * BRU_DEST_STRIDE, v);
        repeat (bru_urange(100, 3000)) @(posedge env.ctl.clk);
      end
      env.regs.rd(BRU_GLOBAL_TIME_US, v);
      if (v - t0 == 0 || v - t0 > 100000)
        bru_log::error($sformatf("TIME_US went from %0d to %0d", t0, v));
      // a partial-strobe write is ignored with SLVERR
      begin
        env.regs.rd(BRU_GLOBAL_INT_MASK, t0);
        env.regs.write(BRU_GLOBAL_INT_MASK, 32'h3f, resp, 4'h1);
        expect_eq("partial-strobe write response", resp, 2);
        env.regs.rd(BRU_GLOBAL_INT_MASK, v);
        expect_eq("INT_MASK after a partial-strobe write", v, t0);
      end
      // a refused commit leaves the active row in place
      env.regs.wr(BRU_DEST_WINDOW + 3 * BRU_DEST_STRIDE,
                  32'd0 | (32'(env.cfg.dests[3].quota) << BRU_DEST_WINDOW_QUOTA_LSB));
      env.regs.commit(BRU_COMMIT_KIND_DEST, 3, reason);
      expect_eq("commit with window limit 0, reason", reason, BRU_REFUSE_WINDOW_LIMIT);
      env.regs.config_dest(3);
      wait_sources_or_fail(300000);
      settle(150000, "register traffic");
    endtask

    // DRAM WRITE ERRORS
    task t_dram_errors();
      bit [63:0] retry;
      bit [63:0] fails;
      map_streams(8, 4, 4);
      env.dram.wr_err_ppm = 150000;
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 0;
        g.size_max = 8192;
        g.count = 30;
      end
      wait_sources_or_fail(300000);
      settle(150000, "DRAM errors");
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO, retry);
      env.regs.rd64(BRU_STAT_GLOBAL_DRAM_WRITE_FAIL_LO, fails);
      $display("dram_errors: %0d error responses given, DRAM_WRITE_RETRY %0d, DRAM_WRITE_FAIL %0d",
               env.dram.wr_errors, retry, fails);
      if (env.dram.wr_errors == 0) bru_log::error("no write error was injected");
      if (retry == 0 || retry > env.dram.wr_errors)
        bru_log::error($sformatf(
                       "DRAM_WRITE_RETRY %0d against %0d error responses", retry, env.dram.wr_errors
                       ));
    endtask

    // RECEIVE CHECKS
    // During traffic every port gets frames that fail one receive check each,
    // and copies of real acks with the UDP checksum left out. The counters
    // must name each failed check, and traffic must not notice.
    function bytes_t rebuild(bytes_t f, bit [31:0] ip_src, bit [31:0] ip_dst, bit [15:0] udp_dst,
                             int byte_at = -1, byte unsigned value = 0);
      bru_pkt p = new();
      bytes_t pl;
      void'(p.parse(f));
      for (int i = 0; i < p.payload_len; i++) pl.push_back(f[PAYLOAD_OFF+i]);
      if (byte_at >= 0) pl[byte_at] = value;
      return bru_build_udp(p.eth_dst, p.eth_src, ip_src, ip_dst, p.ip_id, p.udp_src, udp_dst, pl);
    endfunction

    task t_rx_junk();
      longint junk[4];
      longint bad[4];
      longint filtered[4];
      bit [63:0] v;
      map_streams(8, 4, 4);
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 0;
        g.size_max = 8192;
        g.count = 30;
      end
      foreach (junk[p]) begin
        junk[p] = 0;
        bad[p] = 0;
        filtered[p] = 0;
      end
      for (int k = 0; k < 14 * 4; k++) begin
        int d = k % 4;
        int p = env.cfg.dests[d].port;
        bru_pkt q = new();
        bytes_t f;
        repeat (bru_urange(500, 2500)) @(posedge env.ctl.clk);
        if (env.servers[d].last_ack.size() == 0) continue;
        f = env.servers[d].last_ack;
        void'(q.parse(f));
        case (k / 4)
          0: begin
            env.mac[p].rx_send(f, 1);
            junk[p]++;
          end
          1: begin
            f[12] = 8'h86;
            f[13] = 8'hdd;
            env.mac[p].rx_send(f);
            junk[p]++;
          end
          2: begin
            f[5] ^= 8'h01;
            env.mac[p].rx_send(f);
            junk[p]++;
          end
          3: begin
            env.mac[p].rx_send(rebuild(f, q.ip_src, q.ip_dst ^ 32'h1, q.udp_dst));
            junk[p]++;
          end
          4: begin
            f[IP_OFF+10] ^= 8'hff;
            env.mac[p].rx_send(f);
            bad[p]++;
          end
          5: begin
            bit [15:0] c = bru_get16(f, UDP_OFF + 6) ^ 16'h5555;
            if (c == 0) c = 16'h1234;
            bru_put16(f, UDP_OFF + 6, c);
            env.mac[p].rx_send(f);
            bad[p]++;
          end
          6: begin
            env.mac[p].rx_send(rebuild(f, q.ip_src, q.ip_dst, q.udp_dst + 1));
            junk[p]++;
          end
          7: begin
            env.mac[p].rx_send(rebuild(f, q.ip_src, q.ip_dst, q.udp_dst, BRU_ACK_TYPE, 8'h11));
            junk[p]++;
          end
          8: begin
            env.mac[p].rx_send(rebuild(f, q.ip_src ^ 32'h100, q.ip_dst, q.udp_dst));
            filtered[p]++;
          end
          9: begin
            env.mac[p].rx_send(rebuild(f, q.ip_src, q.ip_dst, q.udp_dst, BRU_ACK_DEST, 8'd40));
            filtered[p]++;
          end
          10: begin
            f = rebuild(f, q.ip_src, q.ip_dst, q.udp_dst, BRU_ACK_DEST, 8'((d + 1) % 4));
            env.mac[p].rx_send(f);
            filtered[p]++;
          end
          11: begin
            while (f.size() > 20) void'(f.pop_back());
            env.mac[p].rx_send(f);
            junk[p]++;
          end
          12: begin
            f[IP_OFF+6] |= 8'h20;
            bru_put16(f, IP_OFF + 10, 0);
            bru_put16(f, IP_OFF + 10, bru_csum(f, IP_OFF, 20));
            env.mac[p].rx_send(f);
            junk[p]++;
          end
          default: begin
            bru_put16(f, UDP_OFF + 6, 0);
            env.mac[p].rx_send(f);
          end
        endcase
      end
      wait_sources_or_fail(300000);
      settle(150000, "receive checks");
      for (int p = 0; p < 4; p++) begin
        bit [63:0] dropped;
        env.regs.stat_port(p, BRU_STAT_PORT_JUNK_LO_OFFSET, v);
        expect_eq($sformatf("port %0d JUNK", p), v, junk[p]);
        env.regs.stat_port(p, BRU_STAT_PORT_BAD_CHECKSUM_LO_OFFSET, v);
        expect_eq($sformatf("port %0d BAD_CHECKSUM", p), v, bad[p]);
        env.regs.stat_port(p, BRU_STAT_PORT_FILTERED_LO_OFFSET, v);
        expect_eq($sformatf("port %0d FILTERED", p), v, filtered[p]);
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_LO_OFFSET, v);
        env.regs.stat_port(p, BRU_STAT_PORT_ACKS_DROPPED_LO_OFFSET, dropped);
        expect_eq($sformatf("port %0d ACKS + ACKS_DROPPED", p), v + dropped, env.sb.acks_in[p]);
      end
    endtask

    // THROUGHPUT
    // 8,192-byte events in 1,400-byte frames, lossless network, all four
    // ports at 25 Gb/s. Goodput is the payload the servers release in order.
    task t_throughput();
      longint b0[4];
      longint t0;
      longint t1;
      real gbps;
      real bound = 25.0 * 8192.0 / (8192.0 + 6.0 * 98.0);
      map_streams(64, 4, 4);
      foreach (env.net[p]) begin
        env.net[p].delay_min = 100;
        env.net[p].delay_max = 1000;
      end
      start_block();
      foreach (used[i]) begin
        bru_stream_gen g = gen_of(used[i]);
        g.size_min = 8192;
        g.size_max = 8192;
        g.count = 1000000;
      end
      foreach (env.src[l]) env.src[l].idle_ppm = 0;
      repeat (40000) @(posedge env.ctl.clk);
      t0 = bru_cycle();
      foreach (b0[p]) b0[p] = env.sb.rel_bytes[p];
      repeat (150000) @(posedge env.ctl.clk);
      t1 = bru_cycle();
      for (int p = 0; p < 4; p++) begin
        gbps = real'(env.sb.rel_bytes[p] - b0[p]) * 8.0 / (real'(t1 - t0) * real'(BRU_CLK_PS) / 1000.0);
        $display(
            "throughput: port %0d payload goodput %0.2f Gb/s (target 22.5, bound %0.2f at 25 Gb/s line rate)",
            p, gbps, bound);
        if (gbps < 22.5)
          bru_log::error($sformatf("port %0d goodput %0.2f Gb/s below the 22.5 Gb/s target", p, gbps
                         ));
      end
      for (int s = 0; s < 64; s++) env.src[s/16].gen[s%16].count = 0;
      wait_sources_or_fail(100000);
      settle(200000, "throughput");
    endtask

    // RANDOM TRAFFIC
    // Random mapping, sizes, rates and backpressure from the seed.
    task t_random_traffic();
      int dests = bru_urange(1, 32);
      int ports = bru_urange(1, 4);
      int streams = bru_urange(1, 64);
      for (int d = 0; d < dests; d++) begin
        env.cfg.dests[d].enable = 1;
        env.cfg.dests[d].port = bru_urange(0, ports - 1);
        env.cfg.dests[d].window = 1 << bru_urange(3, 9);
        env.cfg.dests[d].init_seq = $urandom;
      end
      for (int i = 0; i < streams; i++) begin
        int s = bru_urange(0, 63);
        env.cfg.streams[s].enable = 1;
        env.cfg.streams[s].dest   = bru_urange(0, dests - 1);
      end
      env.attach_servers();
      foreach (env.mac[p]) begin
        env.mac[p].tx_ready_ppm = bru_urange(300000, 1000000);
        env.cfg.ports[p].rate_gbps = bru_chance(500000) ? 25 : 10;
      end
      foreach (env.net[p]) env.net[p].dup_ppm = bru_urange(0, 50000);
      env.dram.aw_ready_ppm = bru_urange(300000, 1000000);
      env.dram.w_ready_ppm = bru_urange(300000, 1000000);
      env.dram.bw_bytes = 8.0 + real'(bru_urange(0, 24));
      env.sb.time_slack_us = 40;
      start_block();
      // about 400 KB in all, so a single 10 Gb/s port drains it in time
      for (int s = 0; s < 64; s++)
        if (env.cfg.streams[s].enable) begin
          bru_stream_gen g = gen_of(s);
          g.size_min = 0;
          g.size_max = bru_urange(1, 12000);
          g.tuser_ppm = 50000;
          g.count = 1 + 800000 / (streams * (g.size_max + 1)) / 2;
          if (g.count > 20) g.count = 20;
        end
      $display("random_traffic: %0d streams, %0d destinations, %0d ports", streams, dests, ports);
      wait_sources_or_fail(400000);
      settle(300000, "random traffic");
      check_link_counters();
    endtask

`include "bru_top_small_tests.svh"
`include "bru_top_retx_tests.svh"
`include "bru_top_retx_target_tests.svh"
`include "bru_top_arp_tests.svh"
`include "bru_top_failover_tests.svh"
`include "bru_top_defect_tests.svh"
`include "bru_top_churn_tests.svh"
`include "bru_top_session_tests.svh"
`include "bru_top_session_edge_tests.svh"
`include "bru_top_nocopy_tests.svh"
`include "bru_top_halt_tests.svh"
`include "bru_top_nocopy_variant_tests.svh"
`include "bru_top_mac_tests.svh"
  endclass
endpackage
