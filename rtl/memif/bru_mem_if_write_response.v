// AXI4 write responses: frame completion, retry from the write buffer, give-up and its return.
module bru_mem_if_write_response #(
    parameter FRAMES   = 32,
    parameter RECORDS  = 64,
    parameter AXI_ID_W = 4
) (
    clk,
    rst,
    record_valid,
    record_ready,
    record_frame,
    record_last,
    aw_accepted,
    w_last_sent,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    read_unexpected,
    burst_retry,
    result_frame,
    result_slot,
    result_dest,
    result_pos,
    result_retries,
    retry_count_valid,
    done_valid,
    done_lost,
    retry_valid,
    retry_frame,
    retry_take,
    return_valid,
    return_slot,
    m_write_done_valid,
    m_write_done_slot,
    m_write_done_nocopy,
    m_nocopy_valid,
    m_nocopy_ready,
    m_nocopy_dest,
    m_nocopy_pos,
    m_nocopy_slot,
    m_err_write,
    m_err_unexpected,
    m_stat_write_retry
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam FRAME_W = $clog2(FRAMES);
  localparam RETRY_W = 2;
  localparam [RETRY_W-1:0] RETRY_LIMIT = 3;
  localparam COUNT_W = $clog2(RECORDS + 1);
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam NOCOPY_W = BRU_DEST_W + BRU_POS_W + BRU_SLOT_W;
  localparam NOCOPY_DEPTH = 4;
  localparam NOCOPY_COUNT_W = $clog2(NOCOPY_DEPTH + 1);
  localparam [NOCOPY_COUNT_W-1:0] NOCOPY_FULL = NOCOPY_DEPTH;
  // A returned write waits here for a cycle without an OKAY completion. Each give-up takes a
  // B cycle without one, so the queue never holds more than the write reports outside it when
  // it last ran empty: 4 in the no-copy queue, 2 in the tracker's intake, 1 on the taken output
  // and 1 arriving then.
  localparam RETURN_DEPTH = 8;
  // Unexpected responses beyond one a cycle wait here, up to the saturating limit.
  localparam BACKLOG_W = 8;
  localparam [BACKLOG_W-1:0] BACKLOG_ZERO = 0;
  localparam [BACKLOG_W-1:0] BACKLOG_MAX = {BACKLOG_W{1'b1}};

  // PORTS
  input wire clk;
  input wire rst;
  input wire record_valid;
  output wire record_ready;
  input wire [FRAME_W-1:0] record_frame;
  input wire record_last;
  input wire aw_accepted;
  input wire w_last_sent;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire read_unexpected;  // an R beat for an ID with no outstanding burst
  input wire burst_retry;  // a burst of a frame written again is issued
  output wire [FRAME_W-1:0] result_frame;
  input wire [BRU_SLOT_W-1:0] result_slot;
  input wire [BRU_DEST_W-1:0] result_dest;
  input wire [BRU_POS_W-1:0] result_pos;
  input wire [RETRY_W-1:0] result_retries;
  output wire retry_count_valid;
  output wire done_valid;
  output wire done_lost;  // the frame that ended was given up
  output wire retry_valid;
  output wire [FRAME_W-1:0] retry_frame;
  input wire retry_take;
  input wire return_valid;  // a write report taken by the tracker
  input wire [BRU_SLOT_W-1:0] return_slot;
  output wire m_write_done_valid;
  output wire [BRU_SLOT_W-1:0] m_write_done_slot;
  output wire m_write_done_nocopy;
  output wire m_nocopy_valid;
  input wire m_nocopy_ready;
  output wire [BRU_DEST_W-1:0] m_nocopy_dest;
  output wire [BRU_POS_W-1:0] m_nocopy_pos;
  output wire [BRU_SLOT_W-1:0] m_nocopy_slot;
  output wire m_err_write;
  output wire m_err_unexpected;
  output wire m_stat_write_retry;

  // BURSTS AWAITING A RESPONSE
  // One record per burst in AW order. A response is expected only when a burst has both its
  // address and its last data beat accepted; any other response is dropped.
  wire record_head_valid;
  wire [FRAME_W:0] record_head;
  reg [COUNT_W-1:0] aw_count_reg;
  reg [COUNT_W-1:0] w_count_reg;

  wire b_handshake = m_axi_bvalid && m_axi_bready;
  wire b_expected = b_handshake && m_axi_bid == {AXI_ID_W{1'b0}} && aw_count_reg != COUNT_ZERO &&
      w_count_reg != COUNT_ZERO && record_head_valid;
  wire b_unexpected = b_handshake && !b_expected;

  // The record count is not needed; records never outnumber the bursts in flight.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(FRAME_W + 1),
      .DEPTH(RECORDS)
  ) record_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(record_valid),
      .s_ready(record_ready),
      .s_data ({record_frame, record_last}),
      .m_valid(record_head_valid),
      .m_ready(b_expected),
      .m_data (record_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (rst) begin
      aw_count_reg <= COUNT_ZERO;
      w_count_reg  <= COUNT_ZERO;
    end else begin
      aw_count_reg <= aw_count_reg + (aw_accepted ? COUNT_ONE : COUNT_ZERO) -
          (b_expected ? COUNT_ONE : COUNT_ZERO);
      w_count_reg <= w_count_reg + (w_last_sent ? COUNT_ONE : COUNT_ZERO) -
          (b_expected ? COUNT_ONE : COUNT_ZERO);
    end
  end

  // FRAME RESULT
  // Any response other than OKAY fails the frame, which is sent again whole after its last
  // response. The no-copy queue holds 4 reports, and BREADY is low while it is full, so a
  // give-up always has room.
  reg error_seen_reg;
  wire [NOCOPY_COUNT_W-1:0] nocopy_count;
  // BREADY covers the room, so the queue ready is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire nocopy_space;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_last = record_head[0];
  wire frame_error = error_seen_reg || m_axi_bresp != BRU_RESP_OKAY;
  wire frame_end = b_expected && head_last;
  wire frame_ok = frame_end && !frame_error;
  wire at_limit = result_retries == RETRY_LIMIT;
  wire give_up = frame_end && frame_error && at_limit;
  wire retry_now = frame_end && frame_error && !at_limit;

  assign result_frame      = record_head[FRAME_W:1];
  assign retry_count_valid = retry_now;
  assign done_valid        = frame_ok || give_up;
  assign done_lost         = give_up;

  always @(posedge clk) begin
    if (rst) begin
      error_seen_reg <= 1'b0;
    end else if (b_expected) begin
      error_seen_reg <= !head_last && frame_error;
    end
  end

  // A frame is in this queue at most once, between its last response and its new issue.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAMES)
  ) retry_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(retry_now),
      .s_ready(),
      .s_data (result_frame),
      .m_valid(retry_valid),
      .m_ready(retry_take),
      .m_data (retry_frame),
      .count  ()
  );

  wire [NOCOPY_W-1:0] nocopy_head;
  wire                nocopy_valid;

  // The count, not the registered ready, keeps BREADY high in the first cycle after reset.

  bru_fifo #(
      .WIDTH(NOCOPY_W),
      .DEPTH(NOCOPY_DEPTH)
  ) nocopy_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(give_up),
      .s_ready(nocopy_space),
      .s_data ({result_dest, result_pos, result_slot}),
      .m_valid(nocopy_valid),
      .m_ready(m_nocopy_ready && !rst),
      .m_data (nocopy_head),
      .count  (nocopy_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RETURNED WRITES
  // The write reference of a given-up frame is dropped only once the tracker has taken its
  // report, as a completion with the no-copy flag in a cycle with no OKAY completion.
  wire [BRU_SLOT_W-1:0] return_head;
  wire                  return_waiting;
  // The depth covers every write report, so the ready is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  return_space;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  return_send = return_waiting && !frame_ok;

  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(BRU_SLOT_W),
      .DEPTH(RETURN_DEPTH)
  ) return_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(return_valid),
      .s_ready(return_space),
      .s_data (return_slot),
      .m_valid(return_waiting),
      .m_ready(return_send),
      .m_data (return_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EVENT OUTPUTS
  reg write_done_valid_reg;
  reg write_done_nocopy_reg;
  reg [BRU_SLOT_W-1:0] write_done_slot_reg;
  reg err_write_reg;
  reg err_unexpected_reg;
  reg stat_write_retry_reg;
  reg [BACKLOG_W-1:0] backlog_reg;

  // UNEXPECTED RESPONSES
  // A B response and an R beat may both be unexpected in one cycle, and each is counted.
  wire [BACKLOG_W-1:0] unexpected_new = {{(BACKLOG_W - 1) {1'b0}}, b_unexpected} +
      {{(BACKLOG_W - 1) {1'b0}}, read_unexpected};
  wire [BACKLOG_W:0] unexpected_total = {1'b0, backlog_reg} + {1'b0, unexpected_new};
  wire unexpected_pulse = unexpected_total != {(BACKLOG_W + 1) {1'b0}};
  wire [BACKLOG_W:0] backlog_left = unexpected_total - {{BACKLOG_W{1'b0}}, unexpected_pulse};

  always @(posedge clk) begin
    if (rst) begin
      write_done_valid_reg <= 1'b0;
      err_write_reg        <= 1'b0;
      err_unexpected_reg   <= 1'b0;
      stat_write_retry_reg <= 1'b0;
      backlog_reg          <= BACKLOG_ZERO;
    end else begin
      write_done_valid_reg <= frame_ok || return_send;
      err_write_reg        <= give_up;
      err_unexpected_reg   <= unexpected_pulse;
      backlog_reg          <= backlog_left[BACKLOG_W] ? BACKLOG_MAX : backlog_left[BACKLOG_W-1:0];
      stat_write_retry_reg <= burst_retry;
    end
  end

  always @(posedge clk) begin
    write_done_nocopy_reg <= !frame_ok;
    write_done_slot_reg   <= frame_ok ? result_slot : return_head;
  end

  assign m_axi_bready        = !rst && nocopy_count != NOCOPY_FULL;
  assign m_write_done_valid  = write_done_valid_reg && !rst;
  assign m_write_done_slot   = write_done_slot_reg;
  assign m_write_done_nocopy = write_done_nocopy_reg;
  assign m_nocopy_valid      = nocopy_valid && !rst;
  assign m_nocopy_dest       = nocopy_head[NOCOPY_W-1:BRU_POS_W+BRU_SLOT_W];
  assign m_nocopy_pos        = nocopy_head[BRU_POS_W+BRU_SLOT_W-1:BRU_SLOT_W];
  assign m_nocopy_slot       = nocopy_head[BRU_SLOT_W-1:0];
  assign m_err_write         = err_write_reg && !rst;
  assign m_err_unexpected    = err_unexpected_reg && !rst;
  assign m_stat_write_retry  = stat_write_retry_reg && !rst;

endmodule
