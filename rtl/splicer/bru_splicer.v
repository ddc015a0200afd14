// Event splicer: cuts frames from ingress streams, reserves slot and sequence, realigns and tags.
module bru_splicer (
    clk,
    rst,
    s_cut_valid,
    s_cut_ready,
    s_cut_dest,
    m_cut_done_valid,
    m_cut_done_ok,
    m_cut_done_dest,
    m_cut_done_length,
    s_link_dest_ready,
    s_link_stream_ready,
    s_link_stream_dest,
    m_link_cut_valid,
    m_link_cut_ready,
    m_link_cut_stream,
    s_link_frag_valid,
    s_link_frag_length,
    s_link_frag_first,
    s_link_frag_last,
    s_link_frag_trunc,
    s_link_frag_error,
    s_link_frag_shift,
    s_link_data_valid,
    s_link_data_ready,
    s_link_data,
    s_link_data_last,
    m_alloc_valid,
    m_alloc_ready,
    m_alloc_dest,
    s_alloc_rsp_valid,
    s_alloc_rsp_ok,
    s_alloc_rsp_slot,
    m_alloc_cancel_valid,
    m_alloc_cancel_slot,
    m_reserve_valid,
    m_reserve_ready,
    m_reserve_dest,
    s_reserve_rsp_valid,
    s_reserve_rsp_ok,
    s_reserve_rsp_seq,
    s_reserve_rsp_epoch,
    s_reserve_rsp_pos,
    m_record_valid,
    m_record_ready,
    m_record_dest,
    m_record_seq,
    m_record_slot,
    m_record_length,
    s_wbuf_room,
    m_frame_data_valid,
    m_frame_data_ready,
    m_frame_data,
    m_frame_data_last,
    m_frame_desc_valid,
    m_frame_desc_ready,
    m_frame_desc,
    m_frame_port
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 4;
  localparam LINKS = 4;
  localparam LINK_W = 2;
  localparam LINK_STREAMS = 16;
  localparam TDEST_W = 4;
  localparam STREAMS = LINKS * LINK_STREAMS;
  parameter DESTS = 32;
  localparam SHIFT_W = 3;
  localparam FRAG_FLAGS_W = 4;
  localparam REMAINDER_W = BRU_DATA_BYTES_LOG2;
  localparam DONE_SOURCES = 2;
  localparam DONE_REFUSE = 0;
  localparam DONE_FRAME = 1;

  input wire clk;
  input wire rst;

  // CUT REQUESTS
  input wire [PORTS-1:0] s_cut_valid;
  output wire [PORTS-1:0] s_cut_ready;
  input wire [PORTS*BRU_DEST_W-1:0] s_cut_dest;
  output wire [PORTS-1:0] m_cut_done_valid;
  output wire m_cut_done_ok;
  output wire [BRU_DEST_W-1:0] m_cut_done_dest;
  output wire [BRU_LEN_W-1:0] m_cut_done_length;

  // INGRESS LINKS
  // The per-destination ready vectors add nothing to the per-stream view the choice uses.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LINKS*DESTS-1:0] s_link_dest_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [STREAMS-1:0] s_link_stream_ready;
  input wire [STREAMS*BRU_DEST_W-1:0] s_link_stream_dest;
  output wire [LINKS-1:0] m_link_cut_valid;
  input wire [LINKS-1:0] m_link_cut_ready;
  output wire [TDEST_W-1:0] m_link_cut_stream;
  input wire [LINKS-1:0] s_link_frag_valid;
  input wire [LINKS*BRU_LEN_W-1:0] s_link_frag_length;
  input wire [LINKS-1:0] s_link_frag_first;
  input wire [LINKS-1:0] s_link_frag_last;
  input wire [LINKS-1:0] s_link_frag_trunc;
  input wire [LINKS-1:0] s_link_frag_error;
  input wire [LINKS*SHIFT_W-1:0] s_link_frag_shift;
  input wire [LINKS-1:0] s_link_data_valid;
  output wire [LINKS-1:0] s_link_data_ready;
  input wire [LINKS*BRU_DATA_W-1:0] s_link_data;
  input wire [LINKS-1:0] s_link_data_last;

  // SLOT AND SEQUENCE RESERVATION
  output wire m_alloc_valid;
  input wire m_alloc_ready;
  output wire [BRU_DEST_W-1:0] m_alloc_dest;
  input wire s_alloc_rsp_valid;
  input wire s_alloc_rsp_ok;
  input wire [BRU_SLOT_W-1:0] s_alloc_rsp_slot;
  output wire m_alloc_cancel_valid;
  output wire [BRU_SLOT_W-1:0] m_alloc_cancel_slot;
  output wire m_reserve_valid;
  input wire m_reserve_ready;
  output wire [BRU_DEST_W-1:0] m_reserve_dest;
  input wire s_reserve_rsp_valid;
  input wire s_reserve_rsp_ok;
  input wire [BRU_SEQ_W-1:0] s_reserve_rsp_seq;
  input wire [BRU_EPOCH_W-1:0] s_reserve_rsp_epoch;
  input wire [BRU_POS_W-1:0] s_reserve_rsp_pos;
  output wire m_record_valid;
  input wire m_record_ready;
  output wire [BRU_DEST_W-1:0] m_record_dest;
  output wire [BRU_SEQ_W-1:0] m_record_seq;
  output wire [BRU_SLOT_W-1:0] m_record_slot;
  output wire [BRU_LEN_W-1:0] m_record_length;

  // FRAME OUTPUT
  input wire s_wbuf_room;
  output wire m_frame_data_valid;
  input wire m_frame_data_ready;
  output wire [BRU_DATA_W-1:0] m_frame_data;
  output wire m_frame_data_last;
  output wire m_frame_desc_valid;
  input wire m_frame_desc_ready;
  output wire [BRU_DATA_W-1:0] m_frame_desc;
  output wire [BRU_PORT_W-1:0] m_frame_port;

  // INTERNAL WIRES
  wire                    choice_valid;
  wire                    choice_ready;
  wire [  BRU_PORT_W-1:0] choice_port;
  wire [  BRU_DEST_W-1:0] choice_dest;
  wire                    choice_found;
  wire [BRU_STREAM_W-1:0] choice_stream;
  wire [BRU_STREAM_W-1:0] choice_pointer;

  wire                    accept_valid;
  wire [BRU_STREAM_W-1:0] accept_stream;
  wire                    release_valid;
  wire [  BRU_DEST_W-1:0] release_dest;
  wire [BRU_STREAM_W-1:0] release_stream;
  wire [BRU_STREAM_W-1:0] release_pointer;

  wire                    issue_valid;
  wire                    issue_room;
  wire [  BRU_PORT_W-1:0] issue_port;
  wire [  BRU_DEST_W-1:0] issue_dest;
  wire [BRU_STREAM_W-1:0] issue_stream;
  wire [  BRU_SLOT_W-1:0] issue_slot;
  wire [   BRU_SEQ_W-1:0] issue_seq;
  wire [ BRU_EPOCH_W-1:0] issue_epoch;
  wire [   BRU_POS_W-1:0] issue_pos;

  wire                    refuse_valid;
  wire [  BRU_PORT_W-1:0] refuse_port;
  wire [  BRU_DEST_W-1:0] refuse_dest;
  wire                    frame_done_valid;
  wire [  BRU_PORT_W-1:0] frame_done_port;
  wire [  BRU_DEST_W-1:0] frame_done_dest;
  wire [   BRU_LEN_W-1:0] frame_done_length;

  wire                    layout_valid;
  wire [      LINK_W-1:0] layout_link;
  wire [     SHIFT_W-1:0] layout_shift;
  wire [ REMAINDER_W-1:0] layout_remainder;
  wire                    layout_extra;

  wire                    meta_valid;
  wire [  BRU_PORT_W-1:0] meta_port;
  wire [  BRU_DEST_W-1:0] meta_dest;
  wire [BRU_STREAM_W-1:0] meta_stream;
  wire [FRAG_FLAGS_W-1:0] meta_flags;
  wire [   BRU_LEN_W-1:0] meta_length;
  wire [ BRU_EVENT_W-1:0] meta_event;
  wire [BRU_OFFSET_W-1:0] meta_offset;
  wire [  BRU_SLOT_W-1:0] meta_slot;
  wire [   BRU_POS_W-1:0] meta_pos;
  wire [   BRU_SEQ_W-1:0] meta_seq;
  wire [ BRU_EPOCH_W-1:0] meta_epoch;
  wire                    frame_release;

  wire                    word_valid;
  wire                    word_ready;
  wire [  BRU_DATA_W-1:0] word_data;
  wire                    word_last;
  wire                    sum_valid;
  wire                    sum_ready;
  wire [  BRU_CSUM_W-1:0] sum;

  // STREAM CHOICE
  bru_splicer_choice #(
      .DESTS(DESTS)
  ) choice (
      .clk              (clk),
      .rst              (rst),
      .s_cut_valid      (s_cut_valid),
      .s_cut_ready      (s_cut_ready),
      .s_cut_dest       (s_cut_dest),
      .s_stream_ready   (s_link_stream_ready),
      .s_stream_dest    (s_link_stream_dest),
      .s_accept_valid   (accept_valid),
      .s_accept_stream  (accept_stream),
      .s_release_valid  (release_valid),
      .s_release_dest   (release_dest),
      .s_release_stream (release_stream),
      .s_release_pointer(release_pointer),
      .m_choice_valid   (choice_valid),
      .m_choice_ready   (choice_ready),
      .m_choice_port    (choice_port),
      .m_choice_dest    (choice_dest),
      .m_choice_found   (choice_found),
      .m_choice_stream  (choice_stream),
      .m_choice_pointer (choice_pointer)
  );

  // SLOT AND SEQUENCE
  wire [DONE_SOURCES-1:0] done_grant;

  bru_splicer_reserve reserve (
      .clk                 (clk),
      .rst                 (rst),
      .s_choice_valid      (choice_valid),
      .s_choice_ready      (choice_ready),
      .s_choice_port       (choice_port),
      .s_choice_dest       (choice_dest),
      .s_choice_found      (choice_found),
      .s_choice_stream     (choice_stream),
      .s_choice_pointer    (choice_pointer),
      .m_alloc_valid       (m_alloc_valid),
      .m_alloc_ready       (m_alloc_ready),
      .m_alloc_dest        (m_alloc_dest),
      .s_alloc_rsp_valid   (s_alloc_rsp_valid),
      .s_alloc_rsp_ok      (s_alloc_rsp_ok),
      .s_alloc_rsp_slot    (s_alloc_rsp_slot),
      .m_alloc_cancel_valid(m_alloc_cancel_valid),
      .m_alloc_cancel_slot (m_alloc_cancel_slot),
      .m_reserve_valid     (m_reserve_valid),
      .m_reserve_ready     (m_reserve_ready),
      .m_reserve_dest      (m_reserve_dest),
      .s_reserve_rsp_valid (s_reserve_rsp_valid),
      .s_reserve_rsp_ok    (s_reserve_rsp_ok),
      .s_reserve_rsp_seq   (s_reserve_rsp_seq),
      .s_reserve_rsp_epoch (s_reserve_rsp_epoch),
      .s_reserve_rsp_pos   (s_reserve_rsp_pos),
      .m_link_cut_valid    (m_link_cut_valid),
      .m_link_cut_ready    (m_link_cut_ready),
      .m_link_cut_stream   (m_link_cut_stream),
      .s_issue_room        (issue_room),
      .m_issue_valid       (issue_valid),
      .m_issue_port        (issue_port),
      .m_issue_dest        (issue_dest),
      .m_issue_stream      (issue_stream),
      .m_issue_slot        (issue_slot),
      .m_issue_seq         (issue_seq),
      .m_issue_epoch       (issue_epoch),
      .m_issue_pos         (issue_pos),
      .m_refuse_valid      (refuse_valid),
      .m_refuse_port       (refuse_port),
      .m_refuse_dest       (refuse_dest),
      .s_refuse_grant      (done_grant[DONE_REFUSE]),
      .m_release_valid     (release_valid),
      .m_release_dest      (release_dest),
      .m_release_stream    (release_stream),
      .m_release_pointer   (release_pointer),
      .m_accept_valid      (accept_valid),
      .m_accept_stream     (accept_stream)
  );

  // FRAGMENT TAGS
  bru_splicer_tag tag (
      .clk               (clk),
      .rst               (rst),
      .s_issue_valid     (issue_valid),
      .s_issue_room      (issue_room),
      .s_issue_port      (issue_port),
      .s_issue_dest      (issue_dest),
      .s_issue_stream    (issue_stream),
      .s_issue_slot      (issue_slot),
      .s_issue_seq       (issue_seq),
      .s_issue_epoch     (issue_epoch),
      .s_issue_pos       (issue_pos),
      .s_link_frag_valid (s_link_frag_valid),
      .s_link_frag_length(s_link_frag_length),
      .s_link_frag_first (s_link_frag_first),
      .s_link_frag_last  (s_link_frag_last),
      .s_link_frag_trunc (s_link_frag_trunc),
      .s_link_frag_error (s_link_frag_error),
      .s_link_frag_shift (s_link_frag_shift),
      .m_done_valid      (frame_done_valid),
      .m_done_port       (frame_done_port),
      .m_done_dest       (frame_done_dest),
      .m_done_length     (frame_done_length),
      .s_done_grant      (done_grant[DONE_FRAME]),
      .m_layout_valid    (layout_valid),
      .m_layout_link     (layout_link),
      .m_layout_shift    (layout_shift),
      .m_layout_remainder(layout_remainder),
      .m_layout_extra    (layout_extra),
      .m_meta_valid      (meta_valid),
      .m_meta_port       (meta_port),
      .m_meta_dest       (meta_dest),
      .m_meta_stream     (meta_stream),
      .m_meta_flags      (meta_flags),
      .m_meta_length     (meta_length),
      .m_meta_event      (meta_event),
      .m_meta_offset     (meta_offset),
      .m_meta_slot       (meta_slot),
      .m_meta_pos        (meta_pos),
      .m_meta_seq        (meta_seq),
      .m_meta_epoch      (meta_epoch),
      .s_frame_release   (frame_release)
  );

  // REALIGNMENT AND PAYLOAD SUM
  bru_splicer_realign realign (
      .clk               (clk),
      .rst               (rst),
      .s_layout_valid    (layout_valid),
      .s_layout_link     (layout_link),
      .s_layout_shift    (layout_shift),
      .s_layout_remainder(layout_remainder),
      .s_layout_extra    (layout_extra),
      .s_link_data_valid (s_link_data_valid),
      .s_link_data_ready (s_link_data_ready),
      .s_link_data       (s_link_data),
      .s_link_data_last  (s_link_data_last),
      .m_word_valid      (word_valid),
      .m_word_ready      (word_ready),
      .m_word_data       (word_data),
      .m_word_last       (word_last),
      .m_sum_valid       (sum_valid),
      .m_sum_ready       (sum_ready),
      .m_sum             (sum)
  );

  // FRAME OUTPUT
  bru_splicer_output frame_output (
      .clk               (clk),
      .rst               (rst),
      .s_meta_valid      (meta_valid),
      .s_meta_port       (meta_port),
      .s_meta_dest       (meta_dest),
      .s_meta_stream     (meta_stream),
      .s_meta_flags      (meta_flags),
      .s_meta_length     (meta_length),
      .s_meta_event      (meta_event),
      .s_meta_offset     (meta_offset),
      .s_meta_slot       (meta_slot),
      .s_meta_pos        (meta_pos),
      .s_meta_seq        (meta_seq),
      .s_meta_epoch      (meta_epoch),
      .s_word_valid      (word_valid),
      .s_word_ready      (word_ready),
      .s_word_data       (word_data),
      .s_word_last       (word_last),
      .s_sum_valid       (sum_valid),
      .s_sum_ready       (sum_ready),
      .s_sum             (sum),
      .s_wbuf_room       (s_wbuf_room),
      .m_frame_data_valid(m_frame_data_valid),
      .m_frame_data_ready(m_frame_data_ready),
      .m_frame_data      (m_frame_data),
      .m_frame_data_last (m_frame_data_last),
      .m_frame_desc_valid(m_frame_desc_valid),
      .m_frame_desc_ready(m_frame_desc_ready),
      .m_frame_desc      (m_frame_desc),
      .m_frame_port      (m_frame_port),
      .m_record_valid    (m_record_valid),
      .m_record_ready    (m_record_ready),
      .m_record_dest     (m_record_dest),
      .m_record_seq      (m_record_seq),
      .m_record_slot     (m_record_slot),
      .m_record_length   (m_record_length),
      .m_frame_release   (frame_release)
  );

  // CUT RESULTS
  // Refusals and started frames share the result port, taken in turn.
  wire done_any;

  bru_rr_arbiter #(
      .COUNT(DONE_SOURCES)
  ) done_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    ({frame_done_valid, refuse_valid}),
      .advance    (done_any),
      .grant      (done_grant),
      // The one-hot grant is enough.
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_index(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid(done_any)
  );

  reg     [     PORTS-1:0] done_valid_reg;
  reg                      done_ok_reg;
  reg     [BRU_DEST_W-1:0] done_dest_reg;
  reg     [ BRU_LEN_W-1:0] done_length_reg;

  wire    [BRU_PORT_W-1:0] done_port = done_grant[DONE_FRAME] ? frame_done_port : refuse_port;
  reg     [     PORTS-1:0] done_port_bit;
  integer                  port;

  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      done_port_bit[port] = done_any && done_port == port[BRU_PORT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= {PORTS{1'b0}};
    end else begin
      done_valid_reg <= done_port_bit;
    end
  end

  always @(posedge clk) begin
    if (done_any) begin
      done_ok_reg     <= done_grant[DONE_FRAME];
      done_dest_reg   <= done_grant[DONE_FRAME] ? frame_done_dest : refuse_dest;
      done_length_reg <= done_grant[DONE_FRAME] ? frame_done_length : {BRU_LEN_W{1'b0}};
    end
  end

  assign m_cut_done_valid  = rst ? {PORTS{1'b0}} : done_valid_reg;
  assign m_cut_done_ok     = done_ok_reg;
  assign m_cut_done_dest   = done_dest_reg;
  assign m_cut_done_length = done_length_reg;

endmodule
