// Binds the ARP table checker into every bru_arp_table.
bind bru_arp_table bru_arp_table_chk #(
    .NUM_DESTS(NUM_DESTS)
) arp_table_chk (
    .clk           (clk),
    .rst           (rst),
    .walk_pointer  (walk_pointer_reg),
    .walk1_valid   (walk1_valid_reg),
    .walk1_entry   (walk1_entry_reg),
    .walk2_valid   (walk2_valid_reg),
    .walk2_entry   (walk2_entry_reg),
    .timer_write   (timer_write),
    .row_mac_write (row_mac_write),
    .row_dest      (row_dest_reg),
    .mac_write     (mac_write),
    .walk_mac_write(walk_mac_write),
    .walk_apply    (walk_apply),
    .walk_learn    (walk_learn),
    .walk_update   (walk_update),
    .reply_learn   (reply_learn),
    .reply_slot    (reply_slot_reg),
    .reply_hit     (reply_hit),
    .learn         (learn_reg),
    .learn_slot    (learn_slot_reg),
    .row_valid     (row_valid_reg),
    .row_old_ip    (row_old_ip),
    .ip            (ip_reg),
    .request_valid (m_request_valid),
    .request_ip    (m_request_ip),
    .known         (known_reg),
    .flip          (flip_reg),
    .resolved      (m_dest_resolved)
);
