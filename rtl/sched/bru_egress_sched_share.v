// Retransmit parts: the port's share divided by weight over its enabled destinations.
module bru_egress_sched_share #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter WEIGHT_W = 8,
    parameter SHARE_W = 8,
    parameter PORT_FILL_W = 20,
    parameter FILL_W = 20,
    parameter DEPTH_W = 22,
    parameter FRAME_MAX = 9038
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          s_rate_25g,
    input  wire [           SHARE_W-1:0] s_share,
    input  wire                          s_write_valid,
    input  wire [      DEST_INDEX_W-1:0] s_write_dest,
    input  wire [         NUM_DESTS-1:0] s_enabled,
    input  wire [NUM_DESTS*WEIGHT_W-1:0] s_weight,
    output wire [WEIGHT_W+DEST_INDEX_W-1:0] m_weight_sum,
    output wire [       PORT_FILL_W-1:0] m_port_fill,
    output wire [  NUM_DESTS*FILL_W-1:0] m_fill,
    output wire [ NUM_DESTS*DEPTH_W-1:0] m_depth
);

  // PARAMETERS
  // Levels are in units of 1/V byte, V the weight sum of the enabled destinations, so a
  // destination's fill is share * port rate * weight / 256 and its depth one maximum frame
  // times its weight. The port's whole share is given in 1/256 byte per microsecond.
  localparam WEIGHT_SUM_W = WEIGHT_W + DEST_INDEX_W;
  localparam PORT_SHARE_W = PORT_FILL_W;
  localparam SHARE_PRODUCT_W = PORT_SHARE_W + WEIGHT_W;
  localparam WEIGHT_SPLIT = WEIGHT_W / 2;
  localparam SHARE_LOW_W = PORT_SHARE_W + WEIGHT_SPLIT;
  localparam SHARE_HIGH_W = PORT_SHARE_W + WEIGHT_W - WEIGHT_SPLIT;
  localparam SHARE_SHIFT = 8;
  localparam [PORT_SHARE_W-1:0] RATE_25G_BYTES = 3125;  // per microsecond
  localparam [PORT_SHARE_W-1:0] RATE_10G_BYTES = 1250;
  localparam [DEPTH_W-WEIGHT_W-1:0] FRAME_BYTES = FRAME_MAX;
  localparam [DEST_INDEX_W-1:0] INDEX_ONE = 1;
  localparam LAST_DEST = NUM_DESTS - 1;
  localparam [DEST_INDEX_W-1:0] INDEX_LAST = LAST_DEST[DEST_INDEX_W-1:0];

  // ENABLED WEIGHT SUM
  wire [WEIGHT_SUM_W-1:0] weight_sum;

  bru_egress_sched_weight_sum #(
      .NUM_DESTS(NUM_DESTS),
      .WEIGHT_W (WEIGHT_W),
      .SUM_W    (WEIGHT_SUM_W)
  ) enabled_sum (
      .clk     (clk),
      .rst     (rst),
      .s_mask  (s_enabled),
      .s_weight(s_weight),
      .m_sum   (weight_sum)
  );

  // PORT SHARE
  // The share in 1/256 byte per microsecond.
  reg [PORT_SHARE_W-1:0] port_share_reg;

  always @(posedge clk) begin
    if (rst) begin
      port_share_reg <= {PORT_SHARE_W{1'b0}};
    end else begin
      port_share_reg <= s_share * (s_rate_25g ? RATE_25G_BYTES : RATE_10G_BYTES);
    end
  end

  // ENGINE
  // One destination per cycle: the products in one stage and the write in the next. A
  // destination whose row was just written goes first, so a session start finds its new
  // fill and depth within a few cycles; the others are refreshed in turn. The share
  // product is formed as two halves of the weight, which the write stage adds, because
  // the weight select and the whole product do not fit in one cycle.
  reg [DEST_INDEX_W-1:0] index_reg;
  reg product_valid_reg;
  reg [DEST_INDEX_W-1:0] product_dest_reg;
  reg [SHARE_LOW_W-1:0] share_low_reg;
  reg [SHARE_HIGH_W-1:0] share_high_reg;
  reg [DEPTH_W-1:0] depth_product_reg;

  wire [DEST_INDEX_W-1:0] engine_dest = s_write_valid ? s_write_dest : index_reg;
  wire [WEIGHT_W-1:0] weight = s_write_valid ? s_weight[s_write_dest*WEIGHT_W+:WEIGHT_W] :
      s_weight[index_reg*WEIGHT_W+:WEIGHT_W];

  always @(posedge clk) begin
    if (rst) begin
      index_reg <= {DEST_INDEX_W{1'b0}};
      product_valid_reg <= 1'b0;
    end else begin
      index_reg <= (index_reg == INDEX_LAST) ? {DEST_INDEX_W{1'b0}} : index_reg + INDEX_ONE;
      product_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    product_dest_reg  <= engine_dest;
    share_low_reg     <= port_share_reg * weight[WEIGHT_SPLIT-1:0];
    share_high_reg    <= port_share_reg * weight[WEIGHT_W-1:WEIGHT_SPLIT];
    depth_product_reg <= FRAME_BYTES * weight;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHARE_PRODUCT_W-1:0] share_product = {
    {(SHARE_PRODUCT_W - SHARE_LOW_W) {1'b0}}, share_low_reg
  } + {share_high_reg, {WEIGHT_SPLIT{1'b0}}};  // its fraction bits are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FILL_W-1:0] fill = share_product[SHARE_PRODUCT_W-1:SHARE_SHIFT];

  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : row
      localparam [DEST_INDEX_W-1:0] INDEX = dest;

      reg [FILL_W-1:0] fill_reg;
      reg [DEPTH_W-1:0] depth_reg;

      always @(posedge clk) begin
        if (rst) begin
          fill_reg  <= {FILL_W{1'b0}};
          depth_reg <= {DEPTH_W{1'b0}};
        end else if (product_valid_reg && product_dest_reg == INDEX) begin
          fill_reg  <= fill;
          depth_reg <= depth_product_reg;
        end
      end

      assign m_fill[dest*FILL_W+:FILL_W] = fill_reg;
      assign m_depth[dest*DEPTH_W+:DEPTH_W] = depth_reg;
    end
  endgenerate

  assign m_weight_sum = weight_sum;
  assign m_port_fill  = port_share_reg;

endmodule
