// Binds the FIFO checker into every bru_fifo.
bind bru_fifo bru_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
