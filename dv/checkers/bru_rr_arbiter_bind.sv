// Binds the arbiter checker into every bru_rr_arbiter.
bind bru_rr_arbiter bru_rr_arbiter_chk #(
    .COUNT(COUNT)
) rr_arbiter_chk (
    .clk        (clk),
    .rst        (rst),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
