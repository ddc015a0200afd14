// Window tracker test with directed corner cases and random traffic against a frame-state model.
module tb_window;

  localparam int NUM_DESTS = 32;
  localparam int NUM_PORTS = 4;
  localparam int SLOTS = 16384;
  localparam logic [1:0] FS_FREE = 2'd0;
  localparam logic [1:0] FS_INFLIGHT = 2'd1;
  localparam logic [1:0] FS_ACKED = 2'd2;
  localparam logic [1:0] FS_NOCOPY = 2'd3;
  // destination states (DEST_STATE)
  localparam logic [2:0] ST_DISABLED = 3'd0;
  localparam logic [2:0] ST_ACTIVE = 3'd1;
  localparam logic [2:0] ST_DEAD = 3'd2;
  localparam logic [2:0] ST_STANDBY = 3'd3;
  localparam logic [2:0] ST_HALTED = 3'd4;
  localparam logic [2:0] ST_DRAINING = 3'd5;
  localparam int DRAIN_LATENCY = 24;  // cycles a drain may take beyond one per word
  localparam int PENDING_CYCLES = 1000;  // bound on the time an accepted input takes to apply
  localparam int RECORD_SETTLE = 12;  // acks cover only frames recorded this long ago
  localparam longint WATCHDOG_CYCLES = 800000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                    cfg_dest_we = 1'b0;
  logic [             4:0] cfg_dest_index = '0;
  logic                    cfg_dest_enable = 1'b0;
  logic [             1:0] cfg_dest_port = '0;
  logic [            13:0] cfg_dest_region_base = '0;
  logic [             3:0] cfg_dest_region_log2 = '0;
  logic [            12:0] cfg_dest_window_limit = '0;
  logic [            31:0] cfg_dest_start_seq = '0;
  logic [             3:0] cfg_dest_retry_limit = '0;
  logic [             7:0] cfg_dest_epoch = '0;
  logic                    s_reserve_valid = 1'b0;
  logic                    s_reserve_ready;
  logic [             4:0] s_reserve_dest = '0;
  logic                    m_reserve_rsp_valid;
  logic                    m_reserve_rsp_ok;
  logic [            31:0] m_reserve_rsp_seq;
  logic [             7:0] m_reserve_rsp_epoch;
  logic [            13:0] m_reserve_rsp_pos;
  logic                    s_record_valid = 1'b0;
  logic                    s_record_ready;
  logic [             4:0] s_record_dest = '0;
  logic [            31:0] s_record_seq = '0;
  logic [            13:0] s_record_slot = '0;
  logic [            13:0] s_record_length = '0;
  logic [   NUM_PORTS-1:0] s_ack_valid = '0;
  logic [   NUM_PORTS-1:0] s_ack_ready;
  logic [ NUM_PORTS*5-1:0] s_ack_dest = '0;
  logic [ NUM_PORTS*8-1:0] s_ack_epoch = '0;
  logic [NUM_PORTS*32-1:0] s_ack_cum = '0;
  logic [NUM_PORTS*32-1:0] s_ack_trigger = '0;
  logic [NUM_PORTS*64-1:0] s_ack_bitmap = '0;
  logic [NUM_PORTS*32-1:0] s_ack_echo = '0;
  logic                    s_expire_valid = 1'b0;
  logic                    s_expire_ready;
  logic [            13:0] s_expire_slot = '0;
  logic [             4:0] s_expire_dest = '0;
  logic [            13:0] s_expire_pos = '0;
  logic [             7:0] s_expire_epoch = '0;
  logic                    s_nocopy_valid = 1'b0;
  logic                    s_nocopy_ready;
  logic [             4:0] s_nocopy_dest = '0;
  logic [            13:0] s_nocopy_pos = '0;
  logic [            13:0] s_nocopy_slot = '0;
  logic                    s_nocopy_write = 1'b0;
  logic                    m_nocopy_taken_valid;
  logic [            13:0] m_nocopy_taken_slot;
  logic                    m_nocopy_taken_write;
  logic                    s_replay_valid = 1'b0;
  logic                    s_replay_ready;
  logic [             4:0] s_replay_dest = '0;
  logic                    s_replay_restart = 1'b0;
  logic                    s_halt_valid = 1'b0;
  logic                    s_halt_ready;
  logic [             4:0] s_halt_dest = '0;
  logic [             7:0] s_halt_epoch = '0;
  logic [   NUM_PORTS-1:0] s_pump_room = '0;
  logic [   NUM_DESTS-1:0] s_dest_hold = '0;
  logic [   NUM_DESTS-1:0] s_dest_empty = '1;
  logic                    m_read_valid;
  logic                    m_read_ready = 1'b0;
  logic [             1:0] m_read_port;
  logic [            13:0] m_read_slot;
  logic [             4:0] m_read_dest;
  logic [            31:0] m_read_seq;
  logic [            13:0] m_read_length;
  logic [             7:0] m_read_epoch;
  logic [            13:0] m_read_pos;
  logic [             3:0] m_read_retries;
  logic                    m_read_ref_valid;
  logic [            13:0] m_read_ref_slot;
  logic [             3:0] m_release_valid;
  logic [            55:0] m_release_slot;
  logic [            19:0] m_release_dest;
  logic                    m_dead_valid;
  logic [             4:0] m_dead_dest;
  logic [             7:0] m_dead_epoch;
  logic                    m_rtt_valid;
  logic [             4:0] m_rtt_dest;
  logic [            31:0] m_rtt_echo;
  logic [   NUM_DESTS-1:0] m_dest_room;
  logic [NUM_DESTS*32-1:0] m_dest_base;
  logic [ NUM_DESTS*8-1:0] m_dest_epoch;
  logic [   NUM_DESTS-1:0] m_dest_halted;
  logic [   NUM_DESTS-1:0] m_dest_nocopy;
  logic [ NUM_DESTS*3-1:0] m_dest_state;
  logic [NUM_DESTS*32-1:0] m_dest_next;
  logic                    m_stat_ack;
  logic                    m_stat_ack_ignored;
  logic                    m_stat_expire_dropped;
  logic [             4:0] m_stat_dest;
  logic                    m_stat_expiry;
  logic [             4:0] m_stat_expiry_dest;
  logic                    m_err_record;

  bru_window dut (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_dest_we          (cfg_dest_we),
      .cfg_dest_index       (cfg_dest_index),
      .cfg_dest_enable      (cfg_dest_enable),
      .cfg_dest_port        (cfg_dest_port),
      .cfg_dest_region_base (cfg_dest_region_base),
      .cfg_dest_region_log2 (cfg_dest_region_log2),
      .cfg_dest_window_limit(cfg_dest_window_limit),
      .cfg_dest_start_seq   (cfg_dest_start_seq),
      .cfg_dest_retry_limit (cfg_dest_retry_limit),
      .cfg_dest_epoch       (cfg_dest_epoch),
      .s_reserve_valid      (s_reserve_valid),
      .s_reserve_ready      (s_reserve_ready),
      .s_reserve_dest       (s_reserve_dest),
      .m_reserve_rsp_valid  (m_reserve_rsp_valid),
      .m_reserve_rsp_ok     (m_reserve_rsp_ok),
      .m_reserve_rsp_seq    (m_reserve_rsp_seq),
      .m_reserve_rsp_epoch  (m_reserve_rsp_epoch),
      .m_reserve_rsp_pos    (m_reserve_rsp_pos),
      .s_record_valid       (s_record_valid),
      .s_record_ready       (s_record_ready),
      .s_record_dest        (s_record_dest),
      .s_record_seq         (s_record_seq),
      .s_record_slot        (s_record_slot),
      .s_record_length      (s_record_length),
      .s_ack_valid          (s_ack_valid),
      .s_ack_ready          (s_ack_ready),
      .s_ack_dest           (s_ack_dest),
      .s_ack_epoch          (s_ack_epoch),
      .s_ack_cum            (s_ack_cum),
      .s_ack_trigger        (s_ack_trigger),
      .s_ack_bitmap         (s_ack_bitmap),
      .s_ack_echo           (s_ack_echo),
      .s_expire_valid       (s_expire_valid),
      .s_expire_ready       (s_expire_ready),
      .s_expire_slot        (s_expire_slot),
      .s_expire_dest        (s_expire_dest),
      .s_expire_pos         (s_expire_pos),
      .s_expire_epoch       (s_expire_epoch),
      .s_nocopy_valid       (s_nocopy_valid),
      .s_nocopy_ready       (s_nocopy_ready),
      .s_nocopy_dest        (s_nocopy_dest),
      .s_nocopy_pos         (s_nocopy_pos),
      .s_nocopy_slot        (s_nocopy_slot),
      .s_nocopy_write       (s_nocopy_write),
      .m_nocopy_taken_valid (m_nocopy_taken_valid),
      .m_nocopy_taken_slot  (m_nocopy_taken_slot),
      .m_nocopy_taken_write (m_nocopy_taken_write),
      .s_replay_valid       (s_replay_valid),
      .s_replay_ready       (s_replay_ready),
      .s_replay_dest        (s_replay_dest),
      .s_replay_restart     (s_replay_restart),
      .s_halt_valid         (s_halt_valid),
      .s_halt_ready         (s_halt_ready),
      .s_halt_dest          (s_halt_dest),
      .s_halt_epoch         (s_halt_epoch),
      .s_pump_room          (s_pump_room),
      .s_dest_hold          (s_dest_hold),
      .s_dest_empty         (s_dest_empty),
      .m_read_valid         (m_read_valid),
      .m_read_ready         (m_read_ready),
      .m_read_port          (m_read_port),
      .m_read_slot          (m_read_slot),
      .m_read_dest          (m_read_dest),
      .m_read_seq           (m_read_seq),
      .m_read_length        (m_read_length),
      .m_read_epoch         (m_read_epoch),
      .m_read_pos           (m_read_pos),
      .m_read_retries       (m_read_retries),
      .m_read_ref_valid     (m_read_ref_valid),
      .m_read_ref_slot      (m_read_ref_slot),
      .m_release_valid      (m_release_valid),
      .m_release_slot       (m_release_slot),
      .m_release_dest       (m_release_dest),
      .m_dead_valid         (m_dead_valid),
      .m_dead_dest          (m_dead_dest),
      .m_dead_epoch         (m_dead_epoch),
      .m_rtt_valid          (m_rtt_valid),
      .m_rtt_dest           (m_rtt_dest),
      .m_rtt_echo           (m_rtt_echo),
      .m_dest_room          (m_dest_room),
      .m_dest_base          (m_dest_base),
      .m_dest_epoch         (m_dest_epoch),
      .m_dest_halted        (m_dest_halted),
      .m_dest_nocopy        (m_dest_nocopy),
      .m_dest_state         (m_dest_state),
      .m_dest_next          (m_dest_next),
      .m_stat_ack           (m_stat_ack),
      .m_stat_ack_ignored   (m_stat_ack_ignored),
      .m_stat_expire_dropped(m_stat_expire_dropped),
      .m_stat_dest          (m_stat_dest),
      .m_stat_expiry        (m_stat_expiry),
      .m_stat_expiry_dest   (m_stat_expiry_dest),
      .m_err_record         (m_err_record)
  );

  // TRACE
  // +trace=N prints the model's view of destination N.
  int trace_dest = -1;
  int row_epoch = -1;  // epoch of the next row write; a fresh one when negative

  // ERRORS
  int errors = 0;
  string first_error = "";

  // ---------------------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------------------
  typedef struct {
    logic [1:0]  state;
    logic [31:0] seq;
    logic [13:0] slot;
    logic [13:0] length;
    int          retries;
    bit          due;
    longint      record_time;
    longint      expire_time;
  } entry_t;

  typedef struct {
    bit          enabled;
    bit          draining;
    bit          cleared;
    bit          halted;
    bit          nocopy;            // halted by a needed frame without a copy
    bit          standby;           // a replay was taken in this session
    bit          replay_open;       // the replay mark may still run (DEAD allowed)
    longint      drain_time;
    int          drain_words;
    int          drain_cycles;
    logic [7:0]  epoch;
    logic [31:0] base;
    logic [31:0] next;
    logic [31:0] recorded;          // first sequence number not yet recorded
    int          limit;
    int          retry_limit;
    int          region_base;
    int          region_log2;
    int          port;
    longint      enable_time;
    longint      halt_time;
    int          dead_events;
    int          dead_reports;
    longint      last_dead_event;
    longint      last_dead_report;
    longint      last_ack_time;
    longint      last_expire_time;
    longint      last_nocopy_time;
    bit          replay_hold;
    int          restarts;
  } dest_t;

  typedef struct {
    int          dest;
    logic [31:0] seq;
    logic [13:0] slot;
    logic [13:0] length;
    int          retries;
    logic [7:0]  epoch;
  } pop_t;

  typedef struct {
    int          dest;
    logic [31:0] seq;
    longint      time_taken;
  } record_note_t;

  typedef struct {
    int          dest;
    logic [31:0] base;
    logic [31:0] cum;
    logic [31:0] trigger;
    logic [63:0] bitmap;
    longint      time_seen;
  } ack_note_t;

  typedef struct {
    int          dest;
    logic [31:0] seq;
    logic [7:0]  epoch;
    int          retries;
    longint      time_seen;
  } read_note_t;

  dest_t dst[NUM_DESTS];
  entry_t ent[NUM_DESTS][];
  int expected_release[int];  // slot to destination
  pop_t late_pops[$];
  logic [36:0] rtt_expected[$];  // {dest, echo}
  logic [13:0] ref_queue[$];
  int free_slots[$];
  record_note_t record_notes[$];
  ack_note_t ack_notes[$];
  record_note_t nocopy_notes[$];
  logic [31:0] reserved[NUM_DESTS][$];
  logic [31:0] reserve_expect[$];
  logic [31:0] safe_next[NUM_DESTS];
  read_note_t read_log[$];
  int ack_expected = 0;
  int ack_seen = 0;
  int ignored_expected = 0;
  int ignored_seen = 0;
  int dropped_expected = 0;
  int dropped_seen = 0;
  int dropped_allowance = 0;  // matched expiries a session end may have made stale
  // per-destination statistics, expected and seen
  int dest_acks_expected[NUM_DESTS];
  int dest_acks_seen[NUM_DESTS];
  int dest_ignored_expected[NUM_DESTS];
  int dest_ignored_seen[NUM_DESTS];
  int dest_expiries_expected[NUM_DESTS];
  int dest_expiries_seen[NUM_DESTS];
  int dest_dropped_expected[NUM_DESTS];
  int dest_dropped_seen[NUM_DESTS];
  int dest_allowance[NUM_DESTS];
  int slot_owner[SLOTS];
  logic [NUM_DESTS-1:0] hold_history[3];
  int drains_done = 0;
  int longest_drain = 0;
  longint matched_expiry_time[NUM_DESTS][$];
  int reads_seen = 0;
  int releases_seen = 0;
  int record_errors_seen = 0;
  int refs_seen = 0;
  int record_errors_expected = 0;
  // Slots the allocator would still charge to each destination: recorded and not released, or
  // pinned by a case that models a write, a first copy or a read still holding one.
  int slots_held[NUM_DESTS];
  bit slots_pinned[NUM_DESTS];
  // No-copy reports taken and not yet returned, oldest first. Each keeps its slot charged to
  // its destination until it is returned, as the memory interface and the allocator do.
  typedef struct {
    int          dest;
    logic [13:0] slot;
    logic        write;
  } report_t;
  report_t reports_out[$];
  int report_held[NUM_DESTS];
  int returns_seen = 0;
  typedef struct {
    int          dest;
    logic        ok;
    logic [31:0] seq;
    logic [7:0]  epoch;
    logic [13:0] pos;
  } reserve_rsp_t;
  reserve_rsp_t                 reserve_rsp_queue        [        $];

  // handshake flags of the current edge, read by the drivers after it
  bit                           hs_reserve;
  bit                           hs_record;
  bit           [NUM_PORTS-1:0] hs_ack;
  bit                           hs_expire;
  bit                           hs_nocopy;
  bit                           hs_replay;
  bit                           hs_halt;
  longint                       hs_ack_cycle             [NUM_PORTS];
  longint                       hs_expire_cycle;

  // CASE WATCH
  // Measures how close, in issue cycles, a pop and an expiry of the watched due group came in
  // the pipeline. This only shows that the stimulus made them meet; the checks use the model.
  int                           watched_group = -1;
  longint                       last_group_expire = -100;
  longint                       last_group_pop = -100;
  longint                       closest_distance = 100;

  // RANDOM TRAFFIC
  localparam int RANDOM_FIRST_DEST = 8;
  localparam int RANDOM_DESTS = 8;

  bit traffic_on = 0;
  bit traffic_pause = 0;
  int running = 0;
  bit restarting[NUM_DESTS];
  logic [31:0] last_ack_cum[NUM_DESTS];
  logic [31:0] last_ack_trigger[NUM_DESTS];
  logic [63:0] last_ack_bitmap[NUM_DESTS];
  bit last_ack_valid[NUM_DESTS];
  record_note_t nocopy_marked[$];

  // COVERAGE COUNTS
  // Counted from the outputs and, for the pipeline paths, from internal strobes; printed only.
  int covered_dead = 0;
  int covered_replays = 0;
  int covered_restarts = 0;
  int covered_nocopies = 0;
  int covered_continuations = 0;
  int covered_redirects = 0;
  int covered_misses = 0;
  int covered_group_forwards = 0;
  int covered_word_forwards = 0;
  int covered_late_pops = 0;
  int covered_refused = 0;
  int covered_halts = 0;
  int covered_drains = 0;
  int covered_held_pops = 0;
  logic [NUM_DESTS-1:0] halted_seen = '0;

  // region base, log2 size, window limit and retry limit of each random destination
  int layout[RANDOM_DESTS][4] = '{
      '{4096, 10, 300, 2},
      '{5120, 9, 512, 3},
      '{5632, 8, 256, 2},
      '{5888, 7, 128, 1},
      '{6016, 6, 64, 2},
      '{6080, 6, 40, 3},
      '{8192, 11, 600, 2},
      '{6144, 10, 1024, 2}
  };

  // ---------------------------------------------------------------------------------------
  // TEST CLASS
  // ---------------------------------------------------------------------------------------
  // A module task or function is copied into every call site by the simulator, with its
  // unrolled loops, which made the build take many minutes. A class method is compiled once,
  // so the model, checks, drivers and cases are methods of one class using the state above.
  class window_test;

    function automatic void fail(string message);
      errors++;
      if (first_error == "") first_error = message;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    function automatic int region_size(int d);
      return 1 << dst[d].region_log2;
    endfunction

    function automatic int offset_of(int d, logic [31:0] seq);
      return int'(seq & 32'(region_size(d) - 1));
    endfunction

    function automatic logic [13:0] pos_of(int d, logic [31:0] seq);
      return 14'(dst[d].region_base + offset_of(d, seq));
    endfunction

    // x in [low, high] or [low, high) modulo 2^32
    function automatic bit seq_in(logic [31:0] x, logic [31:0] low, logic [31:0] high, bit closed);
      logic [31:0] distance = x - low;
      logic [31:0] span = high - low;
      return closed ? (distance <= span) : (distance < span);
    endfunction

    function automatic bit holds(int d, logic [31:0] seq);
      entry_t e = ent[d][offset_of(d, seq)];
      return (e.seq == seq) && (e.state == FS_INFLIGHT || e.state == FS_NOCOPY);
    endfunction

    // The entry still owns its slot: in flight, without a copy or selectively acknowledged.
    function automatic bit holds_slot(int d, logic [31:0] seq);
      entry_t e = ent[d][offset_of(d, seq)];
      return (e.seq == seq) && (e.state != FS_FREE);
    endfunction

    function automatic logic [2:0] state_of(int d);
      return m_dest_state[d*3+:3];
    endfunction

    function automatic void model_reset_dest(int d);
      dst[d] = '{default: 0};
      ent[d] = new[64];
      foreach (ent[d][o]) ent[d][o] = '{FS_FREE, 32'hffff_ffff, 14'd0, 14'd0, 0, 1'b0, 0, 0};
      reserved[d].delete();
      safe_next[d] = 0;
    endfunction

    function automatic void model_reset();
      for (int d = 0; d < NUM_DESTS; d++) model_reset_dest(d);
      expected_release.delete();
      late_pops.delete();
      rtt_expected.delete();
      ref_queue.delete();
      record_notes.delete();
      ack_notes.delete();
      nocopy_notes.delete();
      reserve_expect.delete();
      reserve_rsp_queue.delete();
      free_slots.delete();
      for (int s = 0; s < SLOTS; s++) free_slots.push_back(s);
      free_slots.shuffle();
      foreach (slot_owner[s]) slot_owner[s] = -1;
      ack_expected = 0;
      ack_seen = 0;
      ignored_expected = 0;
      ignored_seen = 0;
      dropped_expected = 0;
      dropped_seen = 0;
      dropped_allowance = 0;
      foreach (matched_expiry_time[d]) matched_expiry_time[d].delete();
      for (int d = 0; d < NUM_DESTS; d++) begin
        dest_acks_expected[d] = 0;
        dest_acks_seen[d] = 0;
        dest_ignored_expected[d] = 0;
        dest_ignored_seen[d] = 0;
        dest_expiries_expected[d] = 0;
        dest_expiries_seen[d] = 0;
        dest_dropped_expected[d] = 0;
        dest_dropped_seen[d] = 0;
        dest_allowance[d] = 0;
      end
      foreach (hold_history[i]) hold_history[i] = '0;
      foreach (slots_held[d]) slots_held[d] = 0;
      reports_out.delete();
      foreach (report_held[d]) report_held[d] = 0;
    endfunction

    // SESSION START
    // A session starts only on a DISABLED destination, whose drain has released every slot, and
    // it takes the epoch of the row.
    function automatic void model_session_start(int d, int port, int region_base, int region_log2,
                                                int limit, logic [31:0] start, int retry_limit,
                                                logic [7:0] epoch);
      foreach (expected_release[slot]) begin
        if (expected_release[slot] == d) begin
          fail($sformatf("dest %0d starts a session with slot %0d unreleased", d, slot));
          break;
        end
      end
      foreach (ent[d][o]) begin
        if (ent[d][o].state != FS_FREE) begin
          fail($sformatf("dest %0d starts a session with entry %0d held", d, o));
          break;
        end
      end
      reserved[d].delete();
      dst[d].enabled = 1;
      dst[d].draining = 0;
      dst[d].cleared = 0;
      dst[d].halted = 0;
      dst[d].nocopy = 0;
      dst[d].standby = 0;
      dst[d].replay_open = 0;
      dst[d].epoch = epoch;
      dst[d].base = start;
      dst[d].next = start;
      dst[d].recorded = start;
      dst[d].limit = limit;
      dst[d].retry_limit = retry_limit;
      dst[d].region_base = region_base;
      dst[d].region_log2 = region_log2;
      dst[d].port = port;
      dst[d].enable_time = cycle;
      dst[d].dead_events = 0;
      dst[d].dead_reports = 0;
      dst[d].last_dead_event = 0;
      dst[d].last_dead_report = 0;
      ent[d] = new[1 << region_log2];
      foreach (ent[d][o]) ent[d][o] = '{FS_FREE, 32'hffff_ffff, 14'd0, 14'd0, 0, 1'b0, 0, 0};
      safe_next[d] = start;
    endfunction

    // SESSION END
    // Acks are ignored from now on, and every entry of [base, next) that owns a slot releases
    // it. A pop that passed its check before the end may still come.
    function automatic void model_session_stop(int d);
      foreach (matched_expiry_time[d][i]) begin
        if (matched_expiry_time[d][i] + PENDING_CYCLES > cycle) begin
          dropped_allowance++;
          dest_allowance[d]++;
        end
      end
      matched_expiry_time[d].delete();
      dst[d].enabled = 0;
      dst[d].draining = 1;
      dst[d].drain_time = cycle;
      dst[d].drain_words = 0;
      if (d == trace_dest)
        $display("trace %0d: session end base %h next %h", cycle, dst[d].base, dst[d].next);
      for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) begin
        int o = offset_of(d, s);
        if (holds_slot(d, s)) expect_release(d, s);
        if (ent[d][o].seq == s) begin
          ent[d][o].state = FS_FREE;
          ent[d][o].due   = 0;
        end
        if (s == dst[d].base || s[1:0] == 2'd0) dst[d].drain_words++;
      end
      reserved[d].delete();
    endfunction

    // The tracker shows DISABLED once the drain has released everything.
    function automatic void model_drain_done(int d);
      int duration = int'(cycle - dst[d].drain_time);
      foreach (expected_release[slot]) begin
        if (expected_release[slot] == d) begin
          fail($sformatf("dest %0d DISABLED with slot %0d unreleased", d, slot));
          break;
        end
      end
      if (slots_held[d] != 0 || slots_pinned[d] || report_held[d] != 0)
        fail($sformatf("dest %0d DISABLED while it holds %0d slots, pinned %0d, %0d reports out",
                       d, slots_held[d], slots_pinned[d], report_held[d]));
      if (m_dest_base[d*32+:32] != dst[d].next || m_dest_next[d*32+:32] != dst[d].next)
        fail($sformatf(
             "dest %0d DISABLED with base %h next %h, expected both %h",
             d,
             m_dest_base[d*32+:32],
             m_dest_next[d*32+:32],
             dst[d].next
             ));
      dst[d].drain_cycles = duration;
      if (duration > longest_drain) longest_drain = duration;
      drains_done++;
      dst[d].draining = 0;
      dst[d].halted = 0;
      dst[d].nocopy = 0;
      dst[d].base = dst[d].next;
      safe_next[d] = dst[d].next;
    endfunction

    function automatic void expect_release(int d, logic [31:0] seq);
      entry_t e = ent[d][offset_of(d, seq)];
      if (expected_release.exists(int'(e.slot))) fail($sformatf("slot %0d expected twice", e.slot));
      expected_release[int'(e.slot)] = d;
      if (d == trace_dest)
        $display("trace %0d: expect release seq %h slot %0d", cycle, seq, e.slot);
      if (e.due) late_pops.push_back('{d, e.seq, e.slot, e.length, e.retries, dst[d].epoch});
    endfunction

    // ACK
    function automatic bit model_ack(int d, logic [7:0] epoch, logic [31:0] cum,
                                     logic [31:0] trigger, logic [63:0] bitmap, logic [31:0] echo);
      bit accept;
      // a cumulative point behind base counts as base
      if (dst[d].enabled && (cum - dst[d].base) >= 32'h8000_0000) cum = dst[d].base;
      accept = dst[d].enabled && dst[d].cleared && (epoch == dst[d].epoch) &&
          seq_in(cum, dst[d].base, dst[d].next, 1) && seq_in(trigger, dst[d].base, dst[d].next, 0);
      if (d == trace_dest) begin
        $display("trace %0d: ack epoch %0d cum %h trigger %h bitmap %h base %h next %h accept %0d",
                 cycle, epoch, cum, trigger, bitmap, dst[d].base, dst[d].next, accept);
      end
      if (!accept) begin
        ignored_expected++;
        dest_ignored_expected[d]++;
        return 0;
      end
      ack_expected++;
      dest_acks_expected[d]++;
      rtt_expected.push_back({5'(d), echo});
      // selective bits first: the entry is acknowledged and keeps its slot
      for (int i = 0; i < 64; i++) begin
        logic [31:0] s = trigger - 32'(i);
        if (bitmap[i] && seq_in(s, cum, dst[d].next, 0) && holds(d, s)) begin
          int o = offset_of(d, s);
          // a pop of the due frame may already be on its way
          if (ent[d][o].due)
            late_pops.push_back('{d, s, ent[d][o].slot, ent[d][o].length, ent[d][o].retries,
                                dst[d].epoch});
          ent[d][o].state = FS_ACKED;
          ent[d][o].due   = 0;
        end
      end
      // base passes [base, cum) and then acknowledged entries, releasing every slot it passes
      for (logic [31:0] s = dst[d].base; s != cum; s++) begin
        int o = offset_of(d, s);
        if (holds_slot(d, s)) expect_release(d, s);
        if (ent[d][o].seq == s) begin
          ent[d][o].state = FS_FREE;
          ent[d][o].due   = 0;
        end
      end
      dst[d].base = cum;
      while (dst[d].base != dst[d].next && ent[d][offset_of(
          d, dst[d].base
      )].seq == dst[d].base && ent[d][offset_of(
          d, dst[d].base
      )].state == FS_ACKED) begin
        expect_release(d, dst[d].base);
        ent[d][offset_of(d, dst[d].base)].state = FS_FREE;
        dst[d].base++;
      end
      return 1;
    endfunction

    // EXPIRY
    function automatic void model_expire(int d, logic [13:0] pos, logic [13:0] slot,
                                         logic [7:0] epoch);
      int o = int'(pos) - dst[d].region_base;
      bit match = 0;
      if (o >= 0 && o < ent[d].size()) ent[d][o].expire_time = cycle;
      if (dst[d].enabled && dst[d].cleared && o >= 0 && o < ent[d].size()) begin
        match = (ent[d][o].state == FS_INFLIGHT || ent[d][o].state == FS_NOCOPY) &&
            (ent[d][o].slot == slot) && (epoch == dst[d].epoch);
      end
      if (d == trace_dest)
        $display(
            "trace %0d: expire pos %0d slot %0d epoch %0d match %0d", cycle, pos, slot, epoch, match
        );
      if (match) begin
        matched_expiry_time[d].push_back(cycle);
        dest_expiries_expected[d]++;
      end
      if (!match) begin
        dropped_expected++;
        dest_dropped_expected[d]++;
      end else if (ent[d][o].state == FS_NOCOPY) begin
        dst[d].halted = 1;
        dst[d].nocopy = 1;
        dst[d].halt_time = cycle;
      end else if (ent[d][o].retries >= dst[d].retry_limit) begin
        dst[d].dead_events++;
        dst[d].last_dead_event = cycle;
      end else begin
        ent[d][o].retries++;
        ent[d][o].due = 1;
      end
    endfunction

    // NO COPY
    // A read is made only to send the frame again, so a read that is given up means the frame
    // is needed, whether the entry is still in flight or a write report marked it first. A
    // write report needs the frame only once it has expired, also after its pop cleared the
    // due bit. An acknowledged frame is never needed.
    function automatic void model_nocopy(int d, logic [13:0] pos, logic [13:0] slot, bit write);
      int o = int'(pos) - dst[d].region_base;
      bit in_flight;
      bit needed;
      if (!(dst[d].enabled && dst[d].cleared && o >= 0 && o < ent[d].size())) return;
      if (ent[d][o].slot != slot) return;
      in_flight = ent[d][o].state == FS_INFLIGHT;
      if (write) needed = in_flight && (ent[d][o].due || ent[d][o].retries != 0);
      else needed = in_flight || ent[d][o].state == FS_NOCOPY;
      if (in_flight) ent[d][o].state = FS_NOCOPY;
      if (needed) begin
        ent[d][o].due = 0;
        dst[d].halted = 1;
        dst[d].nocopy = 1;
        dst[d].halt_time = cycle;
      end
    endfunction

    // REPLAY
    // Every entry of [base, next) in flight or acknowledged is sent again to the standby. A
    // restart clears the halt, sends the window to the new server and ends ACTIVE, and its mark
    // halts again at an entry without a copy.
    function automatic void model_replay(int d, bit restart);
      if (!dst[d].enabled) begin
        dst[d].epoch++;
        return;
      end
      if (restart) begin
        dst[d].halted  = 0;
        dst[d].nocopy  = 0;
        dst[d].standby = 0;
        dst[d].restarts++;
      end else begin
        dst[d].standby = 1;
      end
      dst[d].replay_open = 1;
      for (logic [31:0] s = dst[d].base; s != dst[d].next; s++) begin
        int o = offset_of(d, s);
        if (ent[d][o].seq == s && (ent[d][o].state == FS_INFLIGHT || ent[d][o].state == FS_ACKED))
            begin
          if (ent[d][o].due) begin
            late_pops.push_back('{d, s, ent[d][o].slot, ent[d][o].length, ent[d][o].retries,
                                dst[d].epoch});
          end
          ent[d][o].state = FS_INFLIGHT;
          ent[d][o].due = 1;
          ent[d][o].retries = 0;
        end
        if (ent[d][o].seq == s && ent[d][o].state == FS_NOCOPY) begin
          dst[d].halted = 1;
          dst[d].nocopy = 1;
          dst[d].halt_time = cycle;
        end
      end
      dst[d].epoch++;
      dst[d].dead_events = dst[d].dead_reports;
      dst[d].last_dead_event = 0;
    endfunction

    // HALT
    // A dead report with no standby halts a destination of the current epoch. A dead report
    // still pending may be dropped or may still come out.
    function automatic void model_halt(int d, logic [7:0] epoch);
      if (dst[d].enabled && epoch == dst[d].epoch) begin
        dst[d].halted = 1;
        dst[d].halt_time = cycle;
        dst[d].last_dead_event = 0;
      end
    endfunction

    // ---------------------------------------------------------------------------------------
    // MONITOR
    // ---------------------------------------------------------------------------------------
    function automatic void check_read();
      int d = int'(m_read_dest);
      int o = int'(m_read_pos) - dst[d].region_base;
      bit matched = 0;
      reads_seen++;
      if (ref_queue.size() == 0) fail("read without a read reference");
      else begin
        logic [13:0] ref_slot = ref_queue.pop_front();
        if (ref_slot != m_read_slot)
          fail($sformatf("read slot %0d, reference %0d", m_read_slot, ref_slot));
      end
      if (int'(m_read_port) != dst[d].port)
        fail($sformatf("read of destination %0d on port %0d", d, m_read_port));
      if (o >= 0 && o < ent[d].size()) begin
        entry_t e = ent[d][o];
        if (e.due && e.state == FS_INFLIGHT && e.seq == m_read_seq && e.slot == m_read_slot &&
            e.length == m_read_length && e.retries == int'(m_read_retries) &&
            m_read_epoch == dst[d].epoch) begin
          ent[d][o].due = 0;
          matched = 1;
        end
      end
      if (!matched) begin
        foreach (late_pops[i]) begin
          if (!matched && late_pops[i].dest == d && late_pops[i].seq == m_read_seq &&
              late_pops[i].slot == m_read_slot && late_pops[i].length == m_read_length &&
              late_pops[i].retries == int'(m_read_retries) && late_pops[i].epoch == m_read_epoch) begin
            late_pops.delete(i);
            matched = 1;
          end
        end
      end
      if (!matched) begin
        fail($sformatf(
             "unexpected read dest %0d seq %h slot %0d retries %0d epoch %0d",
             d,
             m_read_seq,
             m_read_slot,
             m_read_retries,
             m_read_epoch
             ));
      end
      read_log.push_back('{d, m_read_seq, m_read_epoch, int'(m_read_retries), cycle});
    endfunction

    // DESTINATION STATES
    // DISABLED and DRAINING follow the commits exactly. A session shows ACTIVE until its first
    // replay, DEAD only while a replay mark may run, STANDBY after it, and HALTED only with a
    // cause; when each of these shows up exactly is checked at quiet points.
    function automatic void check_states();
      for (int d = 0; d < NUM_DESTS; d++) begin
        logic [2:0] state = state_of(d);
        if (m_dest_next[d*32+:32] != dst[d].next)
          fail($sformatf("dest %0d next %h, expected %h", d, m_dest_next[d*32+:32], dst[d].next));
        if (m_dest_nocopy[d] && !dst[d].nocopy)
          fail($sformatf("dest %0d no-copy without a frame that has no copy", d));
        if (dst[d].draining) begin
          if (state == ST_DISABLED) model_drain_done(d);
          else if (state != ST_DRAINING)
            fail($sformatf("dest %0d state %0d while draining", d, state));
        end else if (!dst[d].enabled) begin
          if (state != ST_DISABLED)
            fail($sformatf("dest %0d state %0d, expected DISABLED", d, state));
          if (m_dest_base[d*32+:32] != m_dest_next[d*32+:32])
            fail($sformatf(
                 "DISABLED dest %0d with base %h next %h",
                 d,
                 m_dest_base[d*32+:32],
                 m_dest_next[d*32+:32]
                 ));
        end else begin
          case (state)
            ST_ACTIVE: if (dst[d].standby) fail($sformatf("dest %0d ACTIVE after a replay", d));
            ST_DEAD: if (!dst[d].replay_open) fail($sformatf("dest %0d DEAD without a replay", d));
            ST_STANDBY: begin
              if (!dst[d].standby) fail($sformatf("dest %0d STANDBY without a replay", d));
              dst[d].replay_open = 0;
            end
            ST_HALTED: if (!dst[d].halted) fail($sformatf("dest %0d HALTED without cause", d));
            default: fail($sformatf("dest %0d state %0d in a session", d, state));
          endcase
        end
      end
    endfunction

    function automatic void check_outputs();
      if (m_nocopy_taken_valid) begin
        returns_seen++;
        if (reports_out.size() == 0) begin
          fail($sformatf("no-copy return of slot %0d with no report out", m_nocopy_taken_slot));
        end else begin
          report_t report = reports_out.pop_front();
          report_held[report.dest]--;
          if (m_nocopy_taken_slot != report.slot || m_nocopy_taken_write != report.write)
            fail($sformatf("no-copy return of slot %0d kind %0d, expected slot %0d kind %0d",
                           m_nocopy_taken_slot, m_nocopy_taken_write, report.slot, report.write));
        end
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (m_release_valid[lane]) begin
          int slot = int'(m_release_slot[lane*14+:14]);
          int d = int'(m_release_dest[lane*5+:5]);
          releases_seen++;
          slots_held[d]--;
          if (d == trace_dest) $display("trace %0d: release slot %0d", cycle, slot);
          if (!expected_release.exists(slot)) begin
            fail($sformatf("unexpected release of slot %0d dest %0d", slot, d));
          end else begin
            if (expected_release[slot] != d)
              fail($sformatf(
                   "release of slot %0d for dest %0d, expected %0d", slot, d, expected_release[slot]
                   ));
            expected_release.delete(slot);
            free_slots.push_back(slot);
          end
        end
      end
      if (m_read_ref_valid) begin
        int owner = slot_owner[int'(m_read_ref_slot)];
        ref_queue.push_back(m_read_ref_slot);
        refs_seen++;
        // A pop checks its hold in the pipeline, so one taken under a hold that has stood for
        // three cycles is an error.
        if (owner >= 0 && hold_history[0][owner] && hold_history[1][owner] && hold_history[2][owner])
          fail($sformatf("pop of slot %0d of held dest %0d", m_read_ref_slot, owner));
        if (owner >= 0 && !dst[owner].enabled && cycle > dst[owner].drain_time + 2)
          fail($sformatf("pop of slot %0d of dest %0d without a session", m_read_ref_slot, owner));
      end
      if (m_read_valid && m_read_ready) check_read();
      if (m_dead_valid) begin
        int d = int'(m_dead_dest);
        dst[d].dead_reports++;
        dst[d].last_dead_report = cycle;
        if (m_dead_epoch != dst[d].epoch)
          fail($sformatf(
               "dead report of dest %0d epoch %0d, current %0d", d, m_dead_epoch, dst[d].epoch));
        if (dst[d].dead_reports > dst[d].dead_events)
          fail($sformatf("dead report of dest %0d without a dead expiry", d));
      end
      if (m_rtt_valid) begin
        if (rtt_expected.size() == 0) fail("unexpected RTT sample");
        else begin
          logic [36:0] expected = rtt_expected.pop_front();
          if (expected != {m_rtt_dest, m_rtt_echo})
            fail($sformatf(
                 "RTT sample dest %0d echo %h, expected %h", m_rtt_dest, m_rtt_echo, expected));
        end
      end
      if (m_stat_ack) begin
        ack_seen++;
        dest_acks_seen[m_stat_dest]++;
        if (!m_rtt_valid || m_rtt_dest != m_stat_dest)
          fail($sformatf("ack counted for dest %0d without its RTT sample", m_stat_dest));
      end
      if (m_stat_ack_ignored) begin
        ignored_seen++;
        dest_ignored_seen[m_stat_dest]++;
      end
      if (m_stat_expire_dropped) begin
        dropped_seen++;
        dest_dropped_seen[m_stat_dest]++;
      end
      if (m_stat_expiry) dest_expiries_seen[m_stat_expiry_dest]++;
      if (int'(m_stat_ack) + int'(m_stat_ack_ignored) + int'(m_stat_expire_dropped) > 1)
        fail("two events share m_stat_dest in one cycle");
      if (m_stat_expiry && m_stat_expire_dropped) fail("expiry counted and dropped in one cycle");
      check_states();
      if (m_err_record) record_errors_seen++;
      if (m_reserve_rsp_valid) begin
        if (reserve_rsp_queue.size() == 0) fail("unexpected reservation response");
        else begin
          reserve_rsp_t expected = reserve_rsp_queue.pop_front();
          if (m_reserve_rsp_ok != expected.ok) begin
            fail($sformatf(
                 "reservation of dest %0d ok %0d, expected %0d",
                 expected.dest,
                 m_reserve_rsp_ok,
                 expected.ok
                 ));
          end else if (expected.ok && (m_reserve_rsp_seq != expected.seq || m_reserve_rsp_epoch != expected.epoch ||
                                       m_reserve_rsp_pos != expected.pos)) begin
            fail($sformatf(
                 "reservation of dest %0d seq %h epoch %0d pos %0d, expected %h %0d %0d",
                 expected.dest,
                 m_reserve_rsp_seq,
                 m_reserve_rsp_epoch,
                 m_reserve_rsp_pos,
                 expected.seq,
                 expected.epoch,
                 expected.pos
                 ));
          end
        end
      end
    endfunction

    function automatic void check_inputs();
      // destination rows
      if (cfg_dest_we) begin
        int d = int'(cfg_dest_index);
        if (cfg_dest_enable && !dst[d].enabled && !dst[d].draining) begin
          model_session_start(d, int'(cfg_dest_port), int'(cfg_dest_region_base),
                              int'(cfg_dest_region_log2), int'(cfg_dest_window_limit),
                              cfg_dest_start_seq, int'(cfg_dest_retry_limit), cfg_dest_epoch);
        end else if (!cfg_dest_enable && dst[d].enabled) begin
          model_session_stop(d);
        end
        dst[d].port = int'(cfg_dest_port);
        dst[d].limit = int'(cfg_dest_window_limit);
        dst[d].retry_limit = int'(cfg_dest_retry_limit);
      end

      // reservation: room follows the published base and halt state, which must never allow
      // more than the model's own window
      hs_reserve = s_reserve_valid && s_reserve_ready;
      if (hs_reserve) begin
        int d = int'(s_reserve_dest);
        logic [31:0] published_base = m_dest_base[d*32+:32];
        bit published_dead = state_of(d) == ST_DEAD;
        bit ok = dst[d].enabled && dst[d].cleared && !m_dest_halted[d] && !published_dead &&
            ((dst[d].next - published_base) < 32'(dst[d].limit)) &&
            !(cfg_dest_we && cfg_dest_index == 5'(d));
        if (m_dest_halted[d] && !dst[d].halted) fail($sformatf("dest %0d halted without cause", d));
        if (ok && ((dst[d].next - dst[d].base) >= 32'(dst[d].limit)))
          fail($sformatf("dest %0d window room beyond its limit", d));
        reserve_rsp_queue.push_back('{d, ok, dst[d].next, dst[d].epoch, pos_of(d, dst[d].next)});
        if (ok) begin
          reserved[d].push_back(dst[d].next);
          dst[d].next++;
        end
      end

      // record
      hs_record = s_record_valid && s_record_ready;
      if (hs_record) begin
        int d = int'(s_record_dest);
        int o = offset_of(d, s_record_seq);
        slots_held[d]++;
        slot_owner[int'(s_record_slot)] = d;
        if (!dst[d].enabled) begin
          // a frame cut before the end: dropped, and its slot released at once
          if (!dst[d].draining) fail($sformatf("test records dest %0d without a session", d));
          if (expected_release.exists(int'(s_record_slot)))
            fail($sformatf("slot %0d expected twice", s_record_slot));
          expected_release[int'(s_record_slot)] = d;
          record_errors_expected++;
        end else begin
          if (!seq_in(s_record_seq, dst[d].base, dst[d].next, 0))
            fail("test records outside the window");
          if (ent[d][o].state != FS_FREE)
            fail($sformatf("test records dest %0d seq %h over a held entry", d, s_record_seq));
          ent[d][o] = '{FS_INFLIGHT, s_record_seq, s_record_slot, s_record_length, 0, 1'b0, cycle,
                        0};
        end
        if (d == trace_dest)
          $display("trace %0d: record seq %h slot %0d", cycle, s_record_seq, s_record_slot);
        if (dst[d].enabled) begin
          dst[d].recorded = s_record_seq + 1;
          record_notes.push_back('{d, s_record_seq, cycle});
        end
      end

      // acks, then an expiry of the same cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        hs_ack[p] = s_ack_valid[p] && s_ack_ready[p];
        if (hs_ack[p]) begin
          int d = int'(s_ack_dest[p*5+:5]);
          hs_ack_cycle[p] = cycle;
          dst[d].last_ack_time = cycle;
          ack_notes.push_back('{d, dst[d].base, s_ack_cum[p*32+:32], s_ack_trigger[p*32+:32],
                              s_ack_bitmap[p*64+:64], cycle});
          void'(model_ack(
              d,
              s_ack_epoch[p*8+:8],
              s_ack_cum[p*32+:32],
              s_ack_trigger[p*32+:32],
              s_ack_bitmap[p*64+:64],
              s_ack_echo[p*32+:32]
          ));
        end
      end
      hs_expire = s_expire_valid && s_expire_ready;
      if (hs_expire) begin
        hs_expire_cycle = cycle;
        dst[int'(s_expire_dest)].last_expire_time = cycle;
        model_expire(int'(s_expire_dest), s_expire_pos, s_expire_slot, s_expire_epoch);
      end
      hs_nocopy = s_nocopy_valid && s_nocopy_ready;
      if (hs_nocopy) begin
        int d = int'(s_nocopy_dest);
        int o = int'(s_nocopy_pos) - dst[int'(s_nocopy_dest)].region_base;
        dst[d].last_nocopy_time = cycle;
        if (o >= 0 && o < ent[d].size()) nocopy_notes.push_back('{d, ent[d][o].seq, cycle});
        model_nocopy(d, s_nocopy_pos, s_nocopy_slot, s_nocopy_write);
        reports_out.push_back('{d, s_nocopy_slot, s_nocopy_write});
        report_held[d]++;
      end
      hs_replay = s_replay_valid && s_replay_ready;
      if (hs_replay) model_replay(int'(s_replay_dest), s_replay_restart);
      hs_halt = s_halt_valid && s_halt_ready;
      if (hs_halt) model_halt(int'(s_halt_dest), s_halt_epoch);
      hold_history[2] = hold_history[1];
      hold_history[1] = hold_history[0];
      hold_history[0] = s_dest_hold;
    endfunction

    // Frames recorded long enough ago may be acknowledged.
    function automatic void update_notes();
      while (record_notes.size() > 0 && record_notes[0].time_taken + RECORD_SETTLE <= cycle) begin
        record_note_t note = record_notes.pop_front();
        if (dst[note.dest].enabled && seq_in(
                note.seq, dst[note.dest].base, dst[note.dest].next, 0
            )) begin
          if (seq_in(note.seq, safe_next[note.dest], dst[note.dest].next, 0))
            safe_next[note.dest] = note.seq + 1;
        end
      end
      while (ack_notes.size() > 0 && ack_notes[0].time_seen + PENDING_CYCLES <= cycle)
      void'(ack_notes.pop_front());
      while (nocopy_notes.size() > 0 && nocopy_notes[0].time_taken + PENDING_CYCLES <= cycle)
      void'(nocopy_notes.pop_front());
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (dst[d].enabled && !dst[d].cleared && m_dest_room[d] && cycle > dst[d].enable_time + 2)
          dst[d].cleared = 1;
        if (dst[d].enabled && !seq_in(safe_next[d], dst[d].base, dst[d].next, 1))
          safe_next[d] = dst[d].base;
      end
    endfunction

    // ---------------------------------------------------------------------------------------
    // DRIVERS
    // ---------------------------------------------------------------------------------------
    task automatic step();
      @(posedge clk);
      #1;
    endtask

    task automatic wait_cycles(int n);
      repeat (n) step();
    endtask

    task automatic cfg_write(int d, bit enable, int port, int region_base, int region_log2,
                             int limit, logic [31:0] start, int retry_limit);
      cfg_dest_we = 1;
      cfg_dest_index = 5'(d);
      cfg_dest_enable = enable;
      cfg_dest_port = 2'(port);
      cfg_dest_region_base = 14'(region_base);
      cfg_dest_region_log2 = 4'(region_log2);
      cfg_dest_window_limit = 13'(limit);
      cfg_dest_start_seq = start;
      cfg_dest_retry_limit = 4'(retry_limit);
      cfg_dest_epoch = (row_epoch >= 0) ? 8'(row_epoch) : dst[d].epoch + 8'd1;
      step();
      cfg_dest_we = 0;
    endtask

    // Ends a session and waits until the destination is DISABLED.
    task automatic stop_session(int d);
      int waited = 0;
      cfg_write(d, 0, dst[d].port, dst[d].region_base, dst[d].region_log2, dst[d].limit, 0,
                dst[d].retry_limit);
      while (dst[d].draining && waited < 20000 && !rst) begin
        step();
        waited++;
      end
      if (dst[d].draining && !rst) fail($sformatf("dest %0d drain did not finish", d));
    endtask

    // Enables a destination, ending its session first, and waits for its region clear.
    task automatic start_session(int d, int port, int region_base, int region_log2, int limit,
                                 logic [31:0] start, int retry_limit);
      int waited = 0;
      if (dst[d].enabled) stop_session(d);
      cfg_write(d, 1, port, region_base, region_log2, limit, start, retry_limit);
      while (!dst[d].cleared && waited < 20000 && !rst) begin
        step();
        waited++;
      end
      if (!dst[d].cleared && !rst) fail($sformatf("dest %0d region clear did not finish", d));
    endtask

    task automatic reserve(int d);
      s_reserve_valid = 1;
      s_reserve_dest  = 5'(d);
      do step(); while (!hs_reserve && !rst);
      s_reserve_valid = 0;
    endtask

    // Records the oldest reserved frame of a destination.
    task automatic record_next(int d, int length);
      logic [31:0] seq;
      if (reserved[d].size() == 0 || free_slots.size() == 0) return;
      seq = reserved[d].pop_front();
      s_record_valid = 1;
      s_record_dest = 5'(d);
      s_record_seq = seq;
      s_record_slot = 14'(free_slots.pop_front());
      s_record_length = 14'(length);
      do step(); while (!hs_record && !rst);
      s_record_valid = 0;
    endtask

    task automatic fill(int d, int frames);
      for (int i = 0; i < frames; i++) begin
        reserve(d);
        step();
        record_next(d, 64 + int'($urandom_range(0, 1400)));
      end
    endtask

    task automatic ack(int p, int d, logic [7:0] epoch, logic [31:0] cum, logic [31:0] trigger,
                       logic [63:0] bitmap);
      s_ack_valid[p] = 1;
      s_ack_dest[p*5+:5] = 5'(d);
      s_ack_epoch[p*8+:8] = epoch;
      s_ack_cum[p*32+:32] = cum;
      s_ack_trigger[p*32+:32] = trigger;
      s_ack_bitmap[p*64+:64] = bitmap;
      s_ack_echo[p*32+:32] = $urandom();
      do step(); while (!hs_ack[p] && !rst);
      s_ack_valid[p] = 0;
    endtask

    task automatic expire(int d, logic [13:0] pos, logic [13:0] slot, logic [7:0] epoch);
      s_expire_valid = 1;
      s_expire_dest  = 5'(d);
      s_expire_pos   = pos;
      s_expire_slot  = slot;
      s_expire_epoch = epoch;
      do step(); while (!hs_expire && !rst);
      s_expire_valid = 0;
    endtask

    task automatic expire_frame(int d, logic [31:0] seq);
      expire(d, pos_of(d, seq), ent[d][offset_of(d, seq)].slot, dst[d].epoch);
    endtask

    task automatic nocopy(int d, logic [13:0] pos, logic [13:0] slot, bit write = 1'b0);
      s_nocopy_valid = 1;
      s_nocopy_dest  = 5'(d);
      s_nocopy_pos   = pos;
      s_nocopy_slot  = slot;
      s_nocopy_write = write;
      do step(); while (!hs_nocopy && !rst);
      s_nocopy_valid = 0;
    endtask

    task automatic halt(int d, logic [7:0] epoch);
      s_halt_valid = 1;
      s_halt_dest  = 5'(d);
      s_halt_epoch = epoch;
      do step(); while (!hs_halt && !rst);
      s_halt_valid = 0;
    endtask

    task automatic replay(int d, bit restart = 0);
      s_replay_valid   = 1;
      s_replay_dest    = 5'(d);
      s_replay_restart = restart;
      do step(); while (!hs_replay && !rst);
      s_replay_valid   = 0;
      s_replay_restart = 0;
    endtask

    // RESET
    // A reservation is presented in the first cycle after reset; it must wait for ready and
    // then be refused, since every destination is disabled.
    task automatic do_reset(int cycles);
      rst = 1;
      s_reserve_valid = 0;
      s_record_valid = 0;
      s_ack_valid = '0;
      s_expire_valid = 0;
      s_nocopy_valid = 0;
      s_replay_valid = 0;
      s_halt_valid = 0;
      row_epoch = -1;
      s_dest_hold = '0;
      slots_pinned = '{default: 0};
      cfg_dest_we = 0;
      wait_cycles(cycles);
      rst = 0;
      if (s_reserve_ready) fail("reservation ready in reset");
      reserve(0);
      wait_cycles(3);
    endtask

    function automatic int due_frames(int d);
      int n = 0;
      foreach (ent[d][o]) if (ent[d][o].due) n++;
      return n;
    endfunction

    // QUIET CHECK
    // With no input pending, published state must equal the model.
    task automatic check_quiet(string where);
      if (reports_out.size() != 0)
        fail($sformatf("%s: %0d no-copy reports never returned", where, reports_out.size()));
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (!dst[d].enabled) continue;
        if (m_dest_base[d*32+:32] != dst[d].base)
          fail($sformatf(
               "%s: dest %0d base %h, expected %h", where, d, m_dest_base[d*32+:32], dst[d].base));
        if (m_dest_epoch[d*8+:8] != dst[d].epoch)
          fail($sformatf(
               "%s: dest %0d epoch %0d, expected %0d", where, d, m_dest_epoch[d*8+:8], dst[d].epoch
               ));
        if (m_dest_halted[d] != dst[d].halted)
          fail($sformatf(
               "%s: dest %0d halted %0d, expected %0d", where, d, m_dest_halted[d], dst[d].halted));
        if (m_dest_nocopy[d] != dst[d].nocopy)
          fail($sformatf(
               "%s: dest %0d no-copy %0d, expected %0d", where, d, m_dest_nocopy[d], dst[d].nocopy
               ));
        if (m_dest_room[d] != (dst[d].cleared && !dst[d].halted && ((dst[d].next - dst[d].base) < 32'(dst[d].limit)))) begin
          fail($sformatf("%s: dest %0d room %0d", where, d, m_dest_room[d]));
        end
        begin
          logic [2:0] expected_state = dst[d].halted ? ST_HALTED :
              (dst[d].standby ? ST_STANDBY : ST_ACTIVE);
          if (state_of(d) != expected_state)
            fail($sformatf(
                 "%s: dest %0d state %0d, expected %0d", where, d, state_of(d), expected_state));
          dst[d].replay_open = 0;
        end
        if (dst[d].dead_events > 0 && dst[d].last_dead_report <= dst[d].last_dead_event) begin
          fail($sformatf("%s: dest %0d dead expiry never reported", where, d));
        end
        if (!dst[d].halted && due_frames(d) != 0 && s_pump_room == '1 && m_read_ready) begin
          fail($sformatf("%s: dest %0d keeps %0d due frames", where, d, due_frames(d)));
        end
      end
      if (expected_release.size() != 0) begin
        foreach (expected_release[slot]) begin
          fail($sformatf(
               "%s: slot %0d of dest %0d never released", where, slot, expected_release[slot]));
          break;
        end
      end
      if (rtt_expected.size() != 0)
        fail($sformatf("%s: %0d RTT samples missing", where, rtt_expected.size()));
      if (ack_seen != ack_expected)
        fail($sformatf("%s: %0d acks counted, expected %0d", where, ack_seen, ack_expected));
      if (ignored_seen != ignored_expected)
        fail($sformatf("%s: %0d ignored acks, expected %0d", where, ignored_seen, ignored_expected
             ));
      if (dropped_seen < dropped_expected || dropped_seen > dropped_expected + dropped_allowance) begin
        fail($sformatf(
             "%s: %0d dropped expiries, expected %0d to %0d",
             where,
             dropped_seen,
             dropped_expected,
             dropped_expected + dropped_allowance
             ));
      end
      if (ref_queue.size() != 0)
        fail($sformatf("%s: %0d read references without a read", where, ref_queue.size()));
      for (int d = 0; d < NUM_DESTS; d++) begin
        int stale = dest_dropped_seen[d] - dest_dropped_expected[d];
        if (dst[d].draining) fail($sformatf("%s: dest %0d still draining", where, d));
        if (!dst[d].enabled && !dst[d].draining && state_of(d) != ST_DISABLED)
          fail($sformatf("%s: dest %0d state %0d, expected DISABLED", where, d, state_of(d)));
        if (dest_acks_seen[d] != dest_acks_expected[d])
          fail($sformatf(
               "%s: dest %0d %0d acks counted, expected %0d",
               where,
               d,
               dest_acks_seen[d],
               dest_acks_expected[d]
               ));
        if (dest_ignored_seen[d] != dest_ignored_expected[d])
          fail($sformatf(
               "%s: dest %0d %0d ignored acks, expected %0d",
               where,
               d,
               dest_ignored_seen[d],
               dest_ignored_expected[d]
               ));
        if (stale < 0 || stale > dest_allowance[d] ||
            dest_expiries_expected[d] - dest_expiries_seen[d] != stale)
          fail($sformatf(
               "%s: dest %0d %0d expiries and %0d dropped, expected %0d and %0d",
               where,
               d,
               dest_expiries_seen[d],
               dest_dropped_seen[d],
               dest_expiries_expected[d],
               dest_dropped_expected[d]
               ));
      end
      if (record_errors_seen != record_errors_expected)
        fail($sformatf("%s: %0d records dropped, expected %0d", where, record_errors_seen,
                       record_errors_expected));
    endtask

    // Lets every pop and read drain with full room, then checks.
    task automatic settle(string where, int cycles);
      s_pump_room  = '1;
      m_read_ready = 1;
      s_dest_hold  = '0;
      wait_cycles(cycles);
      check_quiet(where);
    endtask

    function automatic void report_case(string name, int errors_before);
      if (errors == errors_before) $display("CASE %s PASS", name);
      else $display("CASE %s FAIL (%0d errors)", name, errors - errors_before);
    endfunction

    `include "window_cases.svh"
    `include "window_random.svh"
  endclass

  window_test test = new;

  // ---------------------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      test.model_reset();
      hs_reserve = 0;
      hs_record = 0;
      hs_ack = '0;
      hs_expire = 0;
      hs_nocopy = 0;
      hs_replay = 0;
      hs_halt = 0;
    end else begin
      test.check_outputs();
      test.check_inputs();
      test.update_notes();
    end
    // the allocator's flag, one register behind the charges
    for (int d = 0; d < NUM_DESTS; d++)
      s_dest_empty[d] <= slots_held[d] == 0 && !slots_pinned[d] && report_held[d] == 0;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST window FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (!rst && dut.pipe.r0_valid && watched_group >= 0) begin
      int group;
      group = int'(dut.pipe.r0_op[dut.pipe.OP_GROUP_LSB+:8]);
      if (group == watched_group && dut.pipe.r0_op[dut.pipe.OP_KIND_LSB+dut.pipe.KIND_EXPIRE]) begin
        if (cycle - last_group_pop < closest_distance) closest_distance = cycle - last_group_pop;
        last_group_expire = cycle;
      end
      if (group == watched_group && dut.pipe.r0_op[dut.pipe.OP_KIND_LSB+dut.pipe.KIND_POP]) begin
        if (cycle - last_group_expire < closest_distance)
          closest_distance = cycle - last_group_expire;
        last_group_pop = cycle;
      end
    end
  end

  // coverage counts of the random phase
  always @(posedge clk) begin
    if (!rst && traffic_on) begin
      if (m_dead_valid) covered_dead++;
      for (int d = 0; d < NUM_DESTS; d++) if (m_dest_halted[d] && !halted_seen[d]) covered_halts++;
      halted_seen = m_dest_halted;
      if (hs_replay) covered_replays++;
      if (hs_nocopy) covered_nocopies++;
      if (dut.pipe.issue && dut.pipe.take_cont) covered_continuations++;
      if (dut.pipe.pump_redirect_valid) covered_redirects++;
      if (dut.pipe.pump_miss_valid) covered_misses++;
      if (dut.pipe.r4_valid && dut.pipe.r4_due_from_write) covered_group_forwards++;
      if (dut.pipe.r4_valid && (dut.pipe.r4_entry_from_write || dut.pipe.r4_entry_from_late))
        covered_word_forwards++;
      if (m_reserve_rsp_valid && !m_reserve_rsp_ok) covered_refused++;
      if (dut.pipe.r4_valid && dut.pipe.r4_kind[dut.pipe.KIND_POP] &&
          dut.dest_pop_hold[dut.pipe.r4_dest] && dut.hold_reg[dut.pipe.r4_dest])
        covered_held_pops++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------------------
  // +case=NAME runs one case alone (the random phase is named random_traffic).
  function automatic bit selected(string only, string name);
    return only == "" || only == name;
  endfunction

  initial begin
    int seed = 1;
    string only = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trace=%d", trace_dest));
    void'($value$plusargs("case=%s", only));
    void'($urandom(seed));
    $display("window test seed %0d", seed);
    test.model_reset();
    test.do_reset(8);

    if (selected(only, "back_to_back_expiry_one_group")) test.case_back_to_back_expiry_one_group();
    if (selected(only, "ack_straddles_wrap")) test.case_ack_straddles_wrap();
    if (selected(only, "ack_and_expiry_same_cycle")) test.case_ack_and_expiry_same_cycle();
    if (selected(only, "ack_while_read_in_flight")) test.case_ack_while_read_in_flight();
    if (selected(only, "replay_full_window")) test.case_replay_full_window();
    if (selected(only, "restart_under_traffic")) test.case_restart_under_traffic();
    if (selected(only, "session_start_epoch")) test.case_session_start_epoch();
    if (selected(only, "selective_ack_keeps_slot")) test.case_selective_ack_keeps_slot();
    if (selected(only, "replay_resends_acked")) test.case_replay_resends_acked();
    if (selected(only, "disable_drains_window")) test.case_disable_drains_window();
    if (selected(only, "drain_meets_ack")) test.case_drain_meets_ack();
    if (selected(only, "drain_waits_for_slots")) test.case_drain_waits_for_slots();
    if (selected(only, "record_after_end")) test.case_record_after_end();
    if (selected(only, "replay_meets_stop")) test.case_replay_meets_stop();
    if (selected(only, "state_and_statistics")) test.case_state_and_statistics();
    if (selected(only, "hold_pops")) test.case_hold_pops();
    if (selected(only, "halt_without_standby")) test.case_halt_without_standby();
    if (selected(only, "ack_below_base")) test.case_ack_below_base();
    if (selected(only, "retry_limit_dead")) test.case_retry_limit_dead();
    if (selected(only, "ack_wrap_resends")) test.case_ack_wrap_resends();
    if (selected(only, "replay_full_window_4096")) test.case_replay_full_window_4096();
    if (selected(only, "restart_halted")) test.case_restart_halted();
    if (selected(only, "restart_nocopy")) test.case_restart_nocopy();
    if (selected(only, "restart_meets_halt")) test.case_restart_meets_halt();
    if (selected(only, "nocopy_cause")) test.case_nocopy_cause();
    if (selected(only, "nocopy_returned")) test.case_nocopy_returned();
    if (selected(only, "nocopy_session_end")) test.case_nocopy_session_end();
    if (selected(only, "nocopy_read_after_mark")) test.case_nocopy_read_after_mark();
    if (selected(only, "nocopy_write_then_read")) test.case_nocopy_write_then_read();
    if (selected(only, "nocopy_read_then_write")) test.case_nocopy_read_then_write();
    if (selected(only, "nocopy_read_acked")) test.case_nocopy_read_acked();
    if (selected(only, "nocopy_not_enabled")) test.case_nocopy_not_enabled();
    if (selected(only, "random_traffic")) test.random_traffic(seed);

    if (errors == 0) $display("TEST window PASS");
    else $display("TEST window FAIL %s", first_error);
    $finish;
  end

endmodule
