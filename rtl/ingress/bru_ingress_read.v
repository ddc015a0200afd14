// Staging reads of cut fragments along the page chains, 256 bits per cycle.
module bru_ingress_read #(
    parameter PAGES = 272  // staging pages and one spare page per stream
) (
    clk,
    rst,
    walk_valid,
    walk_room,
    walk_stream,
    walk_rows,
    walk_end,
    link_read_enable,
    link_read_address,
    link_read_data,
    bank_read_enable,
    bank_read_address,
    bank_read_data,
    m_data_valid,
    m_data_ready,
    m_data,
    m_data_last,
    page_free_valid,
    page_free_page,
    released_words
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam PAGE_W = $clog2(PAGES);
  localparam WORD_W = 5;
  localparam OCC_W = $clog2(PAGES * 32 + 1);
  localparam OFFSET_W = WORD_W + 1;  // word position that may run past the page end
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam BANK_ADDR_W = PAGE_W + WORD_W - BANK_W;
  localparam ROWS_W = BRU_LEN_W + 1 - BRU_DATA_BYTES_LOG2;
  localparam END_W = 3;
  localparam WALK_W = STREAM_W + ROWS_W + END_W;
  localparam WALK_DEPTH = 4;  // fragments accepted ahead of the walk
  localparam OUT_DEPTH = 4;  // covers the RAM read and the output register at full rate
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = BRU_DATA_W + 1;

  localparam [ROWS_W-1:0] ROWS_ONE = 1;
  localparam [OFFSET_W-1:0] ROW_WORDS = BANKS;
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_DEPTH;
  localparam [OCC_W-1:0] ROW_RELEASE = BANKS;

  input wire clk;
  input wire rst;
  input wire walk_valid;
  output wire walk_room;
  input wire [STREAM_W-1:0] walk_stream;
  input wire [ROWS_W-1:0] walk_rows;
  input wire [END_W-1:0] walk_end;  // words of the last row that the cut takes
  output wire link_read_enable;
  output wire [PAGE_W-1:0] link_read_address;
  input wire [PAGE_W-1:0] link_read_data;
  output wire bank_read_enable;
  output wire [BANKS*BANK_ADDR_W-1:0] bank_read_address;
  input wire [BANKS*BRU_LINK_W-1:0] bank_read_data;
  output wire m_data_valid;
  input wire m_data_ready;
  output wire [BRU_DATA_W-1:0] m_data;
  output wire m_data_last;
  output wire page_free_valid;
  output wire [PAGE_W-1:0] page_free_page;
  output wire [STREAMS*OCC_W-1:0] released_words;  // staging words read out per stream

  // FRAGMENT QUEUE
  wire fragment_valid;
  wire fragment_take;
  wire [WALK_W-1:0] fragment;
  // Room is taken from the queue ready, so its count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(WALK_DEPTH+1)-1:0] fragment_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STREAM_W-1:0] fragment_stream;
  wire [ROWS_W-1:0] fragment_rows;
  wire [END_W-1:0] fragment_end;

  bru_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(WALK_DEPTH)
  ) walk_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(walk_valid),
      .s_ready(walk_room),
      .s_data ({walk_stream, walk_rows, walk_end}),
      .m_valid(fragment_valid),
      .m_ready(fragment_take),
      .m_data (fragment),
      .count  (fragment_count)
  );

  assign {fragment_stream, fragment_rows, fragment_end} = fragment;

  // WALK STATE
  reg active_reg;
  reg [STREAM_W-1:0] stream_reg;
  reg [PAGE_W-1:0] page_reg;
  reg [PAGE_W-1:0] next_reg;  // page after page_reg in the chain
  reg link_fresh_reg;  // next page is on the link RAM output
  reg [WORD_W-1:0] offset_reg;
  reg [ROWS_W-1:0] rows_reg;
  reg [END_W-1:0] end_reg;
  reg [STREAMS*PAGE_W-1:0] read_page_reg;
  reg [STREAMS*WORD_W-1:0] read_word_reg;
  reg issued_reg;
  reg issued_last_reg;
  reg [BANK_W-1:0] issued_rotate_reg;
  reg free_valid_reg;
  reg [PAGE_W-1:0] free_page_reg;
  reg release_valid_reg;
  reg [STREAM_W-1:0] release_stream_reg;
  reg [OCC_W-1:0] release_words_reg;
  reg [STREAMS*OCC_W-1:0] released_reg;

  // The credit check keeps the output queue from filling, so its ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_valid;
  wire [OUT_W-1:0] out_data;

  // ROW STEP
  // The link of the current page is read when the walk enters it, at least seven rows
  // before a row can run into the next page.
  wire [PAGE_W-1:0] next_page = link_fresh_reg ? link_read_data : next_reg;
  wire credit = out_count + {{(OUT_COUNT_W - 1) {1'b0}}, issued_reg} < OUT_LIMIT;
  wire row_go = active_reg && credit;
  wire row_last = rows_reg == ROWS_ONE;
  wire [OFFSET_W-1:0] step = {1'b0, offset_reg} + ROW_WORDS;
  wire page_cross = step[WORD_W];
  wire [OFFSET_W-1:0] end_word = {1'b0, offset_reg} + {{(OFFSET_W - END_W) {1'b0}}, end_reg};
  wire end_cross = end_word[WORD_W];
  wire [PAGE_W-1:0] end_page = end_cross ? next_page : page_reg;
  wire finish = row_go && row_last;

  // FRAGMENT START
  // A fragment that follows one of its own stream starts where that one ends.
  wire start = fragment_valid && (!active_reg || finish);
  wire start_same = active_reg && fragment_stream == stream_reg;
  wire [PAGE_W-1:0] start_page = start_same ? end_page :
      read_page_reg[fragment_stream*PAGE_W+:PAGE_W];
  wire [WORD_W-1:0] start_word = start_same ? end_word[WORD_W-1:0] :
      read_word_reg[fragment_stream*WORD_W+:WORD_W];

  assign fragment_take = start;
  assign link_read_enable = start || (row_go && !row_last && page_cross);
  assign link_read_address = start ? start_page : next_page;

  // BANK ADDRESSES
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : bank_address
      localparam [BANK_W-1:0] BANK_INDEX = bank;
      wire [  BANK_W-1:0] slot = BANK_INDEX - offset_reg[BANK_W-1:0];
      wire [OFFSET_W-1:0] word = {1'b0, offset_reg} + {{(OFFSET_W - BANK_W) {1'b0}}, slot};
      wire [  PAGE_W-1:0] page = word[WORD_W] ? next_page : page_reg;
      assign bank_read_address[bank*BANK_ADDR_W+:BANK_ADDR_W] = {page, word[WORD_W-1:BANK_W]};
    end
  endgenerate

  assign bank_read_enable = row_go;

  // CONTROL
  integer stream;

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      link_fresh_reg <= 1'b0;
      issued_reg <= 1'b0;
      free_valid_reg <= 1'b0;
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        read_page_reg[stream*PAGE_W+:PAGE_W] <= stream[PAGE_W-1:0];
      end
      read_word_reg <= {(STREAMS * WORD_W) {1'b0}};
      release_valid_reg <= 1'b0;
      released_reg <= {(STREAMS * OCC_W) {1'b0}};
    end else begin
      release_valid_reg <= row_go;
      if (release_valid_reg) begin
        released_reg[release_stream_reg*OCC_W+:OCC_W] <=
            released_reg[release_stream_reg*OCC_W+:OCC_W] + release_words_reg;
      end
      link_fresh_reg <= link_read_enable;
      issued_reg <= row_go;
      free_valid_reg <= row_go && (row_last ? end_cross : page_cross);
      if (finish) begin
        read_page_reg[stream_reg*PAGE_W+:PAGE_W] <= end_page;
        read_word_reg[stream_reg*WORD_W+:WORD_W] <= end_word[WORD_W-1:0];
      end
      if (start) begin
        active_reg <= 1'b1;
      end else if (finish) begin
        active_reg <= 1'b0;
      end
    end
  end

  // DATA
  always @(posedge clk) begin
    if (link_fresh_reg) begin
      next_reg <= link_read_data;
    end
    if (start) begin
      stream_reg <= fragment_stream;
      page_reg <= start_page;
      offset_reg <= start_word;
      rows_reg <= fragment_rows;
      end_reg <= fragment_end;
    end else if (row_go && !row_last) begin
      rows_reg   <= rows_reg - ROWS_ONE;
      offset_reg <= step[WORD_W-1:0];
      if (page_cross) begin
        page_reg <= next_page;
      end
    end
    // Words leave the occupancy as they are read, four a row and the cut's share of the last.
    release_stream_reg <= stream_reg;
    release_words_reg <= row_last ? {{(OCC_W - END_W) {1'b0}}, end_reg} : ROW_RELEASE;
    issued_last_reg <= row_last;
    issued_rotate_reg <= offset_reg[BANK_W-1:0];
    free_page_reg <= page_reg;
  end

  // OUTPUT WORD
  // Word j of a row sits in bank (offset + j) mod 4.
  reg [BRU_DATA_W-1:0] row_data;
  reg [BANK_W-1:0] source;
  integer lane;

  always @* begin
    for (lane = 0; lane < BANKS; lane = lane + 1) begin
      source = issued_rotate_reg + lane[BANK_W-1:0];
      row_data[lane*BRU_LINK_W+:BRU_LINK_W] = bank_read_data[source*BRU_LINK_W+:BRU_LINK_W];
    end
  end

  bru_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) out_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issued_reg),
      .s_ready(out_room),
      .s_data ({issued_last_reg, row_data}),
      .m_valid(out_valid),
      .m_ready(m_data_ready),
      .m_data (out_data),
      .count  (out_count)
  );

  // OUTPUTS
  assign m_data_valid = out_valid && !rst;
  assign m_data_last = out_data[BRU_DATA_W];
  assign m_data = out_data[BRU_DATA_W-1:0];
  assign page_free_valid = free_valid_reg;
  assign page_free_page = free_page_reg;
  assign released_words = released_reg;

endmodule
