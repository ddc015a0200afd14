// Region clear at session start, replay marking after failover and the drain of an ended session.
module bru_window_sweep (
    clk,
    rst,
    run,
    session_start,
    session_stop,
    s_replay_valid,
    s_replay_ready,
    s_replay_dest,
    dest_enable,
    dest_empty,
    dest_base,
    dest_count,
    dest_gen,
    dest_region_base,
    dest_region_log2,
    dest_busy,
    dest_intake_pending,
    dest_pop_pending,
    sweep_done_valid,
    replay_accept_valid,
    replay_accept_mark,
    replay_accept_dest,
    replay_finish_valid,
    replay_finish_dest,
    drain_finish_valid,
    drain_finish_dest,
    dest_clearing,
    dest_draining,
    sweep_op_valid,
    sweep_op_ready,
    sweep_op_mark,
    sweep_op_drain,
    sweep_op_dest,
    sweep_op_gen,
    sweep_op_word,
    sweep_op_mask,
    sweep_op_last
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  parameter NUM_DESTS = 1 << BRU_DEST_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam WORD_W = BRU_POS_W - 2;
  localparam GEN_W = 2;
  localparam LOG2_W = 4;
  localparam COUNT_W = 13;
  localparam SPAN_W = 13;
  localparam STEP_W = SPAN_W - 2;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;
  localparam [STEP_W-1:0] STEP_ZERO = 0;
  localparam [STEP_W-1:0] STEP_ONE = 1;
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [LOG2_W-1:0] LOG2_WORD = 2;  // entries per word, log2

  // WALK STATES
  localparam WALK_IDLE = 2'd0;
  localparam WALK_ACTIVE = 2'd1;
  localparam WALK_WAIT = 2'd2;

  input wire clk;
  input wire rst;
  input wire run;
  // SESSIONS
  input wire [NUM_DESTS-1:0] session_start;
  input wire [NUM_DESTS-1:0] session_stop;
  // REPLAY REQUESTS
  input wire s_replay_valid;
  output wire s_replay_ready;
  input wire [BRU_DEST_W-1:0] s_replay_dest;
  // DESTINATION STATE
  input wire [NUM_DESTS-1:0] dest_enable;
  input wire [NUM_DESTS-1:0] dest_empty;  // the destination holds no DRAM slot
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  input wire [NUM_DESTS*COUNT_W-1:0] dest_count;
  input wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  input wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  input wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  input wire [NUM_DESTS-1:0] dest_busy;
  input wire [NUM_DESTS-1:0] dest_intake_pending;
  input wire [NUM_DESTS-1:0] dest_pop_pending;
  input wire sweep_done_valid;
  // EVENTS
  output wire replay_accept_valid;
  output wire replay_accept_mark;  // the take loads a mark; clear for an ended session
  output wire [BRU_DEST_W-1:0] replay_accept_dest;
  output wire replay_finish_valid;
  output wire [BRU_DEST_W-1:0] replay_finish_dest;
  output wire drain_finish_valid;
  output wire [BRU_DEST_W-1:0] drain_finish_dest;
  output wire [NUM_DESTS-1:0] dest_clearing;
  output wire [NUM_DESTS-1:0] dest_draining;
  // WORD OPERATIONS
  output wire sweep_op_valid;
  input wire sweep_op_ready;
  output wire sweep_op_mark;
  output wire sweep_op_drain;
  output wire [BRU_DEST_W-1:0] sweep_op_dest;
  output wire [GEN_W-1:0] sweep_op_gen;
  output wire [WORD_W-1:0] sweep_op_word;
  output reg [3:0] sweep_op_mask;
  output wire sweep_op_last;

  // REGION CLEAR
  // Destinations that start a session wait in pending_reg, and one is cleared at a time. A
  // restart or stop of the destination being cleared abandons its clear.
  reg     [ NUM_DESTS-1:0] pending_reg;
  reg                      clear_active;
  reg     [BRU_DEST_W-1:0] clear_dest;
  reg     [     GEN_W-1:0] clear_gen;
  reg     [    WORD_W-1:0] clear_word;
  reg     [    WORD_W-1:0] clear_last_word;
  reg     [BRU_DEST_W-1:0] pending_first;
  reg                      pending_any;
  integer                  d;

  always @* begin
    pending_first = {BRU_DEST_W{1'b0}};
    pending_any   = 1'b0;
    for (d = NUM_DESTS - 1; d >= 0; d = d - 1) begin
      if (pending_reg[d]) begin
        pending_first = d[BRU_DEST_W-1:0];
        pending_any   = 1'b1;
      end
    end
  end

  wire clear_issue = clear_active && sweep_op_ready;
  wire clear_last = clear_word == clear_last_word;
  wire clear_abandon = clear_active && (session_start[clear_dest[DEST_INDEX_W-1:0]] ||
      session_stop[clear_dest[DEST_INDEX_W-1:0]]);
  wire clear_load = !clear_active && pending_any;
  wire [WORD_W-1:0] load_region_word = dest_region_base[pending_first*BRU_POS_W+2+:WORD_W];
  wire [LOG2_W-1:0] load_region_log2 = dest_region_log2[pending_first*LOG2_W+:LOG2_W];
  wire [WORD_W-1:0] load_word_mask = ~({WORD_W{1'b1}} << (load_region_log2 - LOG2_WORD));
  wire [WORD_W-1:0] load_first_word = load_region_word & ~load_word_mask;
  wire [NUM_DESTS-1:0] load_select = clear_load ? ({{(NUM_DESTS - 1) {1'b0}}, 1'b1} << pending_first) :
      {NUM_DESTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      pending_reg  <= {NUM_DESTS{1'b0}};
      clear_active <= 1'b0;
    end else begin
      pending_reg <= (pending_reg & ~load_select & ~session_stop) | session_start;
      if (clear_load) begin
        clear_active <= 1'b1;
      end else if (clear_abandon || (clear_issue && clear_last)) begin
        clear_active <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (clear_load) begin
      clear_dest      <= pending_first;
      clear_gen       <= dest_gen[pending_first*GEN_W+:GEN_W];
      clear_word      <= load_first_word;
      clear_last_word <= load_first_word | load_word_mask;
    end else if (clear_issue) begin
      clear_word <= clear_word + WORD_ONE;
    end
  end

  assign dest_clearing = pending_reg |
      (clear_active ? ({{(NUM_DESTS - 1) {1'b0}}, 1'b1} << clear_dest) : {NUM_DESTS{1'b0}});

  // DRAIN REQUESTS
  // A destination whose session ended waits in drain_pending_reg. It becomes ready once no ack
  // accepted before the end is open, no record, expiry or no-copy mark taken before the end
  // and no pop chosen before it is still on its way to the pipeline, and no replay of it is
  // offered. The pipeline keeps order, so no operation of the ended session can follow the
  // drain's words. One ready destination is picked a cycle ahead of its load.
  reg [NUM_DESTS-1:0] drain_pending_reg;
  reg [NUM_DESTS-1:0] drain_ready_reg;
  reg drain_pick_valid;
  reg [BRU_DEST_W-1:0] drain_pick_dest;
  reg drain_pick_any;
  reg [BRU_DEST_W-1:0] drain_pick_first;
  wire [NUM_DESTS-1:0] drain_eligible = drain_ready_reg & drain_pending_reg;

  always @* begin
    drain_pick_first = {BRU_DEST_W{1'b0}};
    drain_pick_any   = 1'b0;
    for (d = NUM_DESTS - 1; d >= 0; d = d - 1) begin
      if (drain_eligible[d]) begin
        drain_pick_first = d[BRU_DEST_W-1:0];
        drain_pick_any   = 1'b1;
      end
    end
  end

  // WALK SEQUENCER
  // A walk is a replay mark or a drain. It covers [base, next) as latched when it loads, and
  // the sequencer stays busy until its last word has been written, so a finish always belongs
  // to the walk that is loaded.
  reg [1:0] walk_state;
  reg walk_drain;
  reg [BRU_DEST_W-1:0] walk_dest;
  reg [GEN_W-1:0] walk_gen;
  reg [1:0] walk_base_entry;
  reg [WORD_W-1:0] walk_base_word;
  reg [WORD_W-1:0] walk_region_word;
  reg [WORD_W-1:0] walk_word_mask;
  reg [SPAN_W-1:0] walk_span_end;
  reg [STEP_W-1:0] walk_step;
  reg walk_empty;

  wire walk_idle = (walk_state == WALK_IDLE) && !walk_empty;
  wire drain_load = run && walk_idle && drain_pick_valid &&
      drain_pending_reg[drain_pick_dest[DEST_INDEX_W-1:0]];

  // REPLAY TAKES
  // A replay of a destination whose session has ended is taken at once, also while a walk
  // runs. It steps the epoch and marks nothing, so no mark ever runs over a drained window. A
  // replay offered in the cycle of its destination's stop waits for the next cycle.
  wire [DEST_INDEX_W-1:0] replay_index = s_replay_dest[DEST_INDEX_W-1:0];
  wire replay_live = dest_enable[replay_index] && !session_stop[replay_index];
  wire replay_drop = run && s_replay_valid && !dest_enable[replay_index];
  wire replay_take = run && s_replay_valid && replay_live && walk_idle && !drain_load;
  wire [NUM_DESTS-1:0] replay_offered = s_replay_valid ?
      ({{(NUM_DESTS - 1) {1'b0}}, 1'b1} << replay_index) : {NUM_DESTS{1'b0}};
  wire walk_load = drain_load || replay_take;
  wire [BRU_DEST_W-1:0] load_dest = drain_load ? drain_pick_dest : s_replay_dest;
  wire [NUM_DESTS-1:0] drain_select = drain_load ?
      ({{(NUM_DESTS - 1) {1'b0}}, 1'b1} << drain_pick_dest) : {NUM_DESTS{1'b0}};

  wire [BRU_POS_W-1:0] accept_base = dest_base[load_dest*BRU_SEQ_W+:BRU_POS_W];
  wire [COUNT_W-1:0] accept_count = dest_count[load_dest*COUNT_W+:COUNT_W];
  wire [LOG2_W-1:0] accept_log2 = dest_region_log2[load_dest*LOG2_W+:LOG2_W];
  wire [WORD_W-1:0] accept_region_word = dest_region_base[load_dest*BRU_POS_W+2+:WORD_W];
  wire [WORD_W-1:0] accept_word_mask = ~({WORD_W{1'b1}} << (accept_log2 - LOG2_WORD));
  wire accept_empty = accept_count == {COUNT_W{1'b0}};
  wire walk_issue = (walk_state == WALK_ACTIVE) && !clear_active && sweep_op_ready;
  // The last entry's offset becomes a word step, so its two entry bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] walk_span_last = walk_span_end - SPAN_ONE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_last = walk_step == walk_span_last[SPAN_W-1:2];

  assign s_replay_ready = run && (!dest_enable[replay_index] || (replay_live && walk_idle && !drain_load));
  assign replay_accept_valid = replay_take || replay_drop;
  assign replay_accept_mark = replay_take;
  assign replay_accept_dest = s_replay_dest;

  // ABANDONED MARKS
  // A stop of the destination under mark ends the mark. Its next word is made the last one
  // and goes out with an empty mask, so the sequencer still waits for a last word of its own
  // before it loads the next walk, and the mark reports no finish.
  reg walk_abandoned_reg;
  wire walk_stopped = !walk_drain && (walk_state != WALK_IDLE || walk_empty) &&
      session_stop[walk_dest[DEST_INDEX_W-1:0]];

  always @(posedge clk) begin
    if (rst) begin
      drain_pending_reg <= {NUM_DESTS{1'b0}};
      drain_ready_reg   <= {NUM_DESTS{1'b0}};
      drain_pick_valid  <= 1'b0;
      walk_state        <= WALK_IDLE;
      walk_empty        <= 1'b0;
    end else begin
      drain_pending_reg <= (drain_pending_reg & ~drain_select) | session_stop;
      drain_ready_reg   <= ~dest_busy & ~dest_intake_pending & ~dest_pop_pending & ~replay_offered;
      drain_pick_valid  <= drain_pick_any && !drain_load;
      walk_empty        <= walk_load && accept_empty;
      case (walk_state)
        WALK_IDLE: begin
          if (walk_load && !accept_empty) begin
            walk_state <= WALK_ACTIVE;
          end
        end
        WALK_ACTIVE: begin
          if (walk_issue && walk_last) begin
            walk_state <= WALK_WAIT;
          end
        end
        default: begin
          if (sweep_done_valid) begin
            walk_state <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    drain_pick_dest <= drain_pick_first;
    if (walk_load) begin
      walk_drain       <= drain_load;
      walk_dest        <= load_dest;
      walk_gen         <= dest_gen[load_dest*GEN_W+:GEN_W];
      walk_base_entry  <= accept_base[1:0];
      walk_base_word   <= accept_base[BRU_POS_W-1:2] & accept_word_mask;
      walk_region_word <= accept_region_word & ~accept_word_mask;
      walk_word_mask   <= accept_word_mask;
      walk_span_end    <= accept_count + {{(SPAN_W - 2) {1'b0}}, accept_base[1:0]};
      walk_step        <= STEP_ZERO;
    end else if (walk_stopped && (walk_state == WALK_ACTIVE) && !(walk_issue && walk_last)) begin
      walk_step <= walk_span_last[SPAN_W-1:2];
    end else if (walk_issue) begin
      walk_step <= walk_step + STEP_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_abandoned_reg <= 1'b0;
    end else if (walk_load) begin
      walk_abandoned_reg <= 1'b0;
    end else if (walk_stopped) begin
      walk_abandoned_reg <= 1'b1;
    end
  end

  wire walk_finish = walk_empty || ((walk_state == WALK_WAIT) && sweep_done_valid);

  // SLOT WAIT
  // After its walk the destination stays DRAINING until the allocator reports that it holds
  // no slot, so no frame, record or reference of the ended session is left when the next
  // session can start.
  reg [NUM_DESTS-1:0] drain_wait_reg;
  wire [NUM_DESTS-1:0] drain_end_select = drain_finish_valid ?
      ({{(NUM_DESTS - 1) {1'b0}}, 1'b1} << walk_dest) : {NUM_DESTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      drain_wait_reg <= {NUM_DESTS{1'b0}};
    end else begin
      drain_wait_reg <= (drain_wait_reg | drain_end_select) & ~dest_empty;
    end
  end

  assign replay_finish_valid = walk_finish && !walk_drain && !walk_abandoned_reg && !walk_stopped;
  assign replay_finish_dest = walk_dest;
  assign drain_finish_valid = walk_finish && walk_drain;
  assign drain_finish_dest = walk_dest;
  assign dest_draining       = drain_pending_reg | drain_wait_reg |
      ((walk_drain && (walk_state != WALK_IDLE || walk_empty)) ?
      ({{(NUM_DESTS - 1) {1'b0}}, 1'b1} << walk_dest) : {NUM_DESTS{1'b0}});

  // WORD OPERATION
  wire [WORD_W-1:0] walk_step_word = (walk_base_word + {{(WORD_W - STEP_W) {1'b0}}, walk_step}) &
      walk_word_mask;
  reg [SPAN_W-1:0] entry_span;
  integer j;

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      entry_span = {walk_step, j[1:0]};
      sweep_op_mask[j] = clear_active ? 1'b1 : !walk_abandoned_reg &&
          (entry_span >= {{(SPAN_W - 2) {1'b0}}, walk_base_entry}) && (entry_span < walk_span_end);
    end
  end

  assign sweep_op_valid = clear_active || (walk_state == WALK_ACTIVE);
  assign sweep_op_mark  = !clear_active && !walk_drain;
  assign sweep_op_drain = !clear_active && walk_drain;
  assign sweep_op_dest  = clear_active ? clear_dest : walk_dest;
  assign sweep_op_gen   = clear_active ? clear_gen : walk_gen;
  assign sweep_op_word  = clear_active ? clear_word : (walk_region_word | walk_step_word);
  assign sweep_op_last  = clear_active ? clear_last : walk_last;

endmodule
