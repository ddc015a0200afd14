// Window tracker with per-destination sequence state, the frame-state pipeline, acks, pops and replay.
module bru_window (
    clk,
    rst,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_port,
    cfg_dest_region_base,
    cfg_dest_region_log2,
    cfg_dest_window_limit,
    cfg_dest_start_seq,
    cfg_dest_retry_limit,
    cfg_dest_epoch,
    s_reserve_valid,
    s_reserve_ready,
    s_reserve_dest,
    m_reserve_rsp_valid,
    m_reserve_rsp_ok,
    m_reserve_rsp_seq,
    m_reserve_rsp_epoch,
    m_reserve_rsp_pos,
    s_record_valid,
    s_record_ready,
    s_record_dest,
    s_record_seq,
    s_record_slot,
    s_record_length,
    s_ack_valid,
    s_ack_ready,
    s_ack_dest,
    s_ack_epoch,
    s_ack_cum,
    s_ack_trigger,
    s_ack_bitmap,
    s_ack_echo,
    s_expire_valid,
    s_expire_ready,
    s_expire_slot,
    s_expire_dest,
    s_expire_pos,
    s_expire_epoch,
    s_nocopy_valid,
    s_nocopy_ready,
    s_nocopy_dest,
    s_nocopy_pos,
    s_nocopy_slot,
    s_nocopy_write,
    m_nocopy_taken_valid,
    m_nocopy_taken_slot,
    m_nocopy_taken_write,
    s_replay_valid,
    s_replay_ready,
    s_replay_dest,
    s_replay_restart,
    s_halt_valid,
    s_halt_ready,
    s_halt_dest,
    s_halt_epoch,
    s_pump_room,
    s_dest_hold,
    s_dest_empty,
    m_read_valid,
    m_read_ready,
    m_read_port,
    m_read_slot,
    m_read_dest,
    m_read_seq,
    m_read_length,
    m_read_epoch,
    m_read_pos,
    m_read_retries,
    m_read_ref_valid,
    m_read_ref_slot,
    m_release_valid,
    m_release_slot,
    m_release_dest,
    m_dead_valid,
    m_dead_dest,
    m_dead_epoch,
    m_rtt_valid,
    m_rtt_dest,
    m_rtt_echo,
    m_dest_room,
    m_dest_base,
    m_dest_epoch,
    m_dest_halted,
    m_dest_nocopy,
    m_dest_state,
    m_dest_next,
    m_stat_ack,
    m_stat_ack_ignored,
    m_stat_expire_dropped,
    m_stat_dest,
    m_stat_expiry,
    m_stat_expiry_dest,
    m_err_record
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  parameter NUM_DESTS = 1 << BRU_DEST_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam NUM_PORTS = 1 << BRU_PORT_W;
  localparam GROUPS = 1 << (BRU_POS_W - 6);
  localparam WORD_W = BRU_POS_W - 2;
  localparam GROUP_W = BRU_POS_W - 6;
  localparam BIT_W = 6;
  localparam GEN_W = 2;
  localparam LOG2_W = 4;
  localparam COUNT_W = 13;  // frames in a window, up to 4,096
  localparam STATE_W = BRU_DEST_STATE_W;
  localparam [GEN_W-1:0] GEN_ONE = 1;
  localparam [BRU_EPOCH_W-1:0] EPOCH_ONE = 1;
  localparam [BRU_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;

  input wire clk;
  input wire rst;
  // DESTINATION ROWS
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire cfg_dest_enable;
  input wire [BRU_PORT_W-1:0] cfg_dest_port;
  input wire [BRU_POS_W-1:0] cfg_dest_region_base;
  input wire [LOG2_W-1:0] cfg_dest_region_log2;
  input wire [COUNT_W-1:0] cfg_dest_window_limit;
  input wire [BRU_SEQ_W-1:0] cfg_dest_start_seq;
  input wire [BRU_RETRY_W-1:0] cfg_dest_retry_limit;
  input wire [BRU_EPOCH_W-1:0] cfg_dest_epoch;
  // SEQUENCE RESERVATION
  input wire s_reserve_valid;
  output wire s_reserve_ready;
  input wire [BRU_DEST_W-1:0] s_reserve_dest;
  output reg m_reserve_rsp_valid;
  output reg m_reserve_rsp_ok;
  output reg [BRU_SEQ_W-1:0] m_reserve_rsp_seq;
  output reg [BRU_EPOCH_W-1:0] m_reserve_rsp_epoch;
  output reg [BRU_POS_W-1:0] m_reserve_rsp_pos;
  // RECORD
  input wire s_record_valid;
  output wire s_record_ready;
  input wire [BRU_DEST_W-1:0] s_record_dest;
  input wire [BRU_SEQ_W-1:0] s_record_seq;
  input wire [BRU_SLOT_W-1:0] s_record_slot;
  input wire [BRU_LEN_W-1:0] s_record_length;
  // ACKS
  input wire [NUM_PORTS-1:0] s_ack_valid;
  output wire [NUM_PORTS-1:0] s_ack_ready;
  input wire [NUM_PORTS*BRU_DEST_W-1:0] s_ack_dest;
  input wire [NUM_PORTS*BRU_EPOCH_W-1:0] s_ack_epoch;
  input wire [NUM_PORTS*BRU_SEQ_W-1:0] s_ack_cum;
  input wire [NUM_PORTS*BRU_SEQ_W-1:0] s_ack_trigger;
  input wire [NUM_PORTS*BRU_BITMAP_W-1:0] s_ack_bitmap;
  input wire [NUM_PORTS*BRU_TIME_W-1:0] s_ack_echo;
  // EXPIRIES
  input wire s_expire_valid;
  output wire s_expire_ready;
  input wire [BRU_SLOT_W-1:0] s_expire_slot;
  input wire [BRU_DEST_W-1:0] s_expire_dest;
  input wire [BRU_POS_W-1:0] s_expire_pos;
  input wire [BRU_EPOCH_W-1:0] s_expire_epoch;
  // NO-COPY MARKS
  input wire s_nocopy_valid;
  output wire s_nocopy_ready;
  input wire [BRU_DEST_W-1:0] s_nocopy_dest;
  input wire [BRU_POS_W-1:0] s_nocopy_pos;
  input wire [BRU_SLOT_W-1:0] s_nocopy_slot;
  input wire s_nocopy_write;  // the report is of a write, else of a read
  output wire m_nocopy_taken_valid;  // a report taken by the pipeline, live or not
  output wire [BRU_SLOT_W-1:0] m_nocopy_taken_slot;
  output wire m_nocopy_taken_write;
  // REPLAY MARKS
  input wire s_replay_valid;
  output wire s_replay_ready;
  input wire [BRU_DEST_W-1:0] s_replay_dest;
  input wire s_replay_restart;
  // HALTS
  input wire s_halt_valid;
  output wire s_halt_ready;
  input wire [BRU_DEST_W-1:0] s_halt_dest;
  input wire [BRU_EPOCH_W-1:0] s_halt_epoch;
  // RETRANSMISSION READS
  input wire [NUM_PORTS-1:0] s_pump_room;
  input wire [NUM_DESTS-1:0] s_dest_hold;
  // SLOT ALLOCATOR
  input wire [NUM_DESTS-1:0] s_dest_empty;  // the destination holds no DRAM slot
  output wire m_read_valid;
  input wire m_read_ready;
  output wire [BRU_PORT_W-1:0] m_read_port;
  output wire [BRU_SLOT_W-1:0] m_read_slot;
  output wire [BRU_DEST_W-1:0] m_read_dest;
  output wire [BRU_SEQ_W-1:0] m_read_seq;
  output wire [BRU_LEN_W-1:0] m_read_length;
  output wire [BRU_EPOCH_W-1:0] m_read_epoch;
  output wire [BRU_POS_W-1:0] m_read_pos;
  output wire [BRU_RETRY_W-1:0] m_read_retries;
  output wire m_read_ref_valid;
  output wire [BRU_SLOT_W-1:0] m_read_ref_slot;
  // RELEASES
  output wire [3:0] m_release_valid;
  output wire [4*BRU_SLOT_W-1:0] m_release_slot;
  output wire [4*BRU_DEST_W-1:0] m_release_dest;
  // DEAD REPORTS AND RTT SAMPLES
  output reg m_dead_valid;
  output reg [BRU_DEST_W-1:0] m_dead_dest;
  output reg [BRU_EPOCH_W-1:0] m_dead_epoch;
  output wire m_rtt_valid;
  output wire [BRU_DEST_W-1:0] m_rtt_dest;
  output wire [BRU_TIME_W-1:0] m_rtt_echo;
  // DESTINATION STATUS
  output reg [NUM_DESTS-1:0] m_dest_room;
  output wire [NUM_DESTS*BRU_SEQ_W-1:0] m_dest_base;
  output wire [NUM_DESTS*BRU_EPOCH_W-1:0] m_dest_epoch;
  output wire [NUM_DESTS-1:0] m_dest_halted;
  output wire [NUM_DESTS-1:0] m_dest_nocopy;
  output wire [NUM_DESTS*STATE_W-1:0] m_dest_state;
  output wire [NUM_DESTS*BRU_SEQ_W-1:0] m_dest_next;
  // STATISTICS
  output wire m_stat_ack;
  output wire m_stat_ack_ignored;
  output wire m_stat_expire_dropped;
  output wire [BRU_DEST_W-1:0] m_stat_dest;
  output wire m_stat_expiry;
  output wire [BRU_DEST_W-1:0] m_stat_expiry_dest;
  output wire m_err_record;

  // RUN FLAG
  // Inputs are refused in reset and in the first cycle after it.
  reg  run_reg;
  wire run = run_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // FLAT DESTINATION STATE
  wire [NUM_DESTS-1:0] dest_enable;
  wire [NUM_DESTS*BRU_PORT_W-1:0] dest_port;
  wire [NUM_DESTS*COUNT_W-1:0] dest_limit;
  wire [NUM_DESTS*BRU_RETRY_W-1:0] dest_retry_limit;
  wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_next;
  wire [NUM_DESTS*COUNT_W-1:0] dest_count;
  wire [NUM_DESTS*BRU_EPOCH_W-1:0] dest_epoch;
  wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  wire [NUM_DESTS-1:0] dest_halted;
  wire [NUM_DESTS-1:0] dest_nocopy;
  wire [NUM_DESTS-1:0] dest_replaying;
  wire [NUM_DESTS-1:0] dest_busy;
  wire [NUM_DESTS-1:0] dest_dead_pending;
  wire [NUM_DESTS-1:0] dest_due_any;
  wire [NUM_DESTS-1:0] dest_clearing;
  wire [NUM_DESTS-1:0] dest_draining;
  wire [NUM_DESTS-1:0] dest_standby;
  wire [NUM_DESTS-1:0] dest_intake_pending;
  wire [NUM_DESTS-1:0] dest_pop_pending;
  wire [NUM_DESTS-1:0] dest_pop_hold;

  // POP HOLDS
  reg [NUM_DESTS-1:0] hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= {NUM_DESTS{1'b0}};
    end else begin
      hold_reg <= s_dest_hold;
    end
  end

  // SESSIONS
  // An enable while the destination drains is refused by the control unit and ignored here.
  reg [NUM_DESTS-1:0] cfg_hit;
  reg [NUM_DESTS-1:0] session_start;
  reg [NUM_DESTS-1:0] session_stop;
  integer i;

  always @* begin
    for (i = 0; i < NUM_DESTS; i = i + 1) begin
      cfg_hit[i] = cfg_dest_we && (cfg_dest_index == i[BRU_DEST_W-1:0]);
      session_start[i] = cfg_hit[i] && cfg_dest_enable && !dest_enable[i] && !dest_draining[i];
      session_stop[i] = cfg_hit[i] && !cfg_dest_enable && dest_enable[i];
    end
  end

  // SEQUENCE RESERVATION
  // A reservation is refused while the destination's row is being written in the same cycle.
  wire [BRU_SEQ_W-1:0] reserve_next = dest_next[s_reserve_dest*BRU_SEQ_W+:BRU_SEQ_W];
  wire [COUNT_W-1:0] reserve_count = dest_count[s_reserve_dest*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] reserve_limit = dest_limit[s_reserve_dest*COUNT_W+:COUNT_W];
  wire [LOG2_W-1:0] reserve_log2 = dest_region_log2[s_reserve_dest*LOG2_W+:LOG2_W];
  wire [BRU_POS_W-1:0] reserve_region = dest_region_base[s_reserve_dest*BRU_POS_W+:BRU_POS_W];
  wire [BRU_POS_W-1:0] reserve_mask = ~({BRU_POS_W{1'b1}} << reserve_log2);
  wire [DEST_INDEX_W-1:0] reserve_index = s_reserve_dest[DEST_INDEX_W-1:0];
  wire reserve_take = run && s_reserve_valid;
  wire reserve_ok = reserve_take && dest_enable[reserve_index] && !dest_halted[reserve_index] &&
      !dest_replaying[reserve_index] && !dest_clearing[reserve_index] &&
      (reserve_count < reserve_limit) && !cfg_hit[reserve_index];
  wire [BRU_SEQ_W-1:0] reserve_next_plus = reserve_next + SEQ_ONE;

  assign s_reserve_ready = run;

  always @(posedge clk) begin
    if (rst) begin
      m_reserve_rsp_valid <= 1'b0;
    end else begin
      m_reserve_rsp_valid <= reserve_take;
    end
  end

  always @(posedge clk) begin
    m_reserve_rsp_ok <= reserve_ok;
    m_reserve_rsp_seq <= reserve_next;
    m_reserve_rsp_epoch <= dest_epoch[s_reserve_dest*BRU_EPOCH_W+:BRU_EPOCH_W];
    m_reserve_rsp_pos   <= (reserve_region & ~reserve_mask) | (reserve_next[BRU_POS_W-1:0] & reserve_mask);
  end

  // UNIT EVENTS
  wire busy_set_valid;
  wire [BRU_DEST_W-1:0] busy_set_dest;
  wire reject_valid;
  wire [BRU_DEST_W-1:0] reject_dest;
  wire ack_done_valid;
  wire [BRU_DEST_W-1:0] ack_done_dest;
  wire sweep_done_valid;
  wire stat_hold;
  wire replay_accept_valid;
  wire replay_accept_mark;
  wire [BRU_DEST_W-1:0] replay_accept_dest;
  wire replay_finish_valid;
  wire [BRU_DEST_W-1:0] replay_finish_dest;
  wire drain_finish_valid;
  wire [BRU_DEST_W-1:0] drain_finish_dest;
  wire update_valid;
  wire [BRU_DEST_W-1:0] update_dest;
  wire update_base_write;
  wire [BRU_SEQ_W-1:0] update_base;
  wire [2:0] update_advance;
  wire update_halt;
  wire update_dead;
  wire [BRU_EPOCH_W-1:0] update_epoch;
  wire [2:0] update_due_added;
  wire [2:0] update_due_removed;
  wire [NUM_DESTS-1:0] dead_grant;
  wire [DEST_INDEX_W-1:0] dead_grant_index;
  wire dead_grant_valid;

  // HALTS
  // A halt of an old epoch or of a disabled destination is taken and dropped. A halt waits out
  // the take cycle of a restart of its destination, so it is judged against the new epoch.
  wire halt_meets_restart = replay_accept_valid && s_replay_restart &&
      (replay_accept_dest == s_halt_dest);
  wire halt_accept = run && s_halt_valid && !halt_meets_restart;

  assign s_halt_ready = run && !halt_meets_restart;

  // PER-DESTINATION STATE
  // Operations carry the generation of their destination from the cycle they are found live,
  // and the modify and write stages drop one whose generation has moved. The drain does not
  // start while an operation of its destination waits ahead of the pipeline, and a pop that
  // slips past it finds the destination held. An issued operation is written six cycles later,
  // while two session starts are at least a stop commit, a drain and an enabling commit apart,
  // so an operation meets at most one start and two bits leave a margin.
  genvar d;
  generate
    for (d = 0; d < NUM_DESTS; d = d + 1) begin : dest_state
      localparam [BRU_DEST_W-1:0] INDEX = d;

      reg enable_reg;
      reg [BRU_PORT_W-1:0] port_reg;
      reg [COUNT_W-1:0] limit_reg;
      reg [BRU_RETRY_W-1:0] retry_limit_reg;
      reg [BRU_POS_W-1:0] region_base_reg;
      reg [LOG2_W-1:0] region_log2_reg;
      reg [BRU_SEQ_W-1:0] base_reg;
      reg [BRU_SEQ_W-1:0] next_reg;
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] due_count_reg;
      reg [BRU_EPOCH_W-1:0] epoch_reg;
      reg [GEN_W-1:0] gen_reg;  // session starts modulo four
      reg halted_reg;
      reg nocopy_reg;  // halted by a needed frame without a copy
      reg replaying_reg;
      reg restarting_reg;
      reg standby_reg;
      reg busy_reg;
      reg dead_pending_reg;

      wire reserved = reserve_ok && (s_reserve_dest == INDEX);
      wire updated = update_valid && (update_dest == INDEX);
      wire [   COUNT_W-1:0] advanced = (updated && update_base_write) ?
          {{(COUNT_W - 3) {1'b0}}, update_advance} : COUNT_ZERO;
      wire [COUNT_W-1:0] reserved_count = reserved ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : COUNT_ZERO;
      wire [   COUNT_W-1:0] due_delta_up = updated ?
          {{(COUNT_W - 3) {1'b0}}, update_due_added} : COUNT_ZERO;
      wire [   COUNT_W-1:0] due_delta_down = updated ?
          {{(COUNT_W - 3) {1'b0}}, update_due_removed} : COUNT_ZERO;
      wire replay_accepted = replay_accept_valid && (replay_accept_dest == INDEX);
      wire replay_marked = replay_accepted && replay_accept_mark;
      wire replay_finished = replay_finish_valid && (replay_finish_dest == INDEX);
      wire drain_finished = drain_finish_valid && (drain_finish_dest == INDEX);
      wire dead_reported = dead_grant_valid && dead_grant[d];
      wire dead_found = updated && update_dead && (update_epoch == epoch_reg) && enable_reg;
      wire halt_taken = halt_accept && (s_halt_dest == INDEX) && (s_halt_epoch == epoch_reg) &&
          enable_reg;

      // CONTROL STATE
      always @(posedge clk) begin
        if (rst) begin
          enable_reg       <= 1'b0;
          port_reg         <= {BRU_PORT_W{1'b0}};
          limit_reg        <= COUNT_ZERO;
          retry_limit_reg  <= {BRU_RETRY_W{1'b0}};
          region_base_reg  <= {BRU_POS_W{1'b0}};
          region_log2_reg  <= {LOG2_W{1'b0}};
          base_reg         <= {BRU_SEQ_W{1'b0}};
          next_reg         <= {BRU_SEQ_W{1'b0}};
          count_reg        <= COUNT_ZERO;
          due_count_reg    <= COUNT_ZERO;
          epoch_reg        <= {BRU_EPOCH_W{1'b0}};
          gen_reg          <= {GEN_W{1'b0}};
          halted_reg       <= 1'b0;
          nocopy_reg       <= 1'b0;
          replaying_reg    <= 1'b0;
          restarting_reg   <= 1'b0;
          standby_reg      <= 1'b0;
          busy_reg         <= 1'b0;
          dead_pending_reg <= 1'b0;
        end else begin
          // window movement
          count_reg     <= count_reg + reserved_count - advanced;
          due_count_reg <= due_count_reg + due_delta_up - due_delta_down;
          if (reserved) begin
            next_reg <= reserve_next_plus;
          end
          if (updated && update_base_write) begin
            base_reg <= update_base;
          end
          if ((updated && update_halt) || halt_taken) begin
            halted_reg <= 1'b1;
          end
          if (updated && update_halt) begin
            nocopy_reg <= 1'b1;
          end

          // ack ownership
          if (busy_set_valid && (busy_set_dest == INDEX)) begin
            busy_reg <= 1'b1;
          end else if ((reject_valid && (reject_dest == INDEX)) ||
                       (ack_done_valid && (ack_done_dest == INDEX))) begin
            busy_reg <= 1'b0;
          end

          // failover and restart
          // A dead report found under an old epoch is dropped, and a replay accepted in the same
          // cycle discards the pending report of the old epoch. A restart also clears a halt
          // raised by the frame state in its take cycle, because the cause stays in the entry
          // and the mark halts again at the frame that has no copy. A replay taken after the
          // session has ended only steps the epoch.
          if (replay_accepted) begin
            epoch_reg        <= epoch_reg + EPOCH_ONE;
            dead_pending_reg <= 1'b0;
          end
          if (replay_marked) begin
            replaying_reg  <= 1'b1;
            restarting_reg <= s_replay_restart;
            if (s_replay_restart) begin
              halted_reg  <= 1'b0;
              nocopy_reg  <= 1'b0;
              standby_reg <= 1'b0;
            end
          end else if (!replay_accepted) begin
            if (replay_finished) begin
              replaying_reg <= 1'b0;
              standby_reg   <= !restarting_reg;
            end
            if (halt_taken) begin
              dead_pending_reg <= 1'b0;
            end else if (dead_found) begin
              dead_pending_reg <= 1'b1;
            end else if (dead_reported) begin
              dead_pending_reg <= 1'b0;
            end
          end

          // row writes
          if (cfg_hit[d]) begin
            enable_reg      <= cfg_dest_enable && !dest_draining[d];
            port_reg        <= cfg_dest_port;
            limit_reg       <= cfg_dest_window_limit;
            retry_limit_reg <= cfg_dest_retry_limit;
          end
          if (session_start[d]) begin
            region_base_reg  <= cfg_dest_region_base;
            region_log2_reg  <= cfg_dest_region_log2;
            base_reg         <= cfg_dest_start_seq;
            next_reg         <= cfg_dest_start_seq;
            count_reg        <= COUNT_ZERO;
            due_count_reg    <= COUNT_ZERO;
            epoch_reg        <= cfg_dest_epoch;
            gen_reg          <= gen_reg + GEN_ONE;
            halted_reg       <= 1'b0;
            nocopy_reg       <= 1'b0;
            replaying_reg    <= 1'b0;
            restarting_reg   <= 1'b0;
            standby_reg      <= 1'b0;
            dead_pending_reg <= 1'b0;
          end

          // session end
          // No report is raised for an ended session, a mark under way is abandoned, and the
          // drain leaves an empty window.
          if (session_stop[d]) begin
            dead_pending_reg <= 1'b0;
            replaying_reg    <= 1'b0;
            restarting_reg   <= 1'b0;
          end
          if (drain_finished) begin
            base_reg      <= next_reg;
            count_reg     <= COUNT_ZERO;
            due_count_reg <= COUNT_ZERO;
            halted_reg    <= 1'b0;
            nocopy_reg    <= 1'b0;
          end
        end
      end

      assign dest_enable[d] = enable_reg;
      assign dest_port[d*BRU_PORT_W+:BRU_PORT_W] = port_reg;
      assign dest_limit[d*COUNT_W+:COUNT_W] = limit_reg;
      assign dest_retry_limit[d*BRU_RETRY_W+:BRU_RETRY_W] = retry_limit_reg;
      assign dest_region_base[d*BRU_POS_W+:BRU_POS_W] = region_base_reg;
      assign dest_region_log2[d*LOG2_W+:LOG2_W] = region_log2_reg;
      assign dest_base[d*BRU_SEQ_W+:BRU_SEQ_W] = base_reg;
      assign dest_next[d*BRU_SEQ_W+:BRU_SEQ_W] = next_reg;
      assign dest_count[d*COUNT_W+:COUNT_W] = count_reg;
      assign dest_epoch[d*BRU_EPOCH_W+:BRU_EPOCH_W] = epoch_reg;
      assign dest_gen[d*GEN_W+:GEN_W] = gen_reg;
      assign dest_halted[d] = halted_reg;
      assign dest_nocopy[d] = nocopy_reg;
      assign dest_replaying[d] = replaying_reg;
      assign dest_standby[d] = standby_reg;
      assign dest_busy[d] = busy_reg;
      assign dest_dead_pending[d] = dead_pending_reg;
      assign dest_due_any[d] = due_count_reg != COUNT_ZERO;
    end
  endgenerate

  // WINDOW ROOM
  always @(posedge clk) begin
    if (rst) begin
      m_dest_room <= {NUM_DESTS{1'b0}};
    end else begin
      for (i = 0; i < NUM_DESTS; i = i + 1) begin
        m_dest_room[i] <= dest_enable[i] && !dest_halted[i] && !dest_replaying[i] &&
            !dest_clearing[i] && (dest_count[i*COUNT_W+:COUNT_W] < dest_limit[i*COUNT_W+:COUNT_W]);
      end
    end
  end

  // DESTINATION STATES
  // The tracker has no input for a dead report accepted with a standby, so a destination reads
  // DEAD only while its replay mark runs and STANDBY after the mark.
  reg [NUM_DESTS*STATE_W-1:0] state_code;

  always @* begin
    for (i = 0; i < NUM_DESTS; i = i + 1) begin
      if (dest_draining[i]) begin
        state_code[i*STATE_W+:STATE_W] = BRU_DEST_STATE_DRAINING;
      end else if (!dest_enable[i]) begin
        state_code[i*STATE_W+:STATE_W] = BRU_DEST_STATE_DISABLED;
      end else if (dest_halted[i]) begin
        state_code[i*STATE_W+:STATE_W] = BRU_DEST_STATE_HALTED;
      end else if (dest_replaying[i]) begin
        state_code[i*STATE_W+:STATE_W] = BRU_DEST_STATE_DEAD;
      end else if (dest_standby[i]) begin
        state_code[i*STATE_W+:STATE_W] = BRU_DEST_STATE_STANDBY;
      end else begin
        state_code[i*STATE_W+:STATE_W] = BRU_DEST_STATE_ACTIVE;
      end
    end
  end

  // Pops wait while a destination is not ACTIVE or STANDBY, while it is being cleared and while
  // the top level holds it.
  assign dest_pop_hold = ~dest_enable | dest_halted | dest_replaying | dest_clearing | hold_reg;

  assign m_dest_base   = dest_base;
  assign m_dest_next   = dest_next;
  assign m_dest_epoch  = dest_epoch;
  assign m_dest_halted = dest_halted;
  assign m_dest_nocopy = dest_nocopy;
  assign m_dest_state  = state_code;

  // DEAD REPORTS
  // Reports wait while the destination's replay mark runs.
  bru_rr_arbiter #(
      .COUNT(NUM_DESTS)
  ) dead_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (dest_dead_pending & ~dest_replaying),
      .advance    (dead_grant_valid),
      .grant      (dead_grant),
      .grant_index(dead_grant_index),
      .grant_valid(dead_grant_valid)
  );

  always @(posedge clk) begin
    if (rst) begin
      m_dead_valid <= 1'b0;
    end else begin
      m_dead_valid <= dead_grant_valid;
    end
  end

  always @(posedge clk) begin
    m_dead_dest  <= {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, dead_grant_index};
    m_dead_epoch <= dest_epoch[dead_grant_index*BRU_EPOCH_W+:BRU_EPOCH_W];
  end

  // ACK FRONT END
  wire [BRU_DEST_W-1:0] stat_ack_dest;
  wire [           5:0] ack_order_taken;
  wire                  ack_order_take;
  wire [           5:0] ack_order_done;
  wire                  ack_op_valid;
  wire                  ack_op_ready;
  wire                  ack_op_cumulative;
  wire [BRU_DEST_W-1:0] ack_op_dest;
  wire [     GEN_W-1:0] ack_op_gen;
  wire [    WORD_W-1:0] ack_op_word;
  wire [           3:0] ack_op_mask;
  wire [           1:0] ack_op_start;
  wire                  ack_op_last;
  wire [ BRU_SEQ_W-3:0] ack_op_seq_word;
  wire [ BRU_SEQ_W-1:0] ack_op_seq_next;
  wire [    WORD_W-1:0] ack_op_next_word;

  bru_window_ack #(
      .NUM_DESTS(NUM_DESTS)
  ) ack (
      .clk               (clk),
      .rst               (rst),
      .run               (run),
      .s_ack_valid       (s_ack_valid),
      .s_ack_ready       (s_ack_ready),
      .s_ack_dest        (s_ack_dest),
      .s_ack_epoch       (s_ack_epoch),
      .s_ack_cum         (s_ack_cum),
      .s_ack_trigger     (s_ack_trigger),
      .s_ack_bitmap      (s_ack_bitmap),
      .s_ack_echo        (s_ack_echo),
      .dest_base         (dest_base),
      .dest_next         (dest_next),
      .dest_epoch        (dest_epoch),
      .dest_enable       (dest_enable),
      .dest_clearing     (dest_clearing),
      .dest_busy         (dest_busy),
      .dest_gen          (dest_gen),
      .dest_region_base  (dest_region_base),
      .dest_region_log2  (dest_region_log2),
      .stat_hold         (stat_hold),
      .busy_set_valid    (busy_set_valid),
      .busy_set_dest     (busy_set_dest),
      .reject_valid      (reject_valid),
      .reject_dest       (reject_dest),
      .order_taken       (ack_order_taken),
      .order_take        (ack_order_take),
      .order_done        (ack_order_done),
      .ack_op_valid      (ack_op_valid),
      .ack_op_ready      (ack_op_ready),
      .ack_op_cumulative (ack_op_cumulative),
      .ack_op_dest       (ack_op_dest),
      .ack_op_gen        (ack_op_gen),
      .ack_op_word       (ack_op_word),
      .ack_op_mask       (ack_op_mask),
      .ack_op_start      (ack_op_start),
      .ack_op_last       (ack_op_last),
      .ack_op_seq_word   (ack_op_seq_word),
      .ack_op_seq_next   (ack_op_seq_next),
      .ack_op_next_word  (ack_op_next_word),
      .m_rtt_valid       (m_rtt_valid),
      .m_rtt_dest        (m_rtt_dest),
      .m_rtt_echo        (m_rtt_echo),
      .m_stat_ack        (m_stat_ack),
      .m_stat_ack_ignored(m_stat_ack_ignored),
      .m_stat_ack_dest   (stat_ack_dest)
  );

  // RECORD, EXPIRY AND NO-COPY INTAKE
  wire                   record_op_valid;
  wire                   record_op_ready;
  wire [ BRU_DEST_W-1:0] record_op_dest;
  wire [      GEN_W-1:0] record_op_gen;
  wire                   record_op_live;
  wire [     WORD_W-1:0] record_op_word;
  wire [            1:0] record_op_entry;
  wire [ BRU_SLOT_W-1:0] record_op_slot;
  wire [  BRU_LEN_W-1:0] record_op_length;
  wire                   expire_op_valid;
  wire                   expire_op_ready;
  wire [ BRU_DEST_W-1:0] expire_op_dest;
  wire [      GEN_W-1:0] expire_op_gen;
  wire                   expire_op_live;
  wire [     WORD_W-1:0] expire_op_word;
  wire [            1:0] expire_op_entry;
  wire [ BRU_SLOT_W-1:0] expire_op_slot;
  wire [BRU_EPOCH_W-1:0] expire_op_epoch;
  wire                   nocopy_op_valid;
  wire                   nocopy_op_ready;
  wire [ BRU_DEST_W-1:0] nocopy_op_dest;
  wire [      GEN_W-1:0] nocopy_op_gen;
  wire                   nocopy_op_live;
  wire [     WORD_W-1:0] nocopy_op_word;
  wire [            1:0] nocopy_op_entry;
  wire [ BRU_SLOT_W-1:0] nocopy_op_slot;
  wire                   nocopy_op_write;

  bru_window_intake #(
      .NUM_DESTS(NUM_DESTS)
  ) intake (
      .clk                 (clk),
      .rst                 (rst),
      .run                 (run),
      .s_record_valid      (s_record_valid),
      .s_record_ready      (s_record_ready),
      .s_record_dest       (s_record_dest),
      .s_record_seq        (s_record_seq),
      .s_record_slot       (s_record_slot),
      .s_record_length     (s_record_length),
      .s_expire_valid      (s_expire_valid),
      .s_expire_ready      (s_expire_ready),
      .s_expire_slot       (s_expire_slot),
      .s_expire_dest       (s_expire_dest),
      .s_expire_pos        (s_expire_pos),
      .s_expire_epoch      (s_expire_epoch),
      .s_nocopy_valid      (s_nocopy_valid),
      .s_nocopy_ready      (s_nocopy_ready),
      .s_nocopy_dest       (s_nocopy_dest),
      .s_nocopy_pos        (s_nocopy_pos),
      .s_nocopy_slot       (s_nocopy_slot),
      .s_nocopy_write      (s_nocopy_write),
      .ack_order_taken     (ack_order_taken),
      .ack_order_take      (ack_order_take),
      .ack_order_done      (ack_order_done),
      .dest_base           (dest_base),
      .dest_next           (dest_next),
      .dest_enable         (dest_enable),
      .dest_clearing       (dest_clearing),
      .dest_gen            (dest_gen),
      .dest_region_base    (dest_region_base),
      .dest_region_log2    (dest_region_log2),
      .record_op_valid     (record_op_valid),
      .record_op_ready     (record_op_ready),
      .record_op_dest      (record_op_dest),
      .record_op_gen       (record_op_gen),
      .record_op_live      (record_op_live),
      .record_op_word      (record_op_word),
      .record_op_entry     (record_op_entry),
      .record_op_slot      (record_op_slot),
      .record_op_length    (record_op_length),
      .expire_op_valid     (expire_op_valid),
      .expire_op_ready     (expire_op_ready),
      .expire_op_dest      (expire_op_dest),
      .expire_op_gen       (expire_op_gen),
      .expire_op_live      (expire_op_live),
      .expire_op_word      (expire_op_word),
      .expire_op_entry     (expire_op_entry),
      .expire_op_slot      (expire_op_slot),
      .expire_op_epoch     (expire_op_epoch),
      .nocopy_op_valid     (nocopy_op_valid),
      .nocopy_op_ready     (nocopy_op_ready),
      .nocopy_op_dest      (nocopy_op_dest),
      .nocopy_op_gen       (nocopy_op_gen),
      .nocopy_op_live      (nocopy_op_live),
      .nocopy_op_word      (nocopy_op_word),
      .nocopy_op_entry     (nocopy_op_entry),
      .nocopy_op_slot      (nocopy_op_slot),
      .nocopy_op_write     (nocopy_op_write),
      .m_nocopy_taken_valid(m_nocopy_taken_valid),
      .m_nocopy_taken_slot (m_nocopy_taken_slot),
      .m_nocopy_taken_write(m_nocopy_taken_write),
      .dest_intake_pending (dest_intake_pending),
      .m_err_record        (m_err_record)
  );

  // REGION CLEAR, REPLAY MARK AND DRAIN
  wire                  sweep_op_valid;
  wire                  sweep_op_ready;
  wire                  sweep_op_mark;
  wire                  sweep_op_drain;
  wire [BRU_DEST_W-1:0] sweep_op_dest;
  wire [     GEN_W-1:0] sweep_op_gen;
  wire [    WORD_W-1:0] sweep_op_word;
  wire [           3:0] sweep_op_mask;
  wire                  sweep_op_last;

  bru_window_sweep #(
      .NUM_DESTS(NUM_DESTS)
  ) sweep (
      .clk                (clk),
      .rst                (rst),
      .run                (run),
      .session_start      (session_start),
      .session_stop       (session_stop),
      .s_replay_valid     (s_replay_valid),
      .s_replay_ready     (s_replay_ready),
      .s_replay_dest      (s_replay_dest),
      .dest_enable        (dest_enable),
      .dest_empty         (s_dest_empty),
      .dest_base          (dest_base),
      .dest_count         (dest_count),
      .dest_gen           (dest_gen),
      .dest_region_base   (dest_region_base),
      .dest_region_log2   (dest_region_log2),
      .dest_busy          (dest_busy),
      .dest_intake_pending(dest_intake_pending),
      .dest_pop_pending   (dest_pop_pending),
      .sweep_done_valid   (sweep_done_valid),
      .replay_accept_valid(replay_accept_valid),
      .replay_accept_mark (replay_accept_mark),
      .replay_accept_dest (replay_accept_dest),
      .replay_finish_valid(replay_finish_valid),
      .replay_finish_dest (replay_finish_dest),
      .drain_finish_valid (drain_finish_valid),
      .drain_finish_dest  (drain_finish_dest),
      .dest_clearing      (dest_clearing),
      .dest_draining      (dest_draining),
      .sweep_op_valid     (sweep_op_valid),
      .sweep_op_ready     (sweep_op_ready),
      .sweep_op_mark      (sweep_op_mark),
      .sweep_op_drain     (sweep_op_drain),
      .sweep_op_dest      (sweep_op_dest),
      .sweep_op_gen       (sweep_op_gen),
      .sweep_op_word      (sweep_op_word),
      .sweep_op_mask      (sweep_op_mask),
      .sweep_op_last      (sweep_op_last)
  );

  // RETRANSMIT PUMPS
  wire                  pop_op_valid;
  wire                  pop_op_ready;
  wire [BRU_PORT_W-1:0] pop_op_port;
  wire [BRU_DEST_W-1:0] pop_op_dest;
  wire [     GEN_W-1:0] pop_op_gen;
  wire [   GROUP_W-1:0] pop_op_group;
  wire                  pop_op_base_group;
  wire [     BIT_W-1:0] pop_op_offset;
  wire                  pop_op_others;
  wire                  pump_miss_valid;
  wire                  pump_redirect_valid;
  wire [BRU_PORT_W-1:0] pump_event_port;
  wire [BRU_DEST_W-1:0] pump_event_dest;
  wire                  read_done_valid;
  wire [BRU_PORT_W-1:0] read_done_port;
  wire [    GROUPS-1:0] summary;

  bru_window_pump #(
      .NUM_DESTS(NUM_DESTS)
  ) pump (
      .clk                (clk),
      .rst                (rst),
      .run                (run),
      .s_pump_room        (s_pump_room),
      .dest_pop_hold      (dest_pop_hold),
      .dest_port          (dest_port),
      .dest_due_any       (dest_due_any),
      .dest_base          (dest_base),
      .dest_gen           (dest_gen),
      .dest_region_base   (dest_region_base),
      .dest_region_log2   (dest_region_log2),
      .summary            (summary),
      .pump_miss_valid    (pump_miss_valid),
      .pump_redirect_valid(pump_redirect_valid),
      .pump_event_port    (pump_event_port),
      .pump_event_dest    (pump_event_dest),
      .read_done_valid    (read_done_valid),
      .read_done_port     (read_done_port),
      .pop_op_valid       (pop_op_valid),
      .pop_op_ready       (pop_op_ready),
      .pop_op_port        (pop_op_port),
      .pop_op_dest        (pop_op_dest),
      .pop_op_gen         (pop_op_gen),
      .pop_op_group       (pop_op_group),
      .pop_op_base_group  (pop_op_base_group),
      .pop_op_offset      (pop_op_offset),
      .pop_op_others      (pop_op_others),
      .dest_pop_pending   (dest_pop_pending)
  );

  // FRAME-STATE PIPELINE
  wire [BRU_DEST_W-1:0] stat_expire_dest;

  bru_window_pipe #(
      .NUM_DESTS(NUM_DESTS)
  ) pipe (
      .clk                  (clk),
      .rst                  (rst),
      .ack_op_valid         (ack_op_valid),
      .ack_op_ready         (ack_op_ready),
      .ack_op_cumulative    (ack_op_cumulative),
      .ack_op_dest          (ack_op_dest),
      .ack_op_gen           (ack_op_gen),
      .ack_op_word          (ack_op_word),
      .ack_op_mask          (ack_op_mask),
      .ack_op_start         (ack_op_start),
      .ack_op_last          (ack_op_last),
      .ack_op_seq_word      (ack_op_seq_word),
      .ack_op_seq_next      (ack_op_seq_next),
      .ack_op_next_word     (ack_op_next_word),
      .sweep_op_valid       (sweep_op_valid),
      .sweep_op_ready       (sweep_op_ready),
      .sweep_op_mark        (sweep_op_mark),
      .sweep_op_drain       (sweep_op_drain),
      .sweep_op_dest        (sweep_op_dest),
      .sweep_op_gen         (sweep_op_gen),
      .sweep_op_word        (sweep_op_word),
      .sweep_op_mask        (sweep_op_mask),
      .sweep_op_last        (sweep_op_last),
      .record_op_valid      (record_op_valid),
      .record_op_ready      (record_op_ready),
      .record_op_dest       (record_op_dest),
      .record_op_gen        (record_op_gen),
      .record_op_live       (record_op_live),
      .record_op_word       (record_op_word),
      .record_op_entry      (record_op_entry),
      .record_op_slot       (record_op_slot),
      .record_op_length     (record_op_length),
      .nocopy_op_valid      (nocopy_op_valid),
      .nocopy_op_ready      (nocopy_op_ready),
      .nocopy_op_dest       (nocopy_op_dest),
      .nocopy_op_gen        (nocopy_op_gen),
      .nocopy_op_live       (nocopy_op_live),
      .nocopy_op_word       (nocopy_op_word),
      .nocopy_op_entry      (nocopy_op_entry),
      .nocopy_op_slot       (nocopy_op_slot),
      .nocopy_op_write      (nocopy_op_write),
      .expire_op_valid      (expire_op_valid),
      .expire_op_ready      (expire_op_ready),
      .expire_op_dest       (expire_op_dest),
      .expire_op_gen        (expire_op_gen),
      .expire_op_live       (expire_op_live),
      .expire_op_word       (expire_op_word),
      .expire_op_entry      (expire_op_entry),
      .expire_op_slot       (expire_op_slot),
      .expire_op_epoch      (expire_op_epoch),
      .pop_op_valid         (pop_op_valid),
      .pop_op_ready         (pop_op_ready),
      .pop_op_port          (pop_op_port),
      .pop_op_dest          (pop_op_dest),
      .pop_op_gen           (pop_op_gen),
      .pop_op_group         (pop_op_group),
      .pop_op_base_group    (pop_op_base_group),
      .pop_op_offset        (pop_op_offset),
      .pop_op_others        (pop_op_others),
      .dest_gen             (dest_gen),
      .dest_epoch           (dest_epoch),
      .dest_retry_limit     (dest_retry_limit),
      .dest_pop_hold        (dest_pop_hold),
      .dest_base            (dest_base),
      .dest_count           (dest_count),
      .dest_region_base     (dest_region_base),
      .dest_region_log2     (dest_region_log2),
      .update_valid         (update_valid),
      .update_dest          (update_dest),
      .update_base_write    (update_base_write),
      .update_base          (update_base),
      .update_advance       (update_advance),
      .update_halt          (update_halt),
      .update_dead          (update_dead),
      .update_epoch         (update_epoch),
      .update_due_added     (update_due_added),
      .update_due_removed   (update_due_removed),
      .ack_done_valid       (ack_done_valid),
      .ack_done_dest        (ack_done_dest),
      .sweep_done_valid     (sweep_done_valid),
      .stat_hold            (stat_hold),
      .pump_miss_valid      (pump_miss_valid),
      .pump_redirect_valid  (pump_redirect_valid),
      .pump_event_port      (pump_event_port),
      .pump_event_dest      (pump_event_dest),
      .read_done_valid      (read_done_valid),
      .read_done_port       (read_done_port),
      .summary              (summary),
      .m_release_valid      (m_release_valid),
      .m_release_slot       (m_release_slot),
      .m_release_dest       (m_release_dest),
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
      .m_stat_expire_dropped(m_stat_expire_dropped),
      .m_stat_expire_dest   (stat_expire_dest),
      .m_stat_expiry        (m_stat_expiry),
      .m_stat_expiry_dest   (m_stat_expiry_dest)
  );

  // STATISTICS DESTINATION
  // An ack decision never shares a cycle with an expiry leaving the pipeline (stat_hold).
  assign m_stat_dest = m_stat_expire_dropped ? stat_expire_dest : stat_ack_dest;

endmodule
