// Retransmit queue of one port, which is also the reorder buffer of the reads issued for it.
module bru_mem_if_retx_queue #(
    parameter WORDS     = 512,
    parameter FRAMES    = 4,
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    accept_valid,
    accept_words,
    accept_dest,
    alloc_index,
    alloc_word,
    room,
    frames_used,
    write_valid,
    write_desc,
    write_address,
    write_index,
    write_data,
    done_valid,
    drop_valid,
    event_index,
    dest_reading,
    m_desc_valid,
    m_desc_ready,
    m_desc,
    m_data_valid,
    m_data_ready,
    m_data,
    m_data_last
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam ADDRESS_W = $clog2(WORDS);
  localparam POINTER_W = ADDRESS_W + 1;
  localparam FRAME_W = $clog2(FRAMES);
  localparam FRAME_POINTER_W = FRAME_W + 1;
  localparam FRAME_WORDS_W = 9;
  localparam ROOM_LIMIT = WORDS - BRU_MAX_PAYLOAD_WORDS;
  localparam [POINTER_W-1:0] ROOM_WORDS = ROOM_LIMIT[POINTER_W-1:0];
  localparam [FRAME_POINTER_W-1:0] FRAMES_ALL = FRAMES[FRAME_POINTER_W-1:0];
  localparam [FRAME_POINTER_W-1:0] FRAME_ONE = 1;
  localparam [POINTER_W-1:0] POINTER_ONE = 1;
  localparam [FRAME_WORDS_W-1:0] WORDS_ONE = 1;
  localparam [FRAME_WORDS_W-1:0] WORDS_ZERO = 0;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;

  // PORTS
  input wire clk;
  input wire rst;
  input wire accept_valid;
  input wire [FRAME_WORDS_W-1:0] accept_words;
  input wire [BRU_DEST_W-1:0] accept_dest;
  output wire [FRAME_W-1:0] alloc_index;
  output wire [ADDRESS_W-1:0] alloc_word;
  output wire room;
  output wire [FRAME_POINTER_W-1:0] frames_used;
  input wire write_valid;
  input wire write_desc;  // the word is the rewritten metadata word
  input wire [ADDRESS_W-1:0] write_address;
  input wire [FRAME_W-1:0] write_index;
  input wire [BRU_DATA_W-1:0] write_data;
  input wire done_valid;
  input wire drop_valid;
  input wire [FRAME_W-1:0] event_index;
  output reg [NUM_DESTS-1:0] dest_reading;
  output wire m_desc_valid;
  input wire m_desc_ready;
  output wire [BRU_DATA_W-1:0] m_desc;
  output wire m_data_valid;
  input wire m_data_ready;
  output wire [BRU_DATA_W-1:0] m_data;
  output wire m_data_last;

  // ALLOCATION
  // Frames take entries and payload words in pop order, so both are rings. Room is low in
  // the cycle after an accept, because the pointers it is judged from move at that edge.
  reg [FRAME_POINTER_W-1:0] alloc_pointer_reg;
  reg [FRAME_POINTER_W-1:0] desc_pointer_reg;
  reg [FRAME_POINTER_W-1:0] data_pointer_reg;
  reg [FRAME_POINTER_W-1:0] free_pointer_reg;
  reg [POINTER_W-1:0] alloc_word_reg;
  reg [POINTER_W-1:0] read_word_reg;
  reg room_reg;

  wire [POINTER_W-1:0] words_used = alloc_word_reg - read_word_reg;
  wire [FRAME_POINTER_W-1:0] entries_used = alloc_pointer_reg - free_pointer_reg;

  assign alloc_index = alloc_pointer_reg[FRAME_W-1:0];
  assign alloc_word  = alloc_word_reg[ADDRESS_W-1:0];
  assign frames_used = entries_used;
  assign room        = room_reg && !rst;

  // FRAME ENTRIES
  reg [FRAMES-1:0] done_reg;
  reg [FRAMES-1:0] dropped_reg;
  reg [FRAMES-1:0] reading_reg;
  reg [FRAMES*FRAME_WORDS_W-1:0] words_reg;
  reg [FRAMES*BRU_DEST_W-1:0] dest_reg;
  integer entry;
  integer target;

  wire [FRAME_W-1:0] desc_index = desc_pointer_reg[FRAME_W-1:0];
  wire [FRAME_W-1:0] data_index = data_pointer_reg[FRAME_W-1:0];
  wire desc_live = desc_pointer_reg != alloc_pointer_reg;
  wire data_live = data_pointer_reg != alloc_pointer_reg;
  wire desc_done = done_reg[desc_index];
  wire desc_dropped = dropped_reg[desc_index];
  wire data_done = done_reg[data_index];
  wire data_dropped = dropped_reg[data_index];
  wire [FRAME_WORDS_W-1:0] data_words = words_reg[data_index*FRAME_WORDS_W+:FRAME_WORDS_W];

  // DESCRIPTOR STREAM
  // The descriptor RAM output is held while the descriptor waits, because the next read
  // is issued only after the handshake.
  reg desc_read_pending_reg;
  reg desc_hold_reg;
  wire desc_read = desc_live && desc_done && !desc_hold_reg && !desc_read_pending_reg;
  wire desc_skip = desc_live && desc_dropped && !desc_hold_reg && !desc_read_pending_reg;
  wire desc_taken = m_desc_valid && m_desc_ready;

  bru_ram_1r1w #(
      .WIDTH(BRU_DATA_W),
      .DEPTH(FRAMES)
  ) desc_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (write_valid && write_desc),
      .write_address(write_index),
      .write_data   (write_data),
      .read_enable  (desc_read),
      .read_address (desc_index),
      .read_data    (m_desc)
  );

  always @(posedge clk) begin
    if (rst) begin
      desc_read_pending_reg <= 1'b0;
      desc_hold_reg         <= 1'b0;
    end else begin
      desc_read_pending_reg <= desc_read;
      if (desc_read_pending_reg) begin
        desc_hold_reg <= 1'b1;
      end else if (desc_taken) begin
        desc_hold_reg <= 1'b0;
      end
    end
  end

  assign m_desc_valid = desc_hold_reg && !rst;

  // PAYLOAD STREAM
  // Words are read one cycle ahead into a queue of four, counted with the read in flight.
  reg data_active_reg;
  reg [FRAME_WORDS_W-1:0] data_left_reg;
  reg data_read_pending_reg;
  reg data_read_last_reg;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire queue_valid;
  wire [BRU_DATA_W:0] queue_head;
  wire [BRU_DATA_W-1:0] word_data;

  wire queue_space = queue_count + {{(QUEUE_COUNT_W - 1) {1'b0}}, data_read_pending_reg} <
      QUEUE_FULL;
  wire data_start = !data_active_reg && data_live && data_done;
  wire data_empty = data_start && data_words == WORDS_ZERO;
  wire data_skip = !data_active_reg && data_live && data_dropped;
  wire data_read = data_active_reg && queue_space;
  wire data_last = data_left_reg == WORDS_ONE;
  wire data_end = data_read && data_last;

  bru_ram_1r1w #(
      .WIDTH(BRU_DATA_W),
      .DEPTH(WORDS)
  ) data_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (write_valid && !write_desc),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (data_read),
      .read_address (read_word_reg[ADDRESS_W-1:0]),
      .read_data    (word_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      data_active_reg       <= 1'b0;
      data_read_pending_reg <= 1'b0;
      data_read_last_reg    <= 1'b0;
    end else begin
      if (data_start && !data_empty) begin
        data_active_reg <= 1'b1;
      end else if (data_end) begin
        data_active_reg <= 1'b0;
      end
      data_read_pending_reg <= data_read;
      data_read_last_reg    <= data_last;
    end
  end

  always @(posedge clk) begin
    if (data_start) begin
      data_left_reg <= data_words;
    end else if (data_read) begin
      data_left_reg <= data_left_reg - WORDS_ONE;
    end
  end

  // The read credit above keeps s_ready high for every push.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(BRU_DATA_W + 1),
      .DEPTH(QUEUE_DEPTH)
  ) data_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(data_read_pending_reg),
      .s_ready(),
      .s_data ({data_read_last_reg, word_data}),
      .m_valid(queue_valid),
      .m_ready(m_data_ready && !rst),
      .m_data (queue_head),
      .count  (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_data_valid = queue_valid && !rst;
  assign m_data       = queue_head[BRU_DATA_W-1:0];
  assign m_data_last  = queue_head[BRU_DATA_W];

  // POINTERS
  // An entry is free once both streams have passed it.
  wire desc_advance = desc_skip || desc_taken;
  wire data_advance = data_empty || data_skip || data_end;
  wire free_advance = free_pointer_reg != desc_pointer_reg && free_pointer_reg != data_pointer_reg;
  wire [POINTER_W-1:0] skip_words = {{(POINTER_W - FRAME_WORDS_W) {1'b0}}, data_words};

  always @(posedge clk) begin
    if (rst) begin
      alloc_pointer_reg <= {FRAME_POINTER_W{1'b0}};
      desc_pointer_reg  <= {FRAME_POINTER_W{1'b0}};
      data_pointer_reg  <= {FRAME_POINTER_W{1'b0}};
      free_pointer_reg  <= {FRAME_POINTER_W{1'b0}};
      alloc_word_reg    <= {POINTER_W{1'b0}};
      read_word_reg     <= {POINTER_W{1'b0}};
      room_reg          <= 1'b1;
    end else begin
      if (accept_valid) begin
        alloc_pointer_reg <= alloc_pointer_reg + FRAME_ONE;
        alloc_word_reg <= alloc_word_reg + {{(POINTER_W - FRAME_WORDS_W) {1'b0}}, accept_words};
      end
      if (desc_advance) begin
        desc_pointer_reg <= desc_pointer_reg + FRAME_ONE;
      end
      if (data_advance) begin
        data_pointer_reg <= data_pointer_reg + FRAME_ONE;
      end
      if (free_advance) begin
        free_pointer_reg <= free_pointer_reg + FRAME_ONE;
      end
      if (data_skip) begin
        read_word_reg <= read_word_reg + skip_words;
      end else if (data_read) begin
        read_word_reg <= read_word_reg + POINTER_ONE;
      end
      room_reg <= !accept_valid && words_used <= ROOM_WORDS && entries_used < FRAMES_ALL;
    end
  end

  // ENTRY STATE
  always @(posedge clk) begin
    if (rst) begin
      done_reg    <= {FRAMES{1'b0}};
      dropped_reg <= {FRAMES{1'b0}};
      reading_reg <= {FRAMES{1'b0}};
    end else begin
      for (entry = 0; entry < FRAMES; entry = entry + 1) begin
        if (accept_valid && alloc_index == entry[FRAME_W-1:0]) begin
          done_reg[entry]    <= 1'b0;
          dropped_reg[entry] <= 1'b0;
          reading_reg[entry] <= 1'b1;
        end
        if (done_valid && event_index == entry[FRAME_W-1:0]) begin
          done_reg[entry] <= 1'b1;
        end
        if (drop_valid && event_index == entry[FRAME_W-1:0]) begin
          dropped_reg[entry] <= 1'b1;
          reading_reg[entry] <= 1'b0;
        end
        if (desc_taken && desc_index == entry[FRAME_W-1:0]) begin
          reading_reg[entry] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < FRAMES; entry = entry + 1) begin
      if (accept_valid && alloc_index == entry[FRAME_W-1:0]) begin
        words_reg[entry*FRAME_WORDS_W+:FRAME_WORDS_W] <= accept_words;
        dest_reg[entry*BRU_DEST_W+:BRU_DEST_W] <= accept_dest;
      end
    end
  end

  // DESTINATIONS WITH A READ
  always @* begin
    dest_reading = {NUM_DESTS{1'b0}};
    for (target = 0; target < NUM_DESTS; target = target + 1) begin
      for (entry = 0; entry < FRAMES; entry = entry + 1) begin
        if (reading_reg[entry] && dest_reg[entry*BRU_DEST_W+:BRU_DEST_W] == target[BRU_DEST_W-1:0])
        begin
          dest_reading[target] = 1'b1;
        end
      end
    end
  end

endmodule
