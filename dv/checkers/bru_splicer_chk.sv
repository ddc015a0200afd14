// Handshake, frame and slot assertions for bru_splicer.
module bru_splicer_chk (
    input logic          clk,
    input logic          rst,
    input logic [   3:0] s_cut_valid,
    input logic [   3:0] s_cut_ready,
    input logic [  19:0] s_cut_dest,
    input logic [   3:0] m_cut_done_valid,
    input logic          m_cut_done_ok,
    input logic [  13:0] m_cut_done_length,
    input logic [   3:0] m_link_cut_valid,
    input logic [   3:0] m_link_cut_ready,
    input logic [   3:0] m_link_cut_stream,
    input logic [   3:0] s_link_data_valid,
    input logic [   3:0] s_link_data_ready,
    input logic [1023:0] s_link_data,
    input logic [   3:0] s_link_data_last,
    input logic          m_alloc_valid,
    input logic          m_alloc_ready,
    input logic [   4:0] m_alloc_dest,
    input logic          s_alloc_rsp_valid,
    input logic          s_alloc_rsp_ok,
    input logic [  13:0] s_alloc_rsp_slot,
    input logic          m_alloc_cancel_valid,
    input logic [  13:0] m_alloc_cancel_slot,
    input logic          m_reserve_valid,
    input logic          m_reserve_ready,
    input logic [   4:0] m_reserve_dest,
    input logic          m_record_valid,
    input logic          m_record_ready,
    input logic [   4:0] m_record_dest,
    input logic [  31:0] m_record_seq,
    input logic [  13:0] m_record_slot,
    input logic [  13:0] m_record_length,
    input logic          m_frame_data_valid,
    input logic          m_frame_data_ready,
    input logic [ 255:0] m_frame_data,
    input logic          m_frame_data_last,
    input logic          m_frame_desc_valid,
    input logic          m_frame_desc_ready,
    input logic [ 255:0] m_frame_desc,
    input logic [   1:0] m_frame_port,
    // credit-guarded queue pushes inside the unit
    input logic          alloc_context_push,
    input logic          alloc_context_room,
    input logic          alloc_response_push,
    input logic          alloc_response_room,
    input logic          reserve_context_push,
    input logic          reserve_context_room,
    input logic          reserve_response_push,
    input logic          reserve_response_room,
    input logic [   3:0] frag_push,
    input logic [   3:0] frag_room,
    input logic          layout_push,
    input logic          layout_room,
    input logic          word_push,
    input logic          word_room,
    input logic          sum_push,
    input logic          sum_room,
    input logic          meta_push,
    input logic          meta_room,
    input logic          flush,
    input logic          arriving,
    input logic          arriving_first,
    // stream state read for a starting frame
    input logic          tag_valid,
    input logic          tag_first,
    input logic [  31:0] tag_stored_offset
);

  localparam int PORTS = 4;
  localparam int LINKS = 4;
  localparam int SLOTS = 16384;
  localparam int WORD_BYTES = 32;
  localparam int LENGTH_LSB = 64;
  localparam int LENGTH_W = 14;
  // Slots held between an allocation and its record or cancel: four in reservation, two cut,
  // eight frames in the data path and one in the output register.
  localparam int SLOTS_HELD_MAX = 15;

  // RESET
  outputs_idle_in_reset :
  assert property (@(posedge clk) rst |-> s_cut_ready == 0 && s_link_data_ready == 0 &&
      m_cut_done_valid == 0 && m_link_cut_valid == 0 && !m_alloc_valid && !m_alloc_cancel_valid &&
      !m_reserve_valid && !m_record_valid && !m_frame_data_valid && !m_frame_desc_valid)
  else $error("bru_splicer_chk: a valid or ready output is high in reset");

  // LINK CUT STREAM
  // Every ingress reads the stream through a register, so it holds while a cut is offered.
  link_cut_stream_ahead :
  assert property (@(posedge clk) disable iff (rst) m_link_cut_valid != 0 |-> $stable(
      m_link_cut_stream
  ))
  else $error("bru_splicer_chk: m_link_cut_stream changed while a cut was offered");

  // HANDSHAKES HOLD
  alloc_hold :
  assert property (@(posedge clk) disable iff (rst) m_alloc_valid && !m_alloc_ready |=>
      m_alloc_valid && $stable(
      m_alloc_dest
  ))
  else $error("bru_splicer_chk: slot request dropped or changed before ready");

  reserve_hold :
  assert property (@(posedge clk) disable iff (rst) m_reserve_valid && !m_reserve_ready |=>
      m_reserve_valid && $stable(
      m_reserve_dest
  ))
  else $error("bru_splicer_chk: sequence request dropped or changed before ready");

  record_hold :
  assert property (@(posedge clk) disable iff (rst) m_record_valid && !m_record_ready |=>
      m_record_valid && $stable(
      {m_record_dest, m_record_seq, m_record_slot, m_record_length}
  ))
  else $error("bru_splicer_chk: record dropped or changed before ready");

  data_hold :
  assert property (@(posedge clk) disable iff (rst) m_frame_data_valid && !m_frame_data_ready |=>
      m_frame_data_valid && $stable(
      {m_frame_data_last, m_frame_data}
  ))
  else $error("bru_splicer_chk: payload word dropped or changed before ready");

  desc_hold :
  assert property (@(posedge clk) disable iff (rst) m_frame_desc_valid && !m_frame_desc_ready |=>
      m_frame_desc_valid && $stable(
      m_frame_desc
  ))
  else $error("bru_splicer_chk: descriptor dropped or changed before ready");

  link_cut_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_link_cut_valid))
  else $error("bru_splicer_chk: cut offered to two links at once");

  genvar link;
  generate
    for (link = 0; link < LINKS; link++) begin : link_checks
      link_cut_hold :
      assert property (@(posedge clk) disable iff (rst)
          m_link_cut_valid[link] && !m_link_cut_ready[link] |=>
          m_link_cut_valid[link] && $stable(
          m_link_cut_stream
      ))
      else $error("bru_splicer_chk: link %0d cut dropped or changed before ready", link);

      // The ingress side holds its words too; a failure here is the environment's.
      link_data_hold :
      assert property (@(posedge clk) disable iff (rst)
          s_link_data_valid[link] && !s_link_data_ready[link] |=>
          s_link_data_valid[link] && $stable(
          {s_link_data_last[link], s_link_data[link*256+:256]}
      ))
      else $error("bru_splicer_chk: link %0d data changed before ready", link);
    end
  endgenerate

  // CUT RESULTS
  // Every accepted request gets exactly one result on its port's bit.
  int outstanding[PORTS];

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst) begin
        outstanding[port] <= 0;
      end else begin
        outstanding[port] <= outstanding[port] + int'(s_cut_valid[port] && s_cut_ready[port]) -
            int'(m_cut_done_valid[port]);
      end
    end
  end

  done_one_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_cut_done_valid))
  else $error("bru_splicer_chk: cut results on two ports in one cycle");

  generate
    for (genvar port = 0; port < PORTS; port++) begin : port_checks
      done_after_request :
      assert property (@(posedge clk) disable iff (rst)
          m_cut_done_valid[port] |-> outstanding[port] > 0)
      else $error("bru_splicer_chk: port %0d result without an accepted request", port);

      request_hold :
      assert property (@(posedge clk) disable iff (rst)
          s_cut_valid[port] && !s_cut_ready[port] |=>
          s_cut_valid[port] && $stable(
          s_cut_dest[port*5+:5]
      ))
      else $error("bru_splicer_chk: port %0d request changed before ready", port);
    end
  endgenerate

  refusal_empty :
  assert property (@(posedge clk) disable iff (rst)
      m_cut_done_valid != 0 && !m_cut_done_ok |-> m_cut_done_length == 0)
  else $error("bru_splicer_chk: refusal with a nonzero length");

  // FRAME SEQUENCE
  // Payload words of a frame, then its descriptor; nothing between the last word and the
  // descriptor, and the port held from the first word to the descriptor.
  logic       in_frame;
  logic       after_last;
  int         words_seen;
  logic [1:0] frame_port;
  logic       data_fire;
  logic       desc_fire;
  int         desc_length;
  int         desc_words;

  assign data_fire   = m_frame_data_valid && m_frame_data_ready;
  assign desc_fire   = m_frame_desc_valid && m_frame_desc_ready;
  assign desc_length = int'(m_frame_desc[LENGTH_LSB+:LENGTH_W]);
  assign desc_words  = (desc_length + WORD_BYTES - 1) / WORD_BYTES;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame   <= 1'b0;
      after_last <= 1'b0;
      words_seen <= 0;
    end else if (desc_fire) begin
      in_frame   <= 1'b0;
      after_last <= 1'b0;
      words_seen <= 0;
    end else if (data_fire) begin
      if (!in_frame) begin
        frame_port <= m_frame_port;
      end
      in_frame   <= 1'b1;
      after_last <= m_frame_data_last;
      words_seen <= words_seen + 1;
    end
  end

  no_word_after_last :
  assert property (@(posedge clk) disable iff (rst) after_last |-> !m_frame_data_valid)
  else $error("bru_splicer_chk: payload word between the last word and the descriptor");

  desc_after_last_word :
  assert property (@(posedge clk) disable iff (rst) m_frame_desc_valid |-> !in_frame || after_last)
  else $error("bru_splicer_chk: descriptor before the frame's last payload word");

  desc_word_count :
  assert property (@(posedge clk) disable iff (rst) desc_fire |-> words_seen == desc_words)
  else $error("bru_splicer_chk: %0d payload words for a %0d-byte frame", words_seen, desc_length);

  port_held :
  assert property (@(posedge clk) disable iff (rst) in_frame |-> m_frame_port == frame_port)
  else $error("bru_splicer_chk: frame port changed inside a frame");

  no_desc_and_word :
  assert property (@(posedge clk) disable iff (rst) !(m_frame_desc_valid && m_frame_data_valid))
  else $error("bru_splicer_chk: payload word and descriptor offered together");

  // SLOTS
  // Every slot granted is either recorded with its frame or cancelled, once.
  bit slot_held  [SLOTS];
  int slots_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_held  <= '{default: 1'b0};
      slots_held <= 0;
    end else begin
      if (s_alloc_rsp_valid && s_alloc_rsp_ok) begin
        if (slot_held[s_alloc_rsp_slot]) begin
          $error("bru_splicer_chk: slot %0d granted while held", s_alloc_rsp_slot);
        end
        slot_held[s_alloc_rsp_slot] <= 1'b1;
      end
      if (m_record_valid && m_record_ready) begin
        if (!slot_held[m_record_slot]) begin
          $error("bru_splicer_chk: record of slot %0d that is not held", m_record_slot);
        end
        slot_held[m_record_slot] <= 1'b0;
      end
      if (m_alloc_cancel_valid) begin
        if (!slot_held[m_alloc_cancel_slot]) begin
          $error("bru_splicer_chk: cancel of slot %0d that is not held", m_alloc_cancel_slot);
        end
        slot_held[m_alloc_cancel_slot] <= 1'b0;
      end
      slots_held <= slots_held + int'(s_alloc_rsp_valid && s_alloc_rsp_ok) -
          int'(m_record_valid && m_record_ready) - int'(m_alloc_cancel_valid);
    end
  end

  slots_bounded :
  assert property (@(posedge clk) disable iff (rst) slots_held <= SLOTS_HELD_MAX)
  else $error("bru_splicer_chk: %0d slots held, a slot has leaked", slots_held);

  no_cancel_and_record_same_slot :
  assert property (@(posedge clk) disable iff (rst)
      !(m_alloc_cancel_valid && m_record_valid && m_record_ready &&
        m_alloc_cancel_slot == m_record_slot))
  else $error("bru_splicer_chk: slot recorded and cancelled together");

  // QUEUE ROOM
  // These queues take pulses or have no back-pressure path; credits must keep them from full.
  room_alloc_context :
  assert property (@(posedge clk) disable iff (rst) alloc_context_push |-> alloc_context_room)
  else $error("bru_splicer_chk: slot request context queue full");

  room_alloc_response :
  assert property (@(posedge clk) disable iff (rst) alloc_response_push |-> alloc_response_room)
  else $error("bru_splicer_chk: slot response queue full");

  room_reserve_context :
  assert property (@(posedge clk) disable iff (rst) reserve_context_push |-> reserve_context_room)
  else $error("bru_splicer_chk: sequence request context queue full");

  room_reserve_response :
  assert property (@(posedge clk) disable iff (rst) reserve_response_push |-> reserve_response_room)
  else $error("bru_splicer_chk: sequence response queue full");

  room_frag :
  assert property (@(posedge clk) disable iff (rst) (frag_push & ~frag_room) == 0)
  else $error("bru_splicer_chk: fragment descriptor queue full");

  room_layout :
  assert property (@(posedge clk) disable iff (rst) layout_push |-> layout_room)
  else $error("bru_splicer_chk: layout queue full");

  room_word :
  assert property (@(posedge clk) disable iff (rst) word_push |-> word_room)
  else $error("bru_splicer_chk: payload word queue full");

  room_sum :
  assert property (@(posedge clk) disable iff (rst) sum_push |-> sum_room)
  else $error("bru_splicer_chk: payload sum queue full");

  room_meta :
  assert property (@(posedge clk) disable iff (rst) meta_push |-> meta_room)
  else $error("bru_splicer_chk: metadata queue full");

  // REALIGNMENT
  flush_meets_first_word :
  assert property (@(posedge clk) disable iff (rst) flush && arriving |-> arriving_first)
  else $error("bru_splicer_chk: a middle word arrived while the last word was flushed");

  // STREAM STATE
  // The offset of a first fragment is forced to zero; the stored offset must agree, or the
  // ingress closed an event without a last fragment.
  first_offset_stored_zero :
  assert property (@(posedge clk) disable iff (rst) tag_valid && tag_first |->
      tag_stored_offset == 0)
  else $error("bru_splicer_chk: first fragment of a stream whose last event had no last fragment");

endmodule
