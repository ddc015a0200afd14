// Binds the control checker into every bru_ctrl.
bind bru_ctrl bru_ctrl_chk #(
    .NUM_DESTS    (NUM_DESTS),
    .STAGING_PAGES(STAGING_PAGES),
    .STAT_SLOTS   ((10 + NUM_DESTS) * 8),
    .DELTA_W      (16)
) ctrl_chk (
    .clk            (clk),
    .rst            (rst),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .irq            (irq),
    .cfg_stream_we  (cfg_stream_we),
    .cfg_dest_we    (cfg_dest_we),
    .cfg_dest_enable(cfg_dest_enable),
    .cfg_dest_restart(cfg_dest_restart),
    .link_sums      (commit.link_sum_reg),
    .swap_write     (rows.swap_valid),
    .register_write (rows.write_valid),
    .stat_deltas    (stats.deltas),
    .stat_increments(stats.increments)
);
