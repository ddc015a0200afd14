// Fragment descriptors of issued cuts, per-stream event numbers and offsets, and frame metadata.
module bru_splicer_tag (
    clk,
    rst,
    s_issue_valid,
    s_issue_room,
    s_issue_port,
    s_issue_dest,
    s_issue_stream,
    s_issue_slot,
    s_issue_seq,
    s_issue_epoch,
    s_issue_pos,
    s_link_frag_valid,
    s_link_frag_length,
    s_link_frag_first,
    s_link_frag_last,
    s_link_frag_trunc,
    s_link_frag_error,
    s_link_frag_shift,
    m_done_valid,
    m_done_port,
    m_done_dest,
    m_done_length,
    s_done_grant,
    m_layout_valid,
    m_layout_link,
    m_layout_shift,
    m_layout_remainder,
    m_layout_extra,
    m_meta_valid,
    m_meta_port,
    m_meta_dest,
    m_meta_stream,
    m_meta_flags,
    m_meta_length,
    m_meta_event,
    m_meta_offset,
    m_meta_slot,
    m_meta_pos,
    m_meta_seq,
    m_meta_epoch,
    s_frame_release
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINKS = 4;
  localparam LINK_W = 2;
  localparam TDEST_W = 4;
  localparam SHIFT_W = 3;
  localparam STREAMS = 64;
  localparam ISSUED_DEPTH = 2;  // cuts taken by the ingress and waiting for their descriptor
  localparam FRAG_DEPTH = ISSUED_DEPTH;
  localparam FRAMES_MAX = 8;  // frames between descriptor and metadata output
  localparam FRAME_COUNT_W = 4;
  localparam [FRAME_COUNT_W-1:0] FRAME_COUNT_ONE = 1;
  localparam [FRAME_COUNT_W-1:0] FRAME_COUNT_FULL = FRAMES_MAX;
  localparam FRAG_FLAGS_W = 4;
  localparam FRAG_W = BRU_LEN_W + FRAG_FLAGS_W + SHIFT_W;
  localparam ISSUE_W = BRU_PORT_W + BRU_DEST_W + BRU_STREAM_W + BRU_SLOT_W + BRU_SEQ_W +
      BRU_EPOCH_W + BRU_POS_W;
  localparam STATE_W = BRU_EVENT_W + BRU_OFFSET_W;
  localparam REMAINDER_W = BRU_DATA_BYTES_LOG2;
  localparam [BRU_LEN_W-1:0] LENGTH_ZERO = 0;
  localparam [REMAINDER_W:0] WORD_BYTES = BRU_DATA_BYTES;
  localparam [BRU_EVENT_W-1:0] EVENT_ONE = 1;

  input wire clk;
  input wire rst;
  input wire s_issue_valid;
  output wire s_issue_room;
  input wire [BRU_PORT_W-1:0] s_issue_port;
  input wire [BRU_DEST_W-1:0] s_issue_dest;
  input wire [BRU_STREAM_W-1:0] s_issue_stream;
  input wire [BRU_SLOT_W-1:0] s_issue_slot;
  input wire [BRU_SEQ_W-1:0] s_issue_seq;
  input wire [BRU_EPOCH_W-1:0] s_issue_epoch;
  input wire [BRU_POS_W-1:0] s_issue_pos;
  input wire [LINKS-1:0] s_link_frag_valid;
  input wire [LINKS*BRU_LEN_W-1:0] s_link_frag_length;
  input wire [LINKS-1:0] s_link_frag_first;
  input wire [LINKS-1:0] s_link_frag_last;
  input wire [LINKS-1:0] s_link_frag_trunc;
  input wire [LINKS-1:0] s_link_frag_error;
  input wire [LINKS*SHIFT_W-1:0] s_link_frag_shift;
  output wire m_done_valid;
  output wire [BRU_PORT_W-1:0] m_done_port;
  output wire [BRU_DEST_W-1:0] m_done_dest;
  output wire [BRU_LEN_W-1:0] m_done_length;
  input wire s_done_grant;
  output wire m_layout_valid;
  output wire [LINK_W-1:0] m_layout_link;
  output wire [SHIFT_W-1:0] m_layout_shift;
  output wire [REMAINDER_W-1:0] m_layout_remainder;  // payload bytes in the last word, 0 for 32
  output wire m_layout_extra;  // the fragment data has one word more than the payload
  output wire m_meta_valid;
  output wire [BRU_PORT_W-1:0] m_meta_port;
  output wire [BRU_DEST_W-1:0] m_meta_dest;
  output wire [BRU_STREAM_W-1:0] m_meta_stream;
  output wire [FRAG_FLAGS_W-1:0] m_meta_flags;
  output wire [BRU_LEN_W-1:0] m_meta_length;
  output wire [BRU_EVENT_W-1:0] m_meta_event;
  output wire [BRU_OFFSET_W-1:0] m_meta_offset;
  output wire [BRU_SLOT_W-1:0] m_meta_slot;
  output wire [BRU_POS_W-1:0] m_meta_pos;
  output wire [BRU_SEQ_W-1:0] m_meta_seq;
  output wire [BRU_EPOCH_W-1:0] m_meta_epoch;
  input wire s_frame_release;  // a descriptor left the splicer

  // ISSUED CUTS
  wire               issued_valid;
  wire [ISSUE_W-1:0] issued;
  wire               start;

  bru_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUED_DEPTH)
  ) issued_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_issue_valid),
      .s_ready(s_issue_room),
      .s_data({
        s_issue_port,
        s_issue_dest,
        s_issue_stream,
        s_issue_slot,
        s_issue_seq,
        s_issue_epoch,
        s_issue_pos
      }),
      .m_valid(issued_valid),
      .m_ready(start),
      .m_data(issued),
      // Room is given by s_ready.
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Port, destination and stream lead the issued word.
  wire [  BRU_PORT_W-1:0] issued_port = issued[ISSUE_W-1-:BRU_PORT_W];
  wire [  BRU_DEST_W-1:0] issued_dest = issued[ISSUE_W-BRU_PORT_W-1-:BRU_DEST_W];
  wire [BRU_STREAM_W-1:0] issued_stream = issued[ISSUE_W-BRU_PORT_W-BRU_DEST_W-1-:BRU_STREAM_W];

  wire [      LINK_W-1:0] issued_link = issued_stream[BRU_STREAM_W-1:TDEST_W];

  // FRAGMENT DESCRIPTORS PER LINK
  // At most ISSUED_DEPTH cuts wait for their descriptor, so each queue always has room for
  // the pulse.
  wire [       LINKS-1:0] frag_valid;
  wire [LINKS*FRAG_W-1:0] frag;

  // Room follows from the issued queue depth; the bound checker watches it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       LINKS-1:0] frag_room;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : link_frag
      bru_fifo #(
          .WIDTH(FRAG_W),
          .DEPTH(FRAG_DEPTH)
      ) frag_fifo (
          .clk(clk),
          .rst(rst),
          .s_valid(s_link_frag_valid[link]),
          .s_ready(frag_room[link]),
          .s_data({
            s_link_frag_length[link*BRU_LEN_W+:BRU_LEN_W],
            s_link_frag_first[link],
            s_link_frag_last[link],
            s_link_frag_trunc[link],
            s_link_frag_error[link],
            s_link_frag_shift[link*SHIFT_W+:SHIFT_W]
          }),
          .m_valid(frag_valid[link]),
          .m_ready(start && issued_link == link),
          .m_data(frag[link*FRAG_W+:FRAG_W]),
          // Occupancy follows from the issued queue.
          /* verilator lint_off PINCONNECTEMPTY */
          .count()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  reg                  head_frag_valid;
  reg     [FRAG_W-1:0] head_frag;
  integer              index;

  always @* begin
    head_frag_valid = 1'b0;
    head_frag = {FRAG_W{1'b0}};
    for (index = 0; index < LINKS; index = index + 1) begin
      if (issued_link == index[LINK_W-1:0]) begin
        head_frag_valid = frag_valid[index];
        head_frag = frag[index*FRAG_W+:FRAG_W];
      end
    end
  end

  wire [    BRU_LEN_W-1:0] head_length = head_frag[FRAG_W-1-:BRU_LEN_W];

  // FRAME START
  // A frame starts once its descriptor is in, a frame place is free and the cut result goes out.
  reg  [FRAME_COUNT_W-1:0] frames_used_reg;
  wire                     frame_room = frames_used_reg != FRAME_COUNT_FULL;

  assign m_done_valid = issued_valid && head_frag_valid && frame_room && !rst;
  assign m_done_port = issued_port;
  assign m_done_dest = issued_dest;
  assign m_done_length = head_length;
  assign start = m_done_valid && s_done_grant;

  always @(posedge clk) begin
    if (rst) begin
      frames_used_reg <= {FRAME_COUNT_W{1'b0}};
    end else begin
      case ({
        start, s_frame_release
      })
        2'b10:   frames_used_reg <= frames_used_reg + FRAME_COUNT_ONE;
        2'b01:   frames_used_reg <= frames_used_reg - FRAME_COUNT_ONE;
        default: ;
      endcase
    end
  end

  // FRAME REGISTER
  reg               frame_valid_reg;
  reg [ISSUE_W-1:0] frame_issue_reg;
  reg [ FRAG_W-1:0] frame_frag_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      frame_issue_reg <= issued;
      frame_frag_reg  <= head_frag;
    end
  end

  wire [  BRU_PORT_W-1:0] frame_port;
  wire [  BRU_DEST_W-1:0] frame_dest;
  wire [BRU_STREAM_W-1:0] frame_stream;
  wire [  BRU_SLOT_W-1:0] frame_slot;
  wire [   BRU_SEQ_W-1:0] frame_seq;
  wire [ BRU_EPOCH_W-1:0] frame_epoch;
  wire [   BRU_POS_W-1:0] frame_pos;
  wire [   BRU_LEN_W-1:0] frame_length;
  wire                    frame_first;
  wire                    frame_last;
  wire                    frame_trunc;
  wire                    frame_error;
  wire [     SHIFT_W-1:0] frame_shift;

  assign {frame_port, frame_dest, frame_stream, frame_slot, frame_seq, frame_epoch, frame_pos} =
      frame_issue_reg;
  assign {frame_length, frame_first, frame_last, frame_trunc, frame_error, frame_shift} =
      frame_frag_reg;

  // STREAM STATE
  // Event number and next fragment offset per stream. The RAM is read when the frame starts
  // and written one cycle later. A frame of the same stream right behind reads before that
  // write lands, so it takes the value from the forward register instead.
  wire [     STATE_W-1:0] state_read;
  reg  [     STATE_W-1:0] state_write;
  reg  [     STREAMS-1:0] stream_seen_reg;  // the RAM entry has been written since reset
  reg                     forward_valid_reg;
  reg  [BRU_STREAM_W-1:0] forward_stream_reg;
  reg  [     STATE_W-1:0] forward_state_reg;

  wire [BRU_STREAM_W-1:0] head_stream = issued_stream;

  bru_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(STREAMS)
  ) stream_state_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (frame_valid_reg),
      .write_address(frame_stream),
      .write_data   (state_write),
      .read_enable  (start),
      .read_address (head_stream),
      .read_data    (state_read)
  );

  wire forward_hit = forward_valid_reg && forward_stream_reg == frame_stream;
  wire [STATE_W-1:0] state_stored = forward_hit ? forward_state_reg :
      stream_seen_reg[frame_stream] ? state_read : {STATE_W{1'b0}};
  wire [BRU_EVENT_W-1:0] event_number = state_stored[STATE_W-1-:BRU_EVENT_W];
  wire [BRU_OFFSET_W-1:0] offset = frame_first ? {BRU_OFFSET_W{1'b0}} :
      state_stored[BRU_OFFSET_W-1:0];

  always @* begin
    if (frame_last) begin
      state_write = {event_number + EVENT_ONE, {BRU_OFFSET_W{1'b0}}};
    end else begin
      state_write = {event_number, offset + {{(BRU_OFFSET_W - BRU_LEN_W) {1'b0}}, frame_length}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stream_seen_reg   <= {STREAMS{1'b0}};
      forward_valid_reg <= 1'b0;
    end else begin
      if (frame_valid_reg) begin
        stream_seen_reg[frame_stream] <= 1'b1;
      end
      forward_valid_reg <= frame_valid_reg;
    end
  end

  always @(posedge clk) begin
    forward_stream_reg <= frame_stream;
    forward_state_reg  <= state_write;
  end

  // METADATA
  assign m_meta_valid = frame_valid_reg;
  assign m_meta_port = frame_port;
  assign m_meta_dest = frame_dest;
  assign m_meta_stream = frame_stream;
  assign m_meta_flags = {frame_error, frame_trunc, frame_last, frame_first};
  assign m_meta_length = frame_length;
  assign m_meta_event = event_number;
  assign m_meta_offset = offset;
  assign m_meta_slot = frame_slot;
  assign m_meta_pos = frame_pos;
  assign m_meta_seq = frame_seq;
  assign m_meta_epoch = frame_epoch;

  // DATA LAYOUT
  // The data carries one word more than the payload when the shifted last byte spills over
  // a word boundary.
  wire [REMAINDER_W-1:0] remainder = frame_length[REMAINDER_W-1:0];
  wire [  REMAINDER_W:0] remainder_end = {1'b0, remainder} + {{(REMAINDER_W - SHIFT_W + 1) {1'b0}},
                                                               frame_shift};

  assign m_layout_valid = frame_valid_reg && frame_length != LENGTH_ZERO;
  assign m_layout_link = frame_stream[BRU_STREAM_W-1:TDEST_W];
  assign m_layout_shift = frame_shift;
  assign m_layout_remainder = remainder;
  assign m_layout_extra = frame_shift != {SHIFT_W{1'b0}} &&
      (remainder == {REMAINDER_W{1'b0}} || remainder_end > WORD_BYTES);

endmodule
