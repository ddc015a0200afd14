// Frame output: payload words, then the metadata word with the frame record.
module bru_splicer_output (
    clk,
    rst,
    s_meta_valid,
    s_meta_port,
    s_meta_dest,
    s_meta_stream,
    s_meta_flags,
    s_meta_length,
    s_meta_event,
    s_meta_offset,
    s_meta_slot,
    s_meta_pos,
    s_meta_seq,
    s_meta_epoch,
    s_word_valid,
    s_word_ready,
    s_word_data,
    s_word_last,
    s_sum_valid,
    s_sum_ready,
    s_sum,
    s_wbuf_room,
    m_frame_data_valid,
    m_frame_data_ready,
    m_frame_data,
    m_frame_data_last,
    m_frame_desc_valid,
    m_frame_desc_ready,
    m_frame_desc,
    m_frame_port,
    m_record_valid,
    m_record_ready,
    m_record_dest,
    m_record_seq,
    m_record_slot,
    m_record_length,
    m_frame_release
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FRAMES_MAX = 8;
  localparam FRAG_FLAGS_W = 4;
  localparam META_W = BRU_PORT_W + BRU_DEST_W + BRU_STREAM_W + FRAG_FLAGS_W + BRU_LEN_W +
      BRU_EVENT_W + BRU_OFFSET_W + BRU_SLOT_W + BRU_POS_W + BRU_SEQ_W + BRU_EPOCH_W;
  localparam [BRU_LEN_W-1:0] LENGTH_ZERO = 0;

  // PHASES
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_START = 2'd0;  // between frames
  localparam [PHASE_W-1:0] PHASE_BODY = 2'd1;  // payload words
  localparam [PHASE_W-1:0] PHASE_DESC = 2'd2;  // last word is out, descriptor next

  input wire clk;
  input wire rst;
  input wire s_meta_valid;
  input wire [BRU_PORT_W-1:0] s_meta_port;
  input wire [BRU_DEST_W-1:0] s_meta_dest;
  input wire [BRU_STREAM_W-1:0] s_meta_stream;
  input wire [FRAG_FLAGS_W-1:0] s_meta_flags;
  input wire [BRU_LEN_W-1:0] s_meta_length;
  input wire [BRU_EVENT_W-1:0] s_meta_event;
  input wire [BRU_OFFSET_W-1:0] s_meta_offset;
  input wire [BRU_SLOT_W-1:0] s_meta_slot;
  input wire [BRU_POS_W-1:0] s_meta_pos;
  input wire [BRU_SEQ_W-1:0] s_meta_seq;
  input wire [BRU_EPOCH_W-1:0] s_meta_epoch;
  input wire s_word_valid;
  output wire s_word_ready;
  input wire [BRU_DATA_W-1:0] s_word_data;
  input wire s_word_last;
  input wire s_sum_valid;
  output wire s_sum_ready;
  input wire [BRU_CSUM_W-1:0] s_sum;
  input wire s_wbuf_room;
  output wire m_frame_data_valid;
  input wire m_frame_data_ready;
  output wire [BRU_DATA_W-1:0] m_frame_data;
  output wire m_frame_data_last;
  output wire m_frame_desc_valid;
  input wire m_frame_desc_ready;
  output wire [BRU_DATA_W-1:0] m_frame_desc;
  output wire [BRU_PORT_W-1:0] m_frame_port;
  output wire m_record_valid;
  input wire m_record_ready;
  output wire [BRU_DEST_W-1:0] m_record_dest;
  output wire [BRU_SEQ_W-1:0] m_record_seq;
  output wire [BRU_SLOT_W-1:0] m_record_slot;
  output wire [BRU_LEN_W-1:0] m_record_length;
  output wire m_frame_release;

  // METADATA QUEUE
  wire              meta_valid;
  wire [META_W-1:0] meta;
  wire              meta_pop;

  // Room follows from the frame places of the tag stage; the bound checker watches it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              meta_room;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(META_W),
      .DEPTH(FRAMES_MAX)
  ) meta_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_meta_valid),
      .s_ready(meta_room),
      .s_data({
        s_meta_port,
        s_meta_dest,
        s_meta_stream,
        s_meta_flags,
        s_meta_length,
        s_meta_event,
        s_meta_offset,
        s_meta_slot,
        s_meta_pos,
        s_meta_seq,
        s_meta_epoch
      }),
      .m_valid(meta_valid),
      .m_ready(meta_pop),
      .m_data(meta),
      // Occupancy follows from the frame places.
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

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

  assign {meta_port, meta_dest, meta_stream, meta_flags, meta_length, meta_event, meta_offset,
          meta_slot, meta_pos, meta_seq, meta_epoch} = meta;

  wire meta_empty_payload = meta_length == LENGTH_ZERO;

  // DESCRIPTOR WORD
  reg [BRU_DATA_W-1:0] descriptor;

  always @* begin
    descriptor = {BRU_DATA_W{1'b0}};
    descriptor[BRU_META_SEQ_LSB+:BRU_SEQ_W] = meta_seq;
    descriptor[BRU_META_EPOCH_LSB+:BRU_EPOCH_W] = meta_epoch;
    descriptor[BRU_META_DEST_LSB+:BRU_DEST_W] = meta_dest;
    descriptor[BRU_META_STREAM_LSB+:BRU_STREAM_W] = meta_stream;
    descriptor[BRU_META_FLAGS_LSB+:FRAG_FLAGS_W] = meta_flags;
    descriptor[BRU_META_LENGTH_LSB+:BRU_LEN_W] = meta_length;
    descriptor[BRU_META_CSUM_LSB+:BRU_CSUM_W] = meta_empty_payload ? {BRU_CSUM_W{1'b0}} : s_sum;
    descriptor[BRU_META_EVENT_LSB+:BRU_EVENT_W] = meta_event;
    descriptor[BRU_META_OFFSET_LSB+:BRU_OFFSET_W] = meta_offset;
    descriptor[BRU_META_SLOT_LSB+:BRU_SLOT_W] = meta_slot;
    descriptor[BRU_META_POS_LSB+:BRU_POS_W] = meta_pos;
  end

  // OUTPUT REGISTERS
  reg data_valid_reg;
  reg [BRU_DATA_W-1:0] data_reg;
  reg data_last_reg;
  reg desc_valid_reg;
  reg record_valid_reg;
  reg [BRU_DATA_W-1:0] desc_reg;
  reg [BRU_PORT_W-1:0] port_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;

  // A new item is loaded only when the word, the descriptor and the record held now all leave
  // this cycle.
  wire free = !(data_valid_reg && !m_frame_data_ready) &&
      !(desc_valid_reg && !m_frame_desc_ready) && !(record_valid_reg && !m_record_ready);

  // SEQUENCING
  // The write buffer's room is checked only where a frame starts, never inside one.
  reg load_word;
  reg load_desc;
  reg load_port;

  always @* begin
    load_word  = 1'b0;
    load_desc  = 1'b0;
    load_port  = 1'b0;
    phase_next = phase_reg;
    if (free && !rst) begin
      case (phase_reg)
        PHASE_START: begin
          if (meta_valid && s_wbuf_room) begin
            if (meta_empty_payload) begin
              load_desc = 1'b1;
              load_port = 1'b1;
            end else if (s_word_valid) begin
              load_word  = 1'b1;
              load_port  = 1'b1;
              phase_next = s_word_last ? PHASE_DESC : PHASE_BODY;
            end
          end
        end
        PHASE_BODY: begin
          if (s_word_valid) begin
            load_word  = 1'b1;
            phase_next = s_word_last ? PHASE_DESC : PHASE_BODY;
          end
        end
        PHASE_DESC: begin
          if (s_sum_valid) begin
            load_desc  = 1'b1;
            phase_next = PHASE_START;
          end
        end
        default: phase_next = PHASE_START;
      endcase
    end
  end

  assign s_word_ready = load_word;
  assign s_sum_ready = load_desc && !meta_empty_payload;
  assign meta_pop = load_desc;
  assign m_frame_release = load_desc;

  always @(posedge clk) begin
    if (rst) begin
      data_valid_reg   <= 1'b0;
      desc_valid_reg   <= 1'b0;
      record_valid_reg <= 1'b0;
      phase_reg        <= PHASE_START;
      port_reg         <= {BRU_PORT_W{1'b0}};
    end else begin
      data_valid_reg   <= load_word || (data_valid_reg && !m_frame_data_ready);
      desc_valid_reg   <= load_desc || (desc_valid_reg && !m_frame_desc_ready);
      record_valid_reg <= load_desc || (record_valid_reg && !m_record_ready);
      phase_reg        <= phase_next;
      if (load_port) begin
        port_reg <= meta_port;
      end
    end
  end

  always @(posedge clk) begin
    if (load_word) begin
      data_reg      <= s_word_data;
      data_last_reg <= s_word_last;
    end
    if (load_desc) begin
      desc_reg <= descriptor;
    end
  end

  assign m_frame_data_valid = data_valid_reg && !rst;
  assign m_frame_data = data_reg;
  assign m_frame_data_last = data_last_reg;
  assign m_frame_desc_valid = desc_valid_reg && !rst;
  assign m_frame_desc = desc_reg;
  assign m_frame_port = port_reg;
  assign m_record_valid = record_valid_reg && !rst;
  assign m_record_dest = desc_reg[BRU_META_DEST_LSB+:BRU_DEST_W];
  assign m_record_seq = desc_reg[BRU_META_SEQ_LSB+:BRU_SEQ_W];
  assign m_record_slot = desc_reg[BRU_META_SLOT_LSB+:BRU_SLOT_W];
  assign m_record_length = desc_reg[BRU_META_LENGTH_LSB+:BRU_LEN_W];

endmodule
