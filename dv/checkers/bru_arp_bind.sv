// Binds the ARP checker into every bru_arp.
bind bru_arp bru_arp_chk #(
    .NUM_DESTS(NUM_DESTS)
) arp_chk (
    .clk                (clk),
    .rst                (rst),
    .s_arp_valid        (s_arp_valid),
    .s_arp_ready        (s_arp_ready),
    .m_ctl_tvalid       (m_ctl_tvalid),
    .m_ctl_tready       (m_ctl_tready),
    .m_ctl_tdata        (m_ctl_tdata),
    .m_ctl_tkeep        (m_ctl_tkeep),
    .m_ctl_tlast        (m_ctl_tlast),
    .m_mac_update_valid (m_mac_update_valid),
    .m_mac_update_dest  (m_mac_update_dest),
    .m_dest_resolved    (m_dest_resolved),
    .m_stat_request     (m_stat_request),
    .m_stat_reply       (m_stat_reply),
    .m_stat_answered    (m_stat_answered),
    .m_stat_limited     (m_stat_limited),
    .m_err_arp_fail     (m_err_arp_fail),
    .m_err_arp_fail_dest(m_err_arp_fail_dest),
    .request_valid      (request_valid),
    .request_busy       (request_busy),
    .answer_valid       (answer_valid),
    .answer_busy        (answer_busy)
);
