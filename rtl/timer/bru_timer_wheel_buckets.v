// Bucket heads and tails of the timer wheel in RAM, with cached copies of the buckets that walks take.
module bru_timer_wheel_buckets (
    clk,
    rst,
    s_remove_head_valid,
    s_remove_tail_valid,
    s_remove_bucket,
    s_remove_head,
    s_remove_tail,
    s_add_valid,
    s_add_head_valid,
    s_add_bucket,
    s_add_node,
    s_read_valid,
    s_read_bucket,
    m_read_head,
    m_read_tail,
    s_walk_bucket,
    s_walk_wanted,
    m_walk_ready,
    m_walk_head,
    m_walk_tail
);

  parameter SLOT_W = 14;
  parameter LIST_W = 10;
  parameter WALKS = 4;

  // SIZES
  localparam BUCKETS = 704;
  localparam OUTER_DEPTH = 576;  // level 0 and level 2
  localparam OUTER_W = 10;
  localparam LEVEL1_DEPTH = 128;
  localparam LEVEL1_W = 7;
  localparam WALK_W = (WALKS > 1) ? $clog2(WALKS) : 1;
  localparam [2:0] LEVEL1_TAG = 3'b100;
  localparam [3:0] LEVEL2_TAG = 4'b1010;
  localparam [3:0] OUTER_LEVEL2_TAG = 4'b1000;

  input wire clk;
  input wire rst;
  // REMOVE SIDE WRITES
  input wire s_remove_head_valid;
  input wire s_remove_tail_valid;
  input wire [LIST_W-1:0] s_remove_bucket;
  input wire [SLOT_W-1:0] s_remove_head;
  input wire [SLOT_W-1:0] s_remove_tail;
  // ADD SIDE WRITES
  input wire s_add_valid;  // the tail is always written
  input wire s_add_head_valid;
  input wire [LIST_W-1:0] s_add_bucket;
  input wire [SLOT_W-1:0] s_add_node;
  // OPERATION READS (data in the next cycle)
  input wire s_read_valid;
  input wire [LIST_W-1:0] s_read_bucket;
  output wire [SLOT_W-1:0] m_read_head;
  output wire [SLOT_W-1:0] m_read_tail;
  // WALKED BUCKETS
  input wire [WALKS*LIST_W-1:0] s_walk_bucket;
  input wire [WALKS-1:0] s_walk_wanted;
  output wire [WALKS-1:0] m_walk_ready;
  output wire [WALKS*SLOT_W-1:0] m_walk_head;
  output wire [WALKS*SLOT_W-1:0] m_walk_tail;

  // BANK MAPPING
  // A cascade removes from level 1 or 2 while its pending link adds to the level below, so the
  // heads of level 1 sit in a bank of their own and each bank takes one write per cycle.
  function automatic is_level1;
    input [2:0] top;
    begin
      is_level1 = (top == LEVEL1_TAG);
    end
  endfunction

  function automatic [OUTER_W-1:0] outer_index;
    input [LIST_W-1:0] bucket;
    begin
      outer_index = (bucket[LIST_W-1-:4] == LEVEL2_TAG) ? {OUTER_LEVEL2_TAG, bucket[5:0]} :
          {1'b0, bucket[8:0]};
    end
  endfunction

  // LOAD ARBITRATION
  // A walked bucket is loaded from RAM in a cycle without an operation read, lowest index
  // first, and kept up to date from every later write.
  reg [WALKS-1:0] cache_valid_reg;
  reg [LIST_W-1:0] cache_bucket_reg[0:WALKS-1];
  reg [SLOT_W-1:0] cache_head_reg[0:WALKS-1];
  reg [SLOT_W-1:0] cache_tail_reg[0:WALKS-1];
  reg load_valid_reg;
  reg [WALK_W-1:0] load_walk_reg;
  reg [LIST_W-1:0] load_bucket_reg;
  reg [WALKS-1:0] load_needed;
  reg load_issue;
  reg [WALK_W-1:0] load_walk;
  reg [LIST_W-1:0] load_bucket;
  integer walk;

  always @* begin
    for (walk = 0; walk < WALKS; walk = walk + 1) begin
      load_needed[walk] = s_walk_wanted[walk] && !m_walk_ready[walk] &&
          !(load_valid_reg && (load_walk_reg == walk[WALK_W-1:0]) &&
            (load_bucket_reg == s_walk_bucket[walk*LIST_W+:LIST_W]));
    end
  end

  always @* begin
    load_issue  = 1'b0;
    load_walk   = {WALK_W{1'b0}};
    load_bucket = s_walk_bucket[0+:LIST_W];
    for (walk = WALKS - 1; walk >= 0; walk = walk - 1) begin
      if (load_needed[walk]) begin
        load_issue  = !s_read_valid;
        load_walk   = walk[WALK_W-1:0];
        load_bucket = s_walk_bucket[walk*LIST_W+:LIST_W];
      end
    end
  end

  wire read_enable = s_read_valid || load_issue;
  wire [LIST_W-1:0] read_bucket = s_read_valid ? s_read_bucket : load_bucket;

  always @(posedge clk) begin
    if (rst) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= load_issue;
    end
  end

  always @(posedge clk) begin
    if (load_issue) begin
      load_walk_reg   <= load_walk;
      load_bucket_reg <= load_bucket;
    end
  end

  // RAM WRITES
  wire remove_level1 = is_level1(s_remove_bucket[LIST_W-1-:3]);
  wire add_level1 = is_level1(s_add_bucket[LIST_W-1-:3]);
  wire outer_remove = s_remove_head_valid && !remove_level1;
  wire outer_add = s_add_head_valid && !add_level1;
  wire level1_remove = s_remove_head_valid && remove_level1;
  wire level1_add = s_add_head_valid && add_level1;

  wire outer_write_enable = outer_remove || outer_add;
  wire [OUTER_W-1:0] remove_outer = outer_index(s_remove_bucket);
  wire [OUTER_W-1:0] add_outer = outer_index(s_add_bucket);
  wire [OUTER_W-1:0] outer_write_address = outer_remove ? remove_outer : add_outer;
  wire [SLOT_W-1:0] outer_write_data = outer_remove ? s_remove_head : s_add_node;
  wire level1_write_enable = level1_remove || level1_add;
  wire [LEVEL1_W-1:0] level1_write_address = level1_remove ? s_remove_bucket[LEVEL1_W-1:0] :
      s_add_bucket[LEVEL1_W-1:0];
  wire [SLOT_W-1:0] level1_write_data = level1_remove ? s_remove_head : s_add_node;
  wire tail_write_enable = s_remove_tail_valid || s_add_valid;
  wire [LIST_W-1:0] tail_write_address = s_remove_tail_valid ? s_remove_bucket : s_add_bucket;
  wire [SLOT_W-1:0] tail_write_data = s_remove_tail_valid ? s_remove_tail : s_add_node;

  // HEAD AND TAIL RAMS
  wire [SLOT_W-1:0] outer_read_data;
  wire [SLOT_W-1:0] level1_read_data;
  wire [SLOT_W-1:0] tail_read_data;

  bru_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(OUTER_DEPTH)
  ) outer_head_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (outer_write_enable),
      .write_address(outer_write_address),
      .write_data   (outer_write_data),
      .read_enable  (read_enable),
      .read_address (outer_index(read_bucket)),
      .read_data    (outer_read_data)
  );

  bru_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(LEVEL1_DEPTH)
  ) level1_head_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (level1_write_enable),
      .write_address(level1_write_address),
      .write_data   (level1_write_data),
      .read_enable  (read_enable),
      .read_address (read_bucket[LEVEL1_W-1:0]),
      .read_data    (level1_read_data)
  );

  bru_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(BUCKETS)
  ) tail_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (tail_write_enable),
      .write_address(tail_write_address),
      .write_data   (tail_write_data),
      .read_enable  (read_enable),
      .read_address (read_bucket),
      .read_data    (tail_read_data)
  );

  // WRITE BYPASS
  // A bucket read in the cycle that it is written returns the old word, so the writes of that
  // cycle are kept and replace the read word in the next cycle.
  reg [LIST_W-1:0] read_bucket_reg;
  reg outer_bypass_valid_reg;
  reg [OUTER_W-1:0] outer_bypass_address_reg;
  reg [SLOT_W-1:0] outer_bypass_data_reg;
  reg level1_bypass_valid_reg;
  reg [LEVEL1_W-1:0] level1_bypass_address_reg;
  reg [SLOT_W-1:0] level1_bypass_data_reg;
  reg tail_bypass_valid_reg;
  reg [LIST_W-1:0] tail_bypass_address_reg;
  reg [SLOT_W-1:0] tail_bypass_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      outer_bypass_valid_reg  <= 1'b0;
      level1_bypass_valid_reg <= 1'b0;
      tail_bypass_valid_reg   <= 1'b0;
    end else begin
      outer_bypass_valid_reg  <= outer_write_enable;
      level1_bypass_valid_reg <= level1_write_enable;
      tail_bypass_valid_reg   <= tail_write_enable;
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      read_bucket_reg <= read_bucket;
    end
    outer_bypass_address_reg <= outer_write_address;
    outer_bypass_data_reg <= outer_write_data;
    level1_bypass_address_reg <= level1_write_address;
    level1_bypass_data_reg <= level1_write_data;
    tail_bypass_address_reg <= tail_write_address;
    tail_bypass_data_reg <= tail_write_data;
  end

  wire read_level1 = is_level1(read_bucket_reg[LIST_W-1-:3]);
  wire [OUTER_W-1:0] read_outer = outer_index(read_bucket_reg);
  wire outer_hit = outer_bypass_valid_reg && (outer_bypass_address_reg == read_outer);
  wire level1_hit = level1_bypass_valid_reg &&
      (level1_bypass_address_reg == read_bucket_reg[LEVEL1_W-1:0]);
  wire tail_hit = tail_bypass_valid_reg && (tail_bypass_address_reg == read_bucket_reg);
  wire [SLOT_W-1:0] outer_head = outer_hit ? outer_bypass_data_reg : outer_read_data;
  wire [SLOT_W-1:0] level1_head = level1_hit ? level1_bypass_data_reg : level1_read_data;

  assign m_read_head = read_level1 ? level1_head : outer_head;
  assign m_read_tail = tail_hit ? tail_bypass_data_reg : tail_read_data;

  // WALK CACHES
  // Each cache follows the writes of the cycle, including the one in which its load arrives.
  genvar cache;
  generate
    for (cache = 0; cache < WALKS; cache = cache + 1) begin : g_cache
      wire loading = load_valid_reg && (load_walk_reg == cache);
      wire [LIST_W-1:0] bucket = loading ? load_bucket_reg : cache_bucket_reg[cache];
      wire [SLOT_W-1:0] base_head = loading ? m_read_head : cache_head_reg[cache];
      wire [SLOT_W-1:0] base_tail = loading ? m_read_tail : cache_tail_reg[cache];
      wire head_removed = s_remove_head_valid && (s_remove_bucket == bucket);
      wire head_added = s_add_head_valid && (s_add_bucket == bucket);
      wire tail_removed = s_remove_tail_valid && (s_remove_bucket == bucket);
      wire tail_added = s_add_valid && (s_add_bucket == bucket);

      always @(posedge clk) begin
        if (rst) begin
          cache_valid_reg[cache] <= 1'b0;
        end else if (loading) begin
          cache_valid_reg[cache] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        cache_bucket_reg[cache] <= bucket;
        cache_head_reg[cache] <= head_removed ? s_remove_head : head_added ? s_add_node : base_head;
        cache_tail_reg[cache] <= tail_removed ? s_remove_tail : tail_added ? s_add_node : base_tail;
      end

      assign m_walk_ready[cache] = cache_valid_reg[cache] &&
          (cache_bucket_reg[cache] == s_walk_bucket[cache*LIST_W+:LIST_W]);
      assign m_walk_head[cache*SLOT_W+:SLOT_W] = cache_head_reg[cache];
      assign m_walk_tail[cache*SLOT_W+:SLOT_W] = cache_tail_reg[cache];
    end
  endgenerate

endmodule
