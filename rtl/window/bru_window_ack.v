// Ack acceptance and expansion of accepted acks into selective and cumulative word operations.
module bru_window_ack (
    clk,
    rst,
    run,
    s_ack_valid,
    s_ack_ready,
    s_ack_dest,
    s_ack_epoch,
    s_ack_cum,
    s_ack_trigger,
    s_ack_bitmap,
    s_ack_echo,
    dest_base,
    dest_next,
    dest_epoch,
    dest_enable,
    dest_clearing,
    dest_busy,
    dest_gen,
    dest_region_base,
    dest_region_log2,
    stat_hold,
    busy_set_valid,
    busy_set_dest,
    reject_valid,
    reject_dest,
    order_taken,
    order_take,
    order_done,
    ack_op_valid,
    ack_op_ready,
    ack_op_cumulative,
    ack_op_dest,
    ack_op_gen,
    ack_op_word,
    ack_op_mask,
    ack_op_start,
    ack_op_last,
    ack_op_seq_word,
    ack_op_seq_next,
    ack_op_next_word,
    m_rtt_valid,
    m_rtt_dest,
    m_rtt_echo,
    m_stat_ack,
    m_stat_ack_ignored,
    m_stat_ack_dest
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  parameter NUM_DESTS = 1 << BRU_DEST_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam NUM_PORTS = 1 << BRU_PORT_W;
  localparam WORD_W = BRU_POS_W - 2;
  localparam GEN_W = 2;
  localparam LOG2_W = 4;
  localparam SPAN_W = 13;  // entry offsets from the word of base, up to 4,099
  localparam STEP_W = SPAN_W - 2;  // word offsets from the word of base
  localparam INDEX_W = 6;
  localparam ORDER_W = 6;
  localparam [SPAN_W-1:0] BITMAP_REACH = BRU_BITMAP_W - 1;
  localparam [SPAN_W-1:0] SPAN_ZERO = 0;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;
  localparam [STEP_W-1:0] STEP_ZERO = 0;
  localparam [STEP_W-1:0] STEP_ONE = 1;
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [BRU_SEQ_W-1:0] SEQ_WORD_STEP = 4;
  localparam [LOG2_W-1:0] LOG2_WORD = 2;  // entries per word, log2

  input wire clk;
  input wire rst;
  input wire run;
  // ACK INPUTS
  input wire [NUM_PORTS-1:0] s_ack_valid;
  output wire [NUM_PORTS-1:0] s_ack_ready;
  input wire [NUM_PORTS*BRU_DEST_W-1:0] s_ack_dest;
  input wire [NUM_PORTS*BRU_EPOCH_W-1:0] s_ack_epoch;
  input wire [NUM_PORTS*BRU_SEQ_W-1:0] s_ack_cum;
  input wire [NUM_PORTS*BRU_SEQ_W-1:0] s_ack_trigger;
  input wire [NUM_PORTS*BRU_BITMAP_W-1:0] s_ack_bitmap;
  input wire [NUM_PORTS*BRU_TIME_W-1:0] s_ack_echo;
  // DESTINATION STATE
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_next;
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] dest_epoch;
  input wire [NUM_DESTS-1:0] dest_enable;
  input wire [NUM_DESTS-1:0] dest_clearing;
  input wire [NUM_DESTS-1:0] dest_busy;
  input wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  input wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  input wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  input wire stat_hold;
  // ACK OWNERSHIP
  output wire busy_set_valid;
  output wire [BRU_DEST_W-1:0] busy_set_dest;
  output wire reject_valid;
  output wire [BRU_DEST_W-1:0] reject_dest;
  // ACK ORDER
  output reg [ORDER_W-1:0] order_taken;
  output wire order_take;
  output reg [ORDER_W-1:0] order_done;
  // WORD OPERATIONS
  output wire ack_op_valid;
  input wire ack_op_ready;
  output wire ack_op_cumulative;
  output wire [BRU_DEST_W-1:0] ack_op_dest;
  output wire [GEN_W-1:0] ack_op_gen;
  output wire [WORD_W-1:0] ack_op_word;
  output reg [3:0] ack_op_mask;
  output wire [1:0] ack_op_start;
  output wire ack_op_last;
  output wire [BRU_SEQ_W-3:0] ack_op_seq_word;
  output wire [BRU_SEQ_W-1:0] ack_op_seq_next;
  output wire [WORD_W-1:0] ack_op_next_word;
  // RTT SAMPLES AND STATISTICS
  output reg m_rtt_valid;
  output reg [BRU_DEST_W-1:0] m_rtt_dest;
  output reg [BRU_TIME_W-1:0] m_rtt_echo;
  output reg m_stat_ack;
  output reg m_stat_ack_ignored;
  output reg [BRU_DEST_W-1:0] m_stat_ack_dest;

  // INPUT ARBITER
  // One ack per destination is open at a time, from acceptance until its last word operation
  // has been written, so the acceptance compares see the final base of the previous ack.
  reg     [ NUM_PORTS-1:0] request;
  wire    [ NUM_PORTS-1:0] grant;
  wire    [BRU_PORT_W-1:0] grant_index;
  wire                     grant_valid;
  wire                     a0_free;
  integer                  p;

  always @* begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      request[p] = s_ack_valid[p] && !dest_busy[s_ack_dest[p*BRU_DEST_W+:DEST_INDEX_W]];
    end
  end

  wire take = run && a0_free && grant_valid;

  bru_rr_arbiter #(
      .COUNT(NUM_PORTS)
  ) port_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign s_ack_ready    = take ? grant : {NUM_PORTS{1'b0}};
  assign busy_set_valid = take;
  assign busy_set_dest  = s_ack_dest[grant_index*BRU_DEST_W+:BRU_DEST_W];

  // ACCEPTANCE STAGES
  reg                     a0_valid;
  reg  [  BRU_DEST_W-1:0] a0_dest;
  reg  [ BRU_EPOCH_W-1:0] a0_epoch;
  reg  [   BRU_SEQ_W-1:0] a0_cum;
  reg  [   BRU_SEQ_W-1:0] a0_trigger;
  reg  [BRU_BITMAP_W-1:0] a0_bitmap;
  reg  [  BRU_TIME_W-1:0] a0_echo;

  reg                     a1_valid;
  reg  [  BRU_DEST_W-1:0] a1_dest;
  reg  [ BRU_EPOCH_W-1:0] a1_epoch;
  reg  [   BRU_SEQ_W-1:0] a1_cum;
  reg  [   BRU_SEQ_W-1:0] a1_trigger;
  reg  [BRU_BITMAP_W-1:0] a1_bitmap;
  reg  [  BRU_TIME_W-1:0] a1_echo;
  reg  [   BRU_SEQ_W-1:0] a1_base;
  reg  [   BRU_SEQ_W-1:0] a1_next;
  reg  [ BRU_EPOCH_W-1:0] a1_dest_epoch;
  reg                     a1_live;
  reg  [       GEN_W-1:0] a1_gen;
  reg  [      WORD_W-1:0] a1_region_word;
  reg  [      LOG2_W-1:0] a1_region_log2;

  reg                     a2_valid;
  reg  [  BRU_DEST_W-1:0] a2_dest;
  reg  [BRU_BITMAP_W-1:0] a2_bitmap;
  reg  [  BRU_TIME_W-1:0] a2_echo;
  reg  [   BRU_SEQ_W-1:0] a2_base;
  reg                     a2_live;
  reg  [       GEN_W-1:0] a2_gen;
  reg  [      WORD_W-1:0] a2_region_word;
  reg  [      LOG2_W-1:0] a2_region_log2;
  reg  [   BRU_SEQ_W-1:0] a2_cum_distance;
  reg  [   BRU_SEQ_W-1:0] a2_trigger_distance;
  reg  [   BRU_SEQ_W-1:0] a2_next_distance;

  reg                     a3_valid;
  reg                     a3_accept;
  reg  [  BRU_DEST_W-1:0] a3_dest;
  reg  [BRU_BITMAP_W-1:0] a3_bitmap;
  reg  [  BRU_TIME_W-1:0] a3_echo;
  reg  [   BRU_SEQ_W-1:0] a3_base;
  reg  [       GEN_W-1:0] a3_gen;
  reg  [      WORD_W-1:0] a3_region_word;
  reg  [      LOG2_W-1:0] a3_region_log2;
  reg                     a3_cum_all;
  reg  [      SPAN_W-1:0] a3_cum_span;
  reg  [      SPAN_W-1:0] a3_trigger_span;

  wire                    expander_free;
  // An ignored ack also waits for the expander, so acks finish in the order they were taken.
  // A decision also waits out an expiry whose statistics pulse would come in the same cycle.
  wire                    a3_advance = a3_valid && expander_free && !stat_hold;
  wire                    a2_advance = a2_valid && (!a3_valid || a3_advance);
  wire                    a1_advance = a1_valid && (!a2_valid || a2_advance);
  wire                    a0_advance = a0_valid && (!a1_valid || a1_advance);
  assign a0_free = !a0_valid || a0_advance;

  always @(posedge clk) begin
    if (rst) begin
      a0_valid <= 1'b0;
      a1_valid <= 1'b0;
      a2_valid <= 1'b0;
      a3_valid <= 1'b0;
    end else begin
      if (a0_free) begin
        a0_valid <= take;
      end
      if (!a1_valid || a1_advance) begin
        a1_valid <= a0_valid;
      end
      if (!a2_valid || a2_advance) begin
        a2_valid <= a1_valid;
      end
      if (!a3_valid || a3_advance) begin
        a3_valid <= a2_valid;
      end
    end
  end

  wire [BRU_SEQ_W-1:0] cum_distance = a1_cum - a1_base;
  wire cum_below_base = cum_distance[BRU_SEQ_W-1];
  wire [BRU_DEST_W-1:0] a0_next_dest = s_ack_dest[grant_index*BRU_DEST_W+:BRU_DEST_W];

  wire [DEST_INDEX_W-1:0] a0_index = a0_dest[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (a0_free) begin
      a0_dest    <= a0_next_dest;
      a0_epoch   <= s_ack_epoch[grant_index*BRU_EPOCH_W+:BRU_EPOCH_W];
      a0_cum     <= s_ack_cum[grant_index*BRU_SEQ_W+:BRU_SEQ_W];
      a0_trigger <= s_ack_trigger[grant_index*BRU_SEQ_W+:BRU_SEQ_W];
      a0_bitmap  <= s_ack_bitmap[grant_index*BRU_BITMAP_W+:BRU_BITMAP_W];
      a0_echo    <= s_ack_echo[grant_index*BRU_TIME_W+:BRU_TIME_W];
    end

    // DESTINATION SNAPSHOT
    if (!a1_valid || a1_advance) begin
      a1_dest        <= a0_dest;
      a1_epoch       <= a0_epoch;
      a1_cum         <= a0_cum;
      a1_trigger     <= a0_trigger;
      a1_bitmap      <= a0_bitmap;
      a1_echo        <= a0_echo;
      a1_base        <= dest_base[a0_dest*BRU_SEQ_W+:BRU_SEQ_W];
      a1_next        <= dest_next[a0_dest*BRU_SEQ_W+:BRU_SEQ_W];
      a1_dest_epoch  <= dest_epoch[a0_dest*BRU_EPOCH_W+:BRU_EPOCH_W];
      a1_live        <= dest_enable[a0_index] && !dest_clearing[a0_index];
      a1_gen         <= dest_gen[a0_dest*GEN_W+:GEN_W];
      a1_region_word <= dest_region_base[a0_dest*BRU_POS_W+2+:WORD_W];
      a1_region_log2 <= dest_region_log2[a0_dest*LOG2_W+:LOG2_W];
    end

    // DISTANCES FROM BASE
    // A cumulative point behind base counts as base, so its selective bits still apply.
    if (!a2_valid || a2_advance) begin
      a2_dest             <= a1_dest;
      a2_bitmap           <= a1_bitmap;
      a2_echo             <= a1_echo;
      a2_base             <= a1_base;
      a2_live             <= a1_live && (a1_epoch == a1_dest_epoch);
      a2_gen              <= a1_gen;
      a2_region_word      <= a1_region_word;
      a2_region_log2      <= a1_region_log2;
      a2_cum_distance     <= cum_below_base ? {BRU_SEQ_W{1'b0}} : cum_distance;
      a2_trigger_distance <= a1_trigger - a1_base;
      a2_next_distance    <= a1_next - a1_base;
    end

    // WINDOW COMPARES
    // Distances are exact in SPAN_W bits once the ack lies inside a window of at most 4,096.
    if (!a3_valid || a3_advance) begin
      a3_accept <= a2_live && (a2_cum_distance <= a2_next_distance) &&
          (a2_trigger_distance < a2_next_distance);
      a3_dest <= a2_dest;
      a3_bitmap <= a2_bitmap;
      a3_echo <= a2_echo;
      a3_base <= a2_base;
      a3_gen <= a2_gen;
      a3_region_word <= a2_region_word;
      a3_region_log2 <= a2_region_log2;
      a3_cum_all <= a2_cum_distance == a2_next_distance;
      a3_cum_span <= a2_cum_distance[SPAN_W-1:0] + {{(SPAN_W - 2) {1'b0}}, a2_base[1:0]};
      a3_trigger_span <= a2_trigger_distance[SPAN_W-1:0] + {{(SPAN_W - 2) {1'b0}}, a2_base[1:0]};
    end
  end

  assign reject_valid = a3_advance && !a3_accept;
  assign reject_dest  = a3_dest;

  // EXPANSION BOUNDS
  // Spans count entries from the first entry of the word that holds base. Selective words
  // cover frames from max(cum, trigger - 63) to trigger and go first, so the cumulative words
  // that follow see their acknowledged state when base runs over them. Cumulative words cover
  // base up to cum, and the word holding cum as well while cum is short of next.
  wire [SPAN_W-1:0] reach_low = (a3_trigger_span >= BITMAP_REACH) ?
      a3_trigger_span - BITMAP_REACH : SPAN_ZERO;
  wire load_has_select = a3_trigger_span >= a3_cum_span;
  // Entry offsets become word steps here, so their two entry bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] select_low = (reach_low > a3_cum_span) ? reach_low : a3_cum_span;
  wire [SPAN_W-1:0] cum_high = a3_cum_all ? a3_cum_span - SPAN_ONE : a3_cum_span;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STEP_W-1:0] select_first = select_low[SPAN_W-1:2];
  wire [STEP_W-1:0] cum_last = cum_high[SPAN_W-1:2];

  // EXPANDER
  reg e_active;
  reg e_select;
  reg [BRU_DEST_W-1:0] e_dest;
  reg [GEN_W-1:0] e_gen;
  reg [BRU_BITMAP_W-1:0] e_bitmap;
  reg [SPAN_W-1:0] e_cum_span;
  reg [SPAN_W-1:0] e_trigger_span;
  reg [STEP_W-1:0] e_step;
  reg [STEP_W-1:0] e_select_last;
  reg [STEP_W-1:0] e_cum_last;
  reg [1:0] e_base_entry;
  reg [WORD_W-1:0] e_base_word;
  reg [WORD_W-1:0] e_region_word;
  reg [WORD_W-1:0] e_word_mask;
  reg [BRU_SEQ_W-3:0] e_seq_word;
  reg [BRU_SEQ_W-1:0] e_seq_next;

  wire e_last = !e_select && (e_step == e_cum_last);
  wire e_accept = e_active && ack_op_ready;
  assign expander_free = !e_active || (e_accept && e_last);
  wire load = a3_advance && a3_accept;
  wire [WORD_W-1:0] load_word_mask = ~({WORD_W{1'b1}} << (a3_region_log2 - LOG2_WORD));

  always @(posedge clk) begin
    if (rst) begin
      e_active <= 1'b0;
    end else if (load) begin
      e_active <= 1'b1;
    end else if (e_accept && e_last) begin
      e_active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      e_select       <= load_has_select;
      e_dest         <= a3_dest;
      e_gen          <= a3_gen;
      e_bitmap       <= a3_bitmap;
      e_cum_span     <= a3_cum_span;
      e_trigger_span <= a3_trigger_span;
      e_step         <= load_has_select ? select_first : STEP_ZERO;
      e_select_last  <= a3_trigger_span[SPAN_W-1:2];
      e_cum_last     <= cum_last;
      e_base_entry   <= a3_base[1:0];
      e_base_word    <= a3_base[BRU_POS_W-1:2] & load_word_mask;
      e_region_word  <= a3_region_word & ~load_word_mask;
      e_word_mask    <= load_word_mask;
      e_seq_word     <= a3_base[BRU_SEQ_W-1:2];
      e_seq_next     <= {a3_base[BRU_SEQ_W-1:2], 2'b00} + SEQ_WORD_STEP;
    end else if (e_accept) begin
      if (e_select) begin
        if (e_step == e_select_last) begin
          e_select <= 1'b0;
          e_step   <= STEP_ZERO;
        end else begin
          e_step <= e_step + STEP_ONE;
        end
      end else begin
        e_step     <= e_step + STEP_ONE;
        e_seq_word <= e_seq_next[BRU_SEQ_W-1:2];
        e_seq_next <= e_seq_next + SEQ_WORD_STEP;
      end
    end
  end

  // WORD OPERATION
  wire    [WORD_W-1:0] step_word = e_base_word + {{(WORD_W - STEP_W) {1'b0}}, e_step};
  reg     [SPAN_W-1:0] entry_span                                                     [0:3];
  reg     [SPAN_W-1:0] bitmap_index                                                   [0:3];
  integer              j;

  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      entry_span[j]   = {e_step, j[1:0]};
      bitmap_index[j] = e_trigger_span - entry_span[j];
      if (e_select) begin
        ack_op_mask[j] = (entry_span[j] >= e_cum_span) && (entry_span[j] <= e_trigger_span) &&
            (bitmap_index[j] <= BITMAP_REACH) && e_bitmap[bitmap_index[j][INDEX_W-1:0]];
      end else begin
        ack_op_mask[j] = (entry_span[j] >= {{(SPAN_W - 2) {1'b0}}, e_base_entry}) &&
            (entry_span[j] < e_cum_span);
      end
    end
  end

  assign ack_op_valid      = e_active;
  assign ack_op_cumulative = !e_select;
  assign ack_op_dest       = e_dest;
  assign ack_op_gen        = e_gen;
  assign ack_op_word       = e_region_word | (step_word & e_word_mask);
  assign ack_op_start      = (e_step == STEP_ZERO) ? e_base_entry : 2'd0;
  assign ack_op_last       = e_last;
  assign ack_op_seq_word   = e_seq_word;
  assign ack_op_seq_next   = e_seq_next;
  assign ack_op_next_word  = e_region_word | ((step_word + WORD_ONE) & e_word_mask);

  // ACK ORDER
  // Acks are counted when taken and when their last word operation has issued or they were
  // ignored, so an expiry can wait for exactly the acks accepted up to its own cycle.
  localparam [ORDER_W-1:0] ORDER_ONE = 1;
  localparam [ORDER_W-1:0] ORDER_ZERO = 0;
  wire [ORDER_W-1:0] done_step = ((e_accept && e_last) ? ORDER_ONE : ORDER_ZERO) +
      (reject_valid ? ORDER_ONE : ORDER_ZERO);

  assign order_take = take;

  always @(posedge clk) begin
    if (rst) begin
      order_taken <= ORDER_ZERO;
      order_done  <= ORDER_ZERO;
    end else begin
      if (take) begin
        order_taken <= order_taken + ORDER_ONE;
      end
      order_done <= order_done + done_step;
    end
  end

  // RTT SAMPLES AND STATISTICS
  always @(posedge clk) begin
    if (rst) begin
      m_rtt_valid        <= 1'b0;
      m_stat_ack         <= 1'b0;
      m_stat_ack_ignored <= 1'b0;
    end else begin
      m_rtt_valid        <= load;
      m_stat_ack         <= load;
      m_stat_ack_ignored <= reject_valid;
    end
  end

  always @(posedge clk) begin
    m_rtt_dest      <= a3_dest;
    m_rtt_echo      <= a3_echo;
    m_stat_ack_dest <= a3_dest;
  end

endmodule
