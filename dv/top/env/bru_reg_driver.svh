// REGISTER DRIVER
// AXI4-Lite manager with random gaps between AW and W and before BREADY and
// RREADY, and the row tasks that write a shadow row and commit it.
class bru_reg_driver;
  virtual bru_axil_if        vif;
  bru_cfg                    cfg;
  bru_ref_model              ref_model;
  semaphore                  lock;
  int                        gap_max             = 3;
  int                        timeout             = 20000;
  longint                    writes              = 0;
  longint                    reads               = 0;
  bit                 [31:0] last_commit_status;

  function new(virtual bru_axil_if vif, bru_cfg cfg, bru_ref_model ref_model);
    this.vif = vif;
    this.cfg = cfg;
    this.ref_model = ref_model;
    lock = new(1);
  endfunction

  task idle();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.rready  <= 0;
  endtask

  // Waits for the first edge at which the bus is out of reset next cycle
  task wait_reset();
    while (vif.rst_next !== 1'b0) @(posedge vif.clk);
  endtask

  task write(int unsigned addr, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strb = 4'hf);
    int aw_gap = bru_urange(0, gap_max);
    int w_gap = bru_urange(0, gap_max);
    bit aw_done = 0;
    bit w_done = 0;
    int n = 0;
    lock.get();
    wait_reset();
    forever begin
      if (!aw_done && aw_gap == 0) begin
        vif.awvalid <= 1;
        vif.awaddr  <= 16'(addr);
      end
      if (!w_done && w_gap == 0) begin
        vif.wvalid <= 1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
      end
      @(posedge vif.clk);
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_done = 1;
        vif.wvalid <= 0;
      end
      if (aw_gap > 0) aw_gap--;
      if (w_gap > 0) w_gap--;
      if (aw_done && w_done) break;
      if (++n > timeout) begin
        bru_log::error($sformatf("AXI4-Lite write %04h: address or data never accepted", addr));
        idle();
        lock.put();
        return;
      end
    end
    repeat (bru_urange(0, gap_max)) @(posedge vif.clk);
    vif.bready <= 1;
    n = 0;
    do begin
      @(posedge vif.clk);
      if (++n > timeout) begin
        bru_log::error($sformatf("AXI4-Lite write %04h: no response", addr));
        break;
      end
    end while (!(vif.bvalid === 1'b1 && vif.bready === 1'b1));
    resp = vif.bresp;
    vif.bready <= 0;
    writes++;
    lock.put();
  endtask

  task read(int unsigned addr, output bit [31:0] data, output bit [1:0] resp);
    int n = 0;
    lock.get();
    wait_reset();
    repeat (bru_urange(0, gap_max)) @(posedge vif.clk);
    vif.arvalid <= 1;
    vif.araddr  <= 16'(addr);
    do begin
      @(posedge vif.clk);
      if (++n > timeout) begin
        bru_log::error($sformatf("AXI4-Lite read %04h: address never accepted", addr));
        break;
      end
    end while (!(vif.arvalid === 1'b1 && vif.arready === 1'b1));
    vif.arvalid <= 0;
    repeat (bru_urange(0, gap_max)) @(posedge vif.clk);
    vif.rready <= 1;
    n = 0;
    do begin
      @(posedge vif.clk);
      if (++n > timeout) begin
        bru_log::error($sformatf("AXI4-Lite read %04h: no data", addr));
        break;
      end
    end while (!(vif.rvalid === 1'b1 && vif.rready === 1'b1));
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    reads++;
    lock.put();
  endtask

  task wr(int unsigned addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != 2'b00)
      bru_log::error($sformatf("AXI4-Lite write %04h = %08h: response %0d", addr, data, resp));
  endtask

  task rd(int unsigned addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00) bru_log::error($sformatf("AXI4-Lite read %04h: response %0d", addr, resp));
  endtask

  task rd64(int unsigned addr, output bit [63:0] data);
    bit [31:0] lo;
    bit [31:0] hi;
    rd(addr, lo);
    rd(addr + 4, hi);
    data = {hi, lo};
  endtask

  // Checked write: returns the refusal reason, zero when accepted
  task wr_checked(int unsigned addr, bit [31:0] data, output int reason);
    bit [31:0] st;
    wr(addr, data);
    rd(bru_regs_pkg::BRU_GLOBAL_COMMIT_STATUS, st);
    last_commit_status = st;
    reason = st[bru_regs_pkg::BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB] ?
        int'((st & bru_regs_pkg::BRU_GLOBAL_COMMIT_STATUS_REASON_MASK) >> bru_regs_pkg::BRU_GLOBAL_COMMIT_STATUS_REASON_LSB) : 0;
  endtask

  task commit(int kind, int index, output int reason);
    wr_checked(bru_regs_pkg::BRU_GLOBAL_COMMIT,
               (32'(kind) << bru_regs_pkg::BRU_GLOBAL_COMMIT_KIND_LSB) | 32'(index), reason);
  endtask

  task commit_ok(int kind, int index);
    int reason;
    commit(kind, index, reason);
    if (reason != 0)
      bru_log::error($sformatf(
                     "commit of row kind %0d index %0d refused, reason %0d", kind, index, reason));
  endtask

  // GLOBAL SETTINGS
  task config_global();
    int reason;
    wr(bru_regs_pkg::BRU_GLOBAL_LOCAL_UDP_PORT, 32'(cfg.local_udp));
    wr_checked(bru_regs_pkg::BRU_GLOBAL_SLOT_SIZE, 32'(cfg.slot_log2), reason);
    if (reason != 0)
      bru_log::error($sformatf("slot size log2 %0d refused, reason %0d", cfg.slot_log2, reason));
    wr_checked(bru_regs_pkg::BRU_GLOBAL_DRAM_BASE_LO, cfg.dram_base[31:0], reason);
    if (reason != 0) bru_log::error($sformatf("DRAM base refused, reason %0d", reason));
    wr_checked(bru_regs_pkg::BRU_GLOBAL_DRAM_BASE_HI, 32'(cfg.dram_base[39:32]), reason);
    if (reason != 0) bru_log::error($sformatf("DRAM base refused, reason %0d", reason));
    set_payload(cfg.payload_size);
    wr(bru_regs_pkg::BRU_GLOBAL_ARP_TIMING,
       32'(cfg.arp_retry_us) | (32'(cfg.arp_refresh_ms) << bru_regs_pkg::BRU_GLOBAL_ARP_TIMING_REFRESH_MS_LSB));
  endtask

  // Settings are noted before the write, because they may apply from it on
  task set_payload(int size, bit expect_ok = 1);
    int reason;
    int old = cfg.payload_size;
    if (ref_model != null) ref_model.note_payload(size);
    wr_checked(bru_regs_pkg::BRU_GLOBAL_PAYLOAD_SIZE, 32'(size), reason);
    if (expect_ok && reason != 0)
      bru_log::error($sformatf("payload size %0d refused, reason %0d", size, reason));
    if (reason == 0) cfg.payload_size = size;
    else if (ref_model != null) ref_model.note_payload(old);
  endtask

  task set_traffic(bit enable);
    wr(bru_regs_pkg::BRU_GLOBAL_CTRL, 32'(enable));
  endtask

  task wait_fill_done();
    bit [31:0] st;
    int n = 0;
    do begin
      rd(bru_regs_pkg::BRU_GLOBAL_STATUS, st);
      if (++n > 2000) begin
        bru_log::error("slot free list never reported filled");
        return;
      end
      repeat (50) @(posedge vif.clk);
    end while (!st[bru_regs_pkg::BRU_GLOBAL_STATUS_FILL_DONE_LSB]);
  endtask

  // ROWS
  task config_port(int p, bit enable = 1);
    int unsigned a = bru_regs_pkg::BRU_PORT_BASE + p * bru_regs_pkg::BRU_PORT_STRIDE;
    bru_port_cfg pc = cfg.ports[p];
    bit [31:0] share;
    wr(a + bru_regs_pkg::BRU_PORT_MAC_LO_OFFSET, pc.mac[31:0]);
    wr(a + bru_regs_pkg::BRU_PORT_MAC_HI_OFFSET, 32'(pc.mac[47:32]));
    wr(a + bru_regs_pkg::BRU_PORT_IP_OFFSET, pc.ip);
    if (pc.retx_share < 0) begin
      bit [31:0] v;
      rd(a + bru_regs_pkg::BRU_PORT_CTRL_OFFSET, v);
      share = v & bru_regs_pkg::BRU_PORT_CTRL_RETX_SHARE_MASK;
    end else share = 32'(pc.retx_share) << bru_regs_pkg::BRU_PORT_CTRL_RETX_SHARE_LSB;
    wr(a + bru_regs_pkg::BRU_PORT_CTRL_OFFSET,
       (32'(enable) << bru_regs_pkg::BRU_PORT_CTRL_ENABLE_LSB) |
       (32'(pc.rate_gbps == 25) << bru_regs_pkg::BRU_PORT_CTRL_RATE_25G_LSB) | share);
    commit_ok(bru_regs_pkg::BRU_COMMIT_KIND_PORT, p);
  endtask

  task config_dest(int d);
    int unsigned a = bru_regs_pkg::BRU_DEST_BASE + d * bru_regs_pkg::BRU_DEST_STRIDE;
    bru_dest_cfg dc = cfg.dests[d];
    bit [31:0] retx_field;
    int region_log2 = 9;
    if (dc.region_fixed) region_log2 = dc.region_log2;
    else begin
      while ((1 << region_log2) < dc.window) region_log2++;
      dc.region_log2 = region_log2;
      dc.region_base = (d << region_log2) % cfg.frame_state_entries;
    end
    wr(a + bru_regs_pkg::BRU_DEST_SERVER_IP_OFFSET, dc.server_ip);
    wr(a + bru_regs_pkg::BRU_DEST_SERVER_MAC_LO_OFFSET, dc.server_mac[31:0]);
    wr(a + bru_regs_pkg::BRU_DEST_SERVER_MAC_HI_OFFSET,
       32'(dc.server_mac[47:32]) | (32'(dc.server_udp) << bru_regs_pkg::BRU_DEST_SERVER_MAC_HI_UDP_PORT_LSB));
    wr(a + bru_regs_pkg::BRU_DEST_STANDBY_IP_OFFSET, dc.standby_ip);
    wr(a + bru_regs_pkg::BRU_DEST_STANDBY_MAC_LO_OFFSET, dc.standby_mac[31:0]);
    if (dc.retx_rate < 0) begin
      rd(a + bru_regs_pkg::BRU_DEST_STANDBY_MAC_HI_OFFSET, retx_field);
      retx_field &= bru_regs_pkg::BRU_DEST_STANDBY_MAC_HI_RETX_RATE_MASK;
    end else retx_field = 32'(dc.retx_rate) << bru_regs_pkg::BRU_DEST_STANDBY_MAC_HI_RETX_RATE_LSB;
    wr(a + bru_regs_pkg::BRU_DEST_STANDBY_MAC_HI_OFFSET, 32'(dc.standby_mac[47:32]) | retx_field);
    wr(a + bru_regs_pkg::BRU_DEST_REGION_OFFSET,
       32'(dc.region_base) | (32'(region_log2) << bru_regs_pkg::BRU_DEST_REGION_LOG2_LSB));
    wr(a + bru_regs_pkg::BRU_DEST_WINDOW_OFFSET,
       32'(dc.window) | (32'(dc.quota) << bru_regs_pkg::BRU_DEST_WINDOW_QUOTA_LSB));
    wr(a + bru_regs_pkg::BRU_DEST_START_SEQ_OFFSET, dc.init_seq);
    wr(a + bru_regs_pkg::BRU_DEST_WEIGHT_OFFSET,
       32'(dc.weight) | (32'(dc.loss_backoff) << bru_regs_pkg::BRU_DEST_WEIGHT_LOSS_BACKOFF_LSB) |
       (32'(dc.loss_dead) << bru_regs_pkg::BRU_DEST_WEIGHT_LOSS_DEAD_LSB));
    wr(a + bru_regs_pkg::BRU_DEST_RTO_OFFSET,
       32'(dc.rto_min_us) | (32'(dc.rto_max_us) << bru_regs_pkg::BRU_DEST_RTO_MAX_LSB));
    if (dc.intake_mbps != 0)
      wr(a + bru_regs_pkg::BRU_DEST_INTAKE_OFFSET,
         32'(dc.intake_mbps / 8) | (32'(dc.intake_burst) << bru_regs_pkg::BRU_DEST_INTAKE_BURST_LSB));
    wr(a + bru_regs_pkg::BRU_DEST_CTRL_OFFSET, dest_ctrl(dc));
    commit_ok(bru_regs_pkg::BRU_COMMIT_KIND_DEST, d);
  endtask

  function bit [31:0] dest_ctrl(bru_dest_cfg dc);
    return (32'(dc.enable) << bru_regs_pkg::BRU_DEST_CTRL_ENABLE_LSB) |
        (32'(dc.standby_valid) << bru_regs_pkg::BRU_DEST_CTRL_STANDBY_VALID_LSB) |
        (32'(dc.port) << bru_regs_pkg::BRU_DEST_CTRL_PORT_LSB) |
        (32'(dc.retry_limit) << bru_regs_pkg::BRU_DEST_CTRL_RETRY_LIMIT_LSB) |
        (32'(dc.backoff_cap) << bru_regs_pkg::BRU_DEST_CTRL_BACKOFF_CAP_LSB) |
        (32'(dc.epoch) << bru_regs_pkg::BRU_DEST_CTRL_EPOCH_LSB);
  endfunction

  // Destination STATUS fields
  task dest_status(int d, output int state, output int epoch, output bit [31:0] raw);
    rd(bru_regs_pkg::BRU_DEST_STATUS + d * bru_regs_pkg::BRU_DEST_STRIDE, raw);
    state = int'((raw & bru_regs_pkg::BRU_DEST_STATUS_STATE_MASK) >> bru_regs_pkg::BRU_DEST_STATUS_STATE_LSB);
    epoch = int'((raw & bru_regs_pkg::BRU_DEST_STATUS_EPOCH_MASK) >> bru_regs_pkg::BRU_DEST_STATUS_EPOCH_LSB);
  endtask

  task config_stream(int s);
    int unsigned   a = bru_regs_pkg::BRU_STREAM_BASE + s * bru_regs_pkg::BRU_STREAM_STRIDE;
    bru_stream_cfg sc = cfg.streams[s];
    wr(a + bru_regs_pkg::BRU_STREAM_QUOTA_OFFSET, 32'(sc.quota_bytes));
    wr(a + bru_regs_pkg::BRU_STREAM_CTRL_OFFSET,
       (32'(sc.enable) << bru_regs_pkg::BRU_STREAM_CTRL_ENABLE_LSB) |
       (32'(sc.dest) << bru_regs_pkg::BRU_STREAM_CTRL_DEST_LSB));
    if (ref_model != null) ref_model.note_stream(s, sc.enable, sc.dest);
    commit_ok(bru_regs_pkg::BRU_COMMIT_KIND_STREAM, s);
  endtask

  // COUNTERS
  task stat_port(int p, int unsigned offset, output bit [63:0] v);
    rd64(bru_regs_pkg::BRU_STAT_PORT_BASE + p * bru_regs_pkg::BRU_STAT_PORT_STRIDE + offset, v);
  endtask

  task stat_link(int l, int unsigned offset, output bit [63:0] v);
    rd64(bru_regs_pkg::BRU_STAT_LINK_BASE + l * bru_regs_pkg::BRU_STAT_LINK_STRIDE + offset, v);
  endtask

  task stat_dest(int d, int unsigned offset, output bit [63:0] v);
    rd64(bru_regs_pkg::BRU_STAT_DEST_BASE + d * bru_regs_pkg::BRU_STAT_DEST_STRIDE + offset, v);
  endtask
endclass
