// Reset of the bru_top netlist from unknown flip-flop and RAM contents.
`timescale 1ps / 1ps
module tb_gate_reset;

  localparam CLK_PS = 1876;
  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 4000;

  reg clk;
  reg rst;
  integer cycle;
  integer failures;

  // INPUTS
  // Every input is idle and known, and every ready the block sees is high.
  reg [3:0] s_link_tvalid;
  reg [255:0] s_link_tdata;
  reg [31:0] s_link_tkeep;
  reg [3:0] s_link_tlast;
  reg [15:0] s_link_tdest;
  reg [3:0] s_link_tuser;
  reg [3:0] m_mac_tx_tready;
  reg [3:0] s_mac_rx_tvalid;
  reg [255:0] s_mac_rx_tdata;
  reg [31:0] s_mac_rx_tkeep;
  reg [3:0] s_mac_rx_tlast;
  reg [3:0] s_mac_rx_tuser;
  reg m_axi_awready;
  reg m_axi_wready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  reg m_axi_arready;
  reg [3:0] m_axi_rid;
  reg [255:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  reg [15:0] s_axil_awaddr;
  reg s_axil_awvalid;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  reg s_axil_wvalid;
  reg s_axil_bready;
  reg [15:0] s_axil_araddr;
  reg s_axil_arvalid;
  reg s_axil_rready;

  // OUTPUTS
  wire [3:0] s_link_tready;
  wire [63:0] m_xoff;
  wire [3:0] m_mac_tx_tvalid;
  wire [255:0] m_mac_tx_tdata;
  wire [31:0] m_mac_tx_tkeep;
  wire [3:0] m_mac_tx_tlast;
  wire [3:0] s_mac_rx_tready;
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire irq;

  bru_top dut (
      .clk            (clk),
      .rst            (rst),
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
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .irq            (irq)
  );

  // CHECKS
  task check_known;
    input [8*24-1:0] name;
    input [255:0] value;
    input integer width;
    integer bit_index;
    reg known;
    begin
      known = 1'b1;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          known = 1'b0;
        end
      end
      if (!known) begin
        failures = failures + 1;
        if (failures <= 20) begin
          $display("cycle %0d: %0s unknown (%b)", cycle, name, value[63:0]);
        end
      end
    end
  endtask

  // A channel whose valid is asserted must also carry a known payload.
  task check_outputs;
    integer lane;
    begin
      check_known("s_link_tready", s_link_tready, 4);
      check_known("m_xoff", m_xoff, 64);
      check_known("m_mac_tx_tvalid", m_mac_tx_tvalid, 4);
      check_known("s_mac_rx_tready", s_mac_rx_tready, 4);
      check_known("m_axi_awvalid", m_axi_awvalid, 1);
      check_known("m_axi_wvalid", m_axi_wvalid, 1);
      check_known("m_axi_bready", m_axi_bready, 1);
      check_known("m_axi_arvalid", m_axi_arvalid, 1);
      check_known("m_axi_rready", m_axi_rready, 1);
      check_known("s_axil_awready", s_axil_awready, 1);
      check_known("s_axil_wready", s_axil_wready, 1);
      check_known("s_axil_bvalid", s_axil_bvalid, 1);
      check_known("s_axil_arready", s_axil_arready, 1);
      check_known("s_axil_rvalid", s_axil_rvalid, 1);
      check_known("irq", irq, 1);
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (m_mac_tx_tvalid[lane] === 1'b1) begin
          check_known("m_mac_tx_tkeep", m_mac_tx_tkeep >> (lane * 8), 8);
          check_known("m_mac_tx_tlast", m_mac_tx_tlast >> lane, 1);
        end
      end
      if (m_axi_awvalid === 1'b1) begin
        check_known("m_axi_awaddr", {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                     m_axi_awburst}, 57);
      end
      if (m_axi_wvalid === 1'b1) begin
        check_known("m_axi_wstrb", {m_axi_wlast, m_axi_wstrb}, 33);
      end
      if (m_axi_arvalid === 1'b1) begin
        check_known("m_axi_araddr", {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                     m_axi_arburst}, 57);
      end
      if (s_axil_bvalid === 1'b1) begin
        check_known("s_axil_bresp", s_axil_bresp, 2);
      end
      if (s_axil_rvalid === 1'b1) begin
        check_known("s_axil_rdata", {s_axil_rresp, s_axil_rdata}, 34);
      end
    end
  endtask

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = ~clk;
  end

  // STIMULUS
  initial begin
    failures = 0;
    rst = 1'b1;
    s_link_tvalid = 0;
    s_link_tdata = 0;
    s_link_tkeep = 0;
    s_link_tlast = 0;
    s_link_tdest = 0;
    s_link_tuser = 0;
    m_mac_tx_tready = 4'hf;
    s_mac_rx_tvalid = 0;
    s_mac_rx_tdata = 0;
    s_mac_rx_tkeep = 0;
    s_mac_rx_tlast = 0;
    s_mac_rx_tuser = 0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = 0;
    m_axi_bresp = 0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    s_axil_awaddr = 0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = 0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;

    // Outputs are sampled mid-cycle, after the edge has settled.
    for (cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      if (cycle == RESET_CYCLES) begin
        rst <= 1'b0;
      end
      @(negedge clk);
      if (cycle >= RESET_CYCLES - 1) begin
        check_outputs;
      end
    end

    if (failures == 0) begin
      $display("GATE reset PASS %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("GATE reset FAIL %0d unknown control outputs", failures);
    end
    $finish;
  end

endmodule
