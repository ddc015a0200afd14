// Signals of one bru_ctrl under test, sized for the full 32 destinations.
interface ctrl_if (
    input logic clk
);
  logic          rst;
  // AXI4-Lite
  logic [  15:0] awaddr;
  logic          awvalid;
  logic          awready;
  logic [  31:0] wdata;
  logic [   3:0] wstrb;
  logic          wvalid;
  logic          wready;
  logic [   1:0] bresp;
  logic          bvalid;
  logic          bready;
  logic [  15:0] araddr;
  logic          arvalid;
  logic          arready;
  logic [  31:0] rdata;
  logic [   1:0] rresp;
  logic          rvalid;
  logic          rready;
  logic          irq;
  // global and port levels
  logic          global_enable;
  logic [  13:0] payload_size;
  logic [   3:0] slot_size_log2;
  logic [  39:0] dram_base;
  logic [  16:0] skid_bytes;
  logic [  16:0] xoff_hysteresis;
  logic [  15:0] tick_prescale;
  logic [  15:0] local_udp_port;
  logic [  15:0] mem_write_weight;
  logic [  15:0] mem_read_weight;
  logic [  15:0] junk_rate;
  logic [  15:0] arp_rate;
  logic [  15:0] arp_retry_us;
  logic [  15:0] arp_refresh_ms;
  logic [   3:0] arp_attempts;
  logic [   3:0] port_enable;
  logic [   3:0] port_rate_25g;
  logic [  31:0] port_retx_share;
  logic [ 191:0] port_mac;
  logic [ 127:0] port_ip;
  // row writes
  logic          stream_we;
  logic [   5:0] stream_index;
  logic          stream_enable;
  logic [   4:0] stream_dest;
  logic [  16:0] stream_quota;
  logic          dest_we;
  logic [   4:0] dest_index;
  logic          dest_enable;
  logic [   1:0] dest_port;
  logic [  31:0] dest_server_ip;
  logic [  47:0] dest_server_mac;
  logic [  15:0] dest_server_udp;
  logic [  31:0] dest_standby_ip;
  logic [  47:0] dest_standby_mac;
  logic          dest_standby_valid;
  logic [   7:0] dest_weight;
  logic [  14:0] dest_quota;
  logic [  13:0] dest_region_base;
  logic [   3:0] dest_region_log2;
  logic [  12:0] dest_window_limit;
  logic [  31:0] dest_start_seq;
  logic [  15:0] dest_rto_min;
  logic [  15:0] dest_rto_max;
  logic [   3:0] dest_retry_limit;
  logic [   2:0] dest_backoff_cap;
  logic [  15:0] dest_intake_rate;
  logic [  15:0] dest_intake_burst;
  logic [   7:0] dest_loss_backoff;
  logic [   7:0] dest_loss_dead;
  logic [   7:0] dest_row_epoch;
  logic [  15:0] dest_retx_rate;
  logic          dest_restart;
  logic          dest_server_parity;
  logic [   4:0] commit_step;  // engine step, to place a pulse inside a commit
  logic [  31:0] port_pending;
  logic [  31:0] dest_busy;
  logic [  63:0] stream_held;
  // time and unit status
  logic          tick;
  logic [  31:0] time_us;
  logic          fill_done;
  logic [  95:0] dest_state;
  logic [ 255:0] dest_epoch;
  logic [1023:0] dest_base;
  logic [1023:0] dest_next;
  logic [  31:0] dest_resolved;
  logic [  31:0] dest_nocopy;
  logic          failover_valid;
  logic [   4:0] failover_dest;
  logic          restart_taken_valid;
  logic [   4:0] restart_taken_dest;
  logic          restart_refused_valid;
  logic [   4:0] restart_refused_dest;
  // event pulses
  logic [   3:0] link_event;
  logic [   3:0] link_truncated;
  logic [   3:0] link_disabled_beat;
  logic [   3:0] link_framing_error;
  logic [   3:0] link_tuser_error;
  logic [   3:0] link_quota_overrun;
  logic [   3:0] link_staging_full;
  logic [   3:0] port_frame;
  logic [  55:0] port_bytes;
  logic [   3:0] port_retx;
  logic [  19:0] port_dest;
  logic [   3:0] port_ack;
  logic [   3:0] port_ack_dropped;
  logic [   3:0] port_junk;
  logic [   3:0] port_bad_checksum;
  logic [   3:0] port_filtered;
  logic          dest_frame;
  logic [   4:0] dest_frame_index;
  logic          dest_ack;
  logic          dest_ack_ignored;
  logic [   4:0] dest_ack_index;
  logic          dest_expiry;
  logic [   4:0] dest_expiry_index;
  logic          write_retry;
  logic          read_error;
  logic          expire_dropped;
  logic          write_fail;
  logic          read_fail;
  logic          unexpected;
  logic          failover_event;
  logic          halted_event;
  logic          dest_backoff;
  logic [   4:0] dest_backoff_index;
  logic          arp_request;
  logic          arp_reply;
  logic          arp_answered;
  logic          arp_limited;
  logic          arp_fail;
  logic [   4:0] arp_fail_index;
  logic          late_expiry;
endinterface

// One bru_ctrl with its destination vectors cut to NUM_DESTS.
module ctrl_dut #(
    parameter int NUM_DESTS = 32,
    parameter int FRAME_STATE_ENTRIES = 16384,
    parameter int STAGING_PAGES = 256,
    parameter int CLK_MHZ = 533
) (
    ctrl_if bus
);

  if (NUM_DESTS < 32) begin : unused_rows
    assign bus.port_pending[31:NUM_DESTS] = '0;
  end

  bru_ctrl #(
      .NUM_DESTS          (NUM_DESTS),
      .FRAME_STATE_ENTRIES(FRAME_STATE_ENTRIES),
      .STAGING_PAGES      (STAGING_PAGES),
      .CLK_MHZ            (CLK_MHZ)
  ) dut (
      .clk                      (bus.clk),
      .rst                      (bus.rst),
      .s_axil_awaddr            (bus.awaddr),
      .s_axil_awvalid           (bus.awvalid),
      .s_axil_awready           (bus.awready),
      .s_axil_wdata             (bus.wdata),
      .s_axil_wstrb             (bus.wstrb),
      .s_axil_wvalid            (bus.wvalid),
      .s_axil_wready            (bus.wready),
      .s_axil_bresp             (bus.bresp),
      .s_axil_bvalid            (bus.bvalid),
      .s_axil_bready            (bus.bready),
      .s_axil_araddr            (bus.araddr),
      .s_axil_arvalid           (bus.arvalid),
      .s_axil_arready           (bus.arready),
      .s_axil_rdata             (bus.rdata),
      .s_axil_rresp             (bus.rresp),
      .s_axil_rvalid            (bus.rvalid),
      .s_axil_rready            (bus.rready),
      .irq                      (bus.irq),
      .cfg_global_enable        (bus.global_enable),
      .cfg_payload_size         (bus.payload_size),
      .cfg_slot_size_log2       (bus.slot_size_log2),
      .cfg_dram_base            (bus.dram_base),
      .cfg_skid_bytes           (bus.skid_bytes),
      .cfg_xoff_hysteresis      (bus.xoff_hysteresis),
      .cfg_tick_prescale        (bus.tick_prescale),
      .cfg_local_udp_port       (bus.local_udp_port),
      .cfg_mem_write_weight     (bus.mem_write_weight),
      .cfg_mem_read_weight      (bus.mem_read_weight),
      .cfg_junk_rate            (bus.junk_rate),
      .cfg_arp_rate             (bus.arp_rate),
      .cfg_arp_retry_us         (bus.arp_retry_us),
      .cfg_arp_refresh_ms       (bus.arp_refresh_ms),
      .cfg_arp_attempts         (bus.arp_attempts),
      .cfg_port_enable          (bus.port_enable),
      .cfg_port_rate_25g        (bus.port_rate_25g),
      .cfg_port_retx_share      (bus.port_retx_share),
      .cfg_port_mac             (bus.port_mac),
      .cfg_port_ip              (bus.port_ip),
      .cfg_stream_we            (bus.stream_we),
      .cfg_stream_index         (bus.stream_index),
      .cfg_stream_enable        (bus.stream_enable),
      .cfg_stream_dest          (bus.stream_dest),
      .cfg_stream_quota         (bus.stream_quota),
      .cfg_dest_we              (bus.dest_we),
      .cfg_dest_index           (bus.dest_index),
      .cfg_dest_enable          (bus.dest_enable),
      .cfg_dest_port            (bus.dest_port),
      .cfg_dest_server_ip       (bus.dest_server_ip),
      .cfg_dest_server_mac      (bus.dest_server_mac),
      .cfg_dest_server_udp      (bus.dest_server_udp),
      .cfg_dest_standby_ip      (bus.dest_standby_ip),
      .cfg_dest_standby_mac     (bus.dest_standby_mac),
      .cfg_dest_standby_valid   (bus.dest_standby_valid),
      .cfg_dest_weight          (bus.dest_weight),
      .cfg_dest_quota           (bus.dest_quota),
      .cfg_dest_region_base     (bus.dest_region_base),
      .cfg_dest_region_log2     (bus.dest_region_log2),
      .cfg_dest_window_limit    (bus.dest_window_limit),
      .cfg_dest_start_seq       (bus.dest_start_seq),
      .cfg_dest_rto_min         (bus.dest_rto_min),
      .cfg_dest_rto_max         (bus.dest_rto_max),
      .cfg_dest_retry_limit     (bus.dest_retry_limit),
      .cfg_dest_backoff_cap     (bus.dest_backoff_cap),
      .cfg_dest_intake_rate     (bus.dest_intake_rate),
      .cfg_dest_intake_burst    (bus.dest_intake_burst),
      .cfg_dest_loss_backoff    (bus.dest_loss_backoff),
      .cfg_dest_loss_dead       (bus.dest_loss_dead),
      .cfg_dest_epoch           (bus.dest_row_epoch),
      .cfg_dest_retx_rate       (bus.dest_retx_rate),
      .cfg_dest_restart         (bus.dest_restart),
      .cfg_dest_server_parity   (bus.dest_server_parity),
      .m_dest_port_pending      (bus.port_pending[NUM_DESTS-1:0]),
      .s_dest_busy              (bus.dest_busy[NUM_DESTS-1:0]),
      .s_stream_held            (bus.stream_held),
      .m_tick                   (bus.tick),
      .m_time_us                (bus.time_us),
      .s_fill_done              (bus.fill_done),
      .s_dest_state             (bus.dest_state[NUM_DESTS*3-1:0]),
      .s_dest_epoch             (bus.dest_epoch[NUM_DESTS*8-1:0]),
      .s_dest_base              (bus.dest_base[NUM_DESTS*32-1:0]),
      .s_dest_next              (bus.dest_next[NUM_DESTS*32-1:0]),
      .s_dest_resolved          (bus.dest_resolved[NUM_DESTS-1:0]),
      .s_dest_nocopy            (bus.dest_nocopy[NUM_DESTS-1:0]),
      .s_failover_valid         (bus.failover_valid),
      .s_failover_dest          (bus.failover_dest),
      .s_restart_taken_valid    (bus.restart_taken_valid),
      .s_restart_taken_dest     (bus.restart_taken_dest),
      .s_restart_refused_valid  (bus.restart_refused_valid),
      .s_restart_refused_dest   (bus.restart_refused_dest),
      .s_stat_link_event        (bus.link_event),
      .s_stat_link_truncated    (bus.link_truncated),
      .s_stat_link_disabled_beat(bus.link_disabled_beat),
      .s_stat_link_framing_error(bus.link_framing_error),
      .s_stat_link_tuser_error  (bus.link_tuser_error),
      .s_err_link_quota_overrun (bus.link_quota_overrun),
      .s_err_link_staging_full  (bus.link_staging_full),
      .s_stat_port_frame        (bus.port_frame),
      .s_stat_port_bytes        (bus.port_bytes),
      .s_stat_port_retx         (bus.port_retx),
      .s_stat_port_dest         (bus.port_dest),
      .s_stat_port_ack          (bus.port_ack),
      .s_stat_port_ack_dropped  (bus.port_ack_dropped),
      .s_stat_port_junk         (bus.port_junk),
      .s_stat_port_bad_checksum (bus.port_bad_checksum),
      .s_stat_port_filtered     (bus.port_filtered),
      .s_stat_dest_frame        (bus.dest_frame),
      .s_stat_dest_frame_index  (bus.dest_frame_index),
      .s_stat_dest_ack          (bus.dest_ack),
      .s_stat_dest_ack_ignored  (bus.dest_ack_ignored),
      .s_stat_dest_ack_index    (bus.dest_ack_index),
      .s_stat_dest_expiry       (bus.dest_expiry),
      .s_stat_dest_expiry_index (bus.dest_expiry_index),
      .s_stat_write_retry       (bus.write_retry),
      .s_stat_read_error        (bus.read_error),
      .s_stat_expire_dropped    (bus.expire_dropped),
      .s_err_write_fail         (bus.write_fail),
      .s_err_read_fail          (bus.read_fail),
      .s_err_unexpected         (bus.unexpected),
      .s_event_failover         (bus.failover_event),
      .s_event_halted           (bus.halted_event),
      .s_stat_dest_backoff      (bus.dest_backoff),
      .s_stat_dest_backoff_index(bus.dest_backoff_index),
      .s_stat_arp_request       (bus.arp_request),
      .s_stat_arp_reply         (bus.arp_reply),
      .s_stat_arp_answered      (bus.arp_answered),
      .s_stat_arp_limited       (bus.arp_limited),
      .s_err_arp_fail           (bus.arp_fail),
      .s_err_arp_fail_index     (bus.arp_fail_index),
      .s_err_late_expiry        (bus.late_expiry)
  );

  assign bus.commit_step = dut.commit.step_reg;

endmodule
