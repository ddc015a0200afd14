// Payload realignment from ingress fragment words to lane-0 payload words, with the payload sum.
module bru_splicer_realign (
    clk,
    rst,
    s_layout_valid,
    s_layout_link,
    s_layout_shift,
    s_layout_remainder,
    s_layout_extra,
    s_link_data_valid,
    s_link_data_ready,
    s_link_data,
    s_link_data_last,
    m_word_valid,
    m_word_ready,
    m_word_data,
    m_word_last,
    m_sum_valid,
    m_sum_ready,
    m_sum
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINKS = 4;
  localparam LINK_W = 2;
  localparam SHIFT_W = 3;
  localparam BYTE_W = 8;
  localparam REMAINDER_W = BRU_DATA_BYTES_LOG2;
  localparam CSUM_WORDS = BRU_DATA_BYTES / 2;
  localparam FRAMES_MAX = 8;
  localparam LAYOUT_W = LINK_W + SHIFT_W + REMAINDER_W + 1;
  // Payload words between realignment and output. Fifteen words of 257 bits stay under the
  // 4,096 bits that synthesis keeps in flip-flops, and the credit check still covers the pipe.
  localparam WORD_DEPTH = 15;
  localparam WORD_COUNT_W = 5;  // queued words and the five pipe stages
  localparam QUEUE_COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam [WORD_COUNT_W-1:0] WORD_COUNT_FULL = WORD_DEPTH;
  localparam [BRU_CSUM_W-1:0] SUM_ONE = 1;

  input wire clk;
  input wire rst;
  input wire s_layout_valid;
  input wire [LINK_W-1:0] s_layout_link;
  input wire [SHIFT_W-1:0] s_layout_shift;
  input wire [REMAINDER_W-1:0] s_layout_remainder;
  input wire s_layout_extra;
  input wire [LINKS-1:0] s_link_data_valid;
  output wire [LINKS-1:0] s_link_data_ready;
  input wire [LINKS*BRU_DATA_W-1:0] s_link_data;
  input wire [LINKS-1:0] s_link_data_last;
  output wire m_word_valid;
  input wire m_word_ready;
  output wire [BRU_DATA_W-1:0] m_word_data;
  output wire m_word_last;
  output wire m_sum_valid;
  input wire m_sum_ready;
  output wire [BRU_CSUM_W-1:0] m_sum;

  // BYTE MASKS
  // Bytes of the held word below 32 - shift, the rest from the word after it.
  function [BRU_DATA_BYTES-1:0] low_bytes;
    input [SHIFT_W-1:0] shift;
    integer byte_index;
    integer shift_bytes;
    begin
      low_bytes   = {BRU_DATA_BYTES{1'b0}};
      shift_bytes = {{(32 - SHIFT_W) {1'b0}}, shift};
      for (byte_index = 0; byte_index < BRU_DATA_BYTES; byte_index = byte_index + 1) begin
        low_bytes[byte_index] = byte_index + shift_bytes < BRU_DATA_BYTES;
      end
    end
  endfunction

  // Payload bytes of the last word; a remainder of zero is a full word.
  function [BRU_DATA_BYTES-1:0] kept_bytes;
    input [REMAINDER_W-1:0] remainder;
    integer byte_index;
    begin
      kept_bytes = {BRU_DATA_BYTES{1'b0}};
      for (byte_index = 0; byte_index < BRU_DATA_BYTES; byte_index = byte_index + 1) begin
        kept_bytes[byte_index] = remainder == {REMAINDER_W{1'b0}} || byte_index < remainder;
      end
    end
  endfunction

  function [BRU_DATA_W-1:0] byte_select;
    input [BRU_DATA_BYTES-1:0] select;
    input [BRU_DATA_W-1:0] when_set;
    input [BRU_DATA_W-1:0] when_clear;
    integer byte_index;
    begin
      byte_select = {BRU_DATA_W{1'b0}};
      for (byte_index = 0; byte_index < BRU_DATA_BYTES; byte_index = byte_index + 1) begin
        byte_select[byte_index*BYTE_W+:BYTE_W] = select[byte_index] ?
            when_set[byte_index*BYTE_W+:BYTE_W] : when_clear[byte_index*BYTE_W+:BYTE_W];
      end
    end
  endfunction

  // LAYOUT QUEUE
  wire                layout_valid;
  wire [LAYOUT_W-1:0] layout;
  wire                layout_pop;

  // Room follows from the frame places of the tag stage; the bound checker watches it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                layout_room;
  wire                word_room;
  wire                sum_room;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(LAYOUT_W),
      .DEPTH(FRAMES_MAX)
  ) layout_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_layout_valid),
      .s_ready(layout_room),
      .s_data ({s_layout_link, s_layout_shift, s_layout_remainder, s_layout_extra}),
      .m_valid(layout_valid),
      .m_ready(layout_pop),
      .m_data (layout),
      // Occupancy follows from the frame places.
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [     LINK_W-1:0] layout_link;
  wire [    SHIFT_W-1:0] layout_shift;
  wire [REMAINDER_W-1:0] layout_remainder;
  wire                   layout_extra;

  assign {layout_link, layout_shift, layout_remainder, layout_extra} = layout;

  // WORD INTAKE
  // A word is taken only when every word already in the pipe, the held word included, fits
  // in the word queue, so the free-running rotator and adder never meet a full queue.
  reg take_valid_reg;
  reg [BRU_DATA_W-1:0] take_data_reg;
  reg [SHIFT_W-1:0] take_shift_reg;
  reg [REMAINDER_W-1:0] take_remainder_reg;
  reg take_extra_reg;
  reg take_first_reg;
  reg take_last_reg;
  reg next_first_reg;  // the next word taken opens a frame

  reg rotate_valid_reg;
  wire rotator_valid;
  wire [BRU_DATA_W-1:0] rotated_data;
  reg [SHIFT_W-1:0] rotate_shift_reg;
  reg [REMAINDER_W-1:0] rotate_remainder_reg;
  reg rotate_extra_reg;
  reg rotate_first_reg;
  reg rotate_last_reg;
  reg [SHIFT_W-1:0] rotated_shift_reg;
  reg [REMAINDER_W-1:0] rotated_remainder_reg;
  reg rotated_extra_reg;
  reg rotated_first_reg;
  reg rotated_last_reg;

  reg held_valid_reg;  // a rotated word whose payload word is not out yet
  reg [BRU_DATA_W-1:0] held_data_reg;
  reg [REMAINDER_W-1:0] held_remainder_reg;
  reg flush_reg;  // the held word is the last payload word of its frame

  reg merged_valid_reg;
  reg [BRU_DATA_W-1:0] merged_data_reg;
  reg merged_last_reg;

  wire [QUEUE_COUNT_W-1:0] word_count;
  wire [WORD_COUNT_W-1:0] word_pipe = {{(WORD_COUNT_W - 1) {1'b0}}, take_valid_reg} +
      {{(WORD_COUNT_W - 1) {1'b0}}, rotate_valid_reg} +
      {{(WORD_COUNT_W - 1) {1'b0}}, rotator_valid} +
      {{(WORD_COUNT_W - 1) {1'b0}}, held_valid_reg} +
      {{(WORD_COUNT_W - 1) {1'b0}}, merged_valid_reg};
  wire [WORD_COUNT_W-1:0] word_claimed = {{(WORD_COUNT_W - QUEUE_COUNT_W) {1'b0}}, word_count} +
      word_pipe;
  wire word_space = word_claimed < WORD_COUNT_FULL;

  reg link_valid;
  reg [BRU_DATA_W-1:0] link_data;
  reg link_last;
  integer link;

  always @* begin
    link_valid = 1'b0;
    link_data  = {BRU_DATA_W{1'b0}};
    link_last  = 1'b0;
    for (link = 0; link < LINKS; link = link + 1) begin
      if (layout_link == link[LINK_W-1:0]) begin
        link_valid = s_link_data_valid[link];
        link_data  = s_link_data[link*BRU_DATA_W+:BRU_DATA_W];
        link_last  = s_link_data_last[link];
      end
    end
  end

  wire offer = layout_valid && word_space && !rst;
  wire take = offer && link_valid;

  genvar link_index;
  generate
    for (link_index = 0; link_index < LINKS; link_index = link_index + 1) begin : data_ready
      assign s_link_data_ready[link_index] = offer && layout_link == link_index;
    end
  endgenerate

  assign layout_pop = take && link_last;

  always @(posedge clk) begin
    if (rst) begin
      take_valid_reg <= 1'b0;
      next_first_reg <= 1'b1;
    end else begin
      take_valid_reg <= take;
      if (take) begin
        next_first_reg <= link_last;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      take_data_reg      <= link_data;
      take_shift_reg     <= layout_shift;
      take_remainder_reg <= layout_remainder;
      take_extra_reg     <= layout_extra;
      take_first_reg     <= next_first_reg;
      take_last_reg      <= link_last;
    end
  end

  // ROTATION
  bru_rotator #(
      .BYTES(BRU_DATA_BYTES)
  ) rotator (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take_valid_reg),
      .s_data (take_data_reg),
      .s_shift({{(REMAINDER_W - SHIFT_W) {1'b0}}, take_shift_reg}),
      .m_valid(rotator_valid),
      .m_data (rotated_data)
  );

  // Word tags follow the two rotator stages.
  always @(posedge clk) begin
    if (rst) begin
      rotate_valid_reg <= 1'b0;
    end else begin
      rotate_valid_reg <= take_valid_reg;
    end
  end

  always @(posedge clk) begin
    rotate_shift_reg      <= take_shift_reg;
    rotate_remainder_reg  <= take_remainder_reg;
    rotate_extra_reg      <= take_extra_reg;
    rotate_first_reg      <= take_first_reg;
    rotate_last_reg       <= take_last_reg;
    rotated_shift_reg     <= rotate_shift_reg;
    rotated_remainder_reg <= rotate_remainder_reg;
    rotated_extra_reg     <= rotate_extra_reg;
    rotated_first_reg     <= rotate_first_reg;
    rotated_last_reg      <= rotate_last_reg;
  end

  // MERGE
  // Payload word j is the held rotated word j with its top shift bytes taken from rotated
  // word j + 1, so it leaves when word j + 1 arrives. When the data has no extra word the
  // last payload word needs nothing from a next word; it leaves one cycle after its own word,
  // in the cycle that can only bring the first word of the next frame, which emits nothing.
  wire arriving = rotator_valid;
  wire [BRU_DATA_W-1:0] joined = byte_select(
      low_bytes(rotated_shift_reg), held_data_reg, rotated_data
  );
  wire closing = arriving && !rotated_first_reg && rotated_last_reg && rotated_extra_reg;

  reg merged_valid_next;
  reg [BRU_DATA_W-1:0] merged_data_next;
  reg merged_last_next;

  always @* begin
    merged_valid_next = 1'b0;
    merged_data_next  = joined;
    merged_last_next  = 1'b0;
    if (flush_reg) begin
      merged_valid_next = 1'b1;
      merged_data_next =
          byte_select(kept_bytes(held_remainder_reg), held_data_reg, {BRU_DATA_W{1'b0}});
      merged_last_next = 1'b1;
    end else if (arriving && !rotated_first_reg) begin
      merged_valid_next = 1'b1;
      if (closing) begin
        merged_data_next =
            byte_select(kept_bytes(rotated_remainder_reg), joined, {BRU_DATA_W{1'b0}});
        merged_last_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg   <= 1'b0;
      flush_reg        <= 1'b0;
      merged_valid_reg <= 1'b0;
    end else begin
      merged_valid_reg <= merged_valid_next;
      if (arriving) begin
        held_valid_reg <= !closing;
        flush_reg      <= rotated_last_reg && !closing;
      end else if (flush_reg) begin
        held_valid_reg <= 1'b0;
        flush_reg      <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (arriving) begin
      held_data_reg      <= rotated_data;
      held_remainder_reg <= rotated_remainder_reg;
    end
    merged_data_reg <= merged_data_next;
    merged_last_reg <= merged_last_next;
  end

  // WORD QUEUE
  bru_fifo #(
      .WIDTH(BRU_DATA_W + 1),
      .DEPTH(WORD_DEPTH)
  ) word_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(merged_valid_reg),
      .s_ready(word_room),
      .s_data ({merged_last_reg, merged_data_reg}),
      .m_valid(m_word_valid),
      .m_ready(m_word_ready),
      .m_data ({m_word_last, m_word_data}),
      .count  (word_count)
  );

  // PAYLOAD SUM
  // Word sums come out of the adder two cycles after their word. The running sum adds each one
  // with an end-around carry: both a + b and a + b + 1 are formed and the carry of a + b picks
  // one, so the stage holds one 16-bit add.
  function [BRU_CSUM_W-1:0] ones_add;
    input [BRU_CSUM_W-1:0] left;
    input [BRU_CSUM_W-1:0] right;
    reg [  BRU_CSUM_W:0] plain;
    reg [BRU_CSUM_W-1:0] plus_one;
    begin
      plain = {1'b0, left} + {1'b0, right};
      plus_one = left + right + SUM_ONE;
      ones_add = plain[BRU_CSUM_W] ? plus_one : plain[BRU_CSUM_W-1:0];
    end
  endfunction

  wire                  word_sum_valid;
  wire [BRU_CSUM_W-1:0] word_sum;
  reg                   sum_last1_reg;
  reg                   sum_last2_reg;
  reg  [BRU_CSUM_W-1:0] sum_reg;

  bru_csum_add #(
      .WORDS(CSUM_WORDS)
  ) word_adder (
      .clk    (clk),
      .rst    (rst),
      .s_valid(merged_valid_reg),
      .s_data (merged_data_reg),
      .m_valid(word_sum_valid),
      .m_sum  (word_sum)
  );

  wire [BRU_CSUM_W-1:0] frame_sum = ones_add(sum_reg, word_sum);
  wire                  frame_sum_valid = word_sum_valid && sum_last2_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum_reg <= {BRU_CSUM_W{1'b0}};
    end else if (word_sum_valid) begin
      sum_reg <= sum_last2_reg ? {BRU_CSUM_W{1'b0}} : frame_sum;
    end
  end

  always @(posedge clk) begin
    sum_last1_reg <= merged_last_reg;
    sum_last2_reg <= sum_last1_reg;
  end

  bru_fifo #(
      .WIDTH(BRU_CSUM_W),
      .DEPTH(FRAMES_MAX)
  ) sum_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(frame_sum_valid),
      .s_ready(sum_room),
      .s_data (frame_sum),
      .m_valid(m_sum_valid),
      .m_ready(m_sum_ready),
      .m_data (m_sum),
      // Occupancy follows from the frame places.
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
