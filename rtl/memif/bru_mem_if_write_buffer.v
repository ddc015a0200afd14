// DRAM write buffer that holds each frame, metadata word first, until its write has ended.
module bru_mem_if_write_buffer #(
    parameter WORDS  = 1024,
    parameter FRAMES = 32
) (
    clk,
    rst,
    cfg_dram_base,
    cfg_slot_size_log2,
    s_frame_data_valid,
    s_frame_data_ready,
    s_frame_data,
    s_frame_data_last,
    s_frame_desc_valid,
    s_frame_desc_ready,
    s_frame_desc,
    m_wbuf_room,
    new_valid,
    new_frame,
    new_take,
    issue_frame,
    issue_start,
    issue_words,
    issue_address,
    result_frame,
    result_slot,
    result_dest,
    result_pos,
    result_retries,
    retry_count_valid,
    done_valid,
    word_read,
    word_address,
    word_data,
    write_pending,
    write_pending_slots,
    write_entering,
    entering_known,
    entering_slot,
    write_entered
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
  localparam FRAME_WORDS_W = 9;  // a maximum frame is 281 words
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam BANK_WORDS = WORDS / BANKS;
  localparam BANK_ADDRESS_W = ADDRESS_W - BANK_W;
  localparam RETRY_W = 2;
  localparam SLOT_OFFSET_W = 28;  // slot number shifted by up to 14
  localparam BASE_LOW_W = 14;  // the DRAM base is aligned to 16 KB
  localparam MAX_FRAME_WORDS = BRU_MAX_PAYLOAD_WORDS + 1;
  localparam ROOM_IDLE_LIMIT = WORDS - MAX_FRAME_WORDS;
  localparam ROOM_BUSY_LIMIT = WORDS - 2 * MAX_FRAME_WORDS;
  localparam [POINTER_W-1:0] ROOM_IDLE = ROOM_IDLE_LIMIT[POINTER_W-1:0];
  localparam [POINTER_W-1:0] ROOM_BUSY = ROOM_BUSY_LIMIT[POINTER_W-1:0];
  localparam WORDS_LAST_VALUE = WORDS - 1;
  localparam [POINTER_W-1:0] WORDS_LAST = WORDS_LAST_VALUE[POINTER_W-1:0];
  localparam [POINTER_W-1:0] POINTER_ONE = 1;
  localparam [FRAME_POINTER_W-1:0] FRAME_ONE = 1;
  localparam FRAME_ROOM_IDLE_LIMIT = FRAMES - 1;
  localparam FRAME_ROOM_BUSY_LIMIT = FRAMES - 2;
  localparam [FRAME_POINTER_W-1:0] FRAME_ROOM_IDLE = FRAME_ROOM_IDLE_LIMIT[FRAME_POINTER_W-1:0];
  localparam [FRAME_POINTER_W-1:0] FRAME_ROOM_BUSY = FRAME_ROOM_BUSY_LIMIT[FRAME_POINTER_W-1:0];
  localparam FRAMES_LAST_VALUE = FRAMES - 1;
  localparam [FRAME_POINTER_W-1:0] FRAMES_LAST = FRAMES_LAST_VALUE[FRAME_POINTER_W-1:0];
  localparam [RETRY_W-1:0] RETRY_ONE = 1;

  // PORTS
  input wire clk;
  input wire rst;
  // The DRAM base is aligned to 16 KB, so its low bits are not added.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] cfg_slot_size_log2;
  input wire s_frame_data_valid;
  output wire s_frame_data_ready;
  input wire [BRU_DATA_W-1:0] s_frame_data;
  input wire s_frame_data_last;
  input wire s_frame_desc_valid;
  output wire s_frame_desc_ready;
  input wire [BRU_DATA_W-1:0] s_frame_desc;
  output wire m_wbuf_room;
  output wire new_valid;
  output wire [FRAME_W-1:0] new_frame;
  input wire new_take;
  input wire [FRAME_W-1:0] issue_frame;
  output reg [ADDRESS_W-1:0] issue_start;
  output reg [FRAME_WORDS_W-1:0] issue_words;
  output reg [BRU_AXI_ADDR_W-1:0] issue_address;
  input wire [FRAME_W-1:0] result_frame;
  output reg [BRU_SLOT_W-1:0] result_slot;
  output reg [BRU_DEST_W-1:0] result_dest;
  output reg [BRU_POS_W-1:0] result_pos;
  output reg [RETRY_W-1:0] result_retries;
  input wire retry_count_valid;
  input wire done_valid;
  input wire word_read;
  input wire [ADDRESS_W-1:0] word_address;
  output wire [BRU_DATA_W-1:0] word_data;
  output wire [FRAMES-1:0] write_pending;
  output wire [FRAMES*BRU_SLOT_W-1:0] write_pending_slots;
  output wire write_entering;  // a frame is taken in part, its slot not yet recorded
  output wire entering_known;  // its metadata word is offered, with the slot below
  output wire [BRU_SLOT_W-1:0] entering_slot;
  output wire write_entered;  // that frame's metadata word is taken

  // FRAME INTAKE
  // Payload words go behind a word kept for the metadata word, which arrives last and is
  // written at the frame's start, so the DRAM order is the buffer order.
  reg [POINTER_W-1:0] frame_start_reg;
  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] free_pointer_reg;
  reg payload_open_reg;
  reg payload_closed_reg;
  reg [FRAME_POINTER_W-1:0] frame_head_reg;
  reg [FRAME_POINTER_W-1:0] frame_ready_reg;
  reg [FRAME_POINTER_W-1:0] frame_issue_reg;
  reg [FRAME_POINTER_W-1:0] frame_tail_reg;
  reg room_reg;
  reg word_space_reg;
  reg record_space_reg;

  wire [POINTER_W-1:0] words_used = write_pointer_reg - free_pointer_reg;
  wire [FRAME_POINTER_W-1:0] frames_used = frame_head_reg - frame_tail_reg;
  wire [POINTER_W-1:0] words_committed = frame_start_reg - free_pointer_reg;
  wire frame_open = payload_open_reg || payload_closed_reg;
  wire desc_accept = s_frame_desc_valid && s_frame_desc_ready;
  wire data_accept = s_frame_data_valid && s_frame_data_ready;
  wire [  FRAME_WORDS_W-1:0] frame_words = write_pointer_reg[FRAME_WORDS_W-1:0] -
      frame_start_reg[FRAME_WORDS_W-1:0];

  assign s_frame_desc_ready = !rst && record_space_reg && !payload_open_reg;
  assign s_frame_data_ready = !rst && word_space_reg && !payload_closed_reg &&
      !(s_frame_desc_valid && s_frame_desc_ready);

  // BUFFER WRITE
  // Words are written a cycle after they are taken, from registers, with one enable and
  // address copy per bank of a quarter of the words. The intake decision then never drives the
  // 32 macro pins of the buffer in its own cycle, and each copy loads only with its own bank, so
  // synthesis keeps the copies apart. A word is read no earlier than five cycles after it is
  // taken, so the later write is never missed.
  wire buffer_write = data_accept || desc_accept;
  wire [ADDRESS_W-1:0] buffer_address = desc_accept ? frame_start_reg[ADDRESS_W-1:0] :
      write_pointer_reg[ADDRESS_W-1:0];
  reg [BANKS-1:0] store_enable_reg;
  reg [BANKS*BANK_ADDRESS_W-1:0] store_address_reg;
  reg [BRU_DATA_W-1:0] store_data_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [BRU_DATA_W-1:0] read_word;
  wire [BANKS*BRU_DATA_W-1:0] bank_data;
  integer read_bank;

  always @(posedge clk) begin
    store_data_reg <= desc_accept ? s_frame_desc : s_frame_data;
    if (word_read) begin
      read_bank_reg <= word_address[ADDRESS_W-1:BANK_ADDRESS_W];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_INDEX = bank;
      wire bank_hit = buffer_write && buffer_address[ADDRESS_W-1:BANK_ADDRESS_W] == BANK_INDEX;

      always @(posedge clk) begin
        if (rst) begin
          store_enable_reg[bank] <= 1'b0;
        end else begin
          store_enable_reg[bank] <= bank_hit;
        end
      end

      always @(posedge clk) begin
        if (bank_hit) begin
          store_address_reg[bank*BANK_ADDRESS_W+:BANK_ADDRESS_W] <=
              buffer_address[BANK_ADDRESS_W-1:0];
        end
      end

      bru_ram_1r1w #(
          .WIDTH(BRU_DATA_W),
          .DEPTH(BANK_WORDS)
      ) buffer_ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (store_enable_reg[bank]),
          .write_address(store_address_reg[bank*BANK_ADDRESS_W+:BANK_ADDRESS_W]),
          .write_data   (store_data_reg),
          .read_enable  (word_read),
          .read_address (word_address[BANK_ADDRESS_W-1:0]),
          .read_data    (bank_data[bank*BRU_DATA_W+:BRU_DATA_W])
      );
    end
  endgenerate

  always @* begin
    read_word = {BRU_DATA_W{1'b0}};
    for (read_bank = 0; read_bank < BANKS; read_bank = read_bank + 1) begin
      if (read_bank_reg == read_bank[BANK_W-1:0]) begin
        read_word = bank_data[read_bank*BRU_DATA_W+:BRU_DATA_W];
      end
    end
  end

  assign word_data = read_word;

  // FRAME RECORDS
  reg [FRAMES*ADDRESS_W-1:0] record_start_reg;
  reg [FRAMES*FRAME_WORDS_W-1:0] record_words_reg;
  reg [FRAMES*BRU_SLOT_W-1:0] record_slot_reg;
  reg [FRAMES*BRU_DEST_W-1:0] record_dest_reg;
  reg [FRAMES*BRU_POS_W-1:0] record_pos_reg;
  reg [FRAMES*BRU_AXI_ADDR_W-1:0] record_address_reg;
  reg [FRAMES*RETRY_W-1:0] record_retries_reg;
  reg [FRAMES-1:0] record_done_reg;
  reg [FRAMES-1:0] record_live_reg;
  integer record;

  // SLOT ADDRESS
  // slot << slot_size_log2 in one stage, the add of the base above bit 13 in the next.
  reg shift_valid_reg;
  reg [FRAME_W-1:0] shift_frame_reg;
  reg [SLOT_OFFSET_W-1:0] shift_offset_reg;
  reg add_valid_reg;
  reg [FRAME_W-1:0] add_frame_reg;
  reg [BRU_AXI_ADDR_W-1:0] add_address_reg;
  wire [FRAME_W-1:0] head_frame = frame_head_reg[FRAME_W-1:0];
  wire [BRU_SLOT_W-1:0] desc_slot = s_frame_desc[BRU_META_SLOT_LSB+:BRU_SLOT_W];
  wire [  SLOT_OFFSET_W-1:0] slot_offset = {{(SLOT_OFFSET_W - BRU_SLOT_W) {1'b0}}, desc_slot} <<
      cfg_slot_size_log2;

  always @(posedge clk) begin
    if (rst) begin
      shift_valid_reg <= 1'b0;
      add_valid_reg   <= 1'b0;
    end else begin
      shift_valid_reg <= desc_accept;
      add_valid_reg   <= shift_valid_reg;
    end
  end

  always @(posedge clk) begin
    shift_frame_reg <= head_frame;
    shift_offset_reg <= slot_offset;
    add_frame_reg <= shift_frame_reg;
    add_address_reg <= {
      cfg_dram_base[BRU_AXI_ADDR_W-1:BASE_LOW_W] +
          {{(BRU_AXI_ADDR_W - SLOT_OFFSET_W) {1'b0}}, shift_offset_reg[SLOT_OFFSET_W-1:BASE_LOW_W]},
      shift_offset_reg[BASE_LOW_W-1:0]
    };
  end

  always @(posedge clk) begin
    for (record = 0; record < FRAMES; record = record + 1) begin
      if (desc_accept && head_frame == record[FRAME_W-1:0]) begin
        record_start_reg[record*ADDRESS_W+:ADDRESS_W] <= frame_start_reg[ADDRESS_W-1:0];
        record_words_reg[record*FRAME_WORDS_W+:FRAME_WORDS_W] <= frame_words;
        record_slot_reg[record*BRU_SLOT_W+:BRU_SLOT_W] <= desc_slot;
        record_dest_reg[record*BRU_DEST_W+:BRU_DEST_W] <=
            s_frame_desc[BRU_META_DEST_LSB+:BRU_DEST_W];
        record_pos_reg[record*BRU_POS_W+:BRU_POS_W] <= s_frame_desc[BRU_META_POS_LSB+:BRU_POS_W];
      end
      if (add_valid_reg && add_frame_reg == record[FRAME_W-1:0]) begin
        record_address_reg[record*BRU_AXI_ADDR_W+:BRU_AXI_ADDR_W] <= add_address_reg;
      end
    end
  end

  // RETIRE
  // Frames end out of order when one is retried, so space is returned from the oldest frame
  // only, once it has ended.
  wire [      FRAME_W-1:0] tail_frame = frame_tail_reg[FRAME_W-1:0];
  reg                      tail_done;
  reg  [FRAME_WORDS_W-1:0] tail_words;

  always @* begin
    tail_done  = 1'b0;
    tail_words = {FRAME_WORDS_W{1'b0}};
    for (record = 0; record < FRAMES; record = record + 1) begin
      if (tail_frame == record[FRAME_W-1:0]) begin
        tail_done  = record_done_reg[record];
        tail_words = record_words_reg[record*FRAME_WORDS_W+:FRAME_WORDS_W];
      end
    end
  end

  wire retire = frame_tail_reg != frame_head_reg && tail_done;

  // retry counts and completion flags are control state
  always @(posedge clk) begin
    if (rst) begin
      record_retries_reg <= {(FRAMES * RETRY_W) {1'b0}};
      record_done_reg    <= {FRAMES{1'b0}};
      record_live_reg    <= {FRAMES{1'b0}};
    end else begin
      for (record = 0; record < FRAMES; record = record + 1) begin
        if (desc_accept && head_frame == record[FRAME_W-1:0]) begin
          record_retries_reg[record*RETRY_W+:RETRY_W] <= {RETRY_W{1'b0}};
          record_done_reg[record] <= 1'b0;
          record_live_reg[record] <= 1'b1;
        end
        if (retry_count_valid && result_frame == record[FRAME_W-1:0]) begin
          record_retries_reg[record*RETRY_W+:RETRY_W] <=
              record_retries_reg[record*RETRY_W+:RETRY_W] + RETRY_ONE;
        end
        if (done_valid && result_frame == record[FRAME_W-1:0]) begin
          record_done_reg[record] <= 1'b1;
        end
        if (retire && tail_frame == record[FRAME_W-1:0]) begin
          record_done_reg[record] <= 1'b0;
          record_live_reg[record] <= 1'b0;
        end
      end
    end
  end

  // RECORD READS
  always @* begin
    issue_start    = {ADDRESS_W{1'b0}};
    issue_words    = {FRAME_WORDS_W{1'b0}};
    issue_address  = {BRU_AXI_ADDR_W{1'b0}};
    result_slot    = {BRU_SLOT_W{1'b0}};
    result_dest    = {BRU_DEST_W{1'b0}};
    result_pos     = {BRU_POS_W{1'b0}};
    result_retries = {RETRY_W{1'b0}};
    for (record = 0; record < FRAMES; record = record + 1) begin
      if (issue_frame == record[FRAME_W-1:0]) begin
        issue_start   = record_start_reg[record*ADDRESS_W+:ADDRESS_W];
        issue_words   = record_words_reg[record*FRAME_WORDS_W+:FRAME_WORDS_W];
        issue_address = record_address_reg[record*BRU_AXI_ADDR_W+:BRU_AXI_ADDR_W];
      end
      if (result_frame == record[FRAME_W-1:0]) begin
        result_slot    = record_slot_reg[record*BRU_SLOT_W+:BRU_SLOT_W];
        result_dest    = record_dest_reg[record*BRU_DEST_W+:BRU_DEST_W];
        result_pos     = record_pos_reg[record*BRU_POS_W+:BRU_POS_W];
        result_retries = record_retries_reg[record*RETRY_W+:RETRY_W];
      end
    end
  end

  // POINTERS
  wire [POINTER_W-1:0] write_pointer_next = write_pointer_reg +
      ((data_accept || desc_accept) ? POINTER_ONE : {POINTER_W{1'b0}});
  wire [POINTER_W-1:0] free_pointer_next = free_pointer_reg +
      (retire ? {{(POINTER_W - FRAME_WORDS_W) {1'b0}}, tail_words} : {POINTER_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      frame_start_reg    <= {POINTER_W{1'b0}};
      write_pointer_reg  <= POINTER_ONE;
      free_pointer_reg   <= {POINTER_W{1'b0}};
      payload_open_reg   <= 1'b0;
      payload_closed_reg <= 1'b0;
      frame_head_reg     <= {FRAME_POINTER_W{1'b0}};
      frame_ready_reg    <= {FRAME_POINTER_W{1'b0}};
      frame_issue_reg    <= {FRAME_POINTER_W{1'b0}};
      frame_tail_reg     <= {FRAME_POINTER_W{1'b0}};
      room_reg           <= 1'b1;
      word_space_reg     <= 1'b1;
      record_space_reg   <= 1'b1;
    end else begin
      // the next frame's metadata word is kept at the word after the descriptor
      if (desc_accept) begin
        frame_start_reg <= write_pointer_reg;
      end
      write_pointer_reg <= write_pointer_next;
      free_pointer_reg  <= free_pointer_next;
      if (desc_accept) begin
        payload_open_reg   <= 1'b0;
        payload_closed_reg <= 1'b0;
      end else if (data_accept) begin
        payload_open_reg   <= !s_frame_data_last;
        payload_closed_reg <= s_frame_data_last;
      end
      if (desc_accept) begin
        frame_head_reg <= frame_head_reg + FRAME_ONE;
      end
      if (add_valid_reg) begin
        frame_ready_reg <= frame_ready_reg + FRAME_ONE;
      end
      if (new_take) begin
        frame_issue_reg <= frame_issue_reg + FRAME_ONE;
      end
      if (retire) begin
        frame_tail_reg <= frame_tail_reg + FRAME_ONE;
      end
      // Space is judged from this cycle's counts, one word and one record short of full,
      // to allow for the word or descriptor taken in the cycle the flag is used. Room counts
      // a frame being received as a maximum frame, so a frame started on room never stalls,
      // even when room was sampled for it before the frame ahead had ended.
      room_reg <= frame_open ? (words_committed <= ROOM_BUSY && frames_used <= FRAME_ROOM_BUSY) :
          (words_committed <= ROOM_IDLE && frames_used <= FRAME_ROOM_IDLE);
      word_space_reg <= words_used < WORDS_LAST;
      record_space_reg <= frames_used < FRAMES_LAST;
    end
  end

  // WRITES IN PROGRESS
  // A read of a slot waits while a record of that slot has not ended. The slot of a frame
  // is known only from its metadata word, which comes last, so a frame with payload words
  // taken or a metadata word offered is reported as entering until that word is taken. A
  // metadata word can wait for a record as long as the write channel stalls, so its slot is
  // shown from the cycle after it is first offered, and only reads of that slot keep waiting.
  reg entering_known_reg;
  reg [BRU_SLOT_W-1:0] entering_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      entering_known_reg <= 1'b0;
    end else begin
      entering_known_reg <= s_frame_desc_valid && !desc_accept;
    end
  end

  always @(posedge clk) begin
    if (s_frame_desc_valid) begin
      entering_slot_reg <= desc_slot;
    end
  end

  assign write_pending       = record_live_reg & ~record_done_reg;
  assign write_pending_slots = record_slot_reg;
  assign write_entering      = frame_open || s_frame_desc_valid;
  assign entering_known      = entering_known_reg;
  assign entering_slot       = entering_slot_reg;
  assign write_entered       = desc_accept;

  assign m_wbuf_room         = room_reg && !rst;
  assign new_valid           = frame_issue_reg != frame_ready_reg;
  assign new_frame           = frame_issue_reg[FRAME_W-1:0];

endmodule
