// Top-level testbench of bru_top.
module tb_top;
  import bru_tb_pkg::*;
  import bru_top_tests_pkg::*;

  // SIZES
  // BRU_TB_SMALL builds the testbench at the reduced size of the gate-level
  // check. The default build leaves the sizes to bru_top, so that a netlist,
  // which has no parameters, fits the same instance.
`ifdef BRU_TB_SMALL
  localparam int NUM_DESTS = 4;
  localparam int NUM_SLOTS = 1024;
  localparam int FRAME_STATE_ENTRIES = 1024;
  localparam int STAGING_PAGES = 64;
`else
  localparam int NUM_DESTS = 32;
  localparam int NUM_SLOTS = 16384;
  localparam int FRAME_STATE_ENTRIES = 16384;
  localparam int STAGING_PAGES = 256;
`endif

  logic clk = 0;
  always #(BRU_CLK_PS / 2) clk = ~clk;

  bru_ctl_if ctl (.clk(clk));
  initial begin
    ctl.rst = 1;
    ctl.rst_next = 1;
  end
  always @(posedge clk) ctl.rst <= ctl.rst_next;

  // INTERFACES
  bru_link_if link_if[4] (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  bru_mac_if mac_if[4] (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  bru_axi_if axi_if (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );
  bru_axil_if axil_if (
      .clk(clk),
      .rst(ctl.rst),
      .rst_next(ctl.rst_next)
  );

  // FLATTENED PORTS
  logic [  3:0] s_link_tvalid;
  logic [  3:0] s_link_tready;
  logic [255:0] s_link_tdata;
  logic [ 31:0] s_link_tkeep;
  logic [  3:0] s_link_tlast;
  logic [ 15:0] s_link_tdest;
  logic [  3:0] s_link_tuser;
  logic [ 63:0] m_xoff;
  logic [  3:0] m_mac_tx_tvalid;
  logic [  3:0] m_mac_tx_tready;
  logic [255:0] m_mac_tx_tdata;
  logic [ 31:0] m_mac_tx_tkeep;
  logic [  3:0] m_mac_tx_tlast;
  logic [  3:0] s_mac_rx_tvalid;
  logic [  3:0] s_mac_rx_tready;
  logic [255:0] s_mac_rx_tdata;
  logic [ 31:0] s_mac_rx_tkeep;
  logic [  3:0] s_mac_rx_tlast;
  logic [  3:0] s_mac_rx_tuser;
  logic         irq;
  assign ctl.irq = irq;

  for (genvar i = 0; i < 4; i++) begin : g_port
    assign s_link_tvalid[i]         = link_if[i].tvalid;
    assign s_link_tdata[i*64+:64]   = link_if[i].tdata;
    assign s_link_tkeep[i*8+:8]     = link_if[i].tkeep;
    assign s_link_tlast[i]          = link_if[i].tlast;
    assign s_link_tdest[i*4+:4]     = link_if[i].tdest;
    assign s_link_tuser[i]          = link_if[i].tuser;
    assign link_if[i].tready        = s_link_tready[i];
    assign link_if[i].xoff          = m_xoff[i*16+:16];
    assign mac_if[i].tx_tvalid      = m_mac_tx_tvalid[i];
    assign mac_if[i].tx_tdata       = m_mac_tx_tdata[i*64+:64];
    assign mac_if[i].tx_tkeep       = m_mac_tx_tkeep[i*8+:8];
    assign mac_if[i].tx_tlast       = m_mac_tx_tlast[i];
    assign m_mac_tx_tready[i]       = mac_if[i].tx_tready;
    assign s_mac_rx_tvalid[i]       = mac_if[i].rx_tvalid;
    assign s_mac_rx_tdata[i*64+:64] = mac_if[i].rx_tdata;
    assign s_mac_rx_tkeep[i*8+:8]   = mac_if[i].rx_tkeep;
    assign s_mac_rx_tlast[i]        = mac_if[i].rx_tlast;
    assign s_mac_rx_tuser[i]        = mac_if[i].rx_tuser;
    assign mac_if[i].rx_tready      = s_mac_rx_tready[i];
  end

  // DESIGN
`ifdef BRU_TB_SMALL
  bru_top #(
      .NUM_DESTS          (NUM_DESTS),
      .NUM_SLOTS          (NUM_SLOTS),
      .FRAME_STATE_ENTRIES(FRAME_STATE_ENTRIES),
      .STAGING_PAGES      (STAGING_PAGES)
  ) dut (
`else
  bru_top dut (
`endif
      .clk            (clk),
      .rst            (ctl.rst),
      .s_link_tvalid  (s_link_tvalid),
      .s_link_tready  (s_link_tready),
      .s_link_tdata   (s_link_tdata),
      .s_link_tkeep   (s_link_tkeep),
      .s_link_tlast   (s_link_tlast),
      .s_link_tdest   (s_link_tdest),
      .s_link_tuser   (s_link_tuser),
      .m_xoff         (m_xoff),
      .m_mac_tx_tvalid(m_mac_tx_tvalid),
      .m_mac_tx_tready(m_mac_tx_tready),
      .m_mac_tx_tdata (m_mac_tx_tdata),
      .m_mac_tx_tkeep (m_mac_tx_tkeep),
      .m_mac_tx_tlast (m_mac_tx_tlast),
      .s_mac_rx_tvalid(s_mac_rx_tvalid),
      .s_mac_rx_tready(s_mac_rx_tready),
      .s_mac_rx_tdata (s_mac_rx_tdata),
      .s_mac_rx_tkeep (s_mac_rx_tkeep),
      .s_mac_rx_tlast (s_mac_rx_tlast),
      .s_mac_rx_tuser (s_mac_rx_tuser),
      .m_axi_awid     (axi_if.awid),
      .m_axi_awaddr   (axi_if.awaddr),
      .m_axi_awlen    (axi_if.awlen),
      .m_axi_awsize   (axi_if.awsize),
      .m_axi_awburst  (axi_if.awburst),
      .m_axi_awvalid  (axi_if.awvalid),
      .m_axi_awready  (axi_if.awready),
      .m_axi_wdata    (axi_if.wdata),
      .m_axi_wstrb    (axi_if.wstrb),
      .m_axi_wlast    (axi_if.wlast),
      .m_axi_wvalid   (axi_if.wvalid),
      .m_axi_wready   (axi_if.wready),
      .m_axi_bid      (axi_if.bid),
      .m_axi_bresp    (axi_if.bresp),
      .m_axi_bvalid   (axi_if.bvalid),
      .m_axi_bready   (axi_if.bready),
      .m_axi_arid     (axi_if.arid),
      .m_axi_araddr   (axi_if.araddr),
      .m_axi_arlen    (axi_if.arlen),
      .m_axi_arsize   (axi_if.arsize),
      .m_axi_arburst  (axi_if.arburst),
      .m_axi_arvalid  (axi_if.arvalid),
      .m_axi_arready  (axi_if.arready),
      .m_axi_rid      (axi_if.rid),
      .m_axi_rdata    (axi_if.rdata),
      .m_axi_rresp    (axi_if.rresp),
      .m_axi_rlast    (axi_if.rlast),
      .m_axi_rvalid   (axi_if.rvalid),
      .m_axi_rready   (axi_if.rready),
      .s_axil_awaddr  (axil_if.awaddr),
      .s_axil_awvalid (axil_if.awvalid),
      .s_axil_awready (axil_if.awready),
      .s_axil_wdata   (axil_if.wdata),
      .s_axil_wstrb   (axil_if.wstrb),
      .s_axil_wvalid  (axil_if.wvalid),
      .s_axil_wready  (axil_if.wready),
      .s_axil_bresp   (axil_if.bresp),
      .s_axil_bvalid  (axil_if.bvalid),
      .s_axil_bready  (axil_if.bready),
      .s_axil_araddr  (axil_if.araddr),
      .s_axil_arvalid (axil_if.arvalid),
      .s_axil_arready (axil_if.arready),
      .s_axil_rdata   (axil_if.rdata),
      .s_axil_rresp   (axil_if.rresp),
      .s_axil_rvalid  (axil_if.rvalid),
      .s_axil_rready  (axil_if.rready),
      .irq            (irq)
  );

  // TEST
  bru_env       env;
  bru_top_tests tests;
  string        test_name;
  string        pcap_dir = "build/top";
  string        pcap_prefix;  // one per test and seed, so parallel runs keep apart
  longint       max_cycles;
  longint       cycles = 0;
  bit           finished = 0;

  function automatic void finish(string reason);
    int pcap_rc;
    if (finished) return;
    finished = 1;
    // the reason of a test or the watchdog is an error line like the others
    if (reason != "") bru_log::error(reason);
    env.report();
    env.pcap.close();
    if (reason == "") begin
      env.sb.final_check();
      pcap_rc = $system($sformatf("scripts/pcap_check.sh %s", pcap_prefix));
      if (pcap_rc != 0) bru_log::error($sformatf("pcap check of %s_port*.pcap failed", pcap_prefix));
    end
    // the earliest failure names the run, it is usually the cause of the rest
    if (bru_log::errors != 0 && (bru_chk_pkg::failures == 0 ||
                                 bru_log::first_time <= bru_chk_pkg::first_time))
      reason = bru_log::first_error;
    else if (bru_chk_pkg::failures != 0) reason = bru_chk_pkg::first_failure;
    // run_tests.sh compares this count with the error lines printed
    $display("ERRORS %0d", bru_log::errors + bru_chk_pkg::failures);
    if (reason == "") $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL %s", test_name, reason);
    $finish;
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (!finished && cycles > max_cycles)
      finish($sformatf("watchdog: no verdict after %0d cycles", max_cycles));
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("verbose=%d", bru_log::verbose)) bru_log::verbose = 0;
    void'($urandom(seed));
    env = new(test_name);
    env.cfg.num_dests = NUM_DESTS;
    env.cfg.num_slots = NUM_SLOTS;
    env.cfg.frame_state_entries = FRAME_STATE_ENTRIES;
    env.ctl = ctl;
    env.link_vif[0] = link_if[0];
    env.link_vif[1] = link_if[1];
    env.link_vif[2] = link_if[2];
    env.link_vif[3] = link_if[3];
    env.mac_vif[0] = mac_if[0];
    env.mac_vif[1] = mac_if[1];
    env.mac_vif[2] = mac_if[2];
    env.mac_vif[3] = mac_if[3];
    env.axi_vif = axi_if;
    env.axil_vif = axil_if;
    tests = new(env);
    max_cycles = tests.max_cycles(test_name);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("pcap_dir=%s", pcap_dir));
    void'($system({"mkdir -p ", pcap_dir}));
    pcap_prefix = $sformatf("%s/%s_seed%0d", pcap_dir, test_name, seed);
    env.build(pcap_prefix);
    env.start();
    tests.run(test_name);
    finish(tests.fail_reason);
  end
endmodule
