// Binds the cover points of the test plan into the units.
bind bru_window bru_window_cover #(
    .NUM_DESTS(NUM_DESTS),
    .NUM_PORTS(NUM_PORTS),
    .COUNT_W  (13)
) window_cover (
    .clk             (clk),
    .rst             (rst),
    .ack_valid       (s_ack_valid),
    .ack_ready       (s_ack_ready),
    .ack_dest        (s_ack_dest),
    .ack_cum         (s_ack_cum),
    .expire_valid    (s_expire_valid),
    .expire_ready    (s_expire_ready),
    .expire_dest     (s_expire_dest),
    .expire_pos      (s_expire_pos),
    .replay_take     (replay_accept_valid),
    .replay_dest     (replay_accept_dest),
    .dest_base       (dest_base),
    .dest_region_base(dest_region_base),
    .dest_region_log2(dest_region_log2),
    .dest_count      (dest_count),
    .dest_limit      (dest_limit)
);

bind bru_slot_alloc_refs bru_slot_alloc_cover #(
    .LANES    (4),
    .ENTRIES  (WRITE_REFS + READ_REFS),
    .POP_FIRST(WRITE_REFS),
    .POP_LAST (WRITE_REFS + READ_REFS - FIRST_REFS - 1)
) alloc_cover (
    .clk               (clk),
    .rst               (rst),
    .release_hit_matrix(release_hit_matrix)
);

bind bru_ingress bru_ingress_cover #(
    .LINKS(1)
) ingress_cover (
    .clk         (clk),
    .rst         (rst),
    .frag_valid  (m_frag_valid),
    .frag_length (m_frag_length),
    .frag_first  (m_frag_first),
    .frag_last   (m_frag_last),
    .payload_size(cfg_payload_size)
);
