// Link intake, framing checks, event open and close, and staging writes of one link.
module bru_ingress_write #(
    parameter PAGES = 272  // staging pages and one spare page per stream
) (
    clk,
    rst,
    s_link_tvalid,
    s_link_tdata,
    s_link_tkeep,
    s_link_tlast,
    s_link_tdest,
    s_link_tuser,
    cfg_payload_size,
    row_write,
    row_stream,
    row_enable,
    row_dest,
    stream_full,
    queue_room,
    refused_waiting,
    page_free_valid,
    page_free_page,
    released_words,
    stream_enable,
    stream_dest,
    open_flags,
    open_length,
    open_payload_size,
    open_dest,
    written_words,
    stream_held,
    close_valid,
    close_stream,
    close_length,
    close_dest,
    close_payload_size,
    close_trunc,
    close_error,
    refuse_valid,
    refuse_stream,
    refuse_dest,
    bank_write_enable,
    bank_write_address,
    bank_write_data,
    link_write_enable,
    link_write_address,
    link_write_data,
    m_stat_event,
    m_stat_truncated,
    m_stat_disabled_beat,
    m_stat_framing_error,
    m_stat_tuser_error,
    m_err_quota_overrun,
    m_err_staging_full
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam PAGE_W = $clog2(PAGES);
  localparam PAGE_WORDS = 32;
  localparam WORD_W = 5;
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam BANK_ADDR_W = PAGE_W + WORD_W - BANK_W;
  localparam OCC_W = $clog2(PAGES * PAGE_WORDS + 1);
  localparam LEN_W = PAGE_W + 9;
  localparam KEEP_COUNT_W = 4;
  localparam FULL_FLAGS = 3;

  localparam [WORD_W-1:0] WORD_LAST = {WORD_W{1'b1}};
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [OCC_W-1:0] OCC_ONE = 1;
  localparam [PAGE_W:0] PAGE_COUNT = PAGES[PAGE_W:0];
  localparam [PAGE_W:0] PAGE_FIRST_FREE = STREAMS;
  localparam [PAGE_W:0] PAGE_STEP = 1;
  localparam [BRU_LEN_W-1:0] PAYLOAD_MIN = BRU_MIN_PAYLOAD;
  localparam [BRU_LEN_W-1:0] PAYLOAD_MAX = BRU_MAX_PAYLOAD;

  input wire clk;
  input wire rst;
  input wire s_link_tvalid;
  input wire [BRU_LINK_W-1:0] s_link_tdata;
  input wire [BRU_LINK_BYTES-1:0] s_link_tkeep;
  input wire s_link_tlast;
  input wire [STREAM_W-1:0] s_link_tdest;
  input wire s_link_tuser;
  input wire [BRU_LEN_W-1:0] cfg_payload_size;
  input wire row_write;  // stream row of this link
  input wire [STREAM_W-1:0] row_stream;
  input wire row_enable;
  input wire [BRU_DEST_W-1:0] row_dest;
  // no staging word left under the quota after 0, 1 or 2 writes not yet counted
  input wire [STREAMS*FULL_FLAGS-1:0] stream_full;
  input wire [STREAMS-1:0] queue_room;  // closed-event queue takes one more event
  input wire [STREAMS-1:0] refused_waiting;  // refused events not yet in the queue
  input wire page_free_valid;
  input wire [PAGE_W-1:0] page_free_page;
  input wire [STREAMS*OCC_W-1:0] released_words;
  output wire [STREAMS-1:0] stream_enable;
  output wire [STREAMS*BRU_DEST_W-1:0] stream_dest;
  output wire [STREAMS-1:0] open_flags;
  output wire [STREAMS*LEN_W-1:0] open_length;
  output wire [STREAMS*BRU_LEN_W-1:0] open_payload_size;
  output wire [STREAMS*BRU_DEST_W-1:0] open_dest;
  output wire [STREAMS*OCC_W-1:0] written_words;
  output wire [STREAMS-1:0] stream_held;  // staged words, counting the write of this cycle
  output wire close_valid;
  output wire [STREAM_W-1:0] close_stream;
  output wire [LEN_W-1:0] close_length;
  output wire [BRU_DEST_W-1:0] close_dest;
  output wire [BRU_LEN_W-1:0] close_payload_size;
  output wire close_trunc;
  output wire close_error;
  output wire refuse_valid;
  output wire [STREAM_W-1:0] refuse_stream;
  output wire [BRU_DEST_W-1:0] refuse_dest;
  output wire [BANKS-1:0] bank_write_enable;
  output wire [BANKS*BANK_ADDR_W-1:0] bank_write_address;
  output wire [BANKS*BRU_LINK_W-1:0] bank_write_data;
  output wire link_write_enable;
  output wire [PAGE_W-1:0] link_write_address;
  output wire [PAGE_W-1:0] link_write_data;
  output wire m_stat_event;
  output wire m_stat_truncated;
  output wire m_stat_disabled_beat;
  output wire m_stat_framing_error;
  output wire m_stat_tuser_error;
  output wire m_err_quota_overrun;
  output wire m_err_staging_full;

  // FIRST PENDING STREAM
  function [STREAM_W-1:0] first_stream;
    input [STREAMS-1:0] vector;
    integer position;
    begin
      first_stream = {STREAM_W{1'b0}};
      for (position = STREAMS - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          first_stream = position[STREAM_W-1:0];
        end
      end
    end
  endfunction

  // KEEP DECODE
  // A last beat must be packed from lane 0 and every other beat full.
  wire [BRU_LINK_BYTES-1:0] keep_plus_one = s_link_tkeep + {{(BRU_LINK_BYTES - 1) {1'b0}}, 1'b1};
  wire keep_packed = (s_link_tkeep & keep_plus_one) == {BRU_LINK_BYTES{1'b0}};
  wire keep_full = &s_link_tkeep;
  reg [KEEP_COUNT_W-1:0] keep_count;
  integer lane;

  always @* begin
    keep_count = {KEEP_COUNT_W{1'b0}};
    for (lane = 0; lane < BRU_LINK_BYTES; lane = lane + 1) begin
      keep_count = keep_count + {{(KEEP_COUNT_W - 1) {1'b0}}, s_link_tkeep[lane]};
    end
  end

  // INPUT REGISTER
  reg                           beat_valid_reg;
  reg  [        BRU_LINK_W-1:0] beat_data_reg;
  reg                           beat_last_reg;
  reg  [          STREAM_W-1:0] beat_stream_reg;
  reg                           beat_user_reg;
  reg                           beat_keep_ok_reg;
  reg  [      KEEP_COUNT_W-1:0] beat_bytes_reg;
  reg  [         BRU_LEN_W-1:0] payload_size_reg;

  // STREAM STATE
  reg  [           STREAMS-1:0] enable_reg;
  reg  [           STREAMS-1:0] open_reg;
  reg  [           STREAMS-1:0] drop_reg;  // rest of the link event is dropped up to its last beat
  reg  [           STREAMS-1:0] pending_reg;  // disabled with an event open, close not yet queued
  reg  [           STREAMS-1:0] error_reg;
  reg  [STREAMS*BRU_DEST_W-1:0] binding_reg;
  reg  [STREAMS*BRU_DEST_W-1:0] event_dest_reg;
  reg  [ STREAMS*BRU_LEN_W-1:0] event_size_reg;
  reg  [     STREAMS*LEN_W-1:0] length_reg;
  reg  [    STREAMS*PAGE_W-1:0] page_reg;
  reg  [    STREAMS*WORD_W-1:0] word_reg;
  reg  [     STREAMS*OCC_W-1:0] written_reg;
  reg  [              PAGE_W:0] first_use_reg;  // pages never handed out since reset start here

  reg  [           STREAMS-1:0] enable_next;
  reg  [           STREAMS-1:0] open_next;
  reg  [           STREAMS-1:0] drop_next;
  reg  [           STREAMS-1:0] pending_next;
  reg  [           STREAMS-1:0] error_next;
  reg  [STREAMS*BRU_DEST_W-1:0] binding_next;
  reg  [STREAMS*BRU_DEST_W-1:0] event_dest_next;
  reg  [ STREAMS*BRU_LEN_W-1:0] event_size_next;
  reg  [     STREAMS*LEN_W-1:0] length_next;
  reg  [    STREAMS*PAGE_W-1:0] page_next;
  reg  [    STREAMS*WORD_W-1:0] word_next;
  reg  [     STREAMS*OCC_W-1:0] written_next;

  // STATISTICS
  reg                           stat_event_reg;
  reg                           stat_truncated_reg;
  reg                           stat_disabled_reg;
  reg                           stat_framing_reg;
  reg                           stat_tuser_reg;
  reg                           err_quota_reg;
  reg                           err_staging_reg;

  // FREE PAGES
  wire                          free_list_valid;
  wire [            PAGE_W-1:0] free_list_page;
  wire                          first_use = first_use_reg != PAGE_COUNT;
  wire                          page_available = first_use || free_list_valid;
  wire [            PAGE_W-1:0] page_new = first_use ? first_use_reg[PAGE_W-1:0] : free_list_page;
  wire                          page_take;

  // The list holds every page of the link, so it never refuses a freed page.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          free_list_room;
  wire [   $clog2(PAGES+1)-1:0] free_list_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(PAGES)
  ) free_list (
      .clk    (clk),
      .rst    (rst),
      .s_valid(page_free_valid),
      .s_ready(free_list_room),
      .s_data (page_free_page),
      .m_valid(free_list_valid),
      .m_ready(page_take && !first_use),
      .m_data (free_list_page),
      .count  (free_list_count)
  );

  // BEAT DECISION
  wire [STREAM_W-1:0] stream = beat_stream_reg;
  wire current_enable = enable_reg[stream];
  wire current_open = open_reg[stream];
  wire current_drop = drop_reg[stream];
  wire [LEN_W-1:0] current_length = length_reg[stream*LEN_W+:LEN_W];
  wire [PAGE_W-1:0] current_page = page_reg[stream*PAGE_W+:PAGE_W];
  wire [WORD_W-1:0] current_word = word_reg[stream*WORD_W+:WORD_W];

  // An event that starts on a full event queue, or behind events refused before it, is
  // truncated before any byte is staged and enters the queue later as an empty event.
  wire beat_disabled = beat_valid_reg && !current_enable;
  wire beat_live = beat_valid_reg && current_enable && !current_drop;
  wire beat_refused = beat_live && !current_open && (!queue_room[stream] || refused_waiting[stream]);
  wire beat_proceed = beat_live && !beat_refused;
  wire beat_framing = beat_live && !beat_keep_ok_reg;
  wire beat_has_data = beat_proceed && beat_keep_ok_reg && beat_bytes_reg != {KEEP_COUNT_W{1'b0}};
  wire page_needed = current_word == WORD_LAST;

  // QUOTA
  // The full flags count the writes up to three cycles back, and this stream's writes of the
  // last two cycles pick the flag that counts them too.
  reg write_one_valid_reg;
  reg [STREAM_W-1:0] write_one_stream_reg;
  reg write_two_valid_reg;
  reg [STREAM_W-1:0] write_two_stream_reg;
  wire recent_one = write_one_valid_reg && write_one_stream_reg == stream;
  wire recent_two = write_two_valid_reg && write_two_stream_reg == stream;
  wire [1:0] recent_writes = {1'b0, recent_one} + {1'b0, recent_two};
  wire [FULL_FLAGS-1:0] current_flags = stream_full[stream*FULL_FLAGS+:FULL_FLAGS];
  wire current_full = current_flags[recent_writes];

  wire beat_over_quota = beat_has_data && current_full;
  wire beat_no_page = beat_has_data && !current_full && page_needed && !page_available;
  wire beat_overrun = beat_over_quota || beat_no_page;
  wire beat_write = beat_has_data && !beat_overrun;
  wire beat_trunc = beat_framing || beat_overrun;
  wire beat_close = beat_proceed && (beat_last_reg || beat_trunc);
  wire beat_user = beat_proceed && !beat_trunc && beat_last_reg && beat_user_reg;  // sampled on TLAST only

  wire [LEN_W-1:0] base_length = current_open ? current_length : {LEN_W{1'b0}};
  // The sum is formed beside the write decision and picked after it.
  wire [LEN_W-1:0] grown_length = base_length + {{(LEN_W - KEEP_COUNT_W) {1'b0}}, beat_bytes_reg};
  wire [LEN_W-1:0] beat_length = beat_write ? grown_length : base_length;
  wire beat_error = (current_open && error_reg[stream]) || beat_user;
  wire [BRU_DEST_W-1:0] beat_dest = current_open ? event_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] :
      binding_reg[stream*BRU_DEST_W+:BRU_DEST_W];
  wire [BRU_LEN_W-1:0] beat_size = current_open ? event_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] :
      payload_size_reg;

  assign page_take = beat_write && page_needed;

  // DISABLE CLOSE
  // The close of an event cut short by a disable waits for a cycle whose beat closes nothing.
  // A beat of the same stream is always dropped while its close waits, so that stream goes first.
  // A refused event start also waits its turn, so each cycle pulses the event count once.
  wire serve_own = beat_valid_reg && pending_reg[stream];
  wire [STREAM_W-1:0] serve_stream = serve_own ? stream : first_stream(pending_reg);
  wire serve = !beat_close && !beat_refused && (|pending_reg);

  assign close_valid = beat_close || serve;
  assign close_stream = beat_close ? stream : serve_stream;
  assign close_length = beat_close ? beat_length : length_reg[serve_stream*LEN_W+:LEN_W];
  assign close_dest = beat_close ? beat_dest : event_dest_reg[serve_stream*BRU_DEST_W+:BRU_DEST_W];
  assign close_payload_size = beat_close ? beat_size :
      event_size_reg[serve_stream*BRU_LEN_W+:BRU_LEN_W];
  assign close_trunc = beat_close ? beat_trunc : 1'b1;
  assign close_error = beat_close ? beat_error : error_reg[serve_stream];

  // REFUSED EVENTS
  // A refused event keeps the destination bound at its start, whatever is written later.
  assign refuse_valid = beat_refused;
  assign refuse_stream = stream;
  assign refuse_dest = binding_reg[stream*BRU_DEST_W+:BRU_DEST_W];

  // NEXT STATE
  always @* begin
    enable_next = enable_reg;
    open_next = open_reg;
    drop_next = drop_reg;
    pending_next = pending_reg;
    error_next = error_reg;
    binding_next = binding_reg;
    event_dest_next = event_dest_reg;
    event_size_next = event_size_reg;
    length_next = length_reg;
    page_next = page_reg;
    word_next = word_reg;
    written_next = written_reg;

    // beat
    if (beat_valid_reg) begin
      drop_next[stream] = !beat_last_reg &&
          (current_drop || beat_disabled || beat_refused || beat_trunc);
    end
    if (beat_proceed) begin
      open_next[stream] = !beat_close;
      error_next[stream] = beat_error;
      length_next[stream*LEN_W+:LEN_W] = beat_length;
      event_dest_next[stream*BRU_DEST_W+:BRU_DEST_W] = beat_dest;
      event_size_next[stream*BRU_LEN_W+:BRU_LEN_W] = beat_size;
    end
    if (beat_write) begin
      written_next[stream*OCC_W+:OCC_W] = written_reg[stream*OCC_W+:OCC_W] + OCC_ONE;
      if (page_needed) begin
        page_next[stream*PAGE_W+:PAGE_W] = page_new;
        word_next[stream*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end else begin
        word_next[stream*WORD_W+:WORD_W] = current_word + WORD_ONE;
      end
    end

    // waiting close
    if (serve) begin
      open_next[serve_stream] = 1'b0;
      pending_next[serve_stream] = 1'b0;
    end

    // row write
    if (row_write) begin
      enable_next[row_stream] = row_enable;
      binding_next[row_stream*BRU_DEST_W+:BRU_DEST_W] = row_dest;
      if (!row_enable && open_next[row_stream] && !pending_next[row_stream]) begin
        pending_next[row_stream] = 1'b1;
        drop_next[row_stream] = 1'b1;
      end
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
      payload_size_reg <= PAYLOAD_MIN;
      enable_reg <= {STREAMS{1'b0}};
      open_reg <= {STREAMS{1'b0}};
      drop_reg <= {STREAMS{1'b0}};
      pending_reg <= {STREAMS{1'b0}};
      error_reg <= {STREAMS{1'b0}};
      binding_reg <= {(STREAMS * BRU_DEST_W) {1'b0}};
      event_dest_reg <= {(STREAMS * BRU_DEST_W) {1'b0}};
      event_size_reg <= {STREAMS{PAYLOAD_MIN}};
      length_reg <= {(STREAMS * LEN_W) {1'b0}};
      word_reg <= {(STREAMS * WORD_W) {1'b0}};
      written_reg <= {(STREAMS * OCC_W) {1'b0}};
      first_use_reg <= PAGE_FIRST_FREE;
      write_one_valid_reg <= 1'b0;
      write_two_valid_reg <= 1'b0;
      stat_event_reg <= 1'b0;
      stat_truncated_reg <= 1'b0;
      stat_disabled_reg <= 1'b0;
      stat_framing_reg <= 1'b0;
      stat_tuser_reg <= 1'b0;
      err_quota_reg <= 1'b0;
      err_staging_reg <= 1'b0;
    end else begin
      beat_valid_reg <= s_link_tvalid;
      if (cfg_payload_size < PAYLOAD_MIN) begin
        payload_size_reg <= PAYLOAD_MIN;
      end else if (cfg_payload_size > PAYLOAD_MAX) begin
        payload_size_reg <= PAYLOAD_MAX;
      end else begin
        payload_size_reg <= cfg_payload_size;
      end
      enable_reg <= enable_next;
      open_reg <= open_next;
      drop_reg <= drop_next;
      pending_reg <= pending_next;
      error_reg <= error_next;
      binding_reg <= binding_next;
      event_dest_reg <= event_dest_next;
      event_size_reg <= event_size_next;
      length_reg <= length_next;
      word_reg <= word_next;
      written_reg <= written_next;
      if (page_take && first_use) begin
        first_use_reg <= first_use_reg + PAGE_STEP;
      end
      write_one_valid_reg <= beat_write;
      write_two_valid_reg <= write_one_valid_reg;
      stat_event_reg <= beat_close || serve || beat_refused;
      stat_truncated_reg <= (beat_close && beat_trunc) || serve || beat_refused;
      stat_disabled_reg <= beat_disabled;
      stat_framing_reg <= beat_framing;
      stat_tuser_reg <= (beat_close && beat_error) || (serve && error_reg[serve_stream]);
      err_quota_reg <= beat_over_quota;
      err_staging_reg <= beat_no_page;
    end
  end

  // HELD STREAMS
  // The write decided in this cycle already counts, so control never sees a stream empty
  // while one of its words is on the way to staging.
  reg [STREAMS-1:0] held_reg;
  reg [STREAMS-1:0] held_next;
  integer held_stream;

  always @* begin
    for (held_stream = 0; held_stream < STREAMS; held_stream = held_stream + 1) begin
      held_next[held_stream] = written_next[held_stream*OCC_W+:OCC_W] !=
          released_words[held_stream*OCC_W+:OCC_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= {STREAMS{1'b0}};
    end else begin
      held_reg <= held_next;
    end
  end

  // PAGE CHAINS
  // Stream n starts on page n, so every chain always holds the page being written.
  integer index;

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < STREAMS; index = index + 1) begin
        page_reg[index*PAGE_W+:PAGE_W] <= index[PAGE_W-1:0];
      end
    end else begin
      page_reg <= page_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    write_one_stream_reg <= stream;
    write_two_stream_reg <= write_one_stream_reg;
    beat_data_reg <= s_link_tdata;
    beat_last_reg <= s_link_tlast;
    beat_stream_reg <= s_link_tdest;
    beat_user_reg <= s_link_tuser;
    beat_keep_ok_reg <= s_link_tlast ? keep_packed : keep_full;
    beat_bytes_reg <= keep_count;
  end

  // STAGING WRITE
  // RAM writes leave from registers, one copy per bank, so the beat decision never reaches the
  // macro pins or the link array in its own cycle. The cut pipeline reads a word no earlier
  // than four cycles after its beat, so the write that lands a cycle late is never missed.
  reg [BANKS-1:0] staging_enable_reg;
  reg [BANKS*BANK_ADDR_W-1:0] staging_address_reg;
  reg [BANKS*BRU_LINK_W-1:0] staging_data_reg;
  reg link_enable_reg;
  reg [PAGE_W-1:0] link_address_reg;
  reg [PAGE_W-1:0] link_data_reg;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : bank_select
      localparam [BANK_W-1:0] BANK_INDEX = bank;
      wire bank_hit = beat_write && current_word[BANK_W-1:0] == BANK_INDEX;

      always @(posedge clk) begin
        if (rst) begin
          staging_enable_reg[bank] <= 1'b0;
        end else begin
          staging_enable_reg[bank] <= bank_hit;
        end
      end

      // Each copy loads only with its own bank, so synthesis keeps the copies apart.
      always @(posedge clk) begin
        if (bank_hit) begin
          staging_address_reg[bank*BANK_ADDR_W+:BANK_ADDR_W] <= {
            current_page, current_word[WORD_W-1:BANK_W]
          };
          staging_data_reg[bank*BRU_LINK_W+:BRU_LINK_W] <= beat_data_reg;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      link_enable_reg <= 1'b0;
    end else begin
      link_enable_reg <= page_take;
    end
  end

  always @(posedge clk) begin
    if (page_take) begin
      link_address_reg <= current_page;
      link_data_reg <= page_new;
    end
  end

  assign bank_write_enable = staging_enable_reg;
  assign bank_write_address = staging_address_reg;
  assign bank_write_data = staging_data_reg;
  assign link_write_enable = link_enable_reg;
  assign link_write_address = link_address_reg;
  assign link_write_data = link_data_reg;

  // OUTPUTS
  assign stream_enable = enable_reg;
  assign stream_dest = binding_reg;
  assign open_flags = open_reg;
  assign open_length = length_reg;
  assign open_payload_size = event_size_reg;
  assign open_dest = event_dest_reg;
  assign written_words = written_reg;
  assign stream_held = held_reg;
  assign m_stat_event = stat_event_reg;
  assign m_stat_truncated = stat_truncated_reg;
  assign m_stat_disabled_beat = stat_disabled_reg;
  assign m_stat_framing_error = stat_framing_reg;
  assign m_stat_tuser_error = stat_tuser_reg;
  assign m_err_quota_overrun = err_quota_reg;
  assign m_err_staging_full = err_staging_reg;

endmodule
