// Binds the counter checker into every bru_dest_count.
bind bru_dest_count bru_dest_count_chk #(
    .NUM_DESTS (NUM_DESTS),
    .DEST_W    (DEST_W),
    .COUNT_W   (COUNT_W),
    .INCREMENTS(INCREMENTS)
) count_chk (
    .clk              (clk),
    .rst              (rst),
    .s_increment_valid(s_increment_valid),
    .s_increment_dest (s_increment_dest),
    .s_decrement_valid(s_decrement_valid),
    .s_decrement_dest (s_decrement_dest),
    .count            (count_reg),
    .m_nonzero        (m_nonzero)
);
