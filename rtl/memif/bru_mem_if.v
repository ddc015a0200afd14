// DRAM memory interface: frame writes with retry, retransmission reads and their arbitration.
module bru_mem_if #(
    parameter WBUF_WORDS  = 1024,
    parameter WBUF_FRAMES = 32,
    parameter RETX_WORDS  = 512,
    parameter RETX_FRAMES = 4,
    parameter NUM_DESTS   = 32,
    parameter AXI_ID_W    = 4
) (
    clk,
    rst,
    cfg_dram_base,
    cfg_slot_size_log2,
    cfg_mem_write_weight,
    cfg_mem_read_weight,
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
    m_nocopy_write,
    s_nocopy_taken_valid,
    s_nocopy_taken_slot,
    s_nocopy_taken_write,
    m_read_drop_valid,
    m_read_drop_slot,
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
    m_dest_reading,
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
    m_err_read_fail,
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
  localparam RETX_WORD_ADDRESS_W = $clog2(RETX_WORDS);
  localparam RETX_INDEX_W = $clog2(RETX_FRAMES);
  localparam CONTEXTS = PORTS * RETX_FRAMES;
  localparam CONTEXT_W = $clog2(CONTEXTS);
  localparam NOCOPY_DEPTH = CONTEXTS;  // every read context may give up once
  localparam NOCOPY_COUNT_W = $clog2(NOCOPY_DEPTH + 1);
  localparam FRAME_BEATS_W = 9;
  localparam BURSTS_W = 2;
  localparam WEIGHT_W = 16;

  // PORTS
  input wire clk;
  input wire rst;
  input wire [BRU_AXI_ADDR_W-1:0] cfg_dram_base;
  input wire [3:0] cfg_slot_size_log2;
  input wire [WEIGHT_W-1:0] cfg_mem_write_weight;
  input wire [WEIGHT_W-1:0] cfg_mem_read_weight;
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
  output wire m_nocopy_write;  // the report is of a write, else of a read
  input wire s_nocopy_taken_valid;  // a report taken by the tracker, one per cycle at most
  input wire [BRU_SLOT_W-1:0] s_nocopy_taken_slot;
  input wire s_nocopy_taken_write;
  output wire m_read_drop_valid;
  output wire [BRU_SLOT_W-1:0] m_read_drop_slot;

  // RETRANSMISSION READ PORTS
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
  output wire s_read_ready;
  output wire [PORTS-1:0] m_retx_room;
  output wire [PORTS-1:0] m_retx_desc_valid;
  output wire [PORTS*BRU_DATA_W-1:0] m_retx_desc;
  output wire [PORTS-1:0] m_retx_data_valid;
  output wire [PORTS*BRU_DATA_W-1:0] m_retx_data;
  output wire [PORTS-1:0] m_retx_data_last;
  output wire [NUM_DESTS-1:0] m_dest_reading;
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
  output wire m_err_read_fail;  // a read was given up
  output wire m_err_unexpected;
  output wire m_stat_write_retry;

  // WRITE BUFFER
  wire                              new_valid;
  wire [               FRAME_W-1:0] new_frame;
  wire                              new_take;
  wire [               FRAME_W-1:0] issue_frame;
  wire [        WORD_ADDRESS_W-1:0] issue_start;
  wire [         FRAME_WORDS_W-1:0] issue_words;
  wire [        BRU_AXI_ADDR_W-1:0] issue_address;
  wire [               FRAME_W-1:0] result_frame;
  wire [            BRU_SLOT_W-1:0] result_slot;
  wire [            BRU_DEST_W-1:0] result_dest;
  wire [             BRU_POS_W-1:0] result_pos;
  wire [               RETRY_W-1:0] result_retries;
  wire                              retry_count_valid;
  wire                              done_valid;
  wire                              done_lost;
  wire                              word_read;
  wire [        WORD_ADDRESS_W-1:0] word_address;
  wire [            BRU_DATA_W-1:0] word_data;
  wire [           WBUF_FRAMES-1:0] write_pending;
  wire [WBUF_FRAMES*BRU_SLOT_W-1:0] write_pending_slots;
  wire                              write_entering;
  wire                              entering_known;
  wire [            BRU_SLOT_W-1:0] entering_slot;
  wire                              write_entered;

  bru_mem_if_write_buffer #(
      .WORDS (WBUF_WORDS),
      .FRAMES(WBUF_FRAMES)
  ) write_buffer (
      .clk                (clk),
      .rst                (rst),
      .cfg_dram_base      (cfg_dram_base),
      .cfg_slot_size_log2 (cfg_slot_size_log2),
      .s_frame_data_valid (s_frame_data_valid),
      .s_frame_data_ready (s_frame_data_ready),
      .s_frame_data       (s_frame_data),
      .s_frame_data_last  (s_frame_data_last),
      .s_frame_desc_valid (s_frame_desc_valid),
      .s_frame_desc_ready (s_frame_desc_ready),
      .s_frame_desc       (s_frame_desc),
      .m_wbuf_room        (m_wbuf_room),
      .new_valid          (new_valid),
      .new_frame          (new_frame),
      .new_take           (new_take),
      .issue_frame        (issue_frame),
      .issue_start        (issue_start),
      .issue_words        (issue_words),
      .issue_address      (issue_address),
      .result_frame       (result_frame),
      .result_slot        (result_slot),
      .result_dest        (result_dest),
      .result_pos         (result_pos),
      .result_retries     (result_retries),
      .retry_count_valid  (retry_count_valid),
      .done_valid         (done_valid),
      .word_read          (word_read),
      .word_address       (word_address),
      .word_data          (word_data),
      .write_pending      (write_pending),
      .write_pending_slots(write_pending_slots),
      .write_entering     (write_entering),
      .entering_known     (entering_known),
      .entering_slot      (entering_slot),
      .write_entered      (write_entered)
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
  wire               aw_grant;
  wire               aw_waiting;
  wire               aw_busy;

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
      .aw_grant     (aw_grant),
      .aw_waiting   (aw_waiting),
      .aw_busy      (aw_busy),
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
  wire                  write_nocopy_valid;
  wire                  write_nocopy_ready;
  wire [BRU_DEST_W-1:0] write_nocopy_dest;
  wire [ BRU_POS_W-1:0] write_nocopy_pos;
  wire [BRU_SLOT_W-1:0] write_nocopy_slot;
  wire                  read_unexpected;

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
      .read_unexpected    (read_unexpected),
      .burst_retry        (burst_retry),
      .result_frame       (result_frame),
      .result_slot        (result_slot),
      .result_dest        (result_dest),
      .result_pos         (result_pos),
      .result_retries     (result_retries),
      .retry_count_valid  (retry_count_valid),
      .done_valid         (done_valid),
      .done_lost          (done_lost),
      .retry_valid        (retry_valid),
      .retry_frame        (retry_frame),
      .retry_take         (retry_take),
      .return_valid       (s_nocopy_taken_valid && s_nocopy_taken_write),
      .return_slot        (s_nocopy_taken_slot),
      .m_write_done_valid (m_write_done_valid),
      .m_write_done_slot  (m_write_done_slot),
      .m_write_done_nocopy(m_write_done_nocopy),
      .m_nocopy_valid     (write_nocopy_valid),
      .m_nocopy_ready     (write_nocopy_ready),
      .m_nocopy_dest      (write_nocopy_dest),
      .m_nocopy_pos       (write_nocopy_pos),
      .m_nocopy_slot      (write_nocopy_slot),
      .m_err_write        (m_err_write),
      .m_err_unexpected   (m_err_unexpected),
      .m_stat_write_retry (m_stat_write_retry)
  );

  // ADDRESS ARBITRATION
  wire ar_grant;
  wire ar_waiting;
  wire ar_busy;

  bru_mem_if_arbiter arbiter (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_mem_write_weight(cfg_mem_write_weight),
      .cfg_mem_read_weight (cfg_mem_read_weight),
      .write_valid         (aw_waiting),
      .write_busy          (aw_busy),
      .write_length        (m_axi_awlen),
      .write_accepted      (m_axi_awvalid && m_axi_awready),
      .read_valid          (ar_waiting),
      .read_busy           (ar_busy),
      .read_length         (m_axi_arlen),
      .read_accepted       (m_axi_arvalid && m_axi_arready),
      .write_grant         (aw_grant),
      .read_grant          (ar_grant)
  );

  // READ ISSUE
  wire [                    PORTS-1:0] port_room;
  wire [   PORTS*(RETX_INDEX_W+1)-1:0] port_frames_used;
  wire [       PORTS*RETX_INDEX_W-1:0] port_alloc_index;
  wire [PORTS*RETX_WORD_ADDRESS_W-1:0] port_alloc_word;
  wire [           NOCOPY_COUNT_W-1:0] read_nocopy_count;
  wire                                 read_room;
  wire                                 accept_valid;
  wire [               BRU_PORT_W-1:0] accept_port;
  wire [            FRAME_BEATS_W-1:0] accept_words;
  wire [               BRU_DEST_W-1:0] accept_dest;
  wire [                CONTEXT_W-1:0] accept_context;
  wire                                 retry_read_valid;
  wire [                CONTEXT_W-1:0] retry_read_context;
  wire                                 start_valid;
  wire [                CONTEXT_W-1:0] start_context;
  wire [                 BURSTS_W-1:0] start_bursts;
  wire                                 emit_valid;
  wire [                 AXI_ID_W-1:0] emit_id;
  wire [                CONTEXT_W-1:0] emit_context;
  wire [            FRAME_BEATS_W-1:0] emit_last_beat;
  wire [      RETX_WORD_ADDRESS_W-1:0] emit_ram_start;
  wire                                 emit_first;
  wire [                BRU_SEQ_W-1:0] emit_seq;
  wire [               BRU_DEST_W-1:0] emit_dest;
  wire [               BRU_SLOT_W-1:0] emit_slot;
  wire [              BRU_EPOCH_W-1:0] emit_epoch;
  wire [                BRU_POS_W-1:0] emit_pos;
  wire [              BRU_RETRY_W-1:0] emit_retries;
  wire                                 id_free_valid;
  wire [                 AXI_ID_W-1:0] id_free;
  wire                                 skip_valid;
  wire                                 skip_ready;
  wire [                CONTEXT_W-1:0] skip_context;
  wire [               BRU_DEST_W-1:0] skip_dest;
  wire [                BRU_POS_W-1:0] skip_pos;
  wire [               BRU_SLOT_W-1:0] skip_slot;

  bru_mem_if_read_issue #(
      .PORTS       (PORTS),
      .QUEUE_WORDS (RETX_WORDS),
      .QUEUE_FRAMES(RETX_FRAMES),
      .WBUF_FRAMES (WBUF_FRAMES),
      .NOCOPY_DEPTH(NOCOPY_DEPTH),
      .AXI_ID_W    (AXI_ID_W)
  ) read_issue (
      .clk                (clk),
      .rst                (rst),
      .cfg_dram_base      (cfg_dram_base),
      .cfg_slot_size_log2 (cfg_slot_size_log2),
      .s_read_valid       (s_read_valid),
      .s_read_ready       (s_read_ready),
      .s_read_port        (s_read_port),
      .s_read_slot        (s_read_slot),
      .s_read_dest        (s_read_dest),
      .s_read_seq         (s_read_seq),
      .s_read_length      (s_read_length),
      .s_read_epoch       (s_read_epoch),
      .s_read_pos         (s_read_pos),
      .s_read_retries     (s_read_retries),
      .port_room          (port_room),
      .port_frames_used   (port_frames_used),
      .port_alloc_index   (port_alloc_index),
      .port_alloc_word    (port_alloc_word),
      .nocopy_count       (read_nocopy_count),
      .read_room          (read_room),
      .accept_valid       (accept_valid),
      .accept_port        (accept_port),
      .accept_words       (accept_words),
      .accept_dest        (accept_dest),
      .accept_context     (accept_context),
      .retry_valid        (retry_read_valid),
      .retry_context      (retry_read_context),
      .write_pending      (write_pending),
      .write_pending_slots(write_pending_slots),
      .write_entering     (write_entering),
      .entering_known     (entering_known),
      .entering_slot      (entering_slot),
      .write_entered      (write_entered),
      .write_ended        (done_valid),
      .write_ended_slot   (result_slot),
      .write_ended_lost   (done_lost),
      .skip_valid         (skip_valid),
      .skip_ready         (skip_ready),
      .skip_context       (skip_context),
      .skip_dest          (skip_dest),
      .skip_pos           (skip_pos),
      .skip_slot          (skip_slot),
      .start_valid        (start_valid),
      .start_context      (start_context),
      .start_bursts       (start_bursts),
      .emit_valid         (emit_valid),
      .emit_id            (emit_id),
      .emit_context       (emit_context),
      .emit_last_beat     (emit_last_beat),
      .emit_ram_start     (emit_ram_start),
      .emit_first         (emit_first),
      .emit_seq           (emit_seq),
      .emit_dest          (emit_dest),
      .emit_slot          (emit_slot),
      .emit_epoch         (emit_epoch),
      .emit_pos           (emit_pos),
      .emit_retries       (emit_retries),
      .id_free_valid      (id_free_valid),
      .id_free            (id_free),
      .ar_grant           (ar_grant),
      .ar_waiting         (ar_waiting),
      .ar_busy            (ar_busy),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready)
  );

  // READ RETURN
  wire                           store_valid;
  wire                           store_desc;
  wire [         BRU_PORT_W-1:0] store_port;
  wire [RETX_WORD_ADDRESS_W-1:0] store_address;
  wire [       RETX_INDEX_W-1:0] store_index;
  wire [         BRU_DATA_W-1:0] store_data;
  wire                           done_valid_read;
  wire                           drop_valid_read;
  wire [          CONTEXT_W-1:0] event_context;
  wire                           read_nocopy_valid;
  wire                           read_nocopy_ready;
  wire [         BRU_DEST_W-1:0] read_nocopy_dest;
  wire [          BRU_POS_W-1:0] read_nocopy_pos;
  wire [         BRU_SLOT_W-1:0] read_nocopy_slot;

  bru_mem_if_read_return #(
      .PORTS       (PORTS),
      .QUEUE_WORDS (RETX_WORDS),
      .QUEUE_FRAMES(RETX_FRAMES),
      .NOCOPY_DEPTH(NOCOPY_DEPTH),
      .AXI_ID_W    (AXI_ID_W)
  ) read_return (
      .clk            (clk),
      .rst            (rst),
      .accept_valid   (accept_valid),
      .accept_context (accept_context),
      .start_valid    (start_valid),
      .start_context  (start_context),
      .start_bursts   (start_bursts),
      .emit_valid     (emit_valid),
      .emit_id        (emit_id),
      .emit_context   (emit_context),
      .emit_last_beat (emit_last_beat),
      .emit_ram_start (emit_ram_start),
      .emit_first     (emit_first),
      .emit_seq       (emit_seq),
      .emit_dest      (emit_dest),
      .emit_slot      (emit_slot),
      .emit_epoch     (emit_epoch),
      .emit_pos       (emit_pos),
      .emit_retries   (emit_retries),
      .ar_accepted    (m_axi_arvalid && m_axi_arready),
      .ar_accepted_id (m_axi_arid),
      .id_free_valid  (id_free_valid),
      .id_free        (id_free),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .write_valid    (store_valid),
      .write_desc     (store_desc),
      .write_port     (store_port),
      .write_address  (store_address),
      .write_index    (store_index),
      .write_data     (store_data),
      .done_valid     (done_valid_read),
      .drop_valid     (drop_valid_read),
      .event_context  (event_context),
      .retry_valid    (retry_read_valid),
      .retry_context  (retry_read_context),
      .skip_valid     (skip_valid),
      .skip_ready     (skip_ready),
      .skip_context   (skip_context),
      .skip_dest      (skip_dest),
      .skip_pos       (skip_pos),
      .skip_slot      (skip_slot),
      .nocopy_valid   (read_nocopy_valid),
      .nocopy_ready   (read_nocopy_ready),
      .nocopy_dest    (read_nocopy_dest),
      .nocopy_pos     (read_nocopy_pos),
      .nocopy_slot    (read_nocopy_slot),
      .nocopy_count   (read_nocopy_count),
      .m_err_read     (m_err_read),
      .read_unexpected(read_unexpected)
  );

  // RETRANSMIT QUEUES
  wire    [PORTS*NUM_DESTS-1:0] port_dest_reading;
  reg     [      NUM_DESTS-1:0] dest_reading;
  integer                       reading_port;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_retx
      localparam [BRU_PORT_W-1:0] PORT_NUMBER = port;
      bru_mem_if_retx_queue #(
          .WORDS    (RETX_WORDS),
          .FRAMES   (RETX_FRAMES),
          .NUM_DESTS(NUM_DESTS)
      ) retx_queue (
          .clk          (clk),
          .rst          (rst),
          .accept_valid (accept_valid && accept_port == PORT_NUMBER),
          .accept_words (accept_words),
          .accept_dest  (accept_dest),
          .alloc_index  (port_alloc_index[port*RETX_INDEX_W+:RETX_INDEX_W]),
          .alloc_word   (port_alloc_word[port*RETX_WORD_ADDRESS_W+:RETX_WORD_ADDRESS_W]),
          .room         (port_room[port]),
          .frames_used  (port_frames_used[port*(RETX_INDEX_W+1)+:RETX_INDEX_W+1]),
          .write_valid  (store_valid && store_port == PORT_NUMBER),
          .write_desc   (store_desc),
          .write_address(store_address),
          .write_index  (store_index),
          .write_data   (store_data),
          .done_valid   (done_valid_read && event_context[CONTEXT_W-1:RETX_INDEX_W] == PORT_NUMBER),
          .drop_valid   (drop_valid_read && event_context[CONTEXT_W-1:RETX_INDEX_W] == PORT_NUMBER),
          .event_index  (event_context[RETX_INDEX_W-1:0]),
          .dest_reading (port_dest_reading[port*NUM_DESTS+:NUM_DESTS]),
          .m_desc_valid (m_retx_desc_valid[port]),
          .m_desc_ready (m_retx_desc_ready[port]),
          .m_desc       (m_retx_desc[port*BRU_DATA_W+:BRU_DATA_W]),
          .m_data_valid (m_retx_data_valid[port]),
          .m_data_ready (m_retx_data_ready[port]),
          .m_data       (m_retx_data[port*BRU_DATA_W+:BRU_DATA_W]),
          .m_data_last  (m_retx_data_last[port])
      );
    end
  endgenerate

  always @* begin
    dest_reading = {NUM_DESTS{1'b0}};
    for (reading_port = 0; reading_port < PORTS; reading_port = reading_port + 1) begin
      dest_reading = dest_reading | port_dest_reading[reading_port*NUM_DESTS+:NUM_DESTS];
    end
  end

  assign m_retx_room    = port_room & {PORTS{read_room}};
  assign m_dest_reading = dest_reading;

  // NO-COPY REPORTS
  // Write and read give-ups share the port, in turns when both wait. A report stays
  // selected until it is taken, and it carries its kind, so the tracker can return it.
  reg nocopy_locked_reg;
  reg nocopy_read_reg;
  reg nocopy_turn_reg;  // the read queue goes first when both wait

  wire nocopy_read = nocopy_locked_reg ? nocopy_read_reg :
      (read_nocopy_valid && (!write_nocopy_valid || nocopy_turn_reg));
  wire nocopy_taken = m_nocopy_valid && m_nocopy_ready;

  always @(posedge clk) begin
    if (rst) begin
      nocopy_locked_reg <= 1'b0;
      nocopy_read_reg   <= 1'b0;
      nocopy_turn_reg   <= 1'b0;
    end else begin
      nocopy_locked_reg <= m_nocopy_valid && !m_nocopy_ready;
      nocopy_read_reg   <= nocopy_read;
      if (nocopy_taken) begin
        nocopy_turn_reg <= !nocopy_read;
      end
    end
  end

  assign m_nocopy_valid     = (nocopy_read ? read_nocopy_valid : write_nocopy_valid) && !rst;
  assign m_nocopy_dest      = nocopy_read ? read_nocopy_dest : write_nocopy_dest;
  assign m_nocopy_pos       = nocopy_read ? read_nocopy_pos : write_nocopy_pos;
  assign m_nocopy_slot      = nocopy_read ? read_nocopy_slot : write_nocopy_slot;
  assign m_nocopy_write     = !nocopy_read;
  assign read_nocopy_ready  = m_nocopy_ready && nocopy_read;
  assign write_nocopy_ready = m_nocopy_ready && !nocopy_read;
  assign m_err_read_fail    = drop_valid_read;

  // RETURNED READS
  // A given-up read keeps its read reference until the tracker has taken its report, and the
  // reference is dropped on allocator lane 4 in the next cycle.
  reg                  read_return_valid_reg;
  reg [BRU_SLOT_W-1:0] read_return_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_return_valid_reg <= 1'b0;
    end else begin
      read_return_valid_reg <= s_nocopy_taken_valid && !s_nocopy_taken_write;
    end
  end

  always @(posedge clk) begin
    read_return_slot_reg <= s_nocopy_taken_slot;
  end

  assign m_read_drop_valid = read_return_valid_reg && !rst;
  assign m_read_drop_slot  = read_return_slot_reg;

endmodule
