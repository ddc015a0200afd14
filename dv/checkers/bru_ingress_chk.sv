// Handshake, fragment and occupancy assertions for bru_ingress.
module bru_ingress_chk #(
    parameter int STAGING_PAGES = 256
) (
    input logic                                          clk,
    input logic                                          rst,
    input logic                                          s_link_tready,
    input logic [                                  15:0] m_xoff,
    input logic [                                  15:0] m_stream_held,
    input logic [                                  15:0] m_stream_ready,
    input logic [                                  79:0] m_stream_dest,
    input logic [                                  31:0] m_dest_ready,
    input logic                                          s_cut_valid,
    input logic                                          s_cut_ready,
    input logic [                                   3:0] s_cut_stream,
    input logic                                          m_frag_valid,
    input logic [                                  13:0] m_frag_length,
    input logic                                          m_frag_last,
    input logic                                          m_frag_trunc,
    input logic                                          m_frag_error,
    input logic [                                   2:0] m_frag_shift,
    input logic                                          m_data_valid,
    input logic                                          m_data_ready,
    input logic [                                 255:0] m_data,
    input logic                                          m_data_last,
    input logic                                          m_stat_truncated,
    input logic                                          m_err_quota_overrun,
    input logic                                          m_err_staging_full,
    input logic [16*$clog2((STAGING_PAGES+16)*32+1)-1:0] occupancy_words,
    input logic [                              16*7-1:0] closed_count,
    input logic [                                  15:0] queue_room,
    input logic [                                  15:0] refused_waiting,
    input logic                                          close_valid,
    input logic [                                   3:0] close_stream,
    input logic                                          refuse_valid,
    input logic [                                   3:0] refuse_stream,
    input logic [                                  15:0] refused_taken,
    input logic                                          beat_write,
    input logic [                                   3:0] beat_stream
);

  localparam int STREAMS = 16;
  localparam int DESTS = 32;
  // The RAM has one spare page per stream beyond the staging size.
  localparam int RAM_PAGES = STAGING_PAGES + STREAMS;
  localparam int OCC_W = $clog2(RAM_PAGES * 32 + 1);
  localparam int RAM_WORDS = RAM_PAGES * 32;
  localparam int MAX_PAYLOAD = 8940;

  // clocked keeps the first edge, which has no past, out of the checks that look back.
  logic clocked = 1'b0;
  always_ff @(posedge clk) begin
    clocked <= 1'b1;
  end

  logic cut_accept;
  assign cut_accept = s_cut_valid && s_cut_ready;

  // RESET
  reset_outputs :
  assert property (@(posedge clk) rst |-> m_xoff == 16'hffff && !s_link_tready && !s_cut_ready &&
                   !m_frag_valid && !m_data_valid && m_stream_ready == 16'h0 &&
                   m_dest_ready == 32'h0)
  else $error("bru_ingress_chk: XOFF low, ready or valid output high in reset");

  tready_high :
  assert property (@(posedge clk) !rst |-> s_link_tready)
  else $error("bru_ingress_chk: s_link_tready low outside reset");

  // CUT PORT
  cut_hold :
  assert property (@(posedge clk) disable iff (rst) s_cut_valid && !s_cut_ready |=> s_cut_valid &&
                   $stable(
      s_cut_stream
  ))
  else $error("bru_ingress_chk: s_cut_valid or s_cut_stream changed before s_cut_ready");

  // The stream is read through a register, so it must be on the port a cycle ahead of valid.
  cut_stream_ahead :
  assert property (@(posedge clk) disable iff (rst) s_cut_valid |-> s_cut_stream == $past(
      s_cut_stream
  ))
  else $error("bru_ingress_chk: s_cut_stream changed in the cycle s_cut_valid rose");

  cut_of_ready_stream :
  assert property (@(posedge clk) disable iff (rst) cut_accept |-> m_stream_ready[s_cut_stream])
  else $error("bru_ingress_chk: cut of stream %0d accepted while it is not ready", s_cut_stream);

  ready_low_after_cut :
  assert property (@(posedge clk) disable iff (rst) cut_accept |=> !m_stream_ready[$past(
      s_cut_stream
  )])
  else $error("bru_ingress_chk: stream ready stayed high after its cut");

  // ONE DESCRIPTOR PER CUT
  frag_after_cut :
  assert property (@(posedge clk) disable iff (rst) cut_accept |=> m_frag_valid)
  else $error("bru_ingress_chk: accepted cut without a descriptor in the next cycle");

  frag_only_after_cut :
  assert property (@(posedge clk) disable iff (rst) clocked && !$past(
      rst
  ) && m_frag_valid |-> $past(
      cut_accept
  ))
  else $error("bru_ingress_chk: descriptor without an accepted cut");

  frag_flags :
  assert property (@(posedge clk) disable iff (rst) m_frag_valid && (m_frag_trunc || m_frag_error) |->
                   m_frag_last)
  else $error("bru_ingress_chk: truncation or error flag on a fragment that is not last");

  frag_length :
  assert property (@(posedge clk) disable iff (rst) m_frag_valid |-> m_frag_length <= MAX_PAYLOAD)
  else $error("bru_ingress_chk: fragment length %0d above the largest payload", m_frag_length);

  // DATA PORT
  data_hold :
  assert property (@(posedge clk) disable iff (rst) m_data_valid && !m_data_ready |=> m_data_valid &&
                   $stable(
      m_data
  ) && $stable(
      m_data_last
  ))
  else $error("bru_ingress_chk: m_data_valid, m_data or m_data_last changed before m_data_ready");

  // Each descriptor announces ceil((shift + length) / 32) data words, the last one marked.
  int unsigned words_due[$];
  int unsigned words_seen;
  logic data_last_error;
  logic data_orphan_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      words_due.delete();
      words_seen <= 0;
      data_last_error <= 1'b0;
      data_orphan_error <= 1'b0;
    end else begin
      data_last_error   <= 1'b0;
      data_orphan_error <= 1'b0;
      if (m_data_valid && m_data_ready) begin
        if (words_due.size() == 0) begin
          data_orphan_error <= 1'b1;
        end else if (words_seen + 1 == words_due[0]) begin
          data_last_error <= !m_data_last;
          void'(words_due.pop_front());
          words_seen <= 0;
        end else begin
          data_last_error <= m_data_last;
          words_seen <= words_seen + 1;
        end
      end
      if (m_frag_valid && m_frag_length != 0) begin
        words_due.push_back((int'(m_frag_shift) + int'(m_frag_length) + 31) / 32);
      end
    end
  end

  data_word_count :
  assert property (@(posedge clk) disable iff (rst) !data_last_error)
  else $error("bru_ingress_chk: m_data_last does not match the descriptor's word count");

  data_after_descriptor :
  assert property (@(posedge clk) disable iff (rst) !data_orphan_error)
  else $error("bru_ingress_chk: data word without a descriptor");

  // READY VECTORS
  logic [DESTS-1:0] dest_ready_expected;
  always_comb begin
    dest_ready_expected = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (m_stream_ready[stream]) begin
        dest_ready_expected[m_stream_dest[stream*5+:5]] = 1'b1;
      end
    end
  end

  dest_ready_match :
  assert property (@(posedge clk) disable iff (rst) m_dest_ready == dest_ready_expected)
  else
    $error("bru_ingress_chk: m_dest_ready %h, streams give %h", m_dest_ready, dest_ready_expected);

  // OCCUPANCY
  int unsigned occupancy_total;
  always_comb begin
    occupancy_total = 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      occupancy_total += int'(occupancy_words[stream*OCC_W+:OCC_W]);
    end
  end

  occupancy_in_staging :
  assert property (@(posedge clk) disable iff (rst) occupancy_total <= RAM_WORDS)
  else
    $error("bru_ingress_chk: %0d staging words held, the RAM has %0d", occupancy_total, RAM_WORDS);

  // HELD STREAMS
  // Control counts a stream in the staging rule while this flag is high, so the flag must
  // cover every staged word and every write from the cycle after it is decided.
  logic [STREAMS-1:0] written_last;
  always_ff @(posedge clk) begin
    written_last <= '0;
    if (beat_write) written_last[beat_stream] <= 1'b1;
  end

  logic [STREAMS-1:0] occupied;
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      occupied[stream] = occupancy_words[stream*OCC_W+:OCC_W] != '0;
    end
  end

  held_covers_words :
  assert property (@(posedge clk) disable iff (rst) clocked |->
                   m_stream_held == (occupied | written_last))
  else
    $error(
        "bru_ingress_chk: held flags %h, staged words %h, writes of the last cycle %h",
        m_stream_held,
        occupied,
        written_last
    );

  held_reset :
  assert property (@(posedge clk) rst |=> m_stream_held == '0)
  else $error("bru_ingress_chk: a stream held right after reset");

  // EVENT QUEUE
  // The queue takes a refused event beside a close of another stream, so a stream with
  // refused events waiting must close nothing.
  close_not_behind_refused :
  assert property (@(posedge clk) disable iff (rst) close_valid |-> !refused_waiting[close_stream])
  else
    $error("bru_ingress_chk: stream %0d closes an event with refused events waiting", close_stream);

  refuse_reason :
  assert property (@(posedge clk) disable iff (rst) refuse_valid |->
                   !queue_room[refuse_stream] || refused_waiting[refuse_stream])
  else
    $error(
        "bru_ingress_chk: stream %0d refused an event with room and none waiting", refuse_stream
    );

  // The queue drops a refused run count a cycle after the event enters the head, so the
  // next refused event of that stream must not enter in the cycle after it.
  logic [STREAMS-1:0] taken_last;
  always_ff @(posedge clk) begin
    taken_last <= rst ? '0 : refused_taken;
  end

  refused_head_spacing :
  assert property (@(posedge clk) disable iff (rst) (refused_taken & taken_last) == '0)
  else $error("bru_ingress_chk: refused events enter a head in two cycles in a row");

  logic [STREAMS-1:0] closed_in_limit;
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      closed_in_limit[stream] = closed_count[stream*7+:7] <= 7'd65;
    end
  end

  closed_limit :
  assert property (@(posedge clk) disable iff (rst) &closed_in_limit)
  else $error("bru_ingress_chk: a stream holds more than 65 closed events");

  // OVERRUN EVENTS
  // An overrun names one cause and truncates its event in the same cycle.
  overrun_one_cause :
  assert property (@(posedge clk) disable iff (rst) !(m_err_quota_overrun && m_err_staging_full))
  else $error("bru_ingress_chk: quota overrun and staging full for one beat");

  overrun_truncates :
  assert property (@(posedge clk) disable iff (rst) (m_err_quota_overrun || m_err_staging_full) |->
                   m_stat_truncated)
  else $error("bru_ingress_chk: overrun event without a truncated event");

endmodule
