// Handshake, wire continuity, arm and credit rules of the packet builder.
module bru_pkt_builder_chk #(
    parameter int NUM_DESTS = 32
) (
    input logic                   clk,
    input logic                   rst,
    // queue inputs
    input logic                   s_new_data_valid,
    input logic                   s_new_data_ready,
    input logic                   s_new_data_last,
    input logic                   s_new_desc_valid,
    input logic                   s_new_desc_ready,
    input logic [          255:0] s_new_desc,
    input logic                   s_retx_desc_ready,
    input logic                   s_retx_data_valid,
    input logic                   s_retx_data_ready,
    input logic                   s_retx_data_last,
    input logic                   s_ctl_tready,
    // MAC output
    input logic                   m_mac_tx_tvalid,
    input logic                   m_mac_tx_tready,
    input logic [           63:0] m_mac_tx_tdata,
    input logic [            7:0] m_mac_tx_tkeep,
    input logic                   m_mac_tx_tlast,
    // pulses and arms
    input logic                   m_queue_credit_valid,
    input logic [            8:0] m_queue_credit_words,
    input logic                   m_arm_valid,
    input logic                   m_arm_ready,
    input logic [           13:0] m_arm_slot,
    input logic [            4:0] m_arm_dest,
    input logic [           13:0] m_arm_pos,
    input logic [            7:0] m_arm_epoch,
    input logic [            3:0] m_arm_retries,
    input logic                   m_read_drop_valid,
    input logic                   m_retx_sent_valid,
    input logic                   m_stat_frame,
    input logic                   m_stat_retx,
    // internal
    input logic                   new_desc_pop,
    input logic                   new_word_pop,
    input logic                   retx_words_last,
    input logic                   drain_pop,
    input logic                   retx_words_open,
    input logic                   drain_active,
    input logic                   drain_start,
    input logic                   discard_drop_pending,
    input logic                   skip_start,
    input logic                   skip_active,
    input logic                   skip_pop,
    input logic                   new_words_open,
    input logic                   job_start,
    input logic                   job_discard,
    input logic                   job_active,
    input logic                   job_data,
    input logic                   job_retx,
    input logic                   job_retx_next,
    input logic                   beat_push,
    input logic                   data_ready,
    input logic                   slice_ready,
    input logic                   slice_out_data,
    input logic [  NUM_DESTS-1:0] m_dest_queued,
    input logic [            4:0] job_dest_next,
    input logic [            4:0] slice_out_dest,
    // frame choice
    input logic                   choice_issue,
    input logic                   choice_issue_retx,
    input logic                   choice_withdraw,
    input logic                   choice_launch,
    input logic                   choice_valid,
    input logic                   choice_lookup,
    input logic                   choice_ready,
    input logic                   choice_retx,
    input logic                   choice_sums_valid,
    input logic                   choice_new_head_chosen,
    input logic [            4:0] issue_dest,
    input logic [            4:0] choice_dest,
    input logic                   insert_valid,
    input logic [            4:0] insert_dest,
    input logic [NUM_DESTS*3-1:0] dest_state,
    input logic                   job_take,
    input logic                   retx_desc_valid,
    input logic                   retx_credit,
    input logic                   charge_valid
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |->
    !m_mac_tx_tvalid && !m_arm_valid && !m_queue_credit_valid && !m_read_drop_valid &&
    !m_retx_sent_valid && !m_stat_frame && !m_stat_retx)
  else $error("bru_pkt_builder_chk: valid output high in reset");

  a_not_ready_in_reset :
  assert property (@(posedge clk) rst |->
    !s_new_data_ready && !s_new_desc_ready && !s_retx_desc_ready && !s_retx_data_ready &&
    !s_ctl_tready)
  else $error("bru_pkt_builder_chk: ready output high in reset");

  // MAC STREAM
  a_tx_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_mac_tx_tvalid && !m_mac_tx_tready |=> m_mac_tx_tvalid && $stable(
      m_mac_tx_tdata
  ) && $stable(
      m_mac_tx_tkeep
  ) && $stable(
      m_mac_tx_tlast
  ))
  else $error("bru_pkt_builder_chk: MAC beat changed or dropped before tready");

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst)
    m_mac_tx_tvalid && !m_mac_tx_tlast |-> m_mac_tx_tkeep == 8'hFF)
  else $error("bru_pkt_builder_chk: partial tkeep %h before tlast", m_mac_tx_tkeep);

  a_keep_packed :
  assert property (@(posedge clk) disable iff (rst)
    m_mac_tx_tvalid && m_mac_tx_tlast |-> m_mac_tx_tkeep != 8'h00 &&
      ((m_mac_tx_tkeep + 8'd1) & m_mac_tx_tkeep) == 8'h00)
  else $error("bru_pkt_builder_chk: tkeep %h on tlast not packed from lane 0", m_mac_tx_tkeep);

  // WIRE CONTINUITY
  // Inside a frame the output may idle only after the engine waited for a beat, and the
  // engine may wait on a data frame only when the retransmit queue had no word to give. The
  // new-frame queue holds every frame whole, so it never makes the engine wait.
  logic in_frame;
  always_ff @(posedge clk) begin
    if (rst) in_frame <= 1'b0;
    else if (m_mac_tx_tvalid && m_mac_tx_tready) in_frame <= !m_mac_tx_tlast;
  end

  logic engine_stall;
  assign engine_stall = job_active && !beat_push;

  a_no_idle_in_frame :
  assert property (@(posedge clk) disable iff (rst) in_frame && !m_mac_tx_tvalid |-> $past(
      engine_stall
  ))
  else $error("bru_pkt_builder_chk: idle beat inside a frame without a source stall");

  a_data_stall_source :
  assert property (@(posedge clk) disable iff (rst)
    job_active && job_data && !data_ready && slice_ready |-> job_retx && !$past(
      s_retx_data_valid
  ))
  else $error("bru_pkt_builder_chk: data frame waited for a word the queue held");

  // ARMS
  // Every data frame is armed before it starts, and at most one arm runs ahead.
  int unsigned arms;
  int unsigned data_starts;
  int unsigned data_sent;

  always_ff @(posedge clk) begin
    if (rst) begin
      arms <= 0;
      data_starts <= 0;
      data_sent <= 0;
    end else begin
      arms <= arms + ((m_arm_valid && m_arm_ready) ? 1 : 0);
      data_starts <= data_starts + ((job_start && !job_discard) ? 1 : 0);
      data_sent <= data_sent + ((m_mac_tx_tvalid && m_mac_tx_tready && m_mac_tx_tlast &&
          slice_out_data) ? 1 : 0);
    end
  end

  a_arm_before_start :
  assert property (@(posedge clk) disable iff (rst)
    job_start && !job_discard |-> arms == data_starts + 1)
  else
    $error(
        "bru_pkt_builder_chk: data frame started with %0d arms for %0d starts", arms, data_starts
    );

  a_arm_ahead :
  assert property (@(posedge clk) disable iff (rst) arms >= data_starts && arms <= data_starts + 1)
  else $error("bru_pkt_builder_chk: %0d arms for %0d data starts", arms, data_starts);

  a_sent_after_start :
  assert property (@(posedge clk) disable iff (rst)
    data_sent <= data_starts && data_starts <= data_sent + 2)
  else $error("bru_pkt_builder_chk: %0d data frames sent for %0d starts", data_sent, data_starts);

  a_stat_per_frame :
  assert property (@(posedge clk) disable iff (rst)
    m_mac_tx_tvalid && m_mac_tx_tready && m_mac_tx_tlast && slice_out_data |=> m_stat_frame)
  else $error("bru_pkt_builder_chk: data frame left without a frame pulse");

  a_arm_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_arm_valid && !m_arm_ready |=> m_arm_valid && $stable(
      {m_arm_slot, m_arm_dest, m_arm_pos, m_arm_epoch, m_arm_retries}
  ))
  else $error("bru_pkt_builder_chk: arm changed or dropped before ready");

  // QUEUED FRAMES
  // A data frame counts for its destination while it starts and while its beats leave.
  a_queued_at_start :
  assert property (@(posedge clk) disable iff (rst)
    job_start && !job_discard |-> m_dest_queued[job_dest_next])
  else
    $error("bru_pkt_builder_chk: frame of destination %0d started while not queued", job_dest_next);

  a_queued_on_wire :
  assert property (@(posedge clk) disable iff (rst)
    m_mac_tx_tvalid && slice_out_data |-> m_dest_queued[slice_out_dest])
  else $error("bru_pkt_builder_chk: beat of destination %0d sent while not queued", slice_out_dest);

  // QUEUE CREDITS
  // Whenever every new frame taken has been credited, the credited words equal the payload
  // words taken plus one word per descriptor.
  longint unsigned descs_taken;
  longint unsigned words_taken;
  longint unsigned credits;
  longint unsigned credit_words;

  always_ff @(posedge clk) begin
    if (rst) begin
      descs_taken <= 0;
      words_taken <= 0;
      credits <= 0;
      credit_words <= 0;
    end else begin
      descs_taken <= descs_taken + (new_desc_pop ? 1 : 0);
      words_taken <= words_taken + (new_word_pop ? 1 : 0);
      credits <= credits + (m_queue_credit_valid ? 1 : 0);
      credit_words <= credit_words + (m_queue_credit_valid ? m_queue_credit_words : 0);
    end
  end

  a_credit_after_take :
  assert property (@(posedge clk) disable iff (rst) credits <= descs_taken)
  else $error("bru_pkt_builder_chk: %0d credits for %0d frames taken", credits, descs_taken);

  a_credit_words :
  assert property (@(posedge clk) disable iff (rst)
    credits == descs_taken |-> credit_words == words_taken + descs_taken)
  else
    $error(
        "bru_pkt_builder_chk: %0d words credited for %0d taken in %0d frames",
        credit_words,
        words_taken + descs_taken,
        descs_taken
    );

  // QUEUE INPUT RULES
  // The new-frame queue takes a frame's words, then its descriptor, with last on the final
  // word. The retransmit queue marks the final word of each frame in the same way.
  int unsigned words_in;
  logic last_in;
  always_ff @(posedge clk) begin
    if (rst) begin
      words_in <= 0;
      last_in  <= 1'b0;
    end else if (s_new_desc_valid && s_new_desc_ready) begin
      words_in <= 0;
      last_in  <= 1'b0;
    end else if (s_new_data_valid && s_new_data_ready) begin
      words_in <= words_in + 1;
      last_in  <= s_new_data_last;
    end
  end

  a_new_words_before_desc :
  assert property (@(posedge clk) disable iff (rst)
    s_new_desc_valid && s_new_desc_ready |->
      words_in == (int'(s_new_desc[77:64]) + 31) / 32 && (words_in == 0 || last_in))
  else
    $error(
        "bru_pkt_builder_chk: descriptor after %0d words for %0d bytes", words_in, s_new_desc[77:64]
    );

  a_new_no_word_after_last :
  assert property (@(posedge clk) disable iff (rst)
    s_new_data_valid && s_new_data_ready |-> !last_in)
  else $error("bru_pkt_builder_chk: word after last before the descriptor");

  // FRAME CHOICE
  // A new frame is popped from its queue only when it is launched, and it is the frame chosen.
  // Until then it may be withdrawn, only for a retransmission with share credit and only once
  // its sums are in, and that retransmission is issued in the next cycle.
  a_withdraw_new_only :
  assert property (@(posedge clk) disable iff (rst)
    choice_withdraw |-> choice_valid && choice_ready && !choice_retx && !choice_launch)
  else $error("bru_pkt_builder_chk: withdrawn choice was not a waiting new frame");

  a_withdraw_for_credit :
  assert property (@(posedge clk) disable iff (rst)
    choice_withdraw |-> retx_desc_valid && retx_credit)
  else $error("bru_pkt_builder_chk: new frame withdrawn without a retransmission with credit");

  a_withdraw_then_retx :
  assert property (@(posedge clk) disable iff (rst)
    choice_withdraw |=> choice_issue && choice_issue_retx)
  else $error("bru_pkt_builder_chk: no retransmission issued after a withdraw");

  a_new_pop_at_launch :
  assert property (@(posedge clk) disable iff (rst)
    new_desc_pop |-> choice_launch && !choice_retx && choice_new_head_chosen)
  else $error("bru_pkt_builder_chk: new descriptor popped other than the one launched");

  a_sums_for_choice :
  assert property (@(posedge clk) disable iff (rst)
    (choice_lookup || choice_sums_valid) |-> choice_valid && !choice_ready)
  else $error("bru_pkt_builder_chk: header lookup or sum outside its own choice");

  a_charge_retx_issue :
  assert property (@(posedge clk) disable iff (rst)
    charge_valid |-> choice_issue && choice_issue_retx)
  else $error("bru_pkt_builder_chk: share charged without a retransmission issued");

  // FRAMES OF AN ENDED SESSION
  // A frame whose destination is DRAINING or DISABLED at its issue or at its launch reaches the
  // engine as a discard. The states are decoded here with the codes of the specification.
  localparam int STATE_W = 3;
  localparam logic [STATE_W-1:0] STATE_DISABLED = 3'd0;
  localparam logic [STATE_W-1:0] STATE_DRAINING = 3'd5;

  function automatic logic [STATE_W-1:0] state_of(logic [4:0] dest);
    return dest_state[STATE_W*dest+:STATE_W];
  endfunction

  function automatic logic disabled(logic [4:0] dest);
    return state_of(dest) == STATE_DISABLED;
  endfunction

  function automatic logic ended(logic [4:0] dest);
    return disabled(dest) || state_of(dest) == STATE_DRAINING;
  endfunction

  logic ended_at_issue;
  logic ended_by_launch;

  always_ff @(posedge clk) begin
    if (choice_issue) ended_at_issue <= ended(issue_dest);
    if (choice_launch) ended_by_launch <= ended_at_issue || ended(choice_dest);
  end

  a_ended_discarded :
  assert property (@(posedge clk) disable iff (rst) job_take && ended_by_launch |-> job_discard)
  else $error("bru_pkt_builder_chk: frame sent whose destination was DRAINING or DISABLED");

  // Every frame in the builder holds a slot reference, and the window tracker keeps a
  // destination DRAINING while it holds a slot, so a waiting frame never sees DISABLED.
  logic issue_disabled;
  logic choice_disabled;
  logic insert_disabled;

  assign issue_disabled  = choice_issue && disabled(issue_dest);
  assign choice_disabled = choice_valid && disabled(choice_dest);
  assign insert_disabled = insert_valid && disabled(insert_dest);

  a_waiting_dest_not_disabled :
  assert property (@(posedge clk) disable iff (rst)
    !issue_disabled && !choice_disabled && !insert_disabled)
  else $error("bru_pkt_builder_chk: destination DISABLED while one of its frames waits");

  // DISCARD DRAIN
  // Drained words follow those of the retransmission in progress, and the next
  // retransmission starts only once they are gone. A discard's drop waits at most one cycle.
  a_drain_before_retx :
  assert property (@(posedge clk) disable iff (rst) job_start && job_retx_next |-> !drain_active)
  else $error("bru_pkt_builder_chk: retransmission started during a drain");

  a_drain_after_retx_words :
  assert property (@(posedge clk) disable iff (rst) drain_pop |-> !retx_words_open)
  else $error("bru_pkt_builder_chk: drain took a word of the retransmission in progress");

  a_drain_retx_only :
  assert property (@(posedge clk) disable iff (rst) drain_start |-> job_discard && job_retx_next)
  else $error("bru_pkt_builder_chk: new frame sent to the retransmit drain");

  // NEW-FRAME SKIP
  // A discarded new frame's words are taken after those of the new frame in progress, and no
  // new frame starts before they are gone.
  a_skip_new_only :
  assert property (@(posedge clk) disable iff (rst) skip_start |-> job_discard && !job_retx_next)
  else $error("bru_pkt_builder_chk: retransmission taken as a skipped new frame");

  a_skip_after_new_words :
  assert property (@(posedge clk) disable iff (rst) (skip_start || skip_pop) |-> !new_words_open)
  else $error("bru_pkt_builder_chk: skip took a word of the new frame in progress");

  a_no_new_start_in_skip :
  assert property (@(posedge clk) disable iff (rst) job_start && !job_retx_next |-> !skip_active)
  else $error("bru_pkt_builder_chk: new frame started while a skipped frame had words left");

  a_discard_drop_bound :
  assert property (@(posedge clk) disable iff (rst)
    discard_drop_pending ##1 discard_drop_pending |=> !discard_drop_pending)
  else $error("bru_pkt_builder_chk: discard drop waited more than one cycle");

  a_retx_last :
  assert property (@(posedge clk) disable iff (rst)
    s_retx_data_valid && s_retx_data_ready && !drain_pop |-> s_retx_data_last == retx_words_last)
  else $error("bru_pkt_builder_chk: retransmit last flag off the descriptor length");

endmodule
