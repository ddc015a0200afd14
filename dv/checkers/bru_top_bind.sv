// Binds the port checker and the session end checker to every bru_top.
bind bru_top bru_top_chk u_bru_top_chk (.*);
bind bru_top bru_top_drain_chk #(.NUM_DESTS(NUM_DESTS)) u_bru_top_drain_chk (.*);
