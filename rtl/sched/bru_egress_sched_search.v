// Pipelined search for the eligible destination with the smallest virtual finish tag.
module bru_egress_sched_search #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter TAG_W = 32,
    parameter INC_W = 30,
    parameter GENERATION_W = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [      NUM_DESTS-1:0] s_eligible,
    input  wire [NUM_DESTS*TAG_W-1:0] s_lead,
    input  wire [NUM_DESTS*INC_W-1:0] s_estimate,
    input  wire [   GENERATION_W-1:0] s_generation,
    output wire                       m_valid,
    output wire [   DEST_INDEX_W-1:0] m_dest,
    output wire [          TAG_W-1:0] m_key,
    output wire                       m_grant,
    output wire [   GENERATION_W-1:0] m_generation
);

  // PARAMETERS
  // NUM_DESTS is a power of two, so the tree has DEST_INDEX_W levels of one compare each.
  localparam LEVELS = DEST_INDEX_W;
  localparam [TAG_W-1:0] TAG_ZERO = 0;

  // KEY STAGE
  // A destination whose start tag has reached the virtual time is ranked by its finish
  // tag, estimated as the start plus the increment of its last frame. When none has
  // reached it, the smallest start tag is searched instead and the virtual time jumps there.
  wire [      NUM_DESTS-1:0] reached;
  wire [      NUM_DESTS-1:0] leaf_valid;
  wire [NUM_DESTS*TAG_W-1:0] leaf_key;
  wire                       any_reached = |reached;

  genvar leaf;
  generate
    for (leaf = 0; leaf < NUM_DESTS; leaf = leaf + 1) begin : key_stage
      wire [TAG_W-1:0] lead = s_lead[leaf*TAG_W+:TAG_W];
      wire [TAG_W-1:0] finish = lead + {{(TAG_W - INC_W) {1'b0}}, s_estimate[leaf*INC_W+:INC_W]};

      assign reached[leaf] = s_eligible[leaf] && (lead[TAG_W-1] || lead == TAG_ZERO);
      assign leaf_valid[leaf] = any_reached ? reached[leaf] : s_eligible[leaf];
      assign leaf_key[leaf*TAG_W+:TAG_W] = any_reached ? finish : lead;
    end
  endgenerate

  reg [      NUM_DESTS-1:0] leaf_valid_reg;
  reg [NUM_DESTS*TAG_W-1:0] leaf_key_reg;
  reg                       leaf_grant_reg;
  reg [   GENERATION_W-1:0] leaf_generation_reg;

  always @(posedge clk) begin
    if (rst) begin
      leaf_valid_reg <= {NUM_DESTS{1'b0}};
    end else begin
      leaf_valid_reg <= leaf_valid;
    end
  end

  always @(posedge clk) begin
    leaf_key_reg        <= leaf_key;
    leaf_grant_reg      <= any_reached;
    leaf_generation_reg <= s_generation;
  end

  // COMPARE TREE
  // Equal keys go to the lower index.
  genvar level;
  genvar node;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : tree
      localparam INPUTS = NUM_DESTS >> level;
      localparam COUNT = INPUTS / 2;

      wire [             INPUTS-1:0] in_valid;
      wire [       INPUTS*TAG_W-1:0] in_key;
      wire [INPUTS*DEST_INDEX_W-1:0] in_index;
      wire                           in_grant;
      wire [       GENERATION_W-1:0] in_generation;
      wire [              COUNT-1:0] out_valid;
      wire [        COUNT*TAG_W-1:0] out_key;
      wire [ COUNT*DEST_INDEX_W-1:0] out_index;
      reg                            grant_reg;
      reg  [       GENERATION_W-1:0] generation_reg;

      if (level == 0) begin : from_leaves
        for (node = 0; node < INPUTS; node = node + 1) begin : leaf_index
          localparam [DEST_INDEX_W-1:0] INDEX = node;
          assign in_index[node*DEST_INDEX_W+:DEST_INDEX_W] = INDEX;
        end
        assign in_valid      = leaf_valid_reg;
        assign in_key        = leaf_key_reg;
        assign in_grant      = leaf_grant_reg;
        assign in_generation = leaf_generation_reg;
      end else begin : from_level
        assign in_valid      = tree[level-1].out_valid;
        assign in_key        = tree[level-1].out_key;
        assign in_index      = tree[level-1].out_index;
        assign in_grant      = tree[level-1].grant_reg;
        assign in_generation = tree[level-1].generation_reg;
      end

      for (node = 0; node < COUNT; node = node + 1) begin : pair
        reg valid_reg;
        reg [TAG_W-1:0] key_reg;
        reg [DEST_INDEX_W-1:0] index_reg;

        wire valid_low = in_valid[2*node];
        wire valid_high = in_valid[2*node+1];
        wire [TAG_W-1:0] key_low = in_key[2*node*TAG_W+:TAG_W];
        wire [TAG_W-1:0] key_high = in_key[(2*node+1)*TAG_W+:TAG_W];
        wire take_high = valid_high && (!valid_low || $signed(key_high) < $signed(key_low));

        always @(posedge clk) begin
          if (rst) begin
            valid_reg <= 1'b0;
          end else begin
            valid_reg <= valid_low || valid_high;
          end
        end

        always @(posedge clk) begin
          key_reg <= take_high ? key_high : key_low;
          index_reg <= take_high ? in_index[(2*node+1)*DEST_INDEX_W+:DEST_INDEX_W] :
              in_index[2*node*DEST_INDEX_W+:DEST_INDEX_W];
        end

        assign out_valid[node] = valid_reg;
        assign out_key[node*TAG_W+:TAG_W] = key_reg;
        assign out_index[node*DEST_INDEX_W+:DEST_INDEX_W] = index_reg;
      end

      always @(posedge clk) begin
        grant_reg      <= in_grant;
        generation_reg <= in_generation;
      end
    end
  endgenerate

  assign m_valid      = tree[LEVELS-1].out_valid[0];
  assign m_dest       = tree[LEVELS-1].out_index[DEST_INDEX_W-1:0];
  assign m_key        = tree[LEVELS-1].out_key[TAG_W-1:0];
  assign m_grant      = tree[LEVELS-1].grant_reg;
  assign m_generation = tree[LEVELS-1].generation_reg;

endmodule
