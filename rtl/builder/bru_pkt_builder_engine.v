// Beat engine: header beats, the payload two lanes on, control frames and the frame pulses.
module bru_pkt_builder_engine (
    clk,
    rst,
    s_ctl_tvalid,
    s_ctl_tready,
    s_ctl_tdata,
    s_ctl_tkeep,
    s_ctl_tlast,
    s_job_valid,
    s_job_ready,
    s_job_discard,
    s_job_retx,
    s_job_header,
    s_job_words,
    s_job_tail_beats,
    s_job_beats,
    s_job_last_keep,
    s_job_carry_only,
    s_job_dest,
    s_job_length,
    s_job_slot,
    m_launch_allowed,
    s_new_valid,
    s_new_ready,
    s_new_data,
    s_retx_valid,
    s_retx_ready,
    s_retx_data,
    m_mac_tx_tvalid,
    m_mac_tx_tready,
    m_mac_tx_tdata,
    m_mac_tx_tkeep,
    m_mac_tx_tlast,
    m_queue_credit_valid,
    m_queue_credit_words,
    m_read_drop_valid,
    m_read_drop_slot,
    m_frame_done_valid,
    m_frame_done_dest,
    m_retx_sent_valid,
    m_retx_sent_dest,
    m_retx_sent_length,
    m_stat_frame,
    m_stat_retx,
    m_stat_bytes,
    m_stat_dest
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam HEADER_BYTES = 74;
  localparam HEADER_W = 8 * HEADER_BYTES;
  localparam HEADER_BEATS = 9;
  localparam CARRY_W = 16;  // header or payload bytes carried into the next beat
  localparam BEAT_W = BRU_MAC_W;
  localparam KEEP_W = BRU_MAC_BYTES;
  localparam WORDS_W = 9;
  localparam BEATS_W = 11;
  localparam CREDIT_W = 9;
  localparam HEADER_LEFT_W = 4;
  localparam QUARTER_W = 2;
  localparam CONTROL_DEPTH = 16;
  localparam CONTROL_W = 1 + KEEP_W + BEAT_W;
  localparam CONTROL_COUNT_W = $clog2(CONTROL_DEPTH + 1);
  localparam TAG_W = 2 + BRU_DEST_W + BRU_LEN_W + BRU_SLOT_W;
  localparam LAST_BIT = BEAT_W + KEEP_W;
  localparam TAG_LSB = LAST_BIT + 1;
  localparam SLICE_W = TAG_LSB + TAG_W;

  // JOB KINDS
  localparam KIND_W = 1;
  localparam [KIND_W-1:0] KIND_DATA = 1'd0;
  localparam [KIND_W-1:0] KIND_CONTROL = 1'd1;

  // A frame is launched once the current one has this many beats left: four cycles of insertion,
  // one of margin and four from a withdrawn new frame to the retransmission's header sums.
  localparam [BEATS_W-1:0] LAUNCH_BEATS = 10;

  localparam [HEADER_LEFT_W-1:0] HEADER_LEFT_FULL = HEADER_BEATS;
  localparam [HEADER_LEFT_W-1:0] HEADER_LEFT_ZERO = 0;
  localparam [HEADER_LEFT_W-1:0] HEADER_LEFT_ONE = 1;
  localparam [BEATS_W-1:0] BEATS_ZERO = 0;
  localparam [BEATS_W-1:0] BEATS_ONE = 1;
  localparam [WORDS_W-1:0] WORDS_ZERO = 0;
  localparam [WORDS_W-1:0] WORDS_ONE = 1;
  localparam [QUARTER_W-1:0] QUARTER_ONE = 1;
  localparam [QUARTER_W-1:0] QUARTER_ZERO = 0;
  localparam [QUARTER_W-1:0] QUARTER_LAST = 3;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CONTROL_COUNT_W-1:0] CONTROL_COUNT_ONE = 1;
  localparam [CONTROL_COUNT_W-1:0] CONTROL_COUNT_ZERO = 0;
  localparam [CONTROL_COUNT_W-1:0] CONTROL_COUNT_FULL = CONTROL_DEPTH;
  localparam [KEEP_W-1:0] KEEP_ALL = {KEEP_W{1'b1}};

  input wire clk;
  input wire rst;
  input wire s_ctl_tvalid;
  output wire s_ctl_tready;
  input wire [BEAT_W-1:0] s_ctl_tdata;
  input wire [KEEP_W-1:0] s_ctl_tkeep;
  input wire s_ctl_tlast;
  input wire s_job_valid;
  output wire s_job_ready;
  input wire s_job_discard;
  input wire s_job_retx;
  input wire [HEADER_W-1:0] s_job_header;
  input wire [WORDS_W-1:0] s_job_words;
  input wire [BEATS_W-1:0] s_job_tail_beats;
  input wire [BEATS_W-1:0] s_job_beats;
  input wire [KEEP_W-1:0] s_job_last_keep;
  input wire s_job_carry_only;
  input wire [BRU_DEST_W-1:0] s_job_dest;
  input wire [BRU_LEN_W-1:0] s_job_length;
  input wire [BRU_SLOT_W-1:0] s_job_slot;
  output wire m_launch_allowed;
  input wire s_new_valid;
  output wire s_new_ready;
  input wire [BRU_DATA_W-1:0] s_new_data;
  input wire s_retx_valid;
  output wire s_retx_ready;
  input wire [BRU_DATA_W-1:0] s_retx_data;
  output wire m_mac_tx_tvalid;
  input wire m_mac_tx_tready;
  output wire [BEAT_W-1:0] m_mac_tx_tdata;
  output wire [KEEP_W-1:0] m_mac_tx_tkeep;
  output wire m_mac_tx_tlast;
  output wire m_queue_credit_valid;
  output wire [CREDIT_W-1:0] m_queue_credit_words;
  output wire m_read_drop_valid;
  output wire [BRU_SLOT_W-1:0] m_read_drop_slot;
  output wire m_frame_done_valid;
  output wire [BRU_DEST_W-1:0] m_frame_done_dest;
  output wire m_retx_sent_valid;
  output wire [BRU_DEST_W-1:0] m_retx_sent_dest;
  output wire [BRU_LEN_W-1:0] m_retx_sent_length;
  output wire m_stat_frame;
  output wire m_stat_retx;
  output wire [BRU_LEN_W-1:0] m_stat_bytes;
  output wire [BRU_DEST_W-1:0] m_stat_dest;

  // CONTROL QUEUE
  // A control frame starts only once it is whole in the queue, or once the queue is full.
  reg control_hold_valid_reg;
  reg [CONTROL_W-1:0] control_hold_reg;
  reg [CONTROL_COUNT_W-1:0] control_frames_reg;
  wire control_fifo_ready;
  wire control_valid;
  wire control_pop;
  wire [CONTROL_W-1:0] control_head;
  wire [CONTROL_COUNT_W-1:0] control_count;

  wire control_accept = s_ctl_tvalid && s_ctl_tready;
  wire control_push = control_hold_valid_reg && control_fifo_ready;
  wire control_push_last = control_push && control_hold_reg[CONTROL_W-1];
  wire control_pop_last = control_pop && control_head[CONTROL_W-1];
  // The frame whose last beat leaves in this cycle no longer counts.
  wire control_ready = (control_frames_reg != CONTROL_COUNT_ZERO &&
      !(control_pop_last && control_frames_reg == CONTROL_COUNT_ONE)) ||
      control_count == CONTROL_COUNT_FULL;

  always @(posedge clk) begin
    if (rst) begin
      control_hold_valid_reg <= 1'b0;
      control_frames_reg     <= CONTROL_COUNT_ZERO;
    end else begin
      if (control_accept) begin
        control_hold_valid_reg <= 1'b1;
      end else if (control_push) begin
        control_hold_valid_reg <= 1'b0;
      end
      case ({
        control_push_last, control_pop_last
      })
        2'b10:   control_frames_reg <= control_frames_reg + CONTROL_COUNT_ONE;
        2'b01:   control_frames_reg <= control_frames_reg - CONTROL_COUNT_ONE;
        default: control_frames_reg <= control_frames_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (control_accept) begin
      control_hold_reg <= {s_ctl_tlast, s_ctl_tkeep, s_ctl_tdata};
    end
  end

  assign s_ctl_tready = !rst && (!control_hold_valid_reg || control_fifo_ready);

  bru_fifo #(
      .WIDTH(CONTROL_W),
      .DEPTH(CONTROL_DEPTH)
  ) control_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(control_hold_valid_reg),
      .s_ready(control_fifo_ready),
      .s_data (control_hold_reg),
      .m_valid(control_valid),
      .m_ready(control_pop),
      .m_data (control_head),
      .count  (control_count)
  );

  wire control_last = control_head[CONTROL_W-1];
  wire [KEEP_W-1:0] control_keep = control_head[BEAT_W+:KEEP_W];
  wire [BEAT_W-1:0] control_data = control_head[0+:BEAT_W];

  // JOB STATE
  reg job_active_reg;
  reg [KIND_W-1:0] job_kind_reg;
  reg job_retx_reg;
  reg [HEADER_W-CARRY_W-1:0] header_reg;
  reg [HEADER_LEFT_W-1:0] header_left_reg;
  reg [CARRY_W-1:0] carry_reg;
  reg [BEATS_W-1:0] tail_left_reg;
  reg [BEATS_W-1:0] beats_left_reg;
  reg [QUARTER_W-1:0] quarter_reg;
  reg [BRU_DATA_W-1:0] word_reg;
  reg word_valid_reg;
  reg [WORDS_W-1:0] words_left_reg;
  reg [KEEP_W-1:0] last_keep_reg;
  reg carry_only_reg;
  reg [CREDIT_W-1:0] credit_words_reg;
  reg [BRU_DEST_W-1:0] job_dest_reg;
  reg [BRU_LEN_W-1:0] job_length_reg;
  reg [BRU_SLOT_W-1:0] job_slot_reg;

  wire job_data = job_kind_reg == KIND_DATA;
  wire job_control = job_kind_reg == KIND_CONTROL;

  // BEAT
  // Payload byte j goes out in lane (j + 2) mod 8, so each tail beat is the two bytes carried
  // from the previous beat followed by six bytes of the current quarter of the word.
  reg [BEAT_W-1:0] quarter;

  always @* begin
    case (quarter_reg)
      2'd0:    quarter = word_reg[0*BEAT_W+:BEAT_W];
      2'd1:    quarter = word_reg[1*BEAT_W+:BEAT_W];
      2'd2:    quarter = word_reg[2*BEAT_W+:BEAT_W];
      default: quarter = word_reg[3*BEAT_W+:BEAT_W];
    endcase
  end

  wire in_header = header_left_reg != HEADER_LEFT_ZERO;
  wire tail_last = tail_left_reg == BEATS_ONE;
  wire data_last = !in_header && tail_last;
  wire data_ready = in_header || word_valid_reg || (tail_last && carry_only_reg);
  wire [BEAT_W-1:0] data_beat = in_header ? header_reg[0+:BEAT_W] :
      {quarter[0+:BEAT_W-CARRY_W], carry_reg};

  wire slice_ready;
  wire slice_valid;
  wire push = job_active_reg && ((job_data && data_ready) || (job_control && control_valid));
  wire advance = push && slice_ready;
  wire beat_last = job_control ? control_last : data_last;
  wire [KEEP_W-1:0] beat_keep = job_control ? control_keep : (data_last ? last_keep_reg : KEEP_ALL);
  wire [BEAT_W-1:0] beat_data = job_control ? control_data : data_beat;
  wire [TAG_W-1:0] beat_tag = {job_data, job_retx_reg, job_dest_reg, job_length_reg, job_slot_reg};

  assign control_pop = advance && job_control;

  // DISCARD DRAIN
  // A retransmission of an old epoch is taken at once and its words are drained beside the
  // frames that go on being sent, one word per cycle. The words of every discarded resend are
  // already in the retransmit queue, so the read reference is dropped when the frame is taken.
  // Drained words follow those of a retransmission already started, and a later
  // retransmission starts only once they are all gone.
  // The counter holds every word of the retransmit queue, which sends a descriptor only after
  // the frame's last word, so the limit is never reached in practice. It keeps room for one
  // more maximum frame.
  localparam DRAIN_W = 14;
  localparam [DRAIN_W-1:0] DRAIN_ZERO = 0;
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;
  localparam [DRAIN_W-1:0] DRAIN_LIMIT = 15872;

  reg [DRAIN_W-1:0] drain_words_reg;
  reg discard_drop_valid_reg;
  reg [BRU_SLOT_W-1:0] discard_slot_reg;
  reg [BRU_DEST_W-1:0] discard_dest_reg;
  wire frame_sent;

  wire retx_words_open = job_active_reg && job_data && job_retx_reg && words_left_reg != WORDS_ZERO;
  wire drain_busy = drain_words_reg != DRAIN_ZERO;
  wire drain_pop = drain_busy && !retx_words_open && s_retx_valid;
  wire start_drain = !rst && s_job_valid && s_job_discard && s_job_retx &&
      !discard_drop_valid_reg && drain_words_reg < DRAIN_LIMIT;
  // the drop of a discard waits while a sent frame drops
  wire discard_drop = discard_drop_valid_reg && !frame_sent;
  wire [DRAIN_W-1:0] drain_added = start_drain ?
      {{(DRAIN_W - WORDS_W) {1'b0}}, s_job_words} : DRAIN_ZERO;

  // NEW-FRAME SKIP
  // A discarded new frame has its words at the head of the new-frame queue once the frame in
  // progress has taken all of its own. They are popped one per cycle without reaching the MAC,
  // and no new frame starts until they are gone. The queue credit is returned as for a sent
  // frame, and the slot reference is dropped when the skip starts.
  reg [WORDS_W-1:0] skip_words_reg;
  reg [CREDIT_W-1:0] skip_credit_reg;

  wire new_words_open = job_active_reg && job_data && !job_retx_reg && words_left_reg != WORDS_ZERO;
  wire skip_busy = skip_words_reg != WORDS_ZERO;
  wire skip_pop = skip_busy && s_new_valid;
  wire start_skip = !rst && s_job_valid && s_job_discard && !s_job_retx &&
      !discard_drop_valid_reg && !skip_busy && !new_words_open;

  always @(posedge clk) begin
    if (rst) begin
      skip_words_reg <= WORDS_ZERO;
    end else if (start_skip) begin
      skip_words_reg <= s_job_words;
    end else if (skip_pop) begin
      skip_words_reg <= skip_words_reg - WORDS_ONE;
    end
  end

  always @(posedge clk) begin
    if (start_skip) begin
      skip_credit_reg <= s_job_words + CREDIT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drain_words_reg        <= DRAIN_ZERO;
      discard_drop_valid_reg <= 1'b0;
    end else begin
      drain_words_reg <= drain_words_reg + drain_added - (drain_pop ? DRAIN_ONE : DRAIN_ZERO);
      if (start_drain || start_skip) begin
        discard_drop_valid_reg <= 1'b1;
      end else if (discard_drop) begin
        discard_drop_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_drain || start_skip) begin
      discard_slot_reg <= s_job_slot;
      discard_dest_reg <= s_job_dest;
    end
  end

  // JOB START
  // Control frames go first at a frame boundary.
  wire job_end = advance && beat_last;
  wire engine_free = !job_active_reg || job_end;
  wire start_control = !rst && engine_free && control_ready;
  wire start_job = !rst && engine_free && !control_ready && s_job_valid && !s_job_discard &&
      !(s_job_retx && drain_busy) && !(!s_job_retx && skip_busy);

  assign s_job_ready = start_job || start_drain || start_skip;
  assign m_launch_allowed = !job_active_reg || !job_data || beats_left_reg <= LAUNCH_BEATS;

  // PAYLOAD WORDS
  // A word is taken once the previous one is used up, so the source never runs ahead by more
  // than one word.
  wire source_valid = job_retx_reg ? s_retx_valid : s_new_valid;
  wire [BRU_DATA_W-1:0] source_data = job_retx_reg ? s_retx_data : s_new_data;
  wire consume = advance && job_data && !in_header && (quarter_reg == QUARTER_LAST || tail_last);
  wire want_word = job_active_reg && job_data && words_left_reg != WORDS_ZERO &&
      (!word_valid_reg || consume);
  wire pop = want_word && source_valid;
  wire load = pop;

  assign s_new_ready  = (pop && !job_retx_reg) || skip_pop;
  assign s_retx_ready = (pop && job_retx_reg) || drain_pop;

  always @(posedge clk) begin
    if (rst) begin
      job_active_reg <= 1'b0;
      job_kind_reg   <= KIND_DATA;
      word_valid_reg <= 1'b0;
      words_left_reg <= WORDS_ZERO;
    end else begin
      if (start_control) begin
        job_active_reg <= 1'b1;
        job_kind_reg   <= KIND_CONTROL;
      end else if (start_job) begin
        job_active_reg <= 1'b1;
        job_kind_reg   <= KIND_DATA;
      end else if (job_end) begin
        job_active_reg <= 1'b0;
      end
      if (load) begin
        word_valid_reg <= 1'b1;
      end else if (consume) begin
        word_valid_reg <= 1'b0;
      end
      if (start_control) begin
        words_left_reg <= WORDS_ZERO;
      end else if (start_job) begin
        words_left_reg <= s_job_words;
      end else if (pop) begin
        words_left_reg <= words_left_reg - WORDS_ONE;
      end
    end
  end

  // Counters and the source choice are reset; the header, carry and word are data.
  always @(posedge clk) begin
    if (rst) begin
      job_retx_reg    <= 1'b0;
      header_left_reg <= HEADER_LEFT_ZERO;
      tail_left_reg   <= BEATS_ZERO;
      beats_left_reg  <= BEATS_ZERO;
      quarter_reg     <= QUARTER_ZERO;
      carry_only_reg  <= 1'b0;
    end else if (start_job) begin
      job_retx_reg    <= s_job_retx;
      header_left_reg <= HEADER_LEFT_FULL;
      tail_left_reg   <= s_job_tail_beats;
      beats_left_reg  <= s_job_beats;
      quarter_reg     <= QUARTER_ZERO;
      carry_only_reg  <= s_job_carry_only;
    end else if (advance && job_data) begin
      beats_left_reg <= beats_left_reg - BEATS_ONE;
      if (in_header) begin
        header_left_reg <= header_left_reg - HEADER_LEFT_ONE;
      end else begin
        quarter_reg   <= quarter_reg + QUARTER_ONE;
        tail_left_reg <= tail_left_reg - BEATS_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (start_job) begin
      header_reg       <= s_job_header[0+:HEADER_W-CARRY_W];
      carry_reg        <= s_job_header[HEADER_W-CARRY_W+:CARRY_W];
      last_keep_reg    <= s_job_last_keep;
      credit_words_reg <= s_job_words + CREDIT_ONE;
      job_dest_reg     <= s_job_dest;
      job_length_reg   <= s_job_length;
      job_slot_reg     <= s_job_slot;
    end else if (advance && job_data) begin
      if (in_header) begin
        header_reg <= header_reg >> BEAT_W;
      end else begin
        carry_reg <= quarter[BEAT_W-CARRY_W+:CARRY_W];
      end
    end
    if (load) begin
      word_reg <= source_data;
    end
  end

  // QUEUE CREDIT
  // A new frame is returned to the scheduler when its last word leaves the queue, or when it
  // starts if it has no payload. A skip never overlaps the words of a new frame being sent, so
  // at most one credit is due in a cycle.
  reg queue_credit_valid_reg;
  reg [CREDIT_W-1:0] queue_credit_words_reg;
  wire credit_last_word = pop && !job_retx_reg && words_left_reg == WORDS_ONE;
  wire credit_empty = start_job && !s_job_retx && s_job_words == WORDS_ZERO;
  wire credit_skip_last = skip_pop && skip_words_reg == WORDS_ONE;
  wire credit_skip_empty = start_skip && s_job_words == WORDS_ZERO;

  always @(posedge clk) begin
    if (rst) begin
      queue_credit_valid_reg <= 1'b0;
    end else begin
      queue_credit_valid_reg <= credit_last_word || credit_empty || credit_skip_last ||
          credit_skip_empty;
    end
  end

  always @(posedge clk) begin
    if (credit_last_word) begin
      queue_credit_words_reg <= credit_words_reg;
    end else if (credit_skip_last) begin
      queue_credit_words_reg <= skip_credit_reg;
    end else if (credit_empty || credit_skip_empty) begin
      queue_credit_words_reg <= CREDIT_ONE;
    end
  end

  // OUTPUT SLICE
  wire [SLICE_W-1:0] slice_data;

  bru_axis_slice #(
      .WIDTH(SLICE_W)
  ) output_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(slice_ready),
      .s_data ({beat_tag, beat_last, beat_keep, beat_data}),
      .m_valid(slice_valid),
      .m_ready(m_mac_tx_tready),
      .m_data (slice_data)
  );

  wire out_last = slice_data[LAST_BIT];
  wire out_data = slice_data[SLICE_W-1];
  wire out_retx = slice_data[SLICE_W-2];
  wire [BRU_DEST_W-1:0] out_dest = slice_data[TAG_LSB+BRU_SLOT_W+BRU_LEN_W+:BRU_DEST_W];
  wire [BRU_LEN_W-1:0] out_length = slice_data[TAG_LSB+BRU_SLOT_W+:BRU_LEN_W];
  wire [BRU_SLOT_W-1:0] out_slot = slice_data[TAG_LSB+:BRU_SLOT_W];

  assign m_mac_tx_tvalid = slice_valid && !rst;
  assign m_mac_tx_tdata  = slice_data[0+:BEAT_W];
  assign m_mac_tx_tkeep  = slice_data[BEAT_W+:KEEP_W];
  assign m_mac_tx_tlast  = out_last;

  // FRAME PULSES
  // Frame pulses follow the last beat taken by the MAC. Every data frame, new or
  // retransmitted, drops its read reference then, after the wheel took its arm.
  reg stat_frame_reg;
  reg stat_retx_reg;
  reg read_drop_valid_reg;
  reg [BRU_DEST_W-1:0] stat_dest_reg;
  reg [BRU_LEN_W-1:0] stat_bytes_reg;
  reg [BRU_SLOT_W-1:0] read_drop_slot_reg;
  reg [BRU_DEST_W-1:0] done_dest_reg;

  assign frame_sent = slice_valid && m_mac_tx_tready && out_last && out_data;

  always @(posedge clk) begin
    if (rst) begin
      stat_frame_reg      <= 1'b0;
      stat_retx_reg       <= 1'b0;
      read_drop_valid_reg <= 1'b0;
    end else begin
      stat_frame_reg      <= frame_sent;
      stat_retx_reg       <= frame_sent && out_retx;
      read_drop_valid_reg <= frame_sent || discard_drop;
    end
  end

  always @(posedge clk) begin
    if (frame_sent) begin
      stat_dest_reg  <= out_dest;
      stat_bytes_reg <= out_length;
    end
    if (discard_drop) begin
      read_drop_slot_reg <= discard_slot_reg;
      done_dest_reg      <= discard_dest_reg;
    end else if (frame_sent) begin
      read_drop_slot_reg <= out_slot;
      done_dest_reg      <= out_dest;
    end
  end

  assign m_queue_credit_valid = queue_credit_valid_reg && !rst;
  assign m_queue_credit_words = queue_credit_words_reg;
  assign m_read_drop_valid = read_drop_valid_reg && !rst;
  assign m_read_drop_slot = read_drop_slot_reg;
  assign m_frame_done_valid = read_drop_valid_reg && !rst;
  assign m_frame_done_dest = done_dest_reg;
  assign m_retx_sent_valid = stat_retx_reg && !rst;
  assign m_retx_sent_dest = stat_dest_reg;
  assign m_retx_sent_length = stat_bytes_reg;
  assign m_stat_frame = stat_frame_reg && !rst;
  assign m_stat_retx = stat_retx_reg && !rst;
  assign m_stat_bytes = stat_bytes_reg;
  assign m_stat_dest = stat_dest_reg;

endmodule
