// Unit test of the packet builder against a byte-level model of the frames it must send.
`timescale 1ns / 1ps

module tb_builder;
  import builder_model_pkg::*;

  localparam int PORT = 1;
  localparam int NUM_DESTS = 32;
  localparam int QUEUE_WORDS = 576;
  localparam int QUEUE_FRAMES = 32;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int DRAIN_CYCLES = 400_000;
  localparam int CYCLES_PER_US = 533;
  localparam int RATE_25G = 3125;  // bytes per microsecond
  localparam int RATE_10G = 1250;
  localparam int SHARE_CAP = MAX_PAYLOAD + WIRE_OVERHEAD;  // bucket depth in bytes
  localparam int CONTROL_BYTES = 60;
  localparam int CONTROL_OVERTAKE = 2;  // data frames that may start after a control frame is in
  localparam int WAIT_BOUND = 16;  // cycles from a whole frame in the builder to its first beat
  // A 10 Gb/s MAC takes a beat in 10,000 of every 34,112 cycles (64 bits at 533 MHz).
  localparam int MAC_10G_STEP = 10_000;
  localparam int MAC_10G_PERIOD = 64 * CYCLES_PER_US;
  // RETRANSMIT LATENCY
  // A 1,400-byte frame is 1,474 bytes or 185 beats at the MAC. A frame is launched into
  // insertion when the frame ahead has 10 beats left to hand over, and the builder's output
  // register holds two more, so a resend offered while the frame on the wire has more than 12
  // beats left must follow that frame directly. Otherwise it may also follow the frame already
  // launched. At the 10 Gb/s duty, k beats take at most ceil(k * 34,112 / 10,000) cycles, so the
  // resend's first beat comes at most 4 cycles (1 beat) after the end of the frame on the wire,
  // or 635 cycles (186 beats) after it when a frame was launched.
  localparam int LATENCY_FRAME_BEATS = 185;
  localparam int LATENCY_COMMIT_BEATS = 12;
  localparam int LATENCY_DIRECT_CYCLES = 4;
  localparam int LATENCY_FOLLOW_CYCLES = 635;
  // Destination states of the specification
  localparam logic [2:0] STATE_DISABLED = 3'd0;
  localparam logic [2:0] STATE_ACTIVE = 3'd1;
  localparam logic [2:0] STATE_DEAD = 3'd2;
  localparam logic [2:0] STATE_STANDBY = 3'd3;
  localparam logic [2:0] STATE_HALTED = 3'd4;
  localparam logic [2:0] STATE_DRAINING = 3'd5;

  typedef struct {
    longint cycle;
    logic [31:0] value;
  } change_t;

  typedef struct {
    longint cycle;
    int slot;
    int dest;
    int pos;
    int epoch;
    int retries;
  } arm_t;

  typedef struct {
    logic [255:0] data;
    bit last;
  } word_t;

  typedef struct {
    int dest;
    logic [31:0] server_ip;
    logic [31:0] standby_ip;
    bit standby_valid;
    bit restart;
    bit parity;
  } row_write_t;

  typedef struct {
    int dest;
    logic [31:0] ip;
    logic [31:0] mac_low;
  } mac_write_t;

  typedef struct {
    int dest;
    logic [2:0] state;
  } state_move_t;

  typedef struct {
    int dest;
    longint offer_cycle;
    longint start_cycle;
    longint end_cycle;
    logic [7:0] epoch;
    logic [31:0] ip;
    logic [47:0] mac;
  } sent_t;

  // CLOCK AND RESET
  bit clk = 0;
  bit rst = 1;
  always #1 clk = ~clk;

  // DUT PORTS
  logic [47:0] cfg_port_mac = 48'h02_00_5E_10_00_01;
  logic [31:0] cfg_port_ip = 32'hC0A8_0A01;
  logic [15:0] cfg_local_udp_port = 16'hBE1A;
  logic [7:0] cfg_port_retx_share = 8'd64;
  logic cfg_port_rate_25g = 1'b1;
  logic cfg_dest_we = 0;
  logic [4:0] cfg_dest_index = 0;
  logic [31:0] cfg_dest_server_ip = 0;
  logic [15:0] cfg_dest_server_udp = 0;
  logic [31:0] cfg_dest_standby_ip = 0;
  logic cfg_dest_standby_valid = 0;
  logic cfg_dest_restart = 0;
  logic cfg_dest_server_parity = 0;
  logic s_mac_update_valid = 0;
  logic [4:0] s_mac_update_dest = 0;
  logic [31:0] s_mac_update_ip = 0;
  logic [47:0] s_mac_update_mac = 0;
  logic [NUM_DESTS*32-1:0] s_dest_base = '0;
  logic [NUM_DESTS*8-1:0] s_dest_epoch = '0;
  logic [NUM_DESTS*3-1:0] s_dest_state = '0;
  logic [31:0] s_time_us = 0;
  logic s_new_data_valid = 0;
  logic s_new_data_ready;
  logic [255:0] s_new_data = '0;
  logic s_new_data_last = 0;
  logic s_new_desc_valid = 0;
  logic s_new_desc_ready;
  logic [255:0] s_new_desc = '0;
  logic s_retx_desc_valid = 0;
  logic s_retx_desc_ready;
  logic [255:0] s_retx_desc = '0;
  logic s_retx_data_valid = 0;
  logic s_retx_data_ready;
  logic [255:0] s_retx_data = '0;
  logic s_retx_data_last = 0;
  logic s_ctl_tvalid = 0;
  logic s_ctl_tready;
  logic [63:0] s_ctl_tdata = '0;
  logic [7:0] s_ctl_tkeep = '0;
  logic s_ctl_tlast = 0;
  logic m_mac_tx_tvalid;
  logic m_mac_tx_tready = 0;
  logic [63:0] m_mac_tx_tdata;
  logic [7:0] m_mac_tx_tkeep;
  logic m_mac_tx_tlast;
  logic m_queue_credit_valid;
  logic [8:0] m_queue_credit_words;
  logic m_arm_valid;
  logic m_arm_ready = 1;
  logic [13:0] m_arm_slot;
  logic [4:0] m_arm_dest;
  logic [13:0] m_arm_pos;
  logic [7:0] m_arm_epoch;
  logic [3:0] m_arm_retries;
  logic m_read_drop_valid;
  logic [13:0] m_read_drop_slot;
  logic [NUM_DESTS-1:0] m_dest_queued;
  logic m_retx_sent_valid;
  logic [4:0] m_retx_sent_dest;
  logic [13:0] m_retx_sent_length;
  logic m_stat_frame;
  logic m_stat_retx;
  logic [13:0] m_stat_bytes;
  logic [4:0] m_stat_dest;

  bru_pkt_builder #(
      .PORT        (PORT),
      .NUM_DESTS   (NUM_DESTS),
      .QUEUE_WORDS (QUEUE_WORDS),
      .QUEUE_FRAMES(QUEUE_FRAMES)
  ) dut (
      .clk                   (clk),
      .rst                   (rst),
      .cfg_port_mac          (cfg_port_mac),
      .cfg_port_ip           (cfg_port_ip),
      .cfg_local_udp_port    (cfg_local_udp_port),
      .cfg_port_retx_share   (cfg_port_retx_share),
      .cfg_port_rate_25g     (cfg_port_rate_25g),
      .cfg_dest_we           (cfg_dest_we),
      .cfg_dest_index        (cfg_dest_index),
      .cfg_dest_server_ip    (cfg_dest_server_ip),
      .cfg_dest_server_udp   (cfg_dest_server_udp),
      .cfg_dest_standby_ip   (cfg_dest_standby_ip),
      .cfg_dest_standby_valid(cfg_dest_standby_valid),
      .cfg_dest_restart      (cfg_dest_restart),
      .cfg_dest_server_parity(cfg_dest_server_parity),
      .s_mac_update_valid    (s_mac_update_valid),
      .s_mac_update_dest     (s_mac_update_dest),
      .s_mac_update_ip       (s_mac_update_ip),
      .s_mac_update_mac      (s_mac_update_mac),
      .s_dest_base           (s_dest_base),
      .s_dest_epoch          (s_dest_epoch),
      .s_dest_state          (s_dest_state),
      .s_time_us             (s_time_us),
      .s_new_data_valid      (s_new_data_valid),
      .s_new_data_ready      (s_new_data_ready),
      .s_new_data            (s_new_data),
      .s_new_data_last       (s_new_data_last),
      .s_new_desc_valid      (s_new_desc_valid),
      .s_new_desc_ready      (s_new_desc_ready),
      .s_new_desc            (s_new_desc),
      .s_retx_desc_valid     (s_retx_desc_valid),
      .s_retx_desc_ready     (s_retx_desc_ready),
      .s_retx_desc           (s_retx_desc),
      .s_retx_data_valid     (s_retx_data_valid),
      .s_retx_data_ready     (s_retx_data_ready),
      .s_retx_data           (s_retx_data),
      .s_retx_data_last      (s_retx_data_last),
      .s_ctl_tvalid          (s_ctl_tvalid),
      .s_ctl_tready          (s_ctl_tready),
      .s_ctl_tdata           (s_ctl_tdata),
      .s_ctl_tkeep           (s_ctl_tkeep),
      .s_ctl_tlast           (s_ctl_tlast),
      .m_mac_tx_tvalid       (m_mac_tx_tvalid),
      .m_mac_tx_tready       (m_mac_tx_tready),
      .m_mac_tx_tdata        (m_mac_tx_tdata),
      .m_mac_tx_tkeep        (m_mac_tx_tkeep),
      .m_mac_tx_tlast        (m_mac_tx_tlast),
      .m_queue_credit_valid  (m_queue_credit_valid),
      .m_queue_credit_words  (m_queue_credit_words),
      .m_arm_valid           (m_arm_valid),
      .m_arm_ready           (m_arm_ready),
      .m_arm_slot            (m_arm_slot),
      .m_arm_dest            (m_arm_dest),
      .m_arm_pos             (m_arm_pos),
      .m_arm_epoch           (m_arm_epoch),
      .m_arm_retries         (m_arm_retries),
      .m_read_drop_valid     (m_read_drop_valid),
      .m_read_drop_slot      (m_read_drop_slot),
      .m_dest_queued         (m_dest_queued),
      .m_retx_sent_valid     (m_retx_sent_valid),
      .m_retx_sent_dest      (m_retx_sent_dest),
      .m_retx_sent_length    (m_retx_sent_length),
      .m_stat_frame          (m_stat_frame),
      .m_stat_retx           (m_stat_retx),
      .m_stat_bytes          (m_stat_bytes),
      .m_stat_dest           (m_stat_dest)
  );

  // TEST STATE
  int seed = 1;
  int errors = 0;
  string failure = "";
  longint cycle = 0;
  string phase = "setup";

  task automatic fail(string message);
    if (errors == 0) failure = $sformatf("%s: %s", phase, message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d %s: %s", cycle, phase, message);
  endtask

  // Destination rows and window state as the model sees them
  logic [31:0] row_ip[NUM_DESTS];
  logic [15:0] row_udp[NUM_DESTS];
  logic [31:0] base_now[NUM_DESTS];
  logic [7:0] epoch_now[NUM_DESTS];
  logic [2:0] state_now[NUM_DESTS];
  change_t time_history[$];
  change_t base_history[NUM_DESTS][$];
  change_t epoch_history[NUM_DESTS][$];
  change_t state_history[NUM_DESTS][$];
  // Two address entries per destination, selected by the low bit of the epoch a frame is sent
  // under. A row write driven at edge n is used by frames issued from edge n + 2 and a MAC
  // update from edge n + 3 (the unit's timing), so their histories start there. MACs keep
  // {02, dest} in their high 16 bits and the histories hold the low 32.
  logic [31:0] entry_ip_now[NUM_DESTS][2];
  logic [31:0] entry_mac_now[NUM_DESTS][2];
  change_t ip_history[NUM_DESTS][2][$];
  change_t mac_history[NUM_DESTS][2][$];
  row_write_t row_writes[$];
  mac_write_t mac_writes[$];
  int epoch_bumps[$];
  int session_stops[$];
  int session_starts[$];  // each waits until its destination is DISABLED
  state_move_t state_moves[$];  // between ACTIVE, DEAD, STANDBY and HALTED only
  bit auto_restart[NUM_DESTS];  // start the next session once drained
  sent_t sent_log[$];
  logic [7:0] last_epoch_sent[NUM_DESTS];
  bit epoch_seen[NUM_DESTS];
  int force_dest = -1;  // destination of generated frames when not negative
  int queued_count[NUM_DESTS];  // frames between descriptor and read drop, per destination
  // Frames from the writer's pick to the read drop, per destination. They hold slots, so a
  // DRAINING destination reaches DISABLED only when it has none, as the window tracker's drain
  // waits for the allocator's occupancy.
  int held[NUM_DESTS];
  builder_frame new_sent[$];  // new frames sent, read drop not yet seen

  // Test knobs, written by the phase sequence and read by the cycle process
  int mac_ready_percent = 100;
  int arm_ready_percent = 100;
  int new_gap_percent = 0;
  int retx_gap_percent = 0;
  int retx_desc_gap_percent = 0;  // descriptor only, its words wait in the queue
  bit mac_10g = 0;  // MAC ready at the 10 Gb/s duty instead of mac_ready_percent
  int mac_phase = 0;
  int ctl_gap_percent = 0;
  bit credit_mode = 1;
  int time_period = 7;
  int base_change_per_mille = 0;
  int epoch_change_per_10k = 0;
  int session_change_per_10k = 0;  // a stop, and once drained a start with the epoch one above
  int state_change_per_10k = 0;  // a move between ACTIVE, DEAD, STANDBY and HALTED
  bit cut_ended = 0;  // offer frames of DRAINING destinations, cut or popped before the stop
  int stale_percent = 0;
  int mac_change_per_mille = 0;
  int retx_queue_limit = 4;
  int reset_cycles_left = 0;
  bit first_cycle_check = 0;

  // Generated frames waiting for their writers
  builder_frame gen_new[$];
  builder_frame gen_retx[$];
  bytes_t gen_ctl[$];

  // Writer state
  builder_frame new_current;
  int new_word_index;
  int free_words = QUEUE_WORDS;
  int free_frames = QUEUE_FRAMES;
  builder_frame retx_desc_queue[$];
  word_t retx_word_queue[$];
  bytes_t ctl_current;
  bit ctl_busy = 0;
  int ctl_beat_index;
  int next_id = 0;

  // Expected outcomes
  builder_frame new_expected[$];
  builder_frame credit_expected[$];
  builder_frame retx_entries[$];
  builder_frame sent_stats[$];
  bytes_t ctl_expected[$];
  longint ctl_done_cycles[$];
  longint data_start_cycles[$];
  arm_t arms[$];
  logic [15:0] ident_model = 0;

  // Sink state and measurements
  bytes_t rx_bytes;
  longint rx_start;
  pcap_writer pcap;
  int frames_new = 0;
  int frames_retx = 0;
  int frames_ctl = 0;
  int discards = 0;
  int ended_drops = 0;  // new frames discarded because their session had ended
  int ended_retx_drops = 0;  // retransmissions discarded for that reason alone
  int unscheduled = 0;  // generated frames of stopped destinations, never offered
  int stops = 0;
  int mac_changes = 0;
  int queued_checks = 0;
  bit measure_discard = 0;
  int discard_idle = 0;
  longint latency_min = -1;
  longint arm_lead_min = -1;
  longint arm_lead_max = 0;
  bit measure_rate = 0;
  bit rate_phase = 0;  // no retransmission behind base, whose drain idles the wire and the share
  longint rate_first = -1;
  longint rate_last = 0;
  longint rate_beats = 0;
  int builder_idle = 0;
  bit measure_share = 0;
  longint share_retx_bytes = 0;
  longint share_new_bytes = 0;
  int max_overtake = 0;
  int pcap_status;
  int first_cycle_checks = 0;
  int withdraws = 0;

  // Resend probe: the cycle a retransmission is first offered, the beats of the frame on the
  // wire not yet taken then, that frame's last beat and the resend's first beat
  bit probe_armed = 0;
  bit probe_wait_end = 0;
  longint probe_offer;
  int probe_left;
  bit probe_credit;
  longint probe_end;
  longint retx_start_last = -1;

  // TIME AND WINDOW HISTORY
  // A value driven at edge n is first sampled by the design at edge n + 1.
  function automatic logic [31:0] value_at(const ref change_t history[$], input longint at);
    for (int i = history.size() - 1; i >= 0; i--)
    if (history[i].cycle <= at) return history[i].value;
    return 0;
  endfunction

  // Change points of a history in (from, to], added to a list of edges.
  function automatic void add_points(ref longint points[$], const ref change_t history[$],
                                     input longint from, input longint to);
    for (int i = history.size() - 1; i >= 0 && history[i].cycle > from; i--)
    if (history[i].cycle <= to) points.push_back(history[i].cycle);
  endfunction

  function automatic bit is_ended(logic [2:0] state);
    return state == STATE_DRAINING || state == STATE_DISABLED;
  endfunction

  function automatic bit ended_at(int dest, longint at);
    return is_ended(value_at(state_history[dest], at) [2:0]);
  endfunction

  // True when, at one edge e in [from, to], the destination's epoch was `epoch` and the entry of
  // its low bit held `ip` and `mac_low`, and time and base had the given values together at one
  // edge l in [e, to]. Epoch and entry are read together at issue, base and time at launch, and
  // the destination may be DRAINING or DISABLED at no edge in [e, l].
  function automatic bit sampled_paired(int dest, longint from, longint to, logic [7:0] epoch,
                                        logic [31:0] ip, logic [31:0] mac_low, logic [31:0] time_us,
                                        logic [31:0] base);
    longint points[$];
    int parity = epoch[0];
    points.push_back(from);
    add_points(points, epoch_history[dest], from, to);
    add_points(points, state_history[dest], from, to);
    add_points(points, ip_history[dest][parity], from, to);
    add_points(points, mac_history[dest][parity], from, to);
    foreach (points[p]) begin
      longint later[$];
      if (value_at(
              epoch_history[dest], points[p]
          ) [7:0] != epoch || value_at(
              ip_history[dest][parity], points[p]
          ) != ip || value_at(
              mac_history[dest][parity], points[p]
          ) != mac_low || ended_at(
              dest, points[p]
          ))
        continue;
      later.push_back(points[p]);
      add_points(later, time_history, points[p], to);
      add_points(later, base_history[dest], points[p], to);
      add_points(later, state_history[dest], points[p], to);
      foreach (later[q])
      if (value_at(
              time_history, later[q]
          ) == time_us && value_at(
              base_history[dest], later[q]
          ) == base && !ended_during(
              dest, points[p], later[q]
          ))
        return 1;
    end
    return 0;
  endfunction

  // True when the destination's epoch differed from `epoch` at some edge in [from, to].
  // True when seq precedes base at some time in [from, to].
  function automatic bit base_passed(int dest, longint from, longint to, logic [31:0] seq);
    logic [31:0] distance = seq - value_at(base_history[dest], from);
    if (distance[31]) return 1;
    for (int i = base_history[dest].size() - 1; i >= 0 && base_history[dest][i].cycle > from; i--)
    if (base_history[dest][i].cycle <= to) begin
      distance = seq - base_history[dest][i].value;
      if (distance[31]) return 1;
    end
    return 0;
  endfunction

  function automatic bit epoch_differed(int dest, longint from, longint to, logic [7:0] epoch);
    if (value_at(epoch_history[dest], from) [7:0] != epoch) return 1;
    for (int i = epoch_history[dest].size() - 1; i >= 0 && epoch_history[dest][i].cycle > from; i--)
    if (epoch_history[dest][i].cycle <= to && epoch_history[dest][i].value[7:0] != epoch) return 1;
    return 0;
  endfunction

  // True when the destination was DRAINING or DISABLED at some edge in [from, to].
  function automatic bit ended_during(int dest, longint from, longint to);
    if (ended_at(dest, from)) return 1;
    for (int i = state_history[dest].size() - 1; i >= 0 && state_history[dest][i].cycle > from; i--)
    if (state_history[dest][i].cycle <= to && is_ended(state_history[dest][i].value[2:0])) return 1;
    return 0;
  endfunction

  // Offer cycle of the oldest frame in the builder that has not started on the wire.
  function automatic longint oldest_waiting();
    longint oldest = cycle;
    if (rx_bytes.size() != 0) return cycle;
    if (new_expected.size() > 0 && new_expected[0].offer_cycle < oldest)
      oldest = new_expected[0].offer_cycle;
    foreach (retx_entries[i])
    if (!retx_entries[i].sent && retx_entries[i].offer_cycle < oldest)
      oldest = retx_entries[i].offer_cycle;
    if (ctl_done_cycles.size() > 0 && ctl_done_cycles[0] < oldest) oldest = ctl_done_cycles[0];
    return oldest;
  endfunction

  // FRAME GENERATION
  // Modes: 0 short boundary lengths, 1 up to 1,500 bytes, 2 always 1,400, 3 anything.
  function automatic int pick_length(int mode);
    int short_lengths[] = '{
        0,
        1,
        2,
        5,
        6,
        7,
        8,
        9,
        14,
        15,
        16,
        22,
        23,
        24,
        25,
        30,
        31,
        32,
        33,
        34,
        38,
        39,
        40,
        41,
        62,
        63,
        64,
        65,
        66
    };
    int long_lengths[] = '{1400, 1401, 8906, 8907, 8908, 8909, 8938, 8939, 8940};
    int kind = rand_range(0, 99);
    case (mode)
      0: return short_lengths[rand_range(0, short_lengths.size()-1)];
      1:
      return (kind < 40) ? rand_range(
          0, 40
      ) : (kind < 80) ? rand_range(
          41, 200
      ) : rand_range(
          201, 1500
      );
      2: return 1400;
      default: begin
        if (kind < 15) return rand_range(0, 40);
        if (kind < 22) return short_lengths[rand_range(0, short_lengths.size()-1)];
        if (kind < 27) return long_lengths[rand_range(0, long_lengths.size()-1)];
        if (kind < 70) return rand_range(41, 1500);
        if (kind < 92) return rand_range(1501, MAX_PAYLOAD);
        return MAX_PAYLOAD;
      end
    endcase
  endfunction

  function automatic builder_frame make_frame(bit retx, int length);
    builder_frame f = new();
    f.id = next_id++;
    f.retx = retx;
    f.dest = (force_dest >= 0) ? force_dest : rand_range(0, NUM_DESTS - 1);
    // most retransmissions lie in the window, some behind base (acknowledged during the read)
    f.seq = !retx ? rand32() : !rate_phase && rand_range(0, 9) == 0 ?
        base_now[f.dest] - 32'(rand_range(1, 64)) : base_now[f.dest] + 32'(rand_range(0, 4095));
    f.epoch = 8'(rand32());
    f.stream = rand_range(0, 63);
    f.flags = 4'(rand32());
    f.event_number = rand32();
    f.offset = rand32();
    f.slot = f.id % 16384;
    f.pos = rand_range(0, 16383);
    f.retries = retx ? rand_range(1, 15) : 0;
    f.fill_payload(length);
    return f;
  endfunction

  function automatic bytes_t make_control();
    bytes_t frame;
    for (int i = 0; i < CONTROL_BYTES; i++) frame.push_back(0);
    for (int i = 0; i < 6; i++) frame[i] = 8'hFF;
    for (int i = 0; i < 6; i++) frame[6+i] = cfg_port_mac[47-8*i-:8];
    put16(frame, 12, 16'h0806);
    put16(frame, 14, 16'h0001);
    put16(frame, 16, 16'h0800);
    frame[18] = 6;
    frame[19] = 4;
    put16(frame, 20, 16'h0001);
    for (int i = 0; i < 6; i++) frame[22+i] = cfg_port_mac[47-8*i-:8];
    put32(frame, 28, cfg_port_ip);
    put32(frame, 38, row_ip[rand_range(0, NUM_DESTS-1)]);
    return frame;
  endfunction

  task automatic queue_new(int count, int mode);
    repeat (count) gen_new.push_back(make_frame(0, pick_length(mode)));
  endtask

  task automatic queue_retx(int count, int mode);
    repeat (count) gen_retx.push_back(make_frame(1, pick_length(mode)));
  endtask

  // RESET FLUSH
  // Frames inside the block are lost in reset, and so are the queue contents on both sides.
  task automatic flush();
    new_current = null;
    free_words  = QUEUE_WORDS;
    free_frames = QUEUE_FRAMES;
    retx_desc_queue.delete();
    retx_word_queue.delete();
    ctl_busy = 0;
    new_expected.delete();
    credit_expected.delete();
    retx_entries.delete();
    sent_stats.delete();
    ctl_expected.delete();
    ctl_done_cycles.delete();
    arms.delete();
    rx_bytes.delete();
    ident_model = 0;
    new_sent.delete();
    foreach (queued_count[d]) queued_count[d] = 0;
    foreach (held[d]) held[d] = 0;
  endtask

  // RECEIVED FRAMES
  task automatic check_control(bytes_t frame, longint start);
    int overtaken = 0;
    if (ctl_expected.size() == 0) begin
      fail("control frame with none expected");
      return;
    end
    if (frame != ctl_expected[0]) fail("control frame bytes differ");
    foreach (data_start_cycles[i]) if (data_start_cycles[i] > ctl_done_cycles[0]) overtaken++;
    if (overtaken > max_overtake) max_overtake = overtaken;
    if (overtaken > CONTROL_OVERTAKE)
      fail($sformatf("%0d data frames started after a waiting control frame", overtaken));
    void'(ctl_expected.pop_front());
    void'(ctl_done_cycles.pop_front());
    data_start_cycles.delete();
    frames_ctl++;
  endtask

  task automatic check_data(bytes_t frame, longint start, longint finish);
    builder_frame f;
    arm_t arm;
    bytes_t expected;
    logic [31:0] time_us, base;
    logic [7:0] epoch;
    logic [47:0] server_mac;
    logic [31:0] server_ip;
    bit retx;
    int index = -1;
    if (frame.size() < HEADER_BYTES) begin
      fail($sformatf("data frame of %0d bytes", frame.size()));
      return;
    end
    retx = frame[43][4];
    if (retx) begin
      foreach (retx_entries[i]) if (index < 0 && !retx_entries[i].sent) index = i;
      if (index < 0) begin
        fail("retransmission with none expected");
        return;
      end
      f = retx_entries[index];
    end else begin
      if (new_expected.size() == 0) begin
        fail("new frame with none expected");
        return;
      end
      f = new_expected.pop_front();
    end
    if (arms.size() == 0) begin
      fail($sformatf("frame %0d sent without an arm", f.id));
      return;
    end
    arm = arms.pop_front();
    time_us = get32(frame, 42 + 24);
    base = get32(frame, 42 + 12);
    epoch = frame[42+3];

    // arm and insertion
    if (arm.cycle >= start) fail($sformatf("frame %0d started before its arm was taken", f.id));
    if (arm.slot != f.slot || arm.dest != f.dest || arm.pos != f.pos ||
        arm.retries != f.retries || arm.epoch != epoch)
      fail($sformatf(
           "frame %0d arm slot %0d dest %0d pos %0d retries %0d epoch %0d",
           f.id,
           arm.slot,
           arm.dest,
           arm.pos,
           arm.retries,
           arm.epoch
           ));
    begin
      logic [47:0] mac;
      sent_t record;
      for (int i = 0; i < 6; i++) mac[47-8*i-:8] = frame[i];
      server_ip = get32(frame, 30);
      if (mac[47:32] != {8'h02, 8'(f.dest)}) fail($sformatf("frame %0d server MAC %h", f.id, mac));
      if (!sampled_paired(
              f.dest, f.offer_cycle, arm.cycle, epoch, server_ip, mac[31:0], time_us, base
          ))
        fail($sformatf(
             "frame %0d epoch %0d with IP %h MAC %h, time %0d base %h not seen in [%0d, %0d]",
             f.id,
             epoch,
             server_ip,
             mac,
             time_us,
             base,
             f.offer_cycle,
             arm.cycle
             ));
      server_mac = mac;
      // Frames leave in issue order, so a destination's epochs never step back.
      if (epoch_seen[f.dest] && epoch - last_epoch_sent[f.dest] >= 8'd128)
        fail($sformatf(
             "frame %0d of destination %0d sent under epoch %0d after epoch %0d",
             f.id,
             f.dest,
             epoch,
             last_epoch_sent[f.dest]
             ));
      epoch_seen[f.dest] = 1;
      last_epoch_sent[f.dest] = epoch;
      record.dest = f.dest;
      record.offer_cycle = f.offer_cycle;
      record.start_cycle = start;
      record.end_cycle = finish;
      record.epoch = epoch;
      record.ip = server_ip;
      record.mac = mac;
      sent_log.push_back(record);
    end
    if (retx && epoch != f.epoch)
      fail($sformatf(
           "retransmission %0d sent under epoch %0d, popped under %0d", f.id, epoch, f.epoch));

    // every byte
    expected = expected_frame(
        f,
        cfg_port_mac,
        cfg_port_ip,
        cfg_local_udp_port,
        server_mac,
        server_ip,
        row_udp[f.dest],
        time_us,
        base,
        epoch,
        ident_model
    );
    ident_model++;
    if (expected.size() != frame.size()) begin
      fail($sformatf("frame %0d length %0d, expected %0d", f.id, frame.size(), expected.size()));
    end else begin
      foreach (frame[i]) begin
        if (frame[i] != expected[i]) begin
          fail($sformatf(
               "frame %0d (payload %0d) byte %0d is %h, expected %h",
               f.id,
               f.length,
               i,
               frame[i],
               expected[i]
               ));
          break;
        end
      end
    end
    if (!ip_checksum_good(frame)) fail($sformatf("frame %0d IPv4 checksum", f.id));
    if (!udp_checksum_good(frame)) fail($sformatf("frame %0d UDP checksum", f.id));

    f.sent = 1;
    f.arm_cycle = arm.cycle;
    f.end_cycle = finish;
    sent_stats.push_back(f);
    if (!retx) new_sent.push_back(f);
    data_start_cycles.push_back(start);
    if (start - f.offer_cycle < latency_min || latency_min < 0) latency_min = start - f.offer_cycle;
    if (measure_rate && rate_first >= 0 && arm.cycle > rate_first) begin
      if (start - arm.cycle < arm_lead_min || arm_lead_min < 0) arm_lead_min = start - arm.cycle;
      if (start - arm.cycle > arm_lead_max) arm_lead_max = start - arm.cycle;
    end
    if (measure_share) begin
      if (retx) share_retx_bytes += f.length + WIRE_OVERHEAD;
      else share_new_bytes += f.length + WIRE_OVERHEAD;
    end
    if (retx) begin
      frames_retx++;
      retx_start_last = start;
    end else begin
      frames_new++;
    end
  endtask

  task automatic finish_frame(longint finish);
    pcap.write(rx_bytes, cycle);
    if (rx_bytes.size() >= 14 && get16(rx_bytes, 12) == 16'h0806) check_control(rx_bytes, rx_start);
    else check_data(rx_bytes, rx_start, finish);
    rx_bytes.delete();
  endtask

  // OBSERVE
  // Handshakes and pulses of the cycle that ends at this edge.
  task automatic observe();
    bit frame_end_now;
    // queued frames per destination, as counted up to the previous edge
    if (!rst) begin
      queued_checks++;
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (m_dest_queued[d] != (queued_count[d] != 0))
          fail($sformatf(
               "dest %0d queued %0b with %0d frames between descriptor and drop",
               d,
               m_dest_queued[d],
               queued_count[d]
               ));
      end
    end

    // new-frame writer
    if (s_new_data_valid && s_new_data_ready) new_word_index++;
    if (s_new_desc_valid && s_new_desc_ready) begin
      queued_count[new_current.dest]++;
      new_current.offer_cycle = cycle;
      new_expected.push_back(new_current);
      credit_expected.push_back(new_current);
      new_current = null;
    end
    if (credit_mode && !rst && ((s_new_data_valid && !s_new_data_ready) ||
                                (s_new_desc_valid && !s_new_desc_ready)))
      fail("new-frame queue not ready while the writer is within its credit");

    // retransmit queue
    if (s_retx_desc_valid && s_retx_desc_ready) begin
      builder_frame f = retx_desc_queue.pop_front();
      f.offer_cycle = cycle;
      retx_entries.push_back(f);
      queued_count[f.dest]++;
    end
    if (s_retx_data_valid && s_retx_data_ready) void'(retx_word_queue.pop_front());

    // control writer
    if (s_ctl_tvalid && s_ctl_tready) begin
      ctl_beat_index++;
      if (s_ctl_tlast) begin
        ctl_expected.push_back(ctl_current);
        ctl_done_cycles.push_back(cycle);
        ctl_busy = 0;
      end
    end

    // first cycle after reset
    if (first_cycle_check) begin
      first_cycle_check = 0;
      first_cycle_checks++;
      if (!(s_new_data_valid && s_new_data_ready))
        fail("new-frame word not taken in the first cycle after reset");
      if (!(s_retx_desc_valid && s_retx_desc_ready))
        fail("retransmission not taken in the first cycle after reset");
      if (!(s_ctl_tvalid && s_ctl_tready))
        fail("control beat not taken in the first cycle after reset");
    end

    // MAC sink
    if (measure_rate && m_mac_tx_tvalid && m_mac_tx_tready) begin
      if (rate_first < 0) rate_first = cycle;
      rate_last = cycle;
    end
    if (measure_rate && rate_first >= 0 && !m_mac_tx_tvalid && oldest_waiting() <= cycle - WAIT_BOUND)
      builder_idle++;
    frame_end_now = 0;
    if (m_mac_tx_tvalid && m_mac_tx_tready) begin
      if (measure_rate) rate_beats++;
      if (rx_bytes.size() == 0) rx_start = cycle;
      for (int i = 0; i < 8; i++) if (m_mac_tx_tkeep[i]) rx_bytes.push_back(m_mac_tx_tdata[8*i+:8]);
      if (m_mac_tx_tlast) begin
        finish_frame(cycle);
        frame_end_now = 1;
      end
    end

    // resend probe, after this cycle's beat
    if (probe_armed && s_retx_desc_valid) begin
      probe_armed  = 0;
      probe_offer  = cycle;
      probe_credit = dut.retx_credit;
      if (frame_end_now) begin
        probe_left = 0;
        probe_end  = cycle;
      end else begin
        probe_left = LATENCY_FRAME_BEATS - rx_bytes.size() / 8;
        probe_wait_end = 1;
      end
    end else if (probe_wait_end && frame_end_now) begin
      probe_end = cycle;
      probe_wait_end = 0;
    end
    if (!rst && dut.headers.withdraw) withdraws++;

    // arms
    if (m_arm_valid && m_arm_ready) begin
      arm_t arm;
      arm.cycle = cycle;
      arm.slot = m_arm_slot;
      arm.dest = m_arm_dest;
      arm.pos = m_arm_pos;
      arm.epoch = m_arm_epoch;
      arm.retries = m_arm_retries;
      arms.push_back(arm);
    end

    // queue credits
    if (m_queue_credit_valid) begin
      if (credit_expected.size() == 0) begin
        fail("queue credit with no frame taken");
      end else begin
        builder_frame f = credit_expected.pop_front();
        if (m_queue_credit_words != f.words() + 1)
          fail(
              $sformatf(
              "credit of %0d words for frame %0d of %0d bytes", m_queue_credit_words, f.id, f.length
              ));
        free_words += f.words() + 1;
        free_frames++;
      end
    end

    // frame statistics and retransmission pulses
    if (m_stat_frame) begin
      if (sent_stats.size() == 0) begin
        fail("frame pulse with no frame sent");
      end else begin
        builder_frame f = sent_stats.pop_front();
        if (m_stat_dest != f.dest || m_stat_bytes != f.length || m_stat_retx != f.retx)
          fail($sformatf(
               "frame pulse dest %0d bytes %0d retx %0d for frame %0d",
               m_stat_dest,
               m_stat_bytes,
               m_stat_retx,
               f.id
               ));
        if (m_retx_sent_valid != f.retx ||
            (f.retx && (m_retx_sent_dest != f.dest || m_retx_sent_length != f.length)))
          fail($sformatf("retransmission pulse wrong for frame %0d", f.id));
      end
    end else if (m_stat_retx || m_retx_sent_valid) begin
      fail("retransmission pulse without a frame pulse");
    end

    // read drops: every data frame after its arm and last beat, and every discarded
    // retransmission or new frame, found by slot
    if (m_read_drop_valid) begin
      int index = -1;
      builder_frame f;
      foreach (new_sent[i]) if (index < 0 && new_sent[i].slot == m_read_drop_slot) index = i;
      if (index >= 0) begin
        f = new_sent[index];
        new_sent.delete(index);
        if (cycle <= f.arm_cycle || cycle <= f.end_cycle)
          fail($sformatf("read drop of new frame %0d before its arm or its last beat", f.id));
      end else begin
        foreach (new_expected[i])
        if (index < 0 && new_expected[i].slot == m_read_drop_slot) index = i;
      end
      if (index >= 0 && f == null) begin
        f = new_expected[index];
        new_expected.delete(index);
        if (!ended_during(f.dest, f.offer_cycle, cycle))
          fail($sformatf("new frame %0d discarded, its destination was never stopped", f.id));
        ended_drops++;
      end else if (index < 0) begin
        foreach (retx_entries[i])
        if (index < 0 && retx_entries[i].slot == m_read_drop_slot) index = i;
        if (index < 0) begin
          fail($sformatf("read drop of slot %0d, which no frame holds", m_read_drop_slot));
        end else begin
          f = retx_entries[index];
          retx_entries.delete(index);
          if (f.sent) begin
            if (cycle <= f.arm_cycle || cycle <= f.end_cycle)
              fail($sformatf("read drop of frame %0d before its arm or its last beat", f.id));
          end else begin
            if (!epoch_differed(
                    f.dest, f.offer_cycle, cycle, f.epoch
                ) && !base_passed(
                    f.dest, f.offer_cycle, cycle, f.seq
                )) begin
              if (!ended_during(f.dest, f.offer_cycle, cycle))
                fail($sformatf(
                     "retransmission %0d of the current epoch %0d at or after base discarded",
                     f.id,
                     f.epoch
                     ));
              ended_retx_drops++;
            end
            discards++;
          end
        end
      end
      if (index >= 0) begin
        queued_count[f.dest]--;
        held[f.dest]--;
      end
    end

    // idle wire while a new frame waits whole in the builder, during the discard phase
    if (measure_discard && !m_mac_tx_tvalid && rx_bytes.size() == 0 && new_expected.size() > 0 &&
        new_expected[0].offer_cycle <= cycle - WAIT_BOUND)
      discard_idle++;
  endtask

  // DRIVE
  // Every input is assigned once per edge.
  task automatic drive(bit rst_next);
    logic new_data_valid, new_desc_valid, retx_desc_valid, retx_data_valid, ctl_valid;
    logic [255:0] new_data, new_desc, retx_desc, retx_data;
    logic new_last, retx_last, ctl_last;
    logic [63:0] ctl_data;
    logic [7:0] ctl_keep;
    bit new_held = s_new_data_valid && !s_new_data_ready;
    bit desc_held = s_new_desc_valid && !s_new_desc_ready;
    bit retx_desc_held = s_retx_desc_valid && !s_retx_desc_ready;
    bit retx_data_held = s_retx_data_valid && !s_retx_data_ready;
    bit ctl_held = s_ctl_tvalid && !s_ctl_tready;

    new_data_valid = 0;
    new_desc_valid = 0;
    new_data = s_new_data;
    new_last = s_new_data_last;
    new_desc = s_new_desc;
    retx_desc_valid = 0;
    retx_data_valid = 0;
    retx_desc = s_retx_desc;
    retx_data = s_retx_data;
    retx_last = s_retx_data_last;
    ctl_valid = 0;
    ctl_data = s_ctl_tdata;
    ctl_keep = s_ctl_tkeep;
    ctl_last = s_ctl_tlast;

    if (!rst_next) begin
      // The scheduler cuts no frame of a stopped destination, and the pump pops none.
      while (!cut_ended && gen_new.size() > 0 && is_ended(
          state_now[gen_new[0].dest]
      )) begin
        void'(gen_new.pop_front());
        unscheduled++;
      end
      while (!cut_ended && gen_retx.size() > 0 && is_ended(
          state_now[gen_retx[0].dest]
      )) begin
        void'(gen_retx.pop_front());
        unscheduled++;
      end

      // new frames, words then descriptor, within the scheduler's credit
      if (new_current == null && gen_new.size() > 0 &&
          (!credit_mode || (free_words >= gen_new[0].words() + 1 && free_frames > 0))) begin
        new_current = gen_new.pop_front();
        held[new_current.dest]++;
        new_word_index = 0;
        free_words -= new_current.words() + 1;
        free_frames--;
      end
      if (new_current != null) begin
        if (new_word_index < new_current.words()) begin
          new_data_valid = new_held || !chance(new_gap_percent);
          new_data = new_current.word(new_word_index);
          new_last = new_word_index == new_current.words() - 1;
        end else begin
          new_desc_valid = desc_held || !chance(new_gap_percent);
          new_desc = new_current.meta();
        end
      end

      // retransmit queue of the memory interface
      if (gen_retx.size() > 0 && retx_desc_queue.size() < retx_queue_limit) begin
        builder_frame f = gen_retx.pop_front();
        f.epoch = chance(stale_percent) ? epoch_now[f.dest] - 8'd1 : epoch_now[f.dest];
        held[f.dest]++;
        retx_desc_queue.push_back(f);
        for (int w = 0; w < f.words(); w++) begin
          word_t word;
          word.data = f.word(w);
          word.last = w == f.words() - 1;
          retx_word_queue.push_back(word);
        end
      end
      if (retx_desc_queue.size() > 0) begin
        retx_desc_valid = retx_desc_held ||
            (!chance(retx_gap_percent) && !chance(retx_desc_gap_percent));
        retx_desc = retx_desc_queue[0].meta();
      end
      if (retx_word_queue.size() > 0) begin
        retx_data_valid = retx_data_held || !chance(retx_gap_percent);
        retx_data = retx_word_queue[0].data;
        retx_last = retx_word_queue[0].last;
      end

      // control frames
      if (!ctl_busy && gen_ctl.size() > 0) begin
        ctl_current = gen_ctl.pop_front();
        ctl_busy = 1;
        ctl_beat_index = 0;
      end
      if (ctl_busy) begin
        int beats = (ctl_current.size() + 7) / 8;
        ctl_valid = ctl_held || !chance(ctl_gap_percent);
        ctl_data  = '0;
        ctl_keep  = '0;
        for (int i = 0; i < 8; i++) begin
          if (8 * ctl_beat_index + i < ctl_current.size()) begin
            ctl_data[8*i+:8] = ctl_current[8*ctl_beat_index+i];
            ctl_keep[i] = 1;
          end
        end
        ctl_last = ctl_beat_index == beats - 1;
      end
    end

    s_new_data_valid <= new_data_valid;
    s_new_data <= new_data;
    s_new_data_last <= new_last;
    s_new_desc_valid <= new_desc_valid;
    s_new_desc <= new_desc;
    s_retx_desc_valid <= retx_desc_valid;
    s_retx_desc <= retx_desc;
    s_retx_data_valid <= retx_data_valid;
    s_retx_data <= retx_data;
    s_retx_data_last <= retx_last;
    s_ctl_tvalid <= ctl_valid;
    s_ctl_tdata <= ctl_data;
    s_ctl_tkeep <= ctl_keep;
    s_ctl_tlast <= ctl_last;
    if (mac_10g) begin
      mac_phase += MAC_10G_STEP;
      m_mac_tx_tready <= mac_phase >= MAC_10G_PERIOD;
      if (mac_phase >= MAC_10G_PERIOD) mac_phase -= MAC_10G_PERIOD;
    end else begin
      m_mac_tx_tready <= chance(mac_ready_percent);
    end
    m_arm_ready <= chance(arm_ready_percent);
  endtask

  // ENVIRONMENT
  // Time, base and epoch of the window tracker, and destination row writes.
  int time_count = 0;

  function automatic void set_state(ref logic [NUM_DESTS*3-1:0] state_vector, input int dest,
                                    input logic [2:0] state);
    change_t change;
    change.cycle = cycle + 1;
    change.value = {29'd0, state};
    state_now[dest] = state;
    state_vector[3*dest+:3] = state;
    state_history[dest].push_back(change);
  endfunction

  task automatic drive_environment();
    logic [NUM_DESTS*32-1:0] base_vector = s_dest_base;
    logic [NUM_DESTS*8-1:0] epoch_vector = s_dest_epoch;
    logic [NUM_DESTS*3-1:0] state_vector = s_dest_state;
    logic [31:0] time_next = s_time_us;
    change_t change;
    change.cycle = cycle + 1;

    time_count++;
    if (time_count >= time_period) begin
      time_count = 0;
      time_next = s_time_us + 1;
      change.value = time_next;
      time_history.push_back(change);
    end
    if (rand_range(0, 999) < base_change_per_mille) begin
      int dest = rand_range(0, NUM_DESTS - 1);
      base_now[dest] = rand32();
      base_vector[32*dest+:32] = base_now[dest];
      change.value = base_now[dest];
      base_history[dest].push_back(change);
    end
    if (rand_range(0, 9999) < epoch_change_per_10k)
      epoch_bumps.push_back(rand_range(0, NUM_DESTS - 1));
    if (epoch_bumps.size() > 0) begin
      int dest = epoch_bumps.pop_front();
      epoch_now[dest] = epoch_now[dest] + 8'd1;
      epoch_vector[8*dest+:8] = epoch_now[dest];
      change.value = {24'd0, epoch_now[dest]};
      epoch_history[dest].push_back(change);
    end
    // SESSIONS
    // A stop makes a destination DRAINING, and it becomes DISABLED once it holds no frame. A
    // start, from DISABLED only, changes state, epoch and base in the same cycle, like the
    // window. The new base lies more than a window behind the old one, so a resend of the old
    // session is never behind it. The other states change without touching epoch or base.
    for (int d = 0; d < NUM_DESTS; d++) begin
      if (state_now[d] == STATE_DRAINING && held[d] == 0)
        set_state(state_vector, d, STATE_DISABLED);
    end
    if (rand_range(0, 9999) < session_change_per_10k) begin
      int dest = rand_range(0, NUM_DESTS - 1);
      if (!is_ended(state_now[dest])) begin
        session_stops.push_back(dest);
        auto_restart[dest] = 1;
      end
    end
    if (session_stops.size() > 0) begin
      int dest = session_stops.pop_front();
      if (!is_ended(state_now[dest])) begin
        set_state(state_vector, dest, STATE_DRAINING);
        stops++;
      end
    end
    for (int d = 0; d < NUM_DESTS; d++) begin
      if (state_now[d] == STATE_DISABLED && auto_restart[d] && chance(5)) begin
        auto_restart[d] = 0;
        session_starts.push_back(d);
      end
    end
    if (session_starts.size() > 0 && state_now[session_starts[0]] == STATE_DISABLED) begin
      int dest = session_starts.pop_front();
      set_state(state_vector, dest, STATE_ACTIVE);
      epoch_now[dest] = epoch_now[dest] + 8'd1;
      epoch_vector[8*dest+:8] = epoch_now[dest];
      change.value = {24'd0, epoch_now[dest]};
      epoch_history[dest].push_back(change);
      base_now[dest] = base_now[dest] - 32'(rand_range(4096, 65535));
      base_vector[32*dest+:32] = base_now[dest];
      change.value = base_now[dest];
      base_history[dest].push_back(change);
    end
    if (rand_range(0, 9999) < state_change_per_10k) begin
      state_move_t move;
      move.dest  = rand_range(0, NUM_DESTS - 1);
      move.state = 3'(rand_range(int'(STATE_ACTIVE), int'(STATE_HALTED)));
      state_moves.push_back(move);
    end
    if (state_moves.size() > 0) begin
      state_move_t move = state_moves.pop_front();
      if (!is_ended(state_now[move.dest])) set_state(state_vector, move.dest, move.state);
    end
    s_time_us <= time_next;
    s_dest_base <= base_vector;
    s_dest_epoch <= epoch_vector;
    s_dest_state <= state_vector;

    // Row writes, at most one per cycle: the SERVER address goes to the entry of the row's
    // parity and, unless the write restarts the destination, a valid STANDBY to the other.
    if (row_writes.size() > 0) begin
      row_write_t row = row_writes.pop_front();
      change_t entry_change;
      entry_change.cycle = cycle + 2;
      cfg_dest_we <= 1;
      cfg_dest_index <= 5'(row.dest);
      cfg_dest_server_ip <= row.server_ip;
      cfg_dest_server_udp <= row_udp[row.dest];
      cfg_dest_standby_ip <= row.standby_ip;
      cfg_dest_standby_valid <= row.standby_valid;
      cfg_dest_restart <= row.restart;
      cfg_dest_server_parity <= row.parity;
      entry_ip_now[row.dest][row.parity] = row.server_ip;
      entry_change.value = row.server_ip;
      ip_history[row.dest][row.parity].push_back(entry_change);
      if (!row.restart && row.standby_valid) begin
        entry_ip_now[row.dest][!row.parity] = row.standby_ip;
        entry_change.value = row.standby_ip;
        ip_history[row.dest][!row.parity].push_back(entry_change);
      end
    end else begin
      cfg_dest_we <= 0;
    end

    // MAC updates, one at a time, matched by IP against the entries as written so far
    if (rand_range(0, 999) < mac_change_per_mille) begin
      mac_write_t update;
      update.dest = rand_range(0, NUM_DESTS - 1);
      update.ip = row_ip[update.dest];
      update.mac_low = rand32();
      mac_writes.push_back(update);
      mac_changes++;
    end
    if (mac_writes.size() > 0) begin
      mac_write_t update = mac_writes.pop_front();
      change_t entry_change;
      entry_change.cycle = cycle + 3;
      entry_change.value = update.mac_low;
      s_mac_update_valid <= 1;
      s_mac_update_dest  <= 5'(update.dest);
      s_mac_update_ip    <= update.ip;
      s_mac_update_mac   <= {8'h02, 8'(update.dest), update.mac_low};
      for (int e = 0; e < 2; e++) begin
        if (entry_ip_now[update.dest][e] == update.ip) begin
          entry_mac_now[update.dest][e] = update.mac_low;
          mac_history[update.dest][e].push_back(entry_change);
        end
      end
    end else begin
      s_mac_update_valid <= 0;
    end
  endtask

  // CYCLE PROCESS
  always @(posedge clk) begin
    bit rst_next;
    cycle++;
    observe();
    rst_next = reset_cycles_left > 0;
    if (reset_cycles_left > 0) reset_cycles_left--;
    if (rst_next && !rst) flush();
    if (!rst_next && rst)
      first_cycle_check = gen_new.size() > 0 && gen_retx.size() > 0 && gen_ctl.size() > 0;
    drive(rst_next);
    drive_environment();
    rst <= rst_next;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST builder FAIL watchdog after %0d cycles in %s", cycle, phase);
      $finish;
    end
  end

  // PHASE HELPERS
  function automatic bit idle();
    return gen_new.size() == 0 && new_current == null && gen_retx.size() == 0 &&
        retx_desc_queue.size() == 0 && retx_word_queue.size() == 0 && gen_ctl.size() == 0 &&
        !ctl_busy && new_expected.size() == 0 && credit_expected.size() == 0 &&
        retx_entries.size() == 0 && ctl_expected.size() == 0 && sent_stats.size() == 0 &&
        arms.size() == 0 && rx_bytes.size() == 0;
  endfunction

  task automatic drain();
    longint limit = cycle + DRAIN_CYCLES;
    while (!idle() && cycle < limit) @(posedge clk);
    if (!idle())
      fail($sformatf(
           "not drained: %0d new, %0d retransmissions, %0d control, %0d credits, %0d arms left",
           new_expected.size() + gen_new.size(),
           retx_entries.size() + gen_retx.size(),
           ctl_expected.size() + gen_ctl.size(),
           credit_expected.size(),
           arms.size()
           ));
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic calm();
    mac_ready_percent = 100;
    arm_ready_percent = 100;
    new_gap_percent = 0;
    retx_gap_percent = 0;
    retx_desc_gap_percent = 0;
    ctl_gap_percent = 0;
    mac_10g = 0;
    credit_mode = 1;
    time_period = 7;
    base_change_per_mille = 0;
    epoch_change_per_10k = 0;
    session_change_per_10k = 0;
    state_change_per_10k = 0;
    cut_ended = 0;
    stale_percent = 0;
    mac_change_per_mille = 0;
  endtask

  // Sends back-to-back traffic with the MAC always ready and counts idle cycles on the wire.
  // With a descriptor gap the retransmissions are offered at random cycles, so many come while
  // a new frame is chosen and make it yield.
  task automatic rate_case(string name, int mode, bit every_cycle, int desc_gap = 0);
    real ratio;
    int  withdraws_before = withdraws;
    phase = name;
    calm();
    rate_phase = 1;
    cfg_port_retx_share = 8'd64;
    retx_desc_gap_percent = desc_gap;
    mac_ready_percent = 0;
    queue_new(150, mode);
    queue_retx(40, mode);
    repeat (3) gen_ctl.push_back(make_control());
    queue_new(100, 0);
    queue_retx(20, 0);
    repeat (2) gen_ctl.push_back(make_control());
    queue_new(60, mode);
    wait_cycles(300);
    mac_ready_percent = 100;
    measure_rate = 1;
    rate_first = -1;
    rate_beats = 0;
    builder_idle = 0;
    arm_lead_min = -1;
    arm_lead_max = 0;
    while (!idle()) @(posedge clk);
    measure_rate = 0;
    rate_phase   = 0;
    drain();
    ratio = real'(rate_beats) / real'(rate_last - rate_first + 1);
    $display(
        "INFO %s: %0d beats in %0d cycles from first to last beat, %0.4f beats per cycle, %0d idle cycles with a frame waiting",
        name, rate_beats, rate_last - rate_first + 1, ratio, builder_idle);
    $display("INFO %s: arm taken %0d to %0d cycles before the first beat", name, arm_lead_min,
             arm_lead_max);
    $display("INFO %s: %0d chosen new frames yielded to a retransmission", name,
             withdraws - withdraws_before);
    if (desc_gap > 0 && withdraws == withdraws_before)
      fail("no chosen new frame yielded to a retransmission");
    if (every_cycle && rate_beats != rate_last - rate_first + 1)
      fail($sformatf(
           "%0d idle cycles with the MAC always ready", rate_last - rate_first + 1 - rate_beats));
    if (builder_idle != 0) fail($sformatf("%0d idle cycles while a frame waited", builder_idle));
  endtask

  // Old-epoch retransmissions of maximum size are discarded while 1,400-byte new frames wait,
  // and the wire must not idle for them.
  task automatic discard_case();
    int discards_before = discards;
    phase = "discard beside new frames";
    calm();
    cfg_port_retx_share = 8'd255;
    stale_percent = 100;
    mac_ready_percent = 0;
    queue_new(60, 2);
    for (int i = 0; i < 20; i++) gen_retx.push_back(make_frame(1, MAX_PAYLOAD));
    wait_cycles(300);
    mac_ready_percent = 100;
    discard_idle = 0;
    measure_discard = 1;
    while (gen_retx.size() > 0 || retx_desc_queue.size() > 0 || retx_entries.size() > 0)
      @(posedge clk);
    measure_discard = 0;
    drain();
    $display("INFO %s: %0d frames discarded, %0d idle cycles while a new frame waited", phase,
             discards - discards_before, discard_idle);
    if (discards - discards_before != 20)
      fail($sformatf("%0d of 20 stale retransmissions discarded", discards - discards_before));
    if (discard_idle != 0) fail($sformatf("%0d idle cycles for 20 discards", discard_idle));
    cfg_port_retx_share = 8'd64;
  endtask

  // Measures the retransmit share with both queues backlogged and the MAC always ready.
  task automatic share_case(int share, bit rate_25g, int us);
    longint window;
    real expected, measured, tolerance;
    phase = $sformatf("share %0d at %s", share, rate_25g ? "25G" : "10G");
    calm();
    rate_phase = 1;
    time_period = CYCLES_PER_US;
    cfg_port_retx_share = 8'(share);
    cfg_port_rate_25g = rate_25g;
    queue_new(20, 2);
    wait_cycles(400);
    queue_retx((us * RATE_25G * share / 256) / 1400 + 8, 2);
    queue_new((us * 4400) / 1500 + 20, 2);
    wait_cycles(5 * CYCLES_PER_US);
    share_retx_bytes = 0;
    share_new_bytes = 0;
    measure_share = 1;
    window = cycle;
    wait_cycles(us * CYCLES_PER_US);
    measure_share = 0;
    window = cycle - window;
    if (gen_new.size() == 0) fail("new frames ran out during the share window");
    expected = real'(share) * (rate_25g ? RATE_25G : RATE_10G) / 256.0 * real'(window) /
        CYCLES_PER_US;
    measured = real'(share_retx_bytes);
    tolerance = SHARE_CAP + 1400 + WIRE_OVERHEAD;
    $display("INFO %s: %0d retransmitted and %0d new wire bytes in %0d cycles, %0.0f expected",
             phase, share_retx_bytes, share_new_bytes, window, expected);
    if (measured > expected + tolerance || (share > 0 && measured < expected - tolerance))
      fail($sformatf(
           "retransmitted %0.0f wire bytes against %0.0f +- %0.0f", measured, expected, tolerance));
    gen_new.delete();
    drain();
  endtask

  // RETRANSMIT LATENCY
  // New 1,400-byte frames are backlogged on a port taking beats at the 10 Gb/s duty, and one
  // resend at a time is offered with the share bucket full, at many points of the frame on the
  // wire. The resend must start right after that frame, or after one more frame when the next
  // one was already launched (bounds at the top of this file).
  task automatic latency_case();
    int targets[$];
    int direct = 0, follow = 0;
    longint direct_max = 0, follow_max = 0;
    phase = "retransmit latency at 10G";
    calm();
    rate_phase = 1;
    mac_10g = 1;
    time_period = CYCLES_PER_US;
    cfg_port_rate_25g = 0;
    cfg_port_retx_share = 8'd255;
    for (int left = 0; left <= 20; left++) targets.push_back(left);
    for (int left = 24; left < LATENCY_FRAME_BEATS; left += 8) targets.push_back(left);
    queue_new(16, 2);
    foreach (targets[t]) begin
      int taken = LATENCY_FRAME_BEATS - targets[t];
      longint first_beat;
      int retx_before = frames_retx;
      while (gen_new.size() < 8) queue_new(8, 2);
      // the resend goes when the frame on the wire has about targets[t] beats left
      if (taken >= LATENCY_FRAME_BEATS) begin
        while (rx_bytes.size() < 8 * (LATENCY_FRAME_BEATS - 1)) @(posedge clk);
        while (rx_bytes.size() != 0) @(posedge clk);
      end else begin
        while (rx_bytes.size() == 0 || rx_bytes.size() > 8 * taken) @(posedge clk);
        while (rx_bytes.size() != 0 && rx_bytes.size() < 8 * taken) @(posedge clk);
      end
      wait_cycles(rand_range(0, 3));
      queue_retx(1, 2);
      probe_armed = 1;
      while (frames_retx == retx_before) @(posedge clk);
      first_beat = retx_start_last;
      if (!probe_credit) fail($sformatf("resend %0d offered without share credit", t));
      if (probe_left > LATENCY_COMMIT_BEATS) begin
        direct++;
        if (first_beat - probe_end > direct_max) direct_max = first_beat - probe_end;
        if (first_beat > probe_end + LATENCY_DIRECT_CYCLES)
          fail($sformatf(
               "resend offered with %0d beats left started %0d cycles after that frame, bound %0d",
               probe_left,
               first_beat - probe_end,
               LATENCY_DIRECT_CYCLES
               ));
      end else begin
        follow++;
        if (first_beat - probe_end > follow_max) follow_max = first_beat - probe_end;
        if (first_beat > probe_end + LATENCY_FOLLOW_CYCLES)
          fail($sformatf(
               "resend offered with %0d beats left started %0d cycles after that frame, bound %0d",
               probe_left,
               first_beat - probe_end,
               LATENCY_FOLLOW_CYCLES
               ));
      end
    end
    drain();
    $display(
        "INFO %s: %0d resends offered with over %0d beats left started at most %0d cycles after the frame on the wire (bound %0d), %0d others at most %0d (bound %0d)",
        phase, direct, LATENCY_COMMIT_BEATS, direct_max, LATENCY_DIRECT_CYCLES, follow, follow_max,
        LATENCY_FOLLOW_CYCLES);
    if (direct == 0 || follow == 0) fail("resends not offered on both sides of the launch point");
    rate_phase = 0;
    cfg_port_rate_25g = 1'b1;
    cfg_port_retx_share = 8'd64;
  endtask

  // ADDRESS HELPERS
  task automatic write_row(int dest, logic [31:0] server_ip, logic [31:0] standby_ip,
                           bit standby_valid, bit restart, bit parity);
    row_write_t row;
    row.dest = dest;
    row.server_ip = server_ip;
    row.standby_ip = standby_ip;
    row.standby_valid = standby_valid;
    row.restart = restart;
    row.parity = parity;
    row_writes.push_back(row);
  endtask

  function automatic logic [31:0] update_mac(int dest, logic [31:0] ip);
    mac_write_t update;
    update.dest = dest;
    update.ip = ip;
    update.mac_low = rand32();
    mac_writes.push_back(update);
    return update.mac_low;
  endfunction

  task automatic settle();
    while (row_writes.size() > 0 || mac_writes.size() > 0 || epoch_bumps.size() > 0 ||
           session_stops.size() > 0 || session_starts.size() > 0 || state_moves.size() > 0)
      @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic bump_epoch(int dest);
    epoch_bumps.push_back(dest);
    settle();
  endtask

  task automatic send_to(int dest, int count);
    force_dest = dest;
    queue_new(count, 2);
    force_dest = -1;
  endtask

  // Frames of the destination offered from `since` and sent under `epoch` must carry the
  // address pair given; `count` tells how many there were.
  task automatic check_pair(int dest, longint since, logic [7:0] epoch, logic [31:0] ip,
                            logic [31:0] mac_low, output int count);
    count = 0;
    foreach (sent_log[i]) begin
      if (sent_log[i].dest != dest || sent_log[i].offer_cycle < since || sent_log[i].epoch != epoch)
        continue;
      count++;
      if (sent_log[i].ip != ip || sent_log[i].mac[31:0] != mac_low)
        fail($sformatf(
             "destination %0d epoch %0d sent to IP %h MAC %h, expected %h and %h",
             dest,
             epoch,
             sent_log[i].ip,
             sent_log[i].mac,
             ip,
             mac_low
             ));
    end
  endtask

  // Every frame of the destination offered from `since` is sent under `epoch` to the pair given.
  task automatic expect_all(int dest, longint since, logic [7:0] epoch, logic [31:0] ip,
                            logic [31:0] mac_low, int count);
    int total = 0;
    int paired;
    foreach (sent_log[i]) if (sent_log[i].dest == dest && sent_log[i].offer_cycle >= since) total++;
    check_pair(dest, since, epoch, ip, mac_low, paired);
    if (paired != count || total != count)
      fail($sformatf(
           "destination %0d: %0d frames since cycle %0d, %0d expected under epoch %0d",
           dest,
           total,
           since,
           count,
           epoch
           ));
  endtask

  // Puts both entries of a destination back to its server address.
  task automatic restore_rows(int dest);
    write_row(dest, row_ip[dest], row_ip[dest], 1, 0, epoch_now[dest][0]);
    void'(update_mac(dest, row_ip[dest]));
    settle();
  endtask

  // ADDRESS ENTRIES
  // A failover switches every later frame to the other entry in one step, rows load the
  // entries by their parity, a restart loads only the next entry, and MAC updates find their
  // entries by IP address.
  task automatic address_phase();
    localparam int FAILOVER_DEST = 5;
    localparam int PARITY_DEST = 6;
    localparam int RESTART_DEST = 7;
    localparam int MATCH_DEST = 8;
    logic [31:0] server, standby, other, next_server;
    logic [31:0] server_mac, standby_mac, other_mac, next_mac;
    logic [7:0] epoch;
    longint since, bump_at;
    int old_count, new_count, total;
    calm();

    phase   = "address: failover";
    server  = {8'd10, 8'd2, 8'(FAILOVER_DEST), 8'd1};
    standby = {8'd10, 8'd3, 8'(FAILOVER_DEST), 8'd1};
    other   = {8'd10, 8'd4, 8'(FAILOVER_DEST), 8'd1};
    epoch   = epoch_now[FAILOVER_DEST];
    write_row(FAILOVER_DEST, server, standby, 1, 0, epoch[0]);
    server_mac  = update_mac(FAILOVER_DEST, server);
    standby_mac = update_mac(FAILOVER_DEST, standby);
    other_mac   = update_mac(FAILOVER_DEST, other);
    settle();
    since = cycle;
    mac_ready_percent = 0;
    send_to(FAILOVER_DEST, 6);
    wait_cycles(400);
    bump_epoch(FAILOVER_DEST);
    bump_at = epoch_history[FAILOVER_DEST][$].cycle;
    send_to(FAILOVER_DEST, 6);
    wait_cycles(50);
    mac_ready_percent = 100;
    drain();
    check_pair(FAILOVER_DEST, since, epoch, server, server_mac, old_count);
    check_pair(FAILOVER_DEST, since, epoch + 8'd1, standby, standby_mac, new_count);
    total = 0;
    foreach (sent_log[i]) begin
      if (sent_log[i].dest != FAILOVER_DEST || sent_log[i].offer_cycle < since) continue;
      total++;
      if (sent_log[i].offer_cycle >= bump_at && sent_log[i].epoch != epoch + 8'd1)
        fail($sformatf("frame offered after the failover sent under epoch %0d", sent_log[i].epoch));
      if (sent_log[i].mac[31:0] == other_mac) fail("MAC of an address in neither entry used");
    end
    $display("INFO %s: %0d frames to the old server, %0d to the standby", phase, old_count,
             new_count);
    if (old_count < 1) fail("no frame already started kept the old address");
    if (new_count < 6 || total != 12)
      fail($sformatf("%0d of 12 frames sent, %0d to the standby", total, new_count));
    restore_rows(FAILOVER_DEST);

    phase   = "address: row parity";
    server  = {8'd10, 8'd2, 8'(PARITY_DEST), 8'd1};
    standby = {8'd10, 8'd3, 8'(PARITY_DEST), 8'd1};
    epoch   = epoch_now[PARITY_DEST];
    write_row(PARITY_DEST, server, standby, 1, 0, !epoch[0]);
    server_mac  = update_mac(PARITY_DEST, server);
    standby_mac = update_mac(PARITY_DEST, standby);
    settle();
    since = cycle;
    send_to(PARITY_DEST, 3);
    drain();
    expect_all(PARITY_DEST, since, epoch, standby, standby_mac, 3);
    bump_epoch(PARITY_DEST);
    since = cycle;
    send_to(PARITY_DEST, 3);
    drain();
    expect_all(PARITY_DEST, since, epoch + 8'd1, server, server_mac, 3);
    // a row of the current parity without a standby leaves the other entry as it was
    next_server = {8'd10, 8'd2, 8'(PARITY_DEST), 8'd2};
    write_row(PARITY_DEST, next_server, other, 0, 0, epoch_now[PARITY_DEST][0]);
    next_mac = update_mac(PARITY_DEST, next_server);
    settle();
    since = cycle;
    send_to(PARITY_DEST, 3);
    drain();
    expect_all(PARITY_DEST, since, epoch + 8'd1, next_server, next_mac, 3);
    bump_epoch(PARITY_DEST);
    since = cycle;
    send_to(PARITY_DEST, 3);
    drain();
    expect_all(PARITY_DEST, since, epoch + 8'd2, standby, standby_mac, 3);
    restore_rows(PARITY_DEST);

    phase = "address: restart";
    server = {8'd10, 8'd2, 8'(RESTART_DEST), 8'd1};
    standby = {8'd10, 8'd3, 8'(RESTART_DEST), 8'd1};
    next_server = {8'd10, 8'd5, 8'(RESTART_DEST), 8'd1};
    other = {8'd10, 8'd6, 8'(RESTART_DEST), 8'd1};
    epoch = epoch_now[RESTART_DEST];
    write_row(RESTART_DEST, server, standby, 1, 0, epoch[0]);
    server_mac  = update_mac(RESTART_DEST, server);
    standby_mac = update_mac(RESTART_DEST, standby);
    settle();
    write_row(RESTART_DEST, next_server, other, 1, 1, !epoch[0]);
    next_mac  = update_mac(RESTART_DEST, next_server);
    other_mac = update_mac(RESTART_DEST, other);
    settle();
    since = cycle;
    send_to(RESTART_DEST, 3);
    drain();
    expect_all(RESTART_DEST, since, epoch, server, server_mac, 3);
    bump_epoch(RESTART_DEST);
    since = cycle;
    send_to(RESTART_DEST, 3);
    drain();
    expect_all(RESTART_DEST, since, epoch + 8'd1, next_server, next_mac, 3);
    restore_rows(RESTART_DEST);

    phase   = "address: MAC by IP";
    server  = {8'd10, 8'd2, 8'(MATCH_DEST), 8'd1};
    standby = {8'd10, 8'd3, 8'(MATCH_DEST), 8'd1};
    other   = {8'd10, 8'd4, 8'(MATCH_DEST), 8'd1};
    epoch   = epoch_now[MATCH_DEST];
    write_row(MATCH_DEST, server, standby, 1, 0, epoch[0]);
    server_mac = update_mac(MATCH_DEST, server);
    settle();
    standby_mac = update_mac(MATCH_DEST, standby);
    settle();
    other_mac = update_mac(MATCH_DEST, other);
    settle();
    since = cycle;
    send_to(MATCH_DEST, 3);
    drain();
    expect_all(MATCH_DEST, since, epoch, server, server_mac, 3);
    bump_epoch(MATCH_DEST);
    since = cycle;
    send_to(MATCH_DEST, 3);
    drain();
    expect_all(MATCH_DEST, since, epoch + 8'd1, standby, standby_mac, 3);
    // a row write and an update in one cycle: the update finds the new address
    next_server = {8'd10, 8'd2, 8'(MATCH_DEST), 8'd2};
    write_row(MATCH_DEST, next_server, standby, 1, 0, epoch_now[MATCH_DEST][0]);
    next_mac = update_mac(MATCH_DEST, next_server);
    settle();
    since = cycle;
    send_to(MATCH_DEST, 3);
    drain();
    expect_all(MATCH_DEST, since, epoch + 8'd1, next_server, next_mac, 3);
    // one address in both entries: an update writes both
    write_row(MATCH_DEST, next_server, next_server, 1, 0, epoch_now[MATCH_DEST][0]);
    settle();
    next_mac = update_mac(MATCH_DEST, next_server);
    settle();
    bump_epoch(MATCH_DEST);
    since = cycle;
    send_to(MATCH_DEST, 3);
    drain();
    expect_all(MATCH_DEST, since, epoch + 8'd2, next_server, next_mac, 3);
    restore_rows(MATCH_DEST);
  endtask

  // QUEUED BIT
  // Two frames of one destination, the second behind the first on a stalled MAC: the bit is
  // low until the first descriptor is in, and high until the second frame has left. It is
  // sampled between edges, after the design and the frame count have both taken the edge.
  task automatic queued_phase();
    localparam int QUEUED_DEST = 9;
    int high_cycles = 0;
    phase = "queued bit across a frame";
    calm();
    mac_ready_percent = 0;
    send_to(QUEUED_DEST, 2);
    @(negedge clk);
    while (queued_count[QUEUED_DEST] == 0) begin
      if (m_dest_queued[QUEUED_DEST]) fail("queued before the descriptor was taken");
      @(negedge clk);
    end
    repeat (300) begin
      if (m_dest_queued[QUEUED_DEST]) high_cycles++;
      @(negedge clk);
    end
    mac_ready_percent = 100;
    while (queued_count[QUEUED_DEST] != 0) begin
      if (!m_dest_queued[QUEUED_DEST]) fail("queued bit low while a frame was in the builder");
      @(negedge clk);
    end
    if (m_dest_queued[QUEUED_DEST]) fail("queued bit high after both frames left");
    drain();
    if (high_cycles != 300) fail($sformatf("queued bit high %0d of 300 cycles", high_cycles));
  endtask

  // SESSION HELPERS
  task automatic stop_dest(int dest);
    session_stops.push_back(dest);
    settle();
  endtask

  // Waits for the drain of a stopped destination and starts its next session.
  task automatic start_dest(int dest);
    longint limit = cycle + DRAIN_CYCLES;
    while (state_now[dest] != STATE_DISABLED && cycle < limit) @(posedge clk);
    if (state_now[dest] != STATE_DISABLED) begin
      fail($sformatf("destination %0d not drained to DISABLED", dest));
      return;
    end
    session_starts.push_back(dest);
    settle();
  endtask

  task automatic move_state(int dest, logic [2:0] state);
    state_move_t move;
    move.dest  = dest;
    move.state = state;
    state_moves.push_back(move);
    settle();
  endtask

  // Frames of the destination offered in [from, to) that were sent, and how many of them
  // under `epoch`.
  task automatic count_sent(int dest, longint from, longint to, logic [7:0] epoch, output int total,
                            output int under_epoch);
    total = 0;
    under_epoch = 0;
    foreach (sent_log[i]) begin
      if (sent_log[i].dest != dest || sent_log[i].offer_cycle < from || sent_log[i].offer_cycle >= to)
        continue;
      total++;
      if (sent_log[i].epoch == epoch) under_epoch++;
    end
  endtask

  // ENDED SESSION
  // Frames of one destination, and two of another behind them, wait behind a stalled MAC when
  // the first destination stops: four of 1,400 bytes, and in a second round 24 of 64 bytes. The
  // frame on the wire leaves under the old epoch and the others are discarded with their slot
  // references. The destination stays DRAINING until the last of them is dropped, and two
  // frames of its next session leave under the new epoch. The idle wire between the frame on
  // the wire and the other destination's first frame is the cost of the discards.
  task automatic ended_session_phase();
    localparam int ENDED_DEST = 10;
    localparam int OTHER_DEST = 14;
    logic [7:0] epoch;
    longint since, start_at, wire_end, other_start;
    int count, length, drops_before;
    int old_count, old_epoch_count, new_count, new_epoch_count;
    for (int round = 0; round < 2; round++) begin
      count  = round == 0 ? 4 : 24;
      length = round == 0 ? 1400 : 64;
      phase  = $sformatf("frames of an ended session, %0d of %0d bytes", count, length);
      calm();
      drops_before = ended_drops;
      epoch = epoch_now[ENDED_DEST];
      mac_ready_percent = 0;
      since = cycle;
      force_dest = ENDED_DEST;
      repeat (count) gen_new.push_back(make_frame(0, length));
      force_dest = -1;
      send_to(OTHER_DEST, 2);
      wait_cycles(400);
      stop_dest(ENDED_DEST);
      wait_cycles(300);
      if (state_now[ENDED_DEST] != STATE_DRAINING)
        fail("destination drained while its frames were held");
      if (ended_drops != drops_before) fail("frame discarded while the MAC was stalled");
      mac_ready_percent = 100;
      start_dest(ENDED_DEST);
      start_at = state_history[ENDED_DEST][$].cycle;
      send_to(ENDED_DEST, 2);
      drain();
      count_sent(ENDED_DEST, since, start_at, epoch, old_count, old_epoch_count);
      count_sent(ENDED_DEST, start_at, cycle, epoch + 8'd1, new_count, new_epoch_count);
      wire_end = -1;
      other_start = -1;
      foreach (sent_log[i]) begin
        if (sent_log[i].offer_cycle < since) continue;
        if (sent_log[i].dest == ENDED_DEST && sent_log[i].offer_cycle < start_at)
          wire_end = sent_log[i].end_cycle;
        if (sent_log[i].dest == OTHER_DEST && other_start < 0)
          other_start = sent_log[i].start_cycle;
      end
      $display(
          "INFO %s: %0d sent, %0d discarded, %0d of the new session, wire idle %0d cycles for the discards",
          phase, old_count, ended_drops - drops_before, new_count, other_start - wire_end - 1);
      // the one chosen behind the frame on the wire was issued before the stop, not launched
      if (old_count != 1 || old_epoch_count != 1)
        fail($sformatf("%0d frames of the ended session sent, 1 expected under its epoch", old_count
             ));
      if (ended_drops - drops_before != count - 1)
        fail($sformatf(
             "%0d of %0d frames of the ended session discarded",
             ended_drops - drops_before,
             count - 1
             ));
      if (new_count != 2 || new_epoch_count != 2)
        fail($sformatf("%0d of 2 frames of the new session sent under its epoch", new_epoch_count));
      if (wire_end < 0 || other_start < wire_end)
        fail("the other destination's frames did not follow the ended session's frame");
    end
  endtask

  // SESSION END BEHIND A FRAME
  // A first copy, and in a second round a retransmission, of one destination is issued behind a
  // 1,400-byte frame held by a stalled MAC. The destination stops before the frame behind is
  // launched, and the frame behind is discarded at launch with its reference. Only the frame on
  // the wire leaves, under its own epoch.
  task automatic session_end_phase();
    localparam int END_DEST = 11;
    logic [7:0] epoch;
    longint since;
    int sent, under_epoch, ended_before, discards_before;

    for (int round = 0; round < 2; round++) begin
      bit retx = round == 1;
      phase = retx ? "session end behind a frame: retransmission" :
          "session end behind a frame: first copy";
      calm();
      rate_phase = 1;
      epoch = epoch_now[END_DEST];
      ended_before = ended_drops;
      discards_before = discards;
      since = cycle;
      mac_ready_percent = 0;
      send_to(END_DEST, retx ? 1 : 2);
      wait_cycles(300);
      if (retx) begin
        force_dest = END_DEST;
        queue_retx(1, 2);
        force_dest = -1;
        wait_cycles(100);
      end
      if (!dut.headers.chosen_valid_reg || dut.headers.chosen_retx_reg != retx ||
          dut.headers.launch || dut.headers.insert_valid_reg)
        fail("no frame waiting for launch behind the frame on the wire");
      stop_dest(END_DEST);
      mac_ready_percent = 100;
      drain();
      rate_phase = 0;

      count_sent(END_DEST, since, cycle, epoch, sent, under_epoch);
      $display("INFO %s: %0d sent, %0d first copies and %0d retransmissions discarded", phase,
               sent, ended_drops - ended_before, discards - discards_before);
      if (sent != 1 || under_epoch != 1)
        fail($sformatf("%0d frames sent, only the one on the wire expected", sent));
      if (ended_drops - ended_before != (retx ? 0 : 1) || discards - discards_before != (retx ? 1 : 0))
        fail("the frame behind the one on the wire was not discarded");
      start_dest(END_DEST);
    end
  endtask

  // STOPPED AT ISSUE
  // A retransmission popped and a first copy cut before the stop reach the builder after it,
  // behind a 1,400-byte frame held by a stalled MAC. Both are discarded. The retransmission is
  // found at issue and dropped while the MAC is still stalled, because its discard does not wait
  // for the frame on the wire.
  task automatic stopped_at_issue_phase();
    localparam int STOPPED_DEST = 12;
    builder_frame f;
    logic [7:0] epoch;
    longint since;
    int sent, under_epoch, ended_before, discards_before, retx_before;
    phase = "stopped at issue";
    calm();
    epoch = epoch_now[STOPPED_DEST];
    ended_before = ended_drops;
    discards_before = discards;
    retx_before = ended_retx_drops;
    since = cycle;
    mac_ready_percent = 0;
    send_to(STOPPED_DEST, 1);
    wait_cycles(300);
    stop_dest(STOPPED_DEST);
    cut_ended = 1;
    force_dest = STOPPED_DEST;
    f = make_frame(1, 1400);
    force_dest = -1;
    f.seq = base_now[STOPPED_DEST];
    gen_retx.push_back(f);
    wait_cycles(200);
    if (ended_retx_drops - retx_before != 1)
      fail("retransmission of a stopped destination not dropped while the MAC was stalled");
    send_to(STOPPED_DEST, 1);
    wait_cycles(200);
    if (ended_drops != ended_before) fail("first copy dropped before the frame on the wire ended");
    cut_ended = 0;
    mac_ready_percent = 100;
    drain();
    count_sent(STOPPED_DEST, since, cycle, epoch, sent, under_epoch);
    $display("INFO %s: %0d sent, %0d first copies and %0d retransmissions discarded", phase, sent,
             ended_drops - ended_before, discards - discards_before);
    if (sent != 1 || under_epoch != 1)
      fail($sformatf("%0d frames sent, only the one on the wire expected", sent));
    if (ended_drops - ended_before != 1 || discards - discards_before != 1)
      fail("a frame offered after the stop was not discarded");
    start_dest(STOPPED_DEST);
  endtask

  // FAILOVER AND RESTART
  // Both change the epoch within a session and never make the destination DRAINING or
  // DISABLED, so first copies queued across them behind a stalled MAC are all sent, the older
  // ones under the old epoch and the rest under the new one.
  task automatic failover_restart_phase();
    localparam int MOVE_DEST = 13;
    logic [7:0] epoch;
    longint since, bump_at;
    int total, old_count, new_count, ended_before;
    for (int round = 0; round < 2; round++) begin
      bit restart = round == 1;
      phase = restart ? "queued across a restart" : "queued across a failover";
      calm();
      epoch = epoch_now[MOVE_DEST];
      ended_before = ended_drops;
      since = cycle;
      mac_ready_percent = 0;
      send_to(MOVE_DEST, 4);
      wait_cycles(400);
      move_state(MOVE_DEST, restart ? STATE_HALTED : STATE_DEAD);
      wait_cycles(50);
      bump_epoch(MOVE_DEST);
      bump_at = epoch_history[MOVE_DEST][$].cycle;
      move_state(MOVE_DEST, restart ? STATE_ACTIVE : STATE_STANDBY);
      send_to(MOVE_DEST, 2);
      wait_cycles(50);
      mac_ready_percent = 100;
      drain();
      count_sent(MOVE_DEST, since, bump_at, epoch, total, old_count);
      count_sent(MOVE_DEST, since, cycle, epoch + 8'd1, total, new_count);
      $display("INFO %s: %0d frames sent, %0d under the old epoch and %0d under the new one",
               phase, total, old_count, new_count);
      if (total != 6 || old_count + new_count != 6 || old_count < 1 || ended_drops != ended_before)
        fail($sformatf("%0d of 6 frames sent across the epoch change", total));
      move_state(MOVE_DEST, STATE_ACTIVE);
    end
  endtask

  // Stops every waiting start and brings every destination back to ACTIVE.
  task automatic all_active();
    longint limit = cycle + DRAIN_CYCLES;
    bit waiting = 1;
    foreach (auto_restart[d]) if (is_ended(state_now[d])) auto_restart[d] = 1;
    while (waiting && cycle < limit) begin
      waiting = 0;
      foreach (state_now[d]) if (is_ended(state_now[d])) waiting = 1;
      @(posedge clk);
    end
    if (waiting) fail("destinations not restarted");
    foreach (state_now[d]) if (state_now[d] != STATE_ACTIVE) move_state(d, STATE_ACTIVE);
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    seed_random(seed);
    void'($system("mkdir -p build/builder"));
    pcap = new($sformatf("build/builder/builder_seed%0d.pcap", seed));
    if (pcap.fd == 0) fail("cannot open the pcap file");

    for (int d = 0; d < NUM_DESTS; d++) begin
      change_t change;
      row_ip[d] = {8'd10, 8'd1, 8'(d), 8'(rand_range(1, 254))};
      row_udp[d] = 16'(rand_range(1024, 65535));
      base_now[d] = rand32();
      epoch_now[d] = 8'(rand32());
      state_now[d] = STATE_ACTIVE;
      change.cycle = 0;
      change.value = base_now[d];
      base_history[d].push_back(change);
      change.value = {24'd0, epoch_now[d]};
      epoch_history[d].push_back(change);
      change.value = {29'd0, state_now[d]};
      state_history[d].push_back(change);
      s_dest_base[32*d+:32] = base_now[d];
      s_dest_epoch[8*d+:8] = epoch_now[d];
      s_dest_state[3*d+:3] = state_now[d];
      entry_ip_now[d][0] = 0;
      entry_ip_now[d][1] = 0;
    end
    begin
      change_t change;
      change.cycle = 0;
      change.value = 0;
      time_history.push_back(change);
    end
    calm();

    // Rows and MACs are written after a first reset, as the ARP unit sends its updates only
    // outside reset. Both entries of a destination hold its server address until the address
    // phase, so random epoch changes keep the address.
    phase = "rows";
    reset_cycles_left = 8;
    wait_cycles(10);
    for (int d = 0; d < NUM_DESTS; d++) begin
      write_row(d, row_ip[d], row_ip[d], 1, 0, epoch_now[d][0]);
      update_mac(d, row_ip[d]);
    end
    while (row_writes.size() > 0 || mac_writes.size() > 0) @(posedge clk);
    wait_cycles(10);

    // The queues offer a frame in the first cycle after a reset. The new frame has a payload
    // word, which is what the new-frame queue is offered first.
    phase = "first cycle after reset";
    reset_cycles_left = 8;
    gen_new.push_back(make_frame(0, rand_range(1, MAX_PAYLOAD)));
    queue_retx(1, 1);
    gen_ctl.push_back(make_control());
    drain();

    phase = "lengths";
    for (int length = 0; length <= 72; length++) begin
      gen_new.push_back(make_frame(0, length));
      gen_retx.push_back(make_frame(1, length));
    end
    queue_new(40, 0);
    queue_retx(40, 0);
    queue_new(20, 3);
    queue_retx(20, 3);
    drain();

    address_phase();
    queued_phase();
    ended_session_phase();
    session_end_phase();
    stopped_at_issue_phase();
    failover_restart_phase();

    // Frames of up to 1,500 bytes keep the new-frame queue ahead of the wire, so every cycle
    // from the first to the last beat must carry a beat.
    rate_case("rate", 1, 1);
    // With frames up to the maximum a frame may wait for the credit of the one ahead of it, so
    // only idle cycles while a frame was waiting in the builder count.
    rate_case("rate with maximum frames", 3, 0);
    rate_case("rate with resends offered at random", 1, 1, 97);

    discard_case();
    latency_case();

    share_case(64, 1, 100);
    share_case(128, 0, 100);
    share_case(0, 1, 60);
    rate_phase = 0;
    cfg_port_retx_share = 8'd64;
    cfg_port_rate_25g = 1'b1;

    phase = "control priority";
    calm();
    queue_new(120, 1);
    for (int i = 0; i < 10; i++) begin
      wait_cycles(rand_range(50, 400));
      gen_ctl.push_back(make_control());
    end
    drain();

    phase = "random";
    calm();
    mac_ready_percent = 70;
    arm_ready_percent = 80;
    new_gap_percent = 20;
    retx_gap_percent = 20;
    ctl_gap_percent = 20;
    time_period = 11;
    base_change_per_mille = 50;
    epoch_change_per_10k = 40;
    session_change_per_10k = 30;
    state_change_per_10k = 20;
    stale_percent = 30;
    mac_change_per_mille = 30;
    for (int i = 0; i < 6; i++) begin
      queue_new(40, 3);
      queue_retx(15, 3);
      gen_ctl.push_back(make_control());
      if (i == 3) credit_mode = 0;
      while (gen_new.size() > 10) @(posedge clk);
    end
    drain();
    calm();
    all_active();

    phase = "reset in mid-frame";
    calm();
    mac_ready_percent = 80;
    queue_new(30, 3);
    queue_retx(10, 3);
    while (!(m_mac_tx_tvalid && rx_bytes.size() > 200)) @(posedge clk);
    gen_new.delete();
    gen_retx.delete();
    gen_ctl.delete();
    // a payload word at least, which the first cycle after reset must take
    gen_new.push_back(make_frame(0, rand_range(1, 1500)));
    queue_retx(1, 1);
    gen_ctl.push_back(make_control());
    reset_cycles_left = 3;
    wait_cycles(10);
    queue_new(40, 3);
    queue_retx(10, 3);
    drain();

    phase = "end";
    pcap.close();
    $display(
        "INFO frames: %0d new, %0d retransmitted, %0d control, %0d retransmissions discarded (%0d for a stop alone), %0d new of ended sessions discarded, %0d never offered, %0d in pcap",
        frames_new, frames_retx, frames_ctl, discards, ended_retx_drops, ended_drops, unscheduled,
        pcap.frames);
    $display("INFO latency: descriptor taken to first beat at least %0d cycles", latency_min);
    $display("INFO control: at most %0d data frames started after a waiting control frame",
             max_overtake);
    $display("INFO server MAC updates %0d, queued checks %0d, session stops %0d", mac_changes,
             queued_checks, stops);
    if (mac_changes == 0) fail("no server MAC update under traffic");
    if (discards == 0) fail("no old-epoch retransmission was discarded");
    if (ended_drops == 0) fail("no new frame of an ended session was discarded");
    if (ended_retx_drops == 0) fail("no retransmission was discarded for a stop alone");
    if (first_cycle_checks != 2)
      fail($sformatf("%0d of 2 resets were followed by a first-cycle offer", first_cycle_checks));
    pcap_status =
        $system($sformatf("scripts/pcap_check.sh build/builder/builder_seed%0d.pcap", seed));
    if (pcap_status != 0) fail($sformatf("pcap_check.sh returned %0d", pcap_status));
    if (errors == 0) $display("TEST builder PASS");
    else $display("TEST builder FAIL %s", failure);
    $finish;
  end

endmodule
