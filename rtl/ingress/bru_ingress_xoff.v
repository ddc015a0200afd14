// Per-stream staging occupancy, quota limit and XOFF with hysteresis.
module bru_ingress_xoff #(
    parameter PAGES = 272  // staging pages and one spare page per stream
) (
    clk,
    rst,
    cfg_skid_bytes,
    cfg_xoff_hysteresis,
    row_write,
    row_stream,
    row_quota,
    stream_enable,
    written_words,
    released_words,
    closed_count,
    occupancy,
    stream_full,
    m_xoff
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam PAGE_WORDS = 32;
  localparam OCC_W = $clog2(PAGES * PAGE_WORDS + 1);
  localparam BYTES_W = 17;  // quota, skid and hysteresis in bytes
  localparam QUOTA_WORDS_W = BYTES_W - 3;
  localparam COMPARE_W = ((OCC_W > QUOTA_WORDS_W) ? OCC_W : QUOTA_WORDS_W) + 4;
  localparam DESC_COUNT_W = 7;

  // Writes of the two cycles before the full flags are seen are not yet counted in them, so
  // each stream has flags for zero, one and two such writes, and the intake picks one.
  localparam FULL_FLAGS = 3;
  localparam [OCC_W-1:0] OCC_ONE = 1;
  localparam [OCC_W-1:0] OCC_TWO = 2;
  // Closed events at which the event XOFF rises and falls. The queue holds 65, which leaves
  // room for the beats that arrive while a source reacts.
  localparam [DESC_COUNT_W-1:0] EVENTS_XOFF_ON = 40;
  localparam [DESC_COUNT_W-1:0] EVENTS_XOFF_OFF = 32;

  input wire clk;
  input wire rst;
  input wire [BYTES_W-1:0] cfg_skid_bytes;
  input wire [BYTES_W-1:0] cfg_xoff_hysteresis;
  input wire row_write;
  input wire [STREAM_W-1:0] row_stream;
  // Staging is counted in whole words, so bytes of a quota below a word are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BYTES_W-1:0] row_quota;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [STREAMS-1:0] stream_enable;
  input wire [STREAMS*OCC_W-1:0] written_words;
  input wire [STREAMS*OCC_W-1:0] released_words;
  input wire [STREAMS*DESC_COUNT_W-1:0] closed_count;
  output wire [STREAMS*OCC_W-1:0] occupancy;  // staging words held per stream
  output wire [STREAMS*FULL_FLAGS-1:0] stream_full;  // full after 0, 1 or 2 uncounted writes
  output wire [STREAMS-1:0] m_xoff;

  // STATE
  reg     [      STREAMS*BYTES_W-1:0] quota_reg;
  reg     [STREAMS*QUOTA_WORDS_W-1:0] quota_words_reg;
  reg     [        STREAMS*OCC_W-1:0] occupancy_reg;
  reg     [        STREAMS*OCC_W-1:0] margin_one_reg;  // occupancy plus one word
  reg     [        STREAMS*OCC_W-1:0] margin_two_reg;  // occupancy plus two words
  reg     [      STREAMS*BYTES_W-1:0] rise_reg;
  reg     [      STREAMS*BYTES_W-1:0] fall_reg;
  reg     [              STREAMS-1:0] occupancy_xoff_reg;
  reg     [              STREAMS-1:0] event_xoff_reg;
  reg     [   STREAMS*FULL_FLAGS-1:0] full_reg;

  // QUOTA ROW
  // A new quota sets the full flag at once, so a beat in the cycle after the row write sees it.
  wire    [        QUOTA_WORDS_W-1:0] row_words = row_quota[BYTES_W-1:3];

  // THRESHOLDS
  // Both points saturate at zero, so a quota below the skid keeps XOFF high.
  reg     [                BYTES_W:0] rise_difference;
  reg     [                BYTES_W:0] fall_difference;
  reg     [      STREAMS*BYTES_W-1:0] rise_next;
  reg     [      STREAMS*BYTES_W-1:0] fall_next;
  integer                             stream;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      rise_difference = {1'b0, quota_reg[stream*BYTES_W+:BYTES_W]} - {1'b0, cfg_skid_bytes};
      fall_difference = {1'b0, rise_reg[stream*BYTES_W+:BYTES_W]} - {1'b0, cfg_xoff_hysteresis};
      rise_next[stream*BYTES_W+:BYTES_W] = rise_difference[BYTES_W] ? {BYTES_W{1'b0}} :
          rise_difference[BYTES_W-1:0];
      fall_next[stream*BYTES_W+:BYTES_W] = fall_difference[BYTES_W] ? {BYTES_W{1'b0}} :
          fall_difference[BYTES_W-1:0];
    end
  end

  // OCCUPANCY AND XOFF
  reg [COMPARE_W-1:0] held_bytes;
  reg [COMPARE_W-1:0] rise_bytes;
  reg [COMPARE_W-1:0] fall_bytes;
  reg [COMPARE_W-1:0] occupancy_words;
  reg [COMPARE_W-1:0] margin_one_words;
  reg [COMPARE_W-1:0] margin_two_words;
  reg [COMPARE_W-1:0] quota_words;
  reg [DESC_COUNT_W-1:0] events;
  reg [STREAMS*OCC_W-1:0] occupancy_next;
  reg [STREAMS*OCC_W-1:0] margin_one_next;
  reg [STREAMS*OCC_W-1:0] margin_two_next;
  reg [STREAMS-1:0] occupancy_xoff_next;
  reg [STREAMS-1:0] event_xoff_next;
  reg [STREAMS*FULL_FLAGS-1:0] full_next;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      occupancy_next[stream*OCC_W+:OCC_W] = written_words[stream*OCC_W+:OCC_W] -
          released_words[stream*OCC_W+:OCC_W];
      // Counts run modulo their width. The margin sums stay below the RAM size plus two.
      margin_one_next[stream*OCC_W+:OCC_W] = written_words[stream*OCC_W+:OCC_W] -
          released_words[stream*OCC_W+:OCC_W] + OCC_ONE;
      margin_two_next[stream*OCC_W+:OCC_W] = written_words[stream*OCC_W+:OCC_W] -
          released_words[stream*OCC_W+:OCC_W] + OCC_TWO;
      held_bytes = {{(COMPARE_W - OCC_W - 3) {1'b0}}, occupancy_reg[stream*OCC_W+:OCC_W], 3'b000};
      rise_bytes = {{(COMPARE_W - BYTES_W) {1'b0}}, rise_reg[stream*BYTES_W+:BYTES_W]};
      fall_bytes = {{(COMPARE_W - BYTES_W) {1'b0}}, fall_reg[stream*BYTES_W+:BYTES_W]};
      occupancy_words = {{(COMPARE_W - OCC_W) {1'b0}}, occupancy_reg[stream*OCC_W+:OCC_W]};
      margin_one_words = {{(COMPARE_W - OCC_W) {1'b0}}, margin_one_reg[stream*OCC_W+:OCC_W]};
      margin_two_words = {{(COMPARE_W - OCC_W) {1'b0}}, margin_two_reg[stream*OCC_W+:OCC_W]};
      if (row_write && row_stream == stream[STREAM_W-1:0]) begin
        quota_words = {{(COMPARE_W - QUOTA_WORDS_W) {1'b0}}, row_words};
      end else begin
        quota_words = {
          {(COMPARE_W - QUOTA_WORDS_W) {1'b0}}, quota_words_reg[stream*QUOTA_WORDS_W+:QUOTA_WORDS_W]
        };
      end
      if (held_bytes >= rise_bytes) begin
        occupancy_xoff_next[stream] = 1'b1;
      end else if (held_bytes <= fall_bytes) begin
        occupancy_xoff_next[stream] = 1'b0;
      end else begin
        occupancy_xoff_next[stream] = occupancy_xoff_reg[stream];
      end
      events = closed_count[stream*DESC_COUNT_W+:DESC_COUNT_W];
      if (events >= EVENTS_XOFF_ON) begin
        event_xoff_next[stream] = 1'b1;
      end else if (events <= EVENTS_XOFF_OFF) begin
        event_xoff_next[stream] = 1'b0;
      end else begin
        event_xoff_next[stream] = event_xoff_reg[stream];
      end
      full_next[stream*FULL_FLAGS+0] = occupancy_words >= quota_words;
      full_next[stream*FULL_FLAGS+1] = margin_one_words >= quota_words;
      full_next[stream*FULL_FLAGS+2] = margin_two_words >= quota_words;
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      quota_reg <= {(STREAMS * BYTES_W) {1'b0}};
      quota_words_reg <= {(STREAMS * QUOTA_WORDS_W) {1'b0}};
      occupancy_reg <= {(STREAMS * OCC_W) {1'b0}};
      margin_one_reg <= {STREAMS{OCC_ONE}};
      margin_two_reg <= {STREAMS{OCC_TWO}};
      rise_reg <= {(STREAMS * BYTES_W) {1'b0}};
      fall_reg <= {(STREAMS * BYTES_W) {1'b0}};
      occupancy_xoff_reg <= {STREAMS{1'b1}};
      event_xoff_reg <= {STREAMS{1'b0}};
      full_reg <= {(STREAMS * FULL_FLAGS) {1'b1}};
    end else begin
      if (row_write) begin
        quota_reg[row_stream*BYTES_W+:BYTES_W] <= row_quota;
        quota_words_reg[row_stream*QUOTA_WORDS_W+:QUOTA_WORDS_W] <= row_words;
      end
      occupancy_reg <= occupancy_next;
      margin_one_reg <= margin_one_next;
      margin_two_reg <= margin_two_next;
      rise_reg <= rise_next;
      fall_reg <= fall_next;
      occupancy_xoff_reg <= occupancy_xoff_next;
      event_xoff_reg <= event_xoff_next;
      full_reg <= full_next;
    end
  end

  // OUTPUTS
  assign occupancy = occupancy_reg;
  assign stream_full = full_reg;
  assign m_xoff = rst ? {STREAMS{1'b1}} : occupancy_xoff_reg | event_xoff_reg | ~stream_enable;

endmodule
