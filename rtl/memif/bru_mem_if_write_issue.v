// AXI4 write burst issue from the write buffer, one AW burst and one W beat per cycle.
module bru_mem_if_write_issue #(
    parameter WORDS    = 1024,
    parameter FRAMES   = 32,
    parameter AXI_ID_W = 4
) (
    clk,
    rst,
    new_valid,
    new_frame,
    new_take,
    retry_valid,
    retry_frame,
    retry_take,
    issue_frame,
    issue_start,
    issue_words,
    issue_address,
    record_valid,
    record_ready,
    record_frame,
    record_last,
    burst_retry,
    word_read,
    word_address,
    word_data,
    aw_grant,
    aw_waiting,
    aw_busy,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam ADDRESS_W = $clog2(WORDS);
  localparam FRAME_W = $clog2(FRAMES);
  localparam FRAME_WORDS_W = 9;
  localparam AXI_LEN_W = 8;
  localparam BEAT_W = 5;  // 32-byte beats
  localparam [FRAME_WORDS_W-1:0] PAGE_BEATS = 128;
  localparam [FRAME_WORDS_W-1:0] HALF_PAGE_BEATS = 64;
  localparam [FRAME_WORDS_W-1:0] BEATS_ONE = 1;
  localparam [ADDRESS_W-1:0] ADDRESS_ONE = 1;
  localparam [2:0] AXI_SIZE_32_BYTES = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam AW_WIDTH = BRU_AXI_ADDR_W + AXI_LEN_W;
  localparam BURST_WIDTH = ADDRESS_W + FRAME_WORDS_W;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam PAGE_BIT = 11;  // address bit of a 2 KB half page

  // PORTS
  input wire clk;
  input wire rst;
  input wire new_valid;
  input wire [FRAME_W-1:0] new_frame;
  output wire new_take;
  input wire retry_valid;
  input wire [FRAME_W-1:0] retry_frame;
  output wire retry_take;
  output wire [FRAME_W-1:0] issue_frame;
  input wire [ADDRESS_W-1:0] issue_start;
  input wire [FRAME_WORDS_W-1:0] issue_words;
  input wire [BRU_AXI_ADDR_W-1:0] issue_address;
  output wire record_valid;
  input wire record_ready;
  output wire [FRAME_W-1:0] record_frame;
  output wire record_last;
  output wire burst_retry;
  output wire word_read;
  output wire [ADDRESS_W-1:0] word_address;
  input wire [BRU_DATA_W-1:0] word_data;
  input wire aw_grant;
  output wire aw_waiting;
  output wire aw_busy;  // a frame is waiting for or in the burst split
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [BRU_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [BRU_DATA_W-1:0] m_axi_wdata;
  output wire [BRU_DATA_BYTES-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;

  // BURST SPLIT
  // A slot starts on a 2 KB boundary, so only a frame's first burst can meet a 4 KB boundary
  // before 128 beats, and every later burst starts on one.
  reg split_active_reg;
  reg split_retry_reg;  // the frame is written again after an error
  reg [FRAME_W-1:0] split_frame_reg;
  reg [BRU_AXI_ADDR_W-1:0] split_address_reg;
  reg [FRAME_WORDS_W-1:0] split_offset_reg;
  reg [FRAME_WORDS_W-1:0] split_remaining_reg;
  reg [FRAME_WORDS_W-1:0] split_page_reg;
  reg [ADDRESS_W-1:0] split_word_reg;
  wire aw_queue_ready;
  wire burst_queue_ready;

  wire split_fits = split_remaining_reg <= split_page_reg;
  wire [FRAME_WORDS_W-1:0] split_beats = split_fits ? split_remaining_reg : split_page_reg;
  wire split_emit = split_active_reg && aw_queue_ready && burst_queue_ready && record_ready;
  wire split_end = split_emit && split_fits;
  wire load = !split_active_reg || split_end;
  wire load_retry = load && retry_valid;
  wire load_new = load && !retry_valid && new_valid;
  wire [BRU_AXI_ADDR_W-1:0] burst_address = split_address_reg |
      {{(BRU_AXI_ADDR_W - FRAME_WORDS_W - BEAT_W) {1'b0}}, split_offset_reg, {BEAT_W{1'b0}}};
  wire [AXI_LEN_W-1:0] burst_length = split_beats[AXI_LEN_W-1:0] - {{(AXI_LEN_W - 1) {1'b0}}, 1'b1};

  assign issue_frame = retry_valid ? retry_frame : new_frame;
  assign retry_take  = load_retry;
  assign new_take    = load_new;

  always @(posedge clk) begin
    if (rst) begin
      split_active_reg <= 1'b0;
      split_retry_reg  <= 1'b0;
    end else if (load) begin
      split_active_reg <= load_retry || load_new;
      split_retry_reg  <= load_retry;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      split_frame_reg     <= issue_frame;
      split_address_reg   <= issue_address;
      split_offset_reg    <= {FRAME_WORDS_W{1'b0}};
      split_remaining_reg <= issue_words;
      split_page_reg      <= issue_address[PAGE_BIT] ? HALF_PAGE_BEATS : PAGE_BEATS;
      split_word_reg      <= issue_start;
    end else if (split_emit) begin
      split_offset_reg    <= split_offset_reg + split_beats;
      split_remaining_reg <= split_remaining_reg - split_beats;
      split_page_reg      <= PAGE_BEATS;
      split_word_reg      <= split_word_reg + {{(ADDRESS_W - FRAME_WORDS_W) {1'b0}}, split_beats};
    end
  end

  assign record_valid = split_emit;
  assign record_frame = split_frame_reg;
  assign record_last  = split_fits;
  assign burst_retry  = split_emit && split_retry_reg;

  // WRITE ADDRESS
  wire [AW_WIDTH-1:0] aw_head;
  wire                aw_valid;

  // Pushes wait for s_ready, and the count is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(AW_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) aw_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(split_emit),
      .s_ready(aw_queue_ready),
      .s_data ({burst_address, burst_length}),
      .m_valid(aw_valid),
      .m_ready(m_axi_awready && aw_grant && !rst),
      .m_data (aw_head),
      .count  ()
  );

  // BURSTS FOR THE W CHANNEL
  wire [BURST_WIDTH-1:0] burst_head;
  wire                   burst_valid;
  wire                   burst_take;

  bru_fifo #(
      .WIDTH(BURST_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) burst_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(split_emit),
      .s_ready(burst_queue_ready),
      .s_data ({split_word_reg, split_beats}),
      .m_valid(burst_valid),
      .m_ready(burst_take),
      .m_data (burst_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE DATA
  // Buffer words are read one cycle ahead into a queue of four, counted with the read in
  // flight. The next burst is taken in the cycle of the last read of the current one.
  reg beat_active_reg;
  reg [ADDRESS_W-1:0] beat_word_reg;
  reg [FRAME_WORDS_W-1:0] beat_left_reg;
  reg read_pending_reg;
  reg read_last_reg;
  wire [QUEUE_COUNT_W-1:0] data_count;
  wire data_valid;
  wire [BRU_DATA_W:0] data_head;

  wire data_space = data_count + {{(QUEUE_COUNT_W - 1) {1'b0}}, read_pending_reg} < QUEUE_FULL;
  wire beat_read = beat_active_reg && data_space;
  wire beat_last = beat_left_reg == BEATS_ONE;
  assign burst_take = burst_valid && (!beat_active_reg || (beat_read && beat_last));

  always @(posedge clk) begin
    if (rst) begin
      beat_active_reg  <= 1'b0;
      read_pending_reg <= 1'b0;
      read_last_reg    <= 1'b0;
    end else begin
      if (burst_take) begin
        beat_active_reg <= 1'b1;
      end else if (beat_read && beat_last) begin
        beat_active_reg <= 1'b0;
      end
      read_pending_reg <= beat_read;
      read_last_reg    <= beat_last;
    end
  end

  always @(posedge clk) begin
    if (burst_take) begin
      beat_word_reg <= burst_head[BURST_WIDTH-1:FRAME_WORDS_W];
      beat_left_reg <= burst_head[FRAME_WORDS_W-1:0];
    end else if (beat_read) begin
      beat_word_reg <= beat_word_reg + ADDRESS_ONE;
      beat_left_reg <= beat_left_reg - BEATS_ONE;
    end
  end

  assign word_read    = beat_read;
  assign word_address = beat_word_reg;

  // The read credit above keeps s_ready high for every push.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(BRU_DATA_W + 1),
      .DEPTH(QUEUE_DEPTH)
  ) data_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_pending_reg),
      .s_ready(),
      .s_data ({read_last_reg, word_data}),
      .m_valid(data_valid),
      .m_ready(m_axi_wready && !rst),
      .m_data (data_head),
      .count  (data_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // AXI OUTPUTS
  // Every write uses ID 0, so the responses, and writes to a reused slot, stay in order.
  assign m_axi_awid    = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr  = aw_head[AW_WIDTH-1:AXI_LEN_W];
  assign m_axi_awlen   = aw_head[AXI_LEN_W-1:0];
  assign m_axi_awsize  = AXI_SIZE_32_BYTES;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awvalid = aw_valid && aw_grant && !rst;
  assign aw_waiting    = aw_valid && !rst;
  assign aw_busy       = split_active_reg || new_valid || retry_valid;
  assign m_axi_wdata   = data_head[BRU_DATA_W-1:0];
  assign m_axi_wstrb   = {BRU_DATA_BYTES{1'b1}};
  assign m_axi_wlast   = data_head[BRU_DATA_W];
  assign m_axi_wvalid  = data_valid && !rst;

endmodule
