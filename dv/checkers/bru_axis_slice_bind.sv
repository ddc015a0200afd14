// Binds the register-slice checker into every bru_axis_slice.
bind bru_axis_slice bru_axis_slice_chk #(
    .WIDTH(WIDTH)
) axis_slice_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
