// Testbench bus interfaces of the top level.

interface bru_link_if (
    input logic clk,
    input logic rst,
    input logic rst_next
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 3:0] tdest;
  logic        tuser;
  logic [15:0] xoff;
endinterface

interface bru_mac_if (
    input logic clk,
    input logic rst,
    input logic rst_next
);
  // TRANSMIT
  logic        tx_tvalid;
  logic        tx_tready;
  logic [63:0] tx_tdata;
  logic [ 7:0] tx_tkeep;
  logic        tx_tlast;

  // RECEIVE
  logic        rx_tvalid;
  logic        rx_tready;
  logic [63:0] rx_tdata;
  logic [ 7:0] rx_tkeep;
  logic        rx_tlast;
  logic        rx_tuser;
endinterface

interface bru_axi_if (
    input logic clk,
    input logic rst,
    input logic rst_next
);
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

interface bru_axil_if (
    input logic clk,
    input logic rst,
    input logic rst_next
);
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

interface bru_ctl_if (
    input logic clk
);
  logic rst;
  logic rst_next;
  logic irq;
endinterface
