// Handshake, frame shape and reset rules of the ARP unit.
module bru_arp_chk #(
    parameter int NUM_DESTS = 32
) (
    input logic clk,
    input logic rst,
    input logic [3:0] s_arp_valid,
    input logic [3:0] s_arp_ready,
    input logic [4*512-1:0] s_arp_frame,
    input logic [4*7-1:0] s_arp_length,
    input logic [3:0] held_valid,
    input logic [3:0] held_reply,
    input logic [3:0] grant,
    input logic reply_room,
    input logic reply_in_frame,
    input logic reply_learn,
    input logic [3:0] m_ctl_tvalid,
    input logic [3:0] m_ctl_tready,
    input logic [4*64-1:0] m_ctl_tdata,
    input logic [4*8-1:0] m_ctl_tkeep,
    input logic [3:0] m_ctl_tlast,
    input logic m_mac_update_valid,
    input logic [4:0] m_mac_update_dest,
    input logic [NUM_DESTS-1:0] m_dest_resolved,
    input logic m_stat_request,
    input logic m_stat_reply,
    input logic m_stat_answered,
    input logic m_stat_limited,
    input logic m_err_arp_fail,
    input logic [4:0] m_err_arp_fail_dest,
    input logic [3:0] request_valid,
    input logic [3:0] request_busy,
    input logic [3:0] answer_valid,
    input logic [3:0] answer_busy
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> s_arp_ready == 4'd0 && m_ctl_tvalid == 4'd0 &&
                   !m_mac_update_valid && m_dest_resolved == '0 && !m_stat_request &&
                   !m_stat_reply && !m_stat_answered && !m_stat_limited && !m_err_arp_fail);

  // PULSES
  a_update_dest :
  assert property (@(posedge clk) disable iff (rst)
    m_mac_update_valid |-> m_mac_update_dest < NUM_DESTS);

  a_fail_dest :
  assert property (@(posedge clk) disable iff (rst)
    m_err_arp_fail |-> m_err_arp_fail_dest < NUM_DESTS);

  // SENDER SLOTS
  // A slot is loaded only while empty, so no request or answer is overwritten.
  a_request_slot_free :
  assert property (@(posedge clk) disable iff (rst) (request_valid & request_busy) == 4'd0);

  a_answer_slot_free :
  assert property (@(posedge clk) disable iff (rst) (answer_valid & answer_busy) == 4'd0);

  a_one_request :
  assert property (@(posedge clk) disable iff (rst) $onehot0(request_valid));

  a_answer_outcome :
  assert property (@(posedge clk) disable iff (rst) !(m_stat_answered && m_stat_limited));

  // REPLY HAND-OFF
  // A reply enters only with room in the table and none ahead of it in the frame stage, so one
  // reply at a time is on its way to a reply slot.
  a_reply_granted_with_room :
  assert property (@(posedge clk) disable iff (rst)
    (grant & held_reply) != 4'd0 |-> reply_room && !reply_in_frame);

  a_reply_learn_with_room :
  assert property (@(posedge clk) disable iff (rst) reply_learn |=> !reply_room);

  for (genvar port = 0; port < 4; port++) begin : port_checks
    logic [2:0] wait_count;
    logic [3:0] beat_count;

    always_ff @(posedge clk) begin
      if (rst || !s_arp_valid[port] || s_arp_ready[port] ||
          (held_valid[port] && held_reply[port]))
        wait_count <= '0;
      else wait_count <= wait_count + 3'd1;
      if (rst) beat_count <= '0;
      else if (m_ctl_tvalid[port] && m_ctl_tready[port])
        beat_count <= m_ctl_tlast[port] ? 4'd0 : beat_count + 4'd1;
    end

    // the parser holds its frame until it is taken
    a_intake_hold :
    assert property (@(posedge clk) disable iff (rst)
      s_arp_valid[port] && !s_arp_ready[port] |=> s_arp_valid[port] &&
        $stable(s_arp_frame[512*port+:512]) && $stable(s_arp_length[7*port+:7]));

    // a received frame is taken within four cycles unless the port's held reply waits for room
    a_intake_wait :
    assert property (@(posedge clk) disable iff (rst) wait_count < 3'd4);

    // CONTROL FRAMES
    a_ctl_hold :
    assert property (@(posedge clk) disable iff (rst)
      m_ctl_tvalid[port] && !m_ctl_tready[port] |=> m_ctl_tvalid[port] &&
        $stable(m_ctl_tdata[64*port+:64]) && $stable(m_ctl_tkeep[8*port+:8]) &&
        $stable(m_ctl_tlast[port]));

    // every frame is eight beats of 60 bytes
    a_ctl_shape :
    assert property (@(posedge clk) disable iff (rst)
      m_ctl_tvalid[port] |-> (m_ctl_tlast[port] == (beat_count == 4'd7)) &&
        (m_ctl_tkeep[8*port+:8] == (m_ctl_tlast[port] ? 8'h0f : 8'hff)));
  end

endmodule
