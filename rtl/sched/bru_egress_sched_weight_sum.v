// Weight sum of the masked destinations as a balanced adder tree in registered stages.
module bru_egress_sched_weight_sum #(
    parameter NUM_DESTS = 32,  // a power of two
    parameter WEIGHT_W = 8,
    parameter SUM_W = 13,
    parameter STAGE_LEVELS = 3
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire [         NUM_DESTS-1:0] s_mask,
    input  wire [NUM_DESTS*WEIGHT_W-1:0] s_weight,
    output wire [             SUM_W-1:0] m_sum
);

  // PARAMETERS
  // Node 0 is the root, and the children of node n are 2n + 1 and 2n + 2, so the leaves
  // are nodes NUM_DESTS - 1 up. Every node is SUM_W wide, and synthesis drops the upper
  // bits that stay zero. A level is registered when it is a multiple of STAGE_LEVELS
  // above the leaves, and the root always is.
  localparam LEVELS = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 0;
  localparam NODES = 2 * NUM_DESTS - 1;
  localparam FIRST_LEAF = NUM_DESTS - 1;

  wire [NODES*SUM_W-1:0] node_sum;

  // MASKED LEAVES
  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : leaf
      wire [WEIGHT_W-1:0] weight = s_weight[dest*WEIGHT_W+:WEIGHT_W] & {WEIGHT_W{s_mask[dest]}};

      assign node_sum[(FIRST_LEAF+dest)*SUM_W+:SUM_W] = {{(SUM_W - WEIGHT_W) {1'b0}}, weight};
    end
  endgenerate

  // ADDER LEVELS
  // Level 1 adds pairs of leaves and level LEVELS is the root.
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : tree
      localparam COUNT = NUM_DESTS >> level;
      localparam FIRST = COUNT - 1;
      localparam REGISTERED = (level == LEVELS) || (level % STAGE_LEVELS == 0);

      for (node = FIRST; node < FIRST + COUNT; node = node + 1) begin : pair
        localparam LEFT = 2 * node + 1;
        localparam RIGHT = 2 * node + 2;

        wire [SUM_W-1:0] sum = node_sum[LEFT*SUM_W+:SUM_W] + node_sum[RIGHT*SUM_W+:SUM_W];

        if (REGISTERED) begin : stage
          reg [SUM_W-1:0] sum_reg;

          always @(posedge clk) begin
            if (rst) begin
              sum_reg <= {SUM_W{1'b0}};
            end else begin
              sum_reg <= sum;
            end
          end

          assign node_sum[node*SUM_W+:SUM_W] = sum_reg;
        end else begin : direct
          assign node_sum[node*SUM_W+:SUM_W] = sum;
        end
      end
    end

    // A single destination still takes one registered stage.
    if (LEVELS == 0) begin : single
      reg [SUM_W-1:0] sum_reg;

      always @(posedge clk) begin
        if (rst) begin
          sum_reg <= {SUM_W{1'b0}};
        end else begin
          sum_reg <= node_sum[SUM_W-1:0];
        end
      end

      assign m_sum = sum_reg;
    end else begin : multiple
      assign m_sum = node_sum[SUM_W-1:0];
    end
  endgenerate

endmodule
