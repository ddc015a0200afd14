// Binds the port checker to every bru_top.
bind bru_top bru_top_chk u_bru_top_chk (.*);
