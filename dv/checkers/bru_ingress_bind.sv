// Binds the ingress checker into every bru_ingress.
bind bru_ingress bru_ingress_chk #(
    .STAGING_PAGES(STAGING_PAGES)
) ingress_chk (
    .clk                (clk),
    .rst                (rst),
    .s_link_tready      (s_link_tready),
    .m_xoff             (m_xoff),
    .m_stream_ready     (m_stream_ready),
    .m_stream_dest      (m_stream_dest),
    .m_dest_ready       (m_dest_ready),
    .s_cut_valid        (s_cut_valid),
    .s_cut_ready        (s_cut_ready),
    .s_cut_stream       (s_cut_stream),
    .m_frag_valid       (m_frag_valid),
    .m_frag_length      (m_frag_length),
    .m_frag_last        (m_frag_last),
    .m_frag_trunc       (m_frag_trunc),
    .m_frag_error       (m_frag_error),
    .m_frag_shift       (m_frag_shift),
    .m_data_valid       (m_data_valid),
    .m_data_ready       (m_data_ready),
    .m_data             (m_data),
    .m_data_last        (m_data_last),
    .m_stat_truncated   (m_stat_truncated),
    .m_err_quota_overrun(m_err_quota_overrun),
    .m_err_staging_full (m_err_staging_full),
    .occupancy_words    (occupancy_words)
);
