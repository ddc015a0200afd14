// Binds the RTT estimator checker into every bru_rtt.
bind bru_rtt bru_rtt_chk #(
    .NUM_DESTS(NUM_DESTS)
) rtt_chk (
    .clk              (clk),
    .rst              (rst),
    .s_session_valid  (s_session_valid),
    .s_session_dest   (s_session_dest),
    .m_dest_rto       (m_dest_rto),
    .m_dest_srtt_valid(m_dest_srtt_valid),
    .rto_min          (rto_min_flat),
    .rto_max          (rto_max_flat)
);
