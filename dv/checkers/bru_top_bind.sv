// Binds the port, session end and no-copy checkers to every bru_top.
bind bru_top bru_top_chk u_bru_top_chk (.*);
bind bru_top bru_top_drain_chk #(.NUM_DESTS(NUM_DESTS)) u_bru_top_drain_chk (.*);
bind bru_top bru_top_nocopy_chk #(
    .WRITE_REFS(64),
    .READ_REFS (249),
    .FIRST_REFS(212)
) u_bru_top_nocopy_chk (
    .clk               (clk),
    .rst               (rst),
    .write_give_up     (u_mem_if.write_response.give_up),
    .write_give_up_slot(u_mem_if.result_slot),
    .read_give_up      (u_mem_if.read_return.drop_now),
    .read_give_up_slot (u_mem_if.read_return.drop_slot),
    .nocopy_take       (u_window.intake.n1_advance),
    .nocopy_take_slot  (u_window.intake.n1_slot),
    .grant             (u_slot_alloc.grant),
    .grant_slot        (u_slot_alloc.slot),
    .free_valid        (u_slot_alloc.free_valid),
    .free_slot         (u_slot_alloc.free_slot),
    .entry_valid       (u_slot_alloc.references.valid_vector),
    .entry_pending     (u_slot_alloc.references.pending_vector)
);
