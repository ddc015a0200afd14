// DRAM memory interface: frame writes with retry, and the retransmission read ports.
module bru_mem_if #(
    parameter WBUF_WORDS  = 1024,
    parameter WBUF_FRAMES = 32,
    parameter AXI_ID_W    = 4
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
    m_write_done_valid,
    m_write_done_slot,
    m_write_done_nocopy,
    m_nocopy_valid,
    m_nocopy_ready,
    m_nocopy_dest,
    m_nocopy_pos,
    m_nocopy_slot,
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
    m_retx_room,
    m_retx_desc_valid,
    m_retx_desc_ready,
    m_retx_desc,
    m_retx_data_valid,
    m_retx_data_ready,
    m_retx_data,
    m_retx_data_last,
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
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_err_write,
    m_err_read,
    m_err_unexpected,
    m_stat_write_retry
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam PORTS = 4;
  localparam AXI_LEN_W = 8;
  localparam WORD_ADDRESS_W = $clog2(WBUF_WORDS);
  localparam FRAME_W = $clog2(WBUF_FRAMES);
  localparam FRAME_WORDS_W = 9;
  localparam RETRY_W = 2;
  localparam RECORDS = 64;  // bursts in flight, at most a few per frame held

  // PORTS
  input wire clk;
  input wire rst;
  input wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  input wire [3:0] cfg_slot_size_log2;
  input wire s_frame_data_valid;
  output wire s_frame_data_ready;
  input wire [BRU_DATA_W-1:0] s_frame_data;
  input wire s_frame_data_last;
  input wire s_frame_desc_valid;
  output wire s_frame_desc_ready;
  input wire [BRU_DATA_W-1:0] s_frame_desc;
  output wire m_wbuf_room;
  output wire m_write_done_valid;
  output wire [BRU_SLOT_W-1:0] m_write_done_slot;
  output wire m_write_done_nocopy;
  output wire m_nocopy_valid;
  input wire m_nocopy_ready;
  output wire [BRU_DEST_W-1:0] m_nocopy_dest;
  output wire [BRU_POS_W-1:0] m_nocopy_pos;
  output wire [BRU_SLOT_W-1:0] m_nocopy_slot;

  // RETRANSMISSION READ PORTS
  // The read path is built with retransmission. Until then no read is taken or issued:
  // s_read_ready, m_retx_room, every retransmit queue valid and ARVALID stay low, RREADY is
  // high outside reset, and every R beat is dropped and flagged as unexpected.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_read_valid;
  input wire [BRU_PORT_W-1:0] s_read_port;
  input wire [BRU_SLOT_W-1:0] s_read_slot;
  input wire [BRU_DEST_W-1:0] s_read_dest;
  input wire [BRU_SEQ_W-1:0] s_read_seq;
  input wire [BRU_LEN_W-1:0] s_read_length;
  input wire [BRU_EPOCH_W-1:0] s_read_epoch;
  input wire [BRU_POS_W-1:0] s_read_pos;
  input wire [BRU_RETRY_W-1:0] s_read_retries;
  input wire [PORTS-1:0] m_retx_desc_ready;
  input wire [PORTS-1:0] m_retx_data_ready;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [BRU_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_read_ready;
  output wire [PORTS-1:0] m_retx_room;
  output wire [PORTS-1:0] m_retx_desc_valid;
  output wire [PORTS*BRU_DATA_W-1:0] m_retx_desc;
  output wire [PORTS-1:0] m_retx_data_valid;
  output wire [PORTS*BRU_DATA_W-1:0] m_retx_data;
  output wire [PORTS-1:0] m_retx_data_last;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [BRU_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // AXI WRITE CHANNELS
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
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // EVENTS
  output wire m_err_write;
  output wire m_err_read;
  output wire m_err_unexpected;
  output wire m_stat_write_retry;

  // WRITE BUFFER
  wire                      new_valid;
  wire [       FRAME_W-1:0] new_frame;
  wire                      new_take;
  wire [       FRAME_W-1:0] issue_frame;
  wire [WORD_ADDRESS_W-1:0] issue_start;
  wire [ FRAME_WORDS_W-1:0] issue_words;
  wire [BRU_AXI_ADDR_W-1:0] issue_address;
  wire [       FRAME_W-1:0] result_frame;
  wire [    BRU_SLOT_W-1:0] result_slot;
  wire [    BRU_DEST_W-1:0] result_dest;
  wire [     BRU_POS_W-1:0] result_pos;
  wire [       RETRY_W-1:0] result_retries;
  wire                      retry_count_valid;
  wire                      done_valid;
  wire                      word_read;
  wire [WORD_ADDRESS_W-1:0] word_address;
  wire [    BRU_DATA_W-1:0] word_data;

  bru_mem_if_write_buffer #(
      .WORDS (WBUF_WORDS),
      .FRAMES(WBUF_FRAMES)
  ) write_buffer (
      .clk               (clk),
      .rst               (rst),
      .cfg_dram_base     (cfg_dram_base),
      .cfg_slot_size_log2(cfg_slot_size_log2),
      .s_frame_data_valid(s_frame_data_valid),
      .s_frame_data_ready(s_frame_data_ready),
      .s_frame_data      (s_frame_data),
      .s_frame_data_last (s_frame_data_last),
      .s_frame_desc_valid(s_frame_desc_valid),
      .s_frame_desc_ready(s_frame_desc_ready),
      .s_frame_desc      (s_frame_desc),
      .m_wbuf_room       (m_wbuf_room),
      .new_valid         (new_valid),
      .new_frame         (new_frame),
      .new_take          (new_take),
      .issue_frame       (issue_frame),
      .issue_start       (issue_start),
      .issue_words       (issue_words),
      .issue_address     (issue_address),
      .result_frame      (result_frame),
      .result_slot       (result_slot),
      .result_dest       (result_dest),
      .result_pos        (result_pos),
      .result_retries    (result_retries),
      .retry_count_valid (retry_count_valid),
      .done_valid        (done_valid),
      .word_read         (word_read),
      .word_address      (word_address),
      .word_data         (word_data)
  );

  // WRITE ISSUE
  wire               retry_valid;
  wire [FRAME_W-1:0] retry_frame;
  wire               retry_take;
  wire               record_valid;
  wire               record_ready;
  wire [FRAME_W-1:0] record_frame;
  wire               record_last;
  wire               burst_retry;

  bru_mem_if_write_issue #(
      .WORDS   (WBUF_WORDS),
      .FRAMES  (WBUF_FRAMES),
      .AXI_ID_W(AXI_ID_W)
  ) write_issue (
      .clk          (clk),
      .rst          (rst),
      .new_valid    (new_valid),
      .new_frame    (new_frame),
      .new_take     (new_take),
      .retry_valid  (retry_valid),
      .retry_frame  (retry_frame),
      .retry_take   (retry_take),
      .issue_frame  (issue_frame),
      .issue_start  (issue_start),
      .issue_words  (issue_words),
      .issue_address(issue_address),
      .record_valid (record_valid),
      .record_ready (record_ready),
      .record_frame (record_frame),
      .record_last  (record_last),
      .burst_retry  (burst_retry),
      .word_read    (word_read),
      .word_address (word_address),
      .word_data    (word_data),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready)
  );

  // WRITE RESPONSE
  bru_mem_if_write_response #(
      .FRAMES  (WBUF_FRAMES),
      .RECORDS (RECORDS),
      .AXI_ID_W(AXI_ID_W)
  ) write_response (
      .clk                (clk),
      .rst                (rst),
      .record_valid       (record_valid),
      .record_ready       (record_ready),
      .record_frame       (record_frame),
      .record_last        (record_last),
      .aw_accepted        (m_axi_awvalid && m_axi_awready),
      .w_last_sent        (m_axi_wvalid && m_axi_wready && m_axi_wlast),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .read_beat          (m_axi_rvalid && m_axi_rready),
      .burst_retry        (burst_retry),
      .result_frame       (result_frame),
      .result_slot        (result_slot),
      .result_dest        (result_dest),
      .result_pos         (result_pos),
      .result_retries     (result_retries),
      .retry_count_valid  (retry_count_valid),
      .done_valid         (done_valid),
      .retry_valid        (retry_valid),
      .retry_frame        (retry_frame),
      .retry_take         (retry_take),
      .m_write_done_valid (m_write_done_valid),
      .m_write_done_slot  (m_write_done_slot),
      .m_write_done_nocopy(m_write_done_nocopy),
      .m_nocopy_valid     (m_nocopy_valid),
      .m_nocopy_ready     (m_nocopy_ready),
      .m_nocopy_dest      (m_nocopy_dest),
      .m_nocopy_pos       (m_nocopy_pos),
      .m_nocopy_slot      (m_nocopy_slot),
      .m_err_write        (m_err_write),
      .m_err_unexpected   (m_err_unexpected),
      .m_stat_write_retry (m_stat_write_retry)
  );

  // READ PATH OUTPUTS
  assign s_read_ready      = 1'b0;
  assign m_retx_room       = {PORTS{1'b0}};
  assign m_retx_desc_valid = {PORTS{1'b0}};
  assign m_retx_desc       = {(PORTS * BRU_DATA_W) {1'b0}};
  assign m_retx_data_valid = {PORTS{1'b0}};
  assign m_retx_data       = {(PORTS * BRU_DATA_W) {1'b0}};
  assign m_retx_data_last  = {PORTS{1'b0}};
  assign m_axi_arid        = {AXI_ID_W{1'b0}};
  assign m_axi_araddr      = {BRU_AXI_ADDR_W{1'b0}};
  assign m_axi_arlen       = {AXI_LEN_W{1'b0}};
  assign m_axi_arsize      = 3'd0;
  assign m_axi_arburst     = 2'd0;
  assign m_axi_arvalid     = 1'b0;
  assign m_axi_rready      = !rst;
  assign m_err_read        = 1'b0;

endmodule
