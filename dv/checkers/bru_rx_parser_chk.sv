// Handshake and queue rules of the receive parser.
module bru_rx_parser_chk (
    input logic clk,
    input logic rst,
    input logic s_mac_rx_tready,
    input logic m_ack_valid,
    input logic m_ack_ready,
    input logic [172:0] ack_fifo_data,
    input logic m_arp_valid,
    input logic m_arp_ready,
    input logic [511:0] m_arp_frame,
    input logic [6:0] m_arp_length,
    input logic arp_load,
    input logic m_stat_ack,
    input logic m_stat_ack_dropped,
    input logic m_stat_junk,
    input logic m_stat_bad_checksum,
    input logic m_stat_filtered
);

  // TREADY never waits on the transmit or memory paths
  a_tready_high :
  assert property (@(posedge clk) disable iff (rst) s_mac_rx_tready);

  a_tready_low_in_reset :
  assert property (@(posedge clk) rst |-> !s_mac_rx_tready);

  // ACK OUTPUT
  a_ack_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_ack_valid && !m_ack_ready |=> m_ack_valid && $stable(
      ack_fifo_data
  ));

  // ARP HAND-OFF
  // The held frame stays until the ARP unit takes it, and a new one is loaded only into a free
  // or departing hand-off, so a frame that finds it full is dropped, never written over it.
  a_arp_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_arp_valid && !m_arp_ready |=> m_arp_valid && $stable(
      m_arp_frame
  ) && $stable(
      m_arp_length
  ));

  a_arp_load_free :
  assert property (@(posedge clk) disable iff (rst) arp_load |-> !m_arp_valid || m_arp_ready);

  // one outcome per frame
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {m_stat_ack, m_stat_ack_dropped, m_stat_junk, m_stat_bad_checksum, m_stat_filtered}
  ));

  // no valid output and no event in any reset cycle, the first one included
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_ack_valid && !m_arp_valid && !m_stat_ack &&
                   !m_stat_ack_dropped && !m_stat_junk && !m_stat_bad_checksum && !m_stat_filtered);

endmodule
