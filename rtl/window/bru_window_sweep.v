// Region clear at session start and replay marking after failover, one word per cycle.
module bru_window_sweep (
    clk,
    rst,
    run,
    session_start,
    session_stop,
    s_replay_valid,
    s_replay_ready,
    s_replay_dest,
    dest_base,
    dest_count,
    dest_gen,
    dest_region_base,
    dest_region_log2,
    mark_done_valid,
    replay_accept_valid,
    replay_accept_dest,
    replay_finish_valid,
    replay_finish_dest,
    dest_clearing,
    sweep_op_valid,
    sweep_op_ready,
    sweep_op_mark,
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
  localparam NUM_DESTS = 1 << BRU_DEST_W;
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

  // MARK STATES
  localparam MARK_IDLE = 2'd0;
  localparam MARK_ACTIVE = 2'd1;
  localparam MARK_WAIT = 2'd2;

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
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  input wire [NUM_DESTS*COUNT_W-1:0] dest_count;
  input wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  input wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  input wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  input wire mark_done_valid;
  // EVENTS
  output wire replay_accept_valid;
  output wire [BRU_DEST_W-1:0] replay_accept_dest;
  output wire replay_finish_valid;
  output wire [BRU_DEST_W-1:0] replay_finish_dest;
  output wire [NUM_DESTS-1:0] dest_clearing;
  // WORD OPERATIONS
  output wire sweep_op_valid;
  input wire sweep_op_ready;
  output wire sweep_op_mark;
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
  wire clear_abandon = clear_active && (session_start[clear_dest] || session_stop[clear_dest]);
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

  // REPLAY MARK
  // The mark covers [base, next) as it stood when the epoch changed. The sequencer stays busy
  // until its last word has been written, so replay_finish always belongs to this mark.
  reg [1:0] mark_state;
  reg [BRU_DEST_W-1:0] mark_dest;
  reg [GEN_W-1:0] mark_gen;
  reg [1:0] mark_base_entry;
  reg [WORD_W-1:0] mark_base_word;
  reg [WORD_W-1:0] mark_region_word;
  reg [WORD_W-1:0] mark_word_mask;
  reg [SPAN_W-1:0] mark_span_end;
  reg [STEP_W-1:0] mark_step;
  reg mark_empty;

  wire [BRU_POS_W-1:0] accept_base = dest_base[s_replay_dest*BRU_SEQ_W+:BRU_POS_W];
  wire [COUNT_W-1:0] accept_count = dest_count[s_replay_dest*COUNT_W+:COUNT_W];
  wire [LOG2_W-1:0] accept_log2 = dest_region_log2[s_replay_dest*LOG2_W+:LOG2_W];
  wire [WORD_W-1:0] accept_region_word = dest_region_base[s_replay_dest*BRU_POS_W+2+:WORD_W];
  wire [WORD_W-1:0] accept_word_mask = ~({WORD_W{1'b1}} << (accept_log2 - LOG2_WORD));
  wire replay_take = run && s_replay_valid && (mark_state == MARK_IDLE) && !mark_empty;
  wire mark_issue = (mark_state == MARK_ACTIVE) && !clear_active && sweep_op_ready;
  // The last entry's offset becomes a word step, so its two entry bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] mark_span_last = mark_span_end - SPAN_ONE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mark_last = mark_step == mark_span_last[SPAN_W-1:2];

  assign s_replay_ready = run && (mark_state == MARK_IDLE) && !mark_empty;
  assign replay_accept_valid = replay_take;
  assign replay_accept_dest = s_replay_dest;

  always @(posedge clk) begin
    if (rst) begin
      mark_state <= MARK_IDLE;
      mark_empty <= 1'b0;
    end else begin
      mark_empty <= replay_take && (accept_count == {COUNT_W{1'b0}});
      case (mark_state)
        MARK_IDLE: begin
          if (replay_take && (accept_count != {COUNT_W{1'b0}})) begin
            mark_state <= MARK_ACTIVE;
          end
        end
        MARK_ACTIVE: begin
          if (mark_issue && mark_last) begin
            mark_state <= MARK_WAIT;
          end
        end
        default: begin
          if (mark_done_valid) begin
            mark_state <= MARK_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (replay_take) begin
      mark_dest        <= s_replay_dest;
      mark_gen         <= dest_gen[s_replay_dest*GEN_W+:GEN_W];
      mark_base_entry  <= accept_base[1:0];
      mark_base_word   <= accept_base[BRU_POS_W-1:2] & accept_word_mask;
      mark_region_word <= accept_region_word & ~accept_word_mask;
      mark_word_mask   <= accept_word_mask;
      mark_span_end    <= accept_count + {{(SPAN_W - 2) {1'b0}}, accept_base[1:0]};
      mark_step        <= STEP_ZERO;
    end else if (mark_issue) begin
      mark_step <= mark_step + STEP_ONE;
    end
  end

  assign replay_finish_valid = mark_empty || ((mark_state == MARK_WAIT) && mark_done_valid);
  assign replay_finish_dest  = mark_dest;

  // WORD OPERATION
  wire [WORD_W-1:0] mark_step_word = (mark_base_word + {{(WORD_W - STEP_W) {1'b0}}, mark_step}) &
      mark_word_mask;
  reg [SPAN_W-1:0] entry_span;
  integer j;

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      entry_span = {mark_step, j[1:0]};
      sweep_op_mask[j] = clear_active ? 1'b1 :
          (entry_span >= {{(SPAN_W - 2) {1'b0}}, mark_base_entry}) && (entry_span < mark_span_end);
    end
  end

  assign sweep_op_valid = clear_active || (mark_state == MARK_ACTIVE);
  assign sweep_op_mark  = !clear_active;
  assign sweep_op_dest  = clear_active ? clear_dest : mark_dest;
  assign sweep_op_gen   = clear_active ? clear_gen : mark_gen;
  assign sweep_op_word  = clear_active ? clear_word : (mark_region_word | mark_step_word);
  assign sweep_op_last  = clear_active ? clear_last : mark_last;

endmodule
