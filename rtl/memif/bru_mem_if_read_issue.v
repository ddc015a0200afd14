// Retransmission read intake and AXI4 read burst issue, one burst per free ARID.
module bru_mem_if_read_issue #(
    parameter PORTS        = 4,
    parameter QUEUE_WORDS  = 512,
    parameter QUEUE_FRAMES = 4,
    parameter WBUF_FRAMES  = 32,
    parameter NOCOPY_DEPTH = 16,
    parameter AXI_ID_W     = 4
) (
    clk,
    rst,
    cfg_dram_base,
    cfg_slot_size_log2,
    s_read_valid,
    s_read_ready,
    s_read_port,
    s_read_slot,
    s_read_dest,
    s_read_seq,
    s_read_length,
    s_read_epoch,
    s_read_pos,
    s_read_retries,
    port_room,
    port_frames_used,
    port_alloc_index,
    port_alloc_word,
    nocopy_count,
    read_room,
    accept_valid,
    accept_port,
    accept_words,
    accept_dest,
    accept_context,
    retry_valid,
    retry_context,
    write_pending,
    write_pending_slots,
    write_entering,
    entering_known,
    entering_slot,
    write_entered,
    write_ended,
    write_ended_slot,
    write_ended_lost,
    skip_valid,
    skip_ready,
    skip_context,
    skip_dest,
    skip_pos,
    skip_slot,
    start_valid,
    start_context,
    start_bursts,
    emit_valid,
    emit_id,
    emit_context,
    emit_last_beat,
    emit_ram_start,
    emit_first,
    emit_seq,
    emit_dest,
    emit_slot,
    emit_epoch,
    emit_pos,
    emit_retries,
    id_free_valid,
    id_free,
    ar_grant,
    ar_waiting,
    ar_busy,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam IDS = 1 << AXI_ID_W;
  localparam AXI_LEN_W = 8;
  localparam BEAT_W = 5;  // 32-byte beats
  localparam WORD_ADDRESS_W = $clog2(QUEUE_WORDS);
  localparam INDEX_W = $clog2(QUEUE_FRAMES);
  localparam INDEX_POINTER_W = INDEX_W + 1;
  localparam CONTEXTS = PORTS * QUEUE_FRAMES;
  localparam CONTEXT_W = $clog2(CONTEXTS);
  localparam CONTEXT_COUNT_W = CONTEXT_W + 1;
  localparam NOCOPY_COUNT_W = $clog2(NOCOPY_DEPTH + 1);
  localparam FRAME_WORDS_W = 9;
  localparam BEATS_W = 9;  // up to 281 beats of a frame
  localparam BURSTS_W = 2;
  localparam SLOT_OFFSET_W = 28;
  localparam BASE_LOW_W = 14;  // the DRAM base is aligned to 16 KB
  localparam PAGE_BIT = 11;  // address bit of a 2 KB half page
  localparam [BEATS_W-1:0] PAGE_BEATS = 128;
  localparam [BEATS_W-1:0] HALF_PAGE_BEATS = 64;
  localparam [BEATS_W-1:0] BEATS_ONE = 1;
  localparam [BURSTS_W-1:0] BURSTS_ONE = 1;
  localparam [2:0] AXI_SIZE_32_BYTES = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [WORD_ADDRESS_W-1:0] WORD_ONE = 1;
  localparam [NOCOPY_COUNT_W:0] HELD_LIMIT = NOCOPY_DEPTH;
  localparam [CONTEXT_COUNT_W-1:0] ROUNDS_ONE = 1;
  // context RAM word
  localparam CONTEXT_DATA_W = BRU_AXI_ADDR_W + BRU_SLOT_W + BRU_DEST_W + BRU_SEQ_W +
      FRAME_WORDS_W + BRU_EPOCH_W + BRU_POS_W + BRU_RETRY_W + WORD_ADDRESS_W;
  localparam RETRIES_LSB = 0;
  localparam POS_LSB = RETRIES_LSB + BRU_RETRY_W;
  localparam EPOCH_LSB = POS_LSB + BRU_POS_W;
  localparam BASE_LSB = EPOCH_LSB + BRU_EPOCH_W;
  localparam WORDS_LSB = BASE_LSB + WORD_ADDRESS_W;
  localparam SEQ_LSB = WORDS_LSB + FRAME_WORDS_W;
  localparam DEST_LSB = SEQ_LSB + BRU_SEQ_W;
  localparam SLOT_LSB = DEST_LSB + BRU_DEST_W;
  localparam ADDRESS_LSB = SLOT_LSB + BRU_SLOT_W;

  // PORTS
  input wire clk;
  input wire rst;
  // The DRAM base is aligned to 16 KB, so its low bits are not added.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] cfg_slot_size_log2;
  input wire s_read_valid;
  output wire s_read_ready;
  input wire [BRU_PORT_W-1:0] s_read_port;
  input wire [BRU_SLOT_W-1:0] s_read_slot;
  input wire [BRU_DEST_W-1:0] s_read_dest;
  input wire [BRU_SEQ_W-1:0] s_read_seq;
  input wire [BRU_LEN_W-1:0] s_read_length;
  input wire [BRU_EPOCH_W-1:0] s_read_epoch;
  input wire [BRU_POS_W-1:0] s_read_pos;
  input wire [BRU_RETRY_W-1:0] s_read_retries;
  input wire [PORTS-1:0] port_room;
  input wire [PORTS*INDEX_POINTER_W-1:0] port_frames_used;
  input wire [PORTS*INDEX_W-1:0] port_alloc_index;
  input wire [PORTS*WORD_ADDRESS_W-1:0] port_alloc_word;
  input wire [NOCOPY_COUNT_W-1:0] nocopy_count;
  output wire read_room;
  output wire accept_valid;
  output wire [BRU_PORT_W-1:0] accept_port;
  output wire [FRAME_WORDS_W-1:0] accept_words;
  output wire [BRU_DEST_W-1:0] accept_dest;
  output wire [CONTEXT_W-1:0] accept_context;
  input wire retry_valid;
  input wire [CONTEXT_W-1:0] retry_context;
  input wire [WBUF_FRAMES-1:0] write_pending;
  input wire [WBUF_FRAMES*BRU_SLOT_W-1:0] write_pending_slots;
  input wire write_entering;
  input wire entering_known;  // the entering frame's slot is on entering_slot
  input wire [BRU_SLOT_W-1:0] entering_slot;
  input wire write_entered;
  input wire write_ended;  // a write-buffer frame ended, OKAY or given up
  input wire [BRU_SLOT_W-1:0] write_ended_slot;
  input wire write_ended_lost;  // that write was given up
  output wire skip_valid;  // the staged read ends as no copy without an AR
  input wire skip_ready;
  output wire [CONTEXT_W-1:0] skip_context;
  output wire [BRU_DEST_W-1:0] skip_dest;
  output wire [BRU_POS_W-1:0] skip_pos;
  output wire [BRU_SLOT_W-1:0] skip_slot;
  output wire start_valid;
  output wire [CONTEXT_W-1:0] start_context;
  output wire [BURSTS_W-1:0] start_bursts;
  output wire emit_valid;
  output wire [AXI_ID_W-1:0] emit_id;
  output wire [CONTEXT_W-1:0] emit_context;
  output wire [BEATS_W-1:0] emit_last_beat;
  output wire [WORD_ADDRESS_W-1:0] emit_ram_start;
  output wire emit_first;
  output wire [BRU_SEQ_W-1:0] emit_seq;
  output wire [BRU_DEST_W-1:0] emit_dest;
  output wire [BRU_SLOT_W-1:0] emit_slot;
  output wire [BRU_EPOCH_W-1:0] emit_epoch;
  output wire [BRU_POS_W-1:0] emit_pos;
  output wire [BRU_RETRY_W-1:0] emit_retries;
  input wire id_free_valid;
  input wire [AXI_ID_W-1:0] id_free;
  input wire ar_grant;
  output wire ar_waiting;
  output wire ar_busy;  // a read is on its way to the AR register
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [BRU_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;

  // INTAKE
  // A read takes a queue entry and the payload words of its frame at once. Every context
  // in use or given up and not yet reported stays within the no-copy queue depth, so a
  // give-up always has room there.
  reg held_room_reg;
  reg [CONTEXT_COUNT_W+1:0] frames_total;
  integer port;

  always @* begin
    frames_total = {(CONTEXT_COUNT_W + 2) {1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      frames_total = frames_total + {
        {(CONTEXT_COUNT_W + 2 - INDEX_POINTER_W) {1'b0}},
        port_frames_used[port*INDEX_POINTER_W+:INDEX_POINTER_W]
      };
    end
  end

  wire [NOCOPY_COUNT_W:0] held = frames_total[NOCOPY_COUNT_W:0] + {1'b0, nocopy_count};

  assign read_room = held_room_reg && !rst;
  assign s_read_ready = read_room && port_room[s_read_port];
  assign accept_valid = s_read_valid && s_read_ready;
  assign accept_port = s_read_port;
  assign accept_words = s_read_length[BRU_LEN_W-1:BEAT_W] +
      {{(FRAME_WORDS_W - 1) {1'b0}}, |s_read_length[BEAT_W-1:0]};
  assign accept_dest = s_read_dest;
  assign accept_context = {s_read_port, port_alloc_index[s_read_port*INDEX_W+:INDEX_W]};

  always @(posedge clk) begin
    if (rst) begin
      held_room_reg <= 1'b1;
    end else begin
      held_room_reg <= !accept_valid && held < HELD_LIMIT;
    end
  end

  // SLOT ADDRESS
  // slot << slot_size_log2 in the stage after the accept, the add of the base in the next.
  reg shift_valid_reg;
  reg add_valid_reg;
  reg [CONTEXT_W-1:0] shift_context_reg;
  reg [CONTEXT_W-1:0] add_context_reg;
  reg [SLOT_OFFSET_W-1:0] shift_offset_reg;
  reg [CONTEXT_DATA_W-BRU_AXI_ADDR_W-1:0] shift_fields_reg;
  reg [CONTEXT_DATA_W-BRU_AXI_ADDR_W-1:0] add_fields_reg;
  reg [BRU_AXI_ADDR_W-1:0] add_address_reg;
  wire [SLOT_OFFSET_W-1:0] slot_offset = {{(SLOT_OFFSET_W - BRU_SLOT_W) {1'b0}}, s_read_slot} <<
      cfg_slot_size_log2;

  always @(posedge clk) begin
    if (rst) begin
      shift_valid_reg <= 1'b0;
      add_valid_reg   <= 1'b0;
    end else begin
      shift_valid_reg <= accept_valid;
      add_valid_reg   <= shift_valid_reg;
    end
  end

  always @(posedge clk) begin
    shift_context_reg <= accept_context;
    shift_offset_reg <= slot_offset;
    shift_fields_reg <= {
      s_read_slot,
      s_read_dest,
      s_read_seq,
      accept_words,
      port_alloc_word[s_read_port*WORD_ADDRESS_W+:WORD_ADDRESS_W],
      s_read_epoch,
      s_read_pos,
      s_read_retries
    };
    add_context_reg <= shift_context_reg;
    add_fields_reg <= shift_fields_reg;
    add_address_reg <= {
      cfg_dram_base[BRU_AXI_ADDR_W-1:BASE_LOW_W] +
          {{(BRU_AXI_ADDR_W - SLOT_OFFSET_W) {1'b0}}, shift_offset_reg[SLOT_OFFSET_W-1:BASE_LOW_W]},
      shift_offset_reg[BASE_LOW_W-1:0]
    };
  end

  // CONTEXTS
  wire load_read;
  wire [CONTEXT_W-1:0] load_context;
  wire [CONTEXT_DATA_W-1:0] context_data;

  bru_ram_1r1w #(
      .WIDTH(CONTEXT_DATA_W),
      .DEPTH(CONTEXTS)
  ) context_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (add_valid_reg),
      .write_address(add_context_reg),
      .write_data   ({add_address_reg, add_fields_reg}),
      .read_enable  (load_read),
      .read_address (load_context),
      .read_data    (context_data)
  );

  // WRITES AHEAD OF A READ
  // A read taken while a frame is entering the write buffer cannot know that frame's slot
  // yet, so it is flagged until the frame's metadata word is taken. From then on the frame's
  // record is visible to the slot compare below. While the metadata word is offered and not
  // taken, the flag holds only a read of that word's slot.
  reg [CONTEXTS-1:0] entry_wait_reg;
  integer flag;

  always @(posedge clk) begin
    if (rst) begin
      entry_wait_reg <= {CONTEXTS{1'b0}};
    end else begin
      for (flag = 0; flag < CONTEXTS; flag = flag + 1) begin
        if (write_entered) begin
          entry_wait_reg[flag] <= 1'b0;
        end else if (accept_valid && accept_context == flag[CONTEXT_W-1:0]) begin
          entry_wait_reg[flag] <= write_entering;
        end
      end
    end
  end

  // STAGED FRAME
  // The next frame is read from the context RAM and checked against the write buffer while
  // the current one issues its bursts.
  reg load_pending_reg;
  reg [CONTEXT_W-1:0] load_context_reg;
  reg staged_valid_reg;
  reg staged_checked_reg;
  reg staged_clear_reg;
  reg [CONTEXT_W-1:0] staged_context_reg;
  reg [CONTEXT_DATA_W-1:0] staged_data_reg;
  reg [BEATS_W-1:0] staged_page_reg;
  reg [BURSTS_W-1:0] staged_bursts_reg;
  reg write_hit;
  integer record;
  wire staged_move;
  wire staged_skip;

  // ISSUE QUEUES
  // Each holds every context at most once, so none overflows. Retries go first, then new
  // reads and parked reads take turns.
  wire fresh_valid;
  wire [CONTEXT_W-1:0] fresh_context;
  wire again_valid;
  wire [CONTEXT_W-1:0] again_context;
  wire park_valid;
  wire [CONTEXT_W-1:0] park_context;
  wire [CONTEXT_COUNT_W-1:0] park_count;
  wire load_fresh;
  wire load_again;
  wire load_park;
  wire staged_park;

  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXTS)
  ) fresh_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(add_valid_reg),
      .s_ready(),
      .s_data (add_context_reg),
      .m_valid(fresh_valid),
      .m_ready(load_fresh),
      .m_data (fresh_context),
      .count  ()
  );

  bru_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXTS)
  ) again_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(retry_valid),
      .s_ready(),
      .s_data (retry_context),
      .m_valid(again_valid),
      .m_ready(load_again),
      .m_data (again_context),
      .count  ()
  );

  bru_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXTS)
  ) park_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(staged_park),
      .s_ready(),
      .s_data (staged_context_reg),
      .m_valid(park_valid),
      .m_ready(load_park),
      .m_data (park_context),
      .count  (park_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PARKED READS
  // A read that still has a write ahead of it leaves the staged place for the park queue, so
  // reads of other slots go past it. Parked reads are checked again only after a frame has
  // ended, been recorded or shown its slot, once each. One round more than the queue holds
  // covers a read checked before the event and parked after it.
  reg [CONTEXT_COUNT_W-1:0] park_rounds_reg;
  reg park_turn_reg;  // a parked read goes before a new one
  reg entering_known_last_reg;

  wire park_ready = park_valid && park_rounds_reg != {CONTEXT_COUNT_W{1'b0}};
  wire entering_shown = entering_known && !entering_known_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      park_rounds_reg <= {CONTEXT_COUNT_W{1'b0}};
      park_turn_reg <= 1'b0;
      entering_known_last_reg <= 1'b0;
    end else begin
      entering_known_last_reg <= entering_known;
      if (write_entered || write_ended || entering_shown) begin
        park_rounds_reg <= park_count + ROUNDS_ONE;
      end else if (load_park) begin
        park_rounds_reg <= park_rounds_reg - ROUNDS_ONE;
      end
      if (load_park) begin
        park_turn_reg <= 1'b0;
      end else if (load_fresh) begin
        park_turn_reg <= 1'b1;
      end
    end
  end

  // SLOTS WITHOUT A COPY
  // A slot whose latest write was given up holds a stale or partial frame, and a read of it is
  // never issued. The map is looked up with the slot of the frame being staged, and the answer
  // is kept from the first check, because no write of the slot can end while the read holds it.
  wire lookup_lost;
  reg staged_first_reg;
  reg staged_lost_reg;

  bru_mem_if_lost_slots lost_slots (
      .clk         (clk),
      .rst         (rst),
      .mark_valid  (write_ended),
      .mark_slot   (write_ended_slot),
      .mark_lost   (write_ended_lost),
      .lookup_valid(load_pending_reg),
      .lookup_slot (context_data[SLOT_LSB+:BRU_SLOT_W]),
      .lookup_lost (lookup_lost)
  );

  always @(posedge clk) begin
    if (rst) begin
      staged_first_reg <= 1'b0;
    end else begin
      staged_first_reg <= load_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (staged_first_reg) begin
      staged_lost_reg <= lookup_lost;
    end
  end

  // STAGED FRAME CHECK
  wire load_free = !staged_valid_reg && !load_pending_reg;
  assign load_again = load_free && again_valid;
  assign load_park = load_free && !again_valid && park_ready && (!fresh_valid || park_turn_reg);
  assign load_fresh = load_free && !again_valid && fresh_valid && !load_park;
  assign load_read = load_again || load_park || load_fresh;
  assign load_context = load_again ? again_context : load_park ? park_context : fresh_context;

  wire [BRU_SLOT_W-1:0] staged_slot = staged_data_reg[SLOT_LSB+:BRU_SLOT_W];
  wire [BRU_AXI_ADDR_W-1:0] loaded_address = context_data[ADDRESS_LSB+:BRU_AXI_ADDR_W];
  wire [FRAME_WORDS_W-1:0] loaded_words = context_data[WORDS_LSB+:FRAME_WORDS_W];
  wire [BEATS_W-1:0] loaded_beats = loaded_words + BEATS_ONE;
  wire [BEATS_W-1:0] loaded_page = loaded_address[PAGE_BIT] ? HALF_PAGE_BEATS : PAGE_BEATS;
  wire loaded_second = loaded_beats > loaded_page;
  wire loaded_third = loaded_beats > loaded_page + PAGE_BEATS;

  always @* begin
    write_hit = entry_wait_reg[staged_context_reg] &&
        !(entering_known && entering_slot != staged_slot);
    for (record = 0; record < WBUF_FRAMES; record = record + 1) begin
      if (write_pending[record] && write_pending_slots[record*BRU_SLOT_W+:BRU_SLOT_W] == staged_slot)
      begin
        write_hit = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      load_pending_reg   <= 1'b0;
      staged_valid_reg   <= 1'b0;
      staged_checked_reg <= 1'b0;
      staged_clear_reg   <= 1'b0;
    end else begin
      load_pending_reg <= load_read;
      if (load_pending_reg) begin
        staged_valid_reg <= 1'b1;
      end else if (staged_move || staged_park || staged_skip) begin
        staged_valid_reg <= 1'b0;
      end
      staged_checked_reg <= staged_valid_reg && !load_pending_reg && !staged_move && !staged_park &&
          !staged_skip;
      staged_clear_reg   <= !write_hit;
    end
  end

  always @(posedge clk) begin
    if (load_read) begin
      load_context_reg <= load_context;
    end
    if (load_pending_reg) begin
      staged_context_reg <= load_context_reg;
      staged_data_reg <= context_data;
      staged_page_reg <= loaded_page;
      staged_bursts_reg <= BURSTS_ONE + {1'b0, loaded_second} + {1'b0, loaded_third};
    end
  end

  // BURST SPLIT
  // Bursts end at 4 KB boundaries like the frame's writes.
  reg split_valid_reg;
  reg split_first_reg;  // no burst of this attempt issued yet
  reg [CONTEXT_W-1:0] split_context_reg;
  // The word count and RAM base of a frame are taken from its staged copy.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CONTEXT_DATA_W-1:0] split_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BEATS_W-1:0] split_offset_reg;
  reg [BEATS_W-1:0] split_remaining_reg;
  reg [BEATS_W-1:0] split_page_reg;
  reg [WORD_ADDRESS_W-1:0] split_ram_reg;
  reg [BURSTS_W-1:0] split_bursts_reg;
  reg ar_valid_reg;
  reg [AXI_ID_W-1:0] ar_id_reg;
  reg [BRU_AXI_ADDR_W-1:0] ar_address_reg;
  reg [AXI_LEN_W-1:0] ar_length_reg;
  reg [IDS-1:0] id_busy_reg;
  reg id_found;
  reg [AXI_ID_W-1:0] id_next;
  integer id;

  always @* begin
    id_found = 1'b0;
    id_next  = {AXI_ID_W{1'b0}};
    for (id = IDS - 1; id >= 0; id = id - 1) begin
      if (!id_busy_reg[id]) begin
        id_found = 1'b1;
        id_next  = id[AXI_ID_W-1:0];
      end
    end
  end

  wire ar_accept = m_axi_arvalid && m_axi_arready;
  wire split_fits = split_remaining_reg <= split_page_reg;
  wire [BEATS_W-1:0] split_beats = split_fits ? split_remaining_reg : split_page_reg;
  wire emit = split_valid_reg && id_found && (!ar_valid_reg || ar_accept);
  wire split_end = emit && split_fits;
  assign staged_move = staged_valid_reg && staged_checked_reg && staged_clear_reg &&
      !staged_lost_reg && (!split_valid_reg || split_end);
  assign staged_skip = staged_valid_reg && staged_checked_reg && staged_clear_reg &&
      staged_lost_reg && skip_ready;
  assign staged_park = staged_valid_reg && staged_checked_reg && !staged_clear_reg;

  wire [BRU_AXI_ADDR_W-1:0] split_address = split_data_reg[ADDRESS_LSB+:BRU_AXI_ADDR_W];
  wire [BRU_AXI_ADDR_W-1:0] burst_address = split_address |
      {{(BRU_AXI_ADDR_W - BEATS_W - BEAT_W) {1'b0}}, split_offset_reg, {BEAT_W{1'b0}}};
  wire [FRAME_WORDS_W-1:0] staged_words = staged_data_reg[WORDS_LSB+:FRAME_WORDS_W];
  wire [WORD_ADDRESS_W-1:0] staged_base = staged_data_reg[BASE_LSB+:WORD_ADDRESS_W];

  always @(posedge clk) begin
    if (rst) begin
      split_valid_reg <= 1'b0;
      ar_valid_reg    <= 1'b0;
      id_busy_reg     <= {IDS{1'b0}};
    end else begin
      if (staged_move) begin
        split_valid_reg <= 1'b1;
      end else if (split_end) begin
        split_valid_reg <= 1'b0;
      end
      if (emit) begin
        ar_valid_reg <= 1'b1;
      end else if (ar_accept) begin
        ar_valid_reg <= 1'b0;
      end
      for (id = 0; id < IDS; id = id + 1) begin
        if (emit && id_next == id[AXI_ID_W-1:0]) begin
          id_busy_reg[id] <= 1'b1;
        end else if (id_free_valid && id_free == id[AXI_ID_W-1:0]) begin
          id_busy_reg[id] <= 1'b0;
        end
      end
    end
  end

  // The metadata word is beat 0, so payload word k is frame beat k + 1 and the RAM start of
  // a burst is the frame's base plus its beat offset, less one.
  always @(posedge clk) begin
    if (staged_move) begin
      split_first_reg     <= 1'b1;
      split_context_reg   <= staged_context_reg;
      split_data_reg      <= staged_data_reg;
      split_offset_reg    <= {BEATS_W{1'b0}};
      split_remaining_reg <= staged_words + BEATS_ONE;
      split_page_reg      <= staged_page_reg;
      split_ram_reg       <= staged_base - WORD_ONE;
      split_bursts_reg    <= staged_bursts_reg;
    end else if (emit) begin
      split_first_reg     <= 1'b0;
      split_offset_reg    <= split_offset_reg + split_beats;
      split_remaining_reg <= split_remaining_reg - split_beats;
      split_page_reg      <= PAGE_BEATS;
      split_ram_reg       <= split_ram_reg + split_beats[WORD_ADDRESS_W-1:0];
    end
    if (emit) begin
      ar_id_reg      <= id_next;
      ar_address_reg <= burst_address;
      ar_length_reg  <= split_beats[AXI_LEN_W-1:0] - {{(AXI_LEN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // SKIPPED READ
  assign skip_valid = staged_valid_reg && staged_checked_reg && staged_clear_reg &&
      staged_lost_reg && !rst;
  assign skip_context = staged_context_reg;
  assign skip_dest = staged_data_reg[DEST_LSB+:BRU_DEST_W];
  assign skip_pos = staged_data_reg[POS_LSB+:BRU_POS_W];
  assign skip_slot = staged_slot;

  // BURST RECORD
  assign start_valid = emit && split_first_reg;
  assign start_context = split_context_reg;
  assign start_bursts = split_bursts_reg;
  assign emit_valid = emit;
  assign emit_id = id_next;
  assign emit_context = split_context_reg;
  assign emit_last_beat = split_beats - BEATS_ONE;
  assign emit_ram_start = split_ram_reg;
  assign emit_first = split_first_reg;
  assign emit_seq = split_data_reg[SEQ_LSB+:BRU_SEQ_W];
  assign emit_dest = split_data_reg[DEST_LSB+:BRU_DEST_W];
  assign emit_slot = split_data_reg[SLOT_LSB+:BRU_SLOT_W];
  assign emit_epoch = split_data_reg[EPOCH_LSB+:BRU_EPOCH_W];
  assign emit_pos = split_data_reg[POS_LSB+:BRU_POS_W];
  assign emit_retries = split_data_reg[RETRIES_LSB+:BRU_RETRY_W];

  // AXI READ ADDRESS
  assign ar_waiting = ar_valid_reg && !rst;
  assign ar_busy = shift_valid_reg || add_valid_reg || fresh_valid || again_valid ||
      load_pending_reg || staged_valid_reg || split_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = ar_address_reg;
  assign m_axi_arlen = ar_length_reg;
  assign m_axi_arsize = AXI_SIZE_32_BYTES;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arvalid = ar_valid_reg && ar_grant && !rst;

endmodule
