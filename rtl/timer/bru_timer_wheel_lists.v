// Bucket lists of the timer wheel with the node RAMs, the wheel time, expiry walks and cascades.
module bru_timer_wheel_lists (
    clk,
    rst,
    s_time_us,
    s_op_valid,
    s_op_ready,
    s_op_cancel,
    s_op_slot,
    s_op_deadline,
    s_op_dest,
    s_op_pos,
    s_op_epoch,
    s_expire_space,
    m_expire_valid,
    m_expire_slot,
    m_expire_deadline,
    m_expire_dest,
    m_expire_pos,
    m_expire_epoch,
    m_kill_valid,
    m_kill_slot,
    m_clearing
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter NUM_SLOTS = 16384;
  parameter SPACE_W = 3;

  // SIZES
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam PAYLOAD_W = BRU_TIME_W + BRU_DEST_W + BRU_POS_W + BRU_EPOCH_W;
  localparam LIST_W = 10;
  localparam BUCKETS = 704;  // 512 of level 0, 128 of level 1, 64 of level 2
  localparam [LIST_W-1:0] LIST_NONE = {LIST_W{1'b1}};
  localparam [2:0] LEVEL1_TAG = 3'b100;  // level-1 buckets are 512 to 639
  localparam [3:0] LEVEL2_TAG = 4'b1010;  // level-2 buckets are 640 to 703
  localparam BLOCK_W = BRU_TIME_W - 8;
  localparam FRAME_W = BRU_TIME_W - 14;
  localparam [BLOCK_W-1:0] BLOCK_ONE = 1;
  localparam [FRAME_W-1:0] FRAME_ONE = 1;
  localparam [FRAME_W-1:0] FRAME_LAST = 63;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam LAST_SLOT = NUM_SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = LAST_SLOT[SLOT_W-1:0];
  localparam [BRU_TIME_W-1:0] TIME_ONE = 1;
  localparam [SPACE_W-1:0] SPACE_ONE = 1;
  localparam [SPACE_W-1:0] SPACE_ZERO = 0;
  localparam NODE_BANKS = (NUM_SLOTS >= 4096) ? 16 : 1;
  localparam WALKS = 4;  // even and odd level-0 buckets, level-1 source, level-2 source
  localparam WALK_LEVEL1 = 2;
  localparam WALK_LEVEL2 = 3;

  // OPERATIONS
  // An arm takes three stage-1 cycles (read, unlink, link) and a cancel two (read, unlink).
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_NONE = 3'd0;
  localparam [OP_W-1:0] OP_READ_ARM = 3'd1;
  localparam [OP_W-1:0] OP_READ_CANCEL = 3'd2;
  localparam [OP_W-1:0] OP_UNLINK_ARM = 3'd3;
  localparam [OP_W-1:0] OP_UNLINK_CANCEL = 3'd4;
  localparam [OP_W-1:0] OP_LINK = 3'd5;
  localparam [OP_W-1:0] OP_POP = 3'd6;
  localparam [OP_W-1:0] OP_CASCADE = 3'd7;

  input wire clk;
  input wire rst;
  input wire [BRU_TIME_W-1:0] s_time_us;
  // ARMS AND CANCELS IN ORDER
  input wire s_op_valid;
  output wire s_op_ready;
  input wire s_op_cancel;
  input wire [SLOT_W-1:0] s_op_slot;
  input wire [BRU_TIME_W-1:0] s_op_deadline;
  input wire [BRU_DEST_W-1:0] s_op_dest;
  input wire [BRU_POS_W-1:0] s_op_pos;
  input wire [BRU_EPOCH_W-1:0] s_op_epoch;
  // EXPIRIES TO THE OUTPUT QUEUE
  input wire [SPACE_W-1:0] s_expire_space;
  output wire m_expire_valid;
  output wire [SLOT_W-1:0] m_expire_slot;
  output wire [BRU_TIME_W-1:0] m_expire_deadline;
  output wire [BRU_DEST_W-1:0] m_expire_dest;
  output wire [BRU_POS_W-1:0] m_expire_pos;
  output wire [BRU_EPOCH_W-1:0] m_expire_epoch;
  output wire m_kill_valid;
  output wire [SLOT_W-1:0] m_kill_slot;
  output wire m_clearing;

  // LIST CLEAR AFTER RESET
  // The node RAM cannot be reset, so every node is marked unlinked, one per cycle, while the
  // inputs are held off.
  reg clear_reg;
  reg [SLOT_W-1:0] clear_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_reg <= 1'b1;
      clear_index_reg <= {SLOT_W{1'b0}};
    end else if (clear_reg) begin
      clear_index_reg <= clear_index_reg + SLOT_ONE;
      if (clear_index_reg == SLOT_LAST) begin
        clear_reg <= 1'b0;
      end
    end
  end

  assign m_clearing = clear_reg;

  // STAGE 1 REGISTERS
  reg [OP_W-1:0] s1_op_reg;
  reg [SLOT_W-1:0] s1_node_reg;
  reg [LIST_W-1:0] s1_bucket_reg;  // bucket the stage-1 operation removes from or links into
  reg s1_level2_reg;
  reg [PAYLOAD_W-1:0] s1_payload_reg;

  // Word of a node read for an arm or a cancel, applied in the following cycle
  reg [SLOT_W-1:0] held_next_reg;
  reg [SLOT_W-1:0] held_prev_reg;

  // Cascaded node whose link into the level below follows one cycle after its removal
  reg pending_valid_reg;
  reg [SLOT_W-1:0] pending_node_reg;
  reg [LIST_W-1:0] pending_bucket_reg;

  // BUCKET STATE
  // Heads and tails are in RAM and meaningful only while the occupancy flop of their bucket is set.
  reg [BUCKETS-1:0] occupied_reg;
  wire [SLOT_W-1:0] read_head;  // bucket read by the stage-1 operation of the cycle before
  wire [SLOT_W-1:0] read_tail;
  wire [WALKS-1:0] walk_ready;
  wire [WALKS*SLOT_W-1:0] walk_heads;
  wire [WALKS*SLOT_W-1:0] walk_tails;
  wire [SLOT_W-1:0] due_head;
  wire [SLOT_W-1:0] popped_tail;
  wire [SLOT_W-1:0] level1_head = walk_heads[WALK_LEVEL1*SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] level1_tail = walk_tails[WALK_LEVEL1*SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] level2_head = walk_heads[WALK_LEVEL2*SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] level2_tail = walk_tails[WALK_LEVEL2*SLOT_W+:SLOT_W];

  // WHEEL TIME
  reg [BRU_TIME_W-1:0] wheel_time_reg;
  wire [LIST_W-1:0] due_bucket = {1'b0, wheel_time_reg[8:0]};
  wire [8:0] next_due_index = wheel_time_reg[8:0] + 9'd1;
  wire [LIST_W-1:0] next_due_bucket = {1'b0, next_due_index};
  wire [6:0] level1_source_index = wheel_time_reg[14:8] + 7'd1;
  wire [5:0] level2_source_index = wheel_time_reg[19:14] + 6'd1;
  wire [LIST_W-1:0] level1_source = {LEVEL1_TAG, level1_source_index};
  wire [LIST_W-1:0] level2_source = {LEVEL2_TAG, level2_source_index};

  // NODE RAMS
  // Walks read only the next and payload RAMs. The previous-link and bucket RAMs are read for
  // arms and cancels alone, so the walk address reaches half the macros.
  wire fetch_enable;
  wire [SLOT_W-1:0] fetch_address;
  wire walk_enable;
  wire [SLOT_W-1:0] walk_address;
  wire next_read_enable;
  wire [SLOT_W-1:0] next_read_address;
  reg next_write_enable;
  reg [SLOT_W-1:0] next_write_address;
  reg [SLOT_W-1:0] next_write_data;
  reg prev_write_enable;
  reg [SLOT_W-1:0] prev_write_address;
  reg [SLOT_W-1:0] prev_write_data;
  reg list_write_enable;
  reg [SLOT_W-1:0] list_write_address;
  reg [LIST_W-1:0] list_write_data;
  wire payload_write_enable;
  wire [SLOT_W-1:0] next_read_data;
  wire [SLOT_W-1:0] prev_read_data;
  wire [LIST_W-1:0] list_read_data;
  wire [PAYLOAD_W-1:0] payload_read_data;

  bru_timer_wheel_node_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS),
      .BANKS(NODE_BANKS)
  ) next_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (next_write_enable),
      .write_address(next_write_address),
      .write_data   (next_write_data),
      .read_enable  (next_read_enable),
      .read_address (next_read_address),
      .read_data    (next_read_data)
  );

  bru_timer_wheel_node_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS),
      .BANKS(NODE_BANKS)
  ) prev_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (prev_write_enable),
      .write_address(prev_write_address),
      .write_data   (prev_write_data),
      .read_enable  (fetch_enable),
      .read_address (fetch_address),
      .read_data    (prev_read_data)
  );

  bru_timer_wheel_node_ram #(
      .WIDTH(LIST_W),
      .DEPTH(NUM_SLOTS),
      .BANKS(NODE_BANKS)
  ) list_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (list_write_enable),
      .write_address(list_write_address),
      .write_data   (list_write_data),
      .read_enable  (fetch_enable),
      .read_address (fetch_address),
      .read_data    (list_read_data)
  );

  bru_timer_wheel_node_ram #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(NUM_SLOTS),
      .BANKS(NODE_BANKS)
  ) payload_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (payload_write_enable),
      .write_address(s1_node_reg),
      .write_data   (s1_payload_reg),
      .read_enable  (walk_enable),
      .read_address (walk_address),
      .read_data    (payload_read_data)
  );

  // WRITE BYPASS
  // A node read in the cycle that its word is written returns the old word, so the write of that
  // cycle is kept and replaces the read word in the next cycle.
  reg next_bypass_valid_reg;
  reg [SLOT_W-1:0] next_bypass_address_reg;
  reg [SLOT_W-1:0] next_bypass_data_reg;
  reg prev_bypass_valid_reg;
  reg [SLOT_W-1:0] prev_bypass_address_reg;
  reg [SLOT_W-1:0] prev_bypass_data_reg;
  reg list_bypass_valid_reg;
  reg [SLOT_W-1:0] list_bypass_address_reg;
  reg [LIST_W-1:0] list_bypass_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      next_bypass_valid_reg <= 1'b0;
      prev_bypass_valid_reg <= 1'b0;
      list_bypass_valid_reg <= 1'b0;
    end else begin
      next_bypass_valid_reg <= next_write_enable;
      prev_bypass_valid_reg <= prev_write_enable;
      list_bypass_valid_reg <= list_write_enable;
    end
  end

  always @(posedge clk) begin
    next_bypass_address_reg <= next_write_address;
    next_bypass_data_reg <= next_write_data;
    prev_bypass_address_reg <= prev_write_address;
    prev_bypass_data_reg <= prev_write_data;
    list_bypass_address_reg <= list_write_address;
    list_bypass_data_reg <= list_write_data;
  end

  wire next_bypass_hit = next_bypass_valid_reg && (next_bypass_address_reg == s1_node_reg);
  wire prev_bypass_hit = prev_bypass_valid_reg && (prev_bypass_address_reg == s1_node_reg);
  wire list_bypass_hit = list_bypass_valid_reg && (list_bypass_address_reg == s1_node_reg);
  wire [SLOT_W-1:0] node_next = next_bypass_hit ? next_bypass_data_reg : next_read_data;
  wire [SLOT_W-1:0] node_prev = prev_bypass_hit ? prev_bypass_data_reg : prev_read_data;
  wire [LIST_W-1:0] node_list = list_bypass_hit ? list_bypass_data_reg : list_read_data;
  localparam DEADLINE_LSB = PAYLOAD_W - BRU_TIME_W;
  wire [14:0] node_deadline = payload_read_data[DEADLINE_LSB+:15];  // bucket bits only

  // STAGE 1 DECODE
  wire s1_read = (s1_op_reg == OP_READ_ARM) || (s1_op_reg == OP_READ_CANCEL);
  wire s1_unlink_arm = (s1_op_reg == OP_UNLINK_ARM);
  wire s1_unlink_cancel = (s1_op_reg == OP_UNLINK_CANCEL);
  wire s1_link = (s1_op_reg == OP_LINK);
  wire s1_pop = (s1_op_reg == OP_POP);
  wire s1_cascade = (s1_op_reg == OP_CASCADE);
  wire s1_unlink = (s1_unlink_arm || s1_unlink_cancel) && (s1_bucket_reg != LIST_NONE);

  // REMOVE SIDE
  // Every removal names its bucket in a register: the walked bucket for a pop or a cascade, and
  // the bucket read in the cycle before for an unlink. A walk always takes the head.
  wire remove_active = s1_unlink || s1_pop || s1_cascade;
  wire [SLOT_W-1:0] popped_head;
  wire [SLOT_W-1:0] walked_head = s1_pop ? popped_head : s1_level2_reg ? level2_head : level1_head;
  wire [SLOT_W-1:0] walked_tail = s1_pop ? popped_tail : s1_level2_reg ? level2_tail : level1_tail;
  wire [SLOT_W-1:0] remove_head = s1_unlink ? read_head : walked_head;
  wire [SLOT_W-1:0] remove_tail = s1_unlink ? read_tail : walked_tail;
  wire remove_is_head = (remove_head == s1_node_reg);
  wire remove_is_tail = (remove_tail == s1_node_reg);
  wire [SLOT_W-1:0] remove_next = s1_unlink ? held_next_reg : node_next;

  // ADD SIDE
  // The link of an arm, or the pending link of the node cascaded in the cycle before. The two
  // never meet, because a link follows an unlink and a pending link follows a cascade.
  wire add_active = s1_link || pending_valid_reg;
  wire [SLOT_W-1:0] add_node = pending_valid_reg ? pending_node_reg : s1_node_reg;
  wire [LIST_W-1:0] add_bucket = pending_valid_reg ? pending_bucket_reg : s1_bucket_reg;
  wire add_occupied = occupied_reg[add_bucket];
  wire [SLOT_W-1:0] add_tail = read_tail;

  // A level-1 bucket drains into level 0 and a level-2 bucket into level 1, by deadline bits.
  wire [LIST_W-1:0] cascade_target = s1_level2_reg ? {LEVEL1_TAG, node_deadline[14:8]} :
      {1'b0, node_deadline[8:0]};

  // RAM WRITES
  // An unlink never shares a cycle with a link, so each RAM takes at most one write.
  always @* begin
    next_write_enable = 1'b0;
    next_write_address = held_prev_reg;
    next_write_data = held_next_reg;
    if (s1_unlink && !remove_is_head) begin
      next_write_enable = 1'b1;
    end else if (add_active && add_occupied) begin
      next_write_enable = 1'b1;
      next_write_address = add_tail;
      next_write_data = add_node;
    end
  end

  always @* begin
    prev_write_enable = 1'b0;
    prev_write_address = held_next_reg;
    prev_write_data = held_prev_reg;
    if (s1_unlink && !remove_is_tail) begin
      prev_write_enable = 1'b1;
    end else if (add_active && add_occupied) begin
      prev_write_enable = 1'b1;
      prev_write_address = add_node;
      prev_write_data = add_tail;
    end
  end

  always @* begin
    list_write_enable = 1'b0;
    list_write_address = s1_node_reg;
    list_write_data = LIST_NONE;
    if (clear_reg) begin
      list_write_enable  = 1'b1;
      list_write_address = clear_index_reg;
    end else if (s1_unlink || s1_pop) begin
      list_write_enable = 1'b1;
    end else if (add_active) begin
      list_write_enable  = 1'b1;
      list_write_address = add_node;
      list_write_data    = add_bucket;
    end
  end

  assign payload_write_enable = s1_link;

  // BUCKET UPDATES
  // A cycle removes from one bucket and adds to another, never both on one bucket. Head and tail
  // are meaningful only while the bucket is occupied, and a walk that empties its bucket leaves
  // the tail as it was.
  wire head_remove = remove_active && remove_is_head;
  wire tail_remove = s1_unlink && remove_is_tail;
  wire head_add = add_active && !add_occupied;

  always @(posedge clk) begin
    if (rst) begin
      occupied_reg <= {BUCKETS{1'b0}};
    end else begin
      if (remove_active && remove_is_head && remove_is_tail) begin
        occupied_reg[s1_bucket_reg] <= 1'b0;
      end
      if (add_active) begin
        occupied_reg[add_bucket] <= 1'b1;
      end
    end
  end

  // PENDING LINK
  always @(posedge clk) begin
    if (rst) begin
      pending_valid_reg <= 1'b0;
    end else begin
      pending_valid_reg <= s1_cascade;
    end
  end

  always @(posedge clk) begin
    if (s1_cascade) begin
      pending_node_reg   <= s1_node_reg;
      pending_bucket_reg <= cascade_target;
    end
  end

  // HELD NODE WORD
  // The pending link of this cycle is not in the word just read, so it is merged here.
  wire pending_is_node = pending_valid_reg && (pending_node_reg == s1_node_reg);
  wire pending_after_node = pending_valid_reg && occupied_reg[pending_bucket_reg] &&
      (add_tail == s1_node_reg);

  always @(posedge clk) begin
    if (s1_read) begin
      held_next_reg <= pending_after_node ? pending_node_reg : node_next;
      held_prev_reg <= pending_is_node ? add_tail : node_prev;
    end
  end

  // EXPIRY AND KILL OUTPUTS
  assign m_expire_valid = s1_pop;
  assign m_expire_slot = s1_node_reg;
  assign {m_expire_deadline, m_expire_dest, m_expire_pos, m_expire_epoch} = payload_read_data;
  assign m_kill_valid = s1_unlink_cancel;
  assign m_kill_slot = s1_node_reg;

  // WALK CONTINUATION
  // A pop or a cascade that did not take the last node hands the next node straight to the
  // read port, so a bucket drains at one node per cycle.
  wire pop_continues = s1_pop && !remove_is_tail;
  wire cascade_continues = s1_cascade && !remove_is_tail;

  // LEVEL-0 WALK CACHES
  // Even and odd level-0 buckets have a cache each, so the bucket after the due one is loaded
  // before the wheel steps into it.
  wire due_odd = wheel_time_reg[0];
  wire due_open = occupied_reg[due_bucket];
  wire next_open = occupied_reg[next_due_bucket];
  wire [LIST_W-1:0] even_bucket = due_odd ? next_due_bucket : due_bucket;
  wire [LIST_W-1:0] odd_bucket = due_odd ? due_bucket : next_due_bucket;
  wire even_open = due_odd ? next_open : due_open;
  wire odd_open = due_odd ? due_open : next_open;
  wire due_ready = due_odd ? walk_ready[1] : walk_ready[0];
  assign due_head = due_odd ? walk_heads[SLOT_W+:SLOT_W] : walk_heads[0+:SLOT_W];
  assign popped_head = s1_bucket_reg[0] ? walk_heads[SLOT_W+:SLOT_W] : walk_heads[0+:SLOT_W];
  assign popped_tail = s1_bucket_reg[0] ? walk_tails[SLOT_W+:SLOT_W] : walk_tails[0+:SLOT_W];

  // BACKGROUND CANDIDATES
  // Pops and cascades do not issue behind a read or an unlink, which may change a bucket head. A
  // link only appends to a bucket that is neither due nor, if it was empty, open for a cascade.
  // A walk starts from a head only when no cascade is in stage 1, so a pending link never meets
  // a removal from its own bucket, and a pop never follows a cascade, whose pending link takes
  // the bucket RAM write. Pops go first, so a cascade walk gives way for one cycle when the due
  // bucket has expiries. A walk that does not continue from stage 1 starts from the cached head
  // of its bucket, and waits while that cache is loaded.
  wire background_allowed = !clear_reg && !s1_read && !s1_unlink_arm && !s1_unlink_cancel;
  wire [SPACE_W-1:0] space_needed = s1_pop ? SPACE_ONE : SPACE_ZERO;
  wire expire_room = (s_expire_space > space_needed);
  wire pop_wanted = expire_room && (s1_pop ? pop_continues : due_open);
  wire pop_possible = pop_wanted && (s1_pop || due_ready);
  wire pop_available = background_allowed && !s1_cascade && pop_possible;
  wire [SLOT_W-1:0] pop_address = s1_pop ? node_next : due_head;

  wire level1_open = occupied_reg[level1_source];
  wire level2_open = occupied_reg[level2_source];
  reg cascade_wanted;
  reg [LIST_W-1:0] cascade_source;
  reg cascade_level2;
  reg [SLOT_W-1:0] cascade_address;

  always @* begin
    cascade_wanted  = 1'b0;
    cascade_source  = level1_source;
    cascade_level2  = 1'b0;
    cascade_address = level1_head;
    if (s1_cascade) begin
      cascade_wanted  = cascade_continues && !pop_wanted;
      cascade_source  = s1_bucket_reg;
      cascade_level2  = s1_level2_reg;
      cascade_address = node_next;
    end else if (pop_wanted) begin
      cascade_wanted = 1'b0;
    end else if (level1_open) begin
      cascade_wanted = walk_ready[WALK_LEVEL1];
    end else if (level2_open) begin
      cascade_wanted  = walk_ready[WALK_LEVEL2];
      cascade_source  = level2_source;
      cascade_level2  = 1'b1;
      cascade_address = level2_head;
    end
  end

  wire cascade_available = background_allowed && cascade_wanted;

  // WHEEL TIME ADVANCE
  // The wheel steps to the next tick once the due bucket is empty. It leaves a 256-tick block
  // only when both cascade sources are empty. It holds while an arm is linked, so a placement is
  // never more than one step old. At the end of a block it also holds while a cascaded node
  // waits for its link, which may go to the next cascade source.
  wire time_behind = (wheel_time_reg != s_time_us);
  wire block_end = &wheel_time_reg[7:0];
  wire sources_empty = !occupied_reg[level1_source] && !occupied_reg[level2_source];
  wire advance_wanted = !clear_reg && time_behind && !occupied_reg[due_bucket] &&
      (!block_end || sources_empty);
  wire advance = advance_wanted && !s1_link && !(block_end && pending_valid_reg);

  always @(posedge clk) begin
    if (clear_reg) begin
      wheel_time_reg <= s_time_us;
    end else if (advance) begin
      wheel_time_reg <= wheel_time_reg + TIME_ONE;
    end
  end

  // ARM RANGE
  // Level 0 holds the current and the next 256-tick block, level 1 the current and the next
  // 16,384-tick frame and level 2 the 62 frames after them. A deadline further out waits.
  wire [BRU_TIME_W-1:0] op_distance = s_op_deadline - wheel_time_reg;
  wire [FRAME_W-1:0] op_frame_distance = s_op_deadline[BRU_TIME_W-1:14] -
      wheel_time_reg[BRU_TIME_W-1:14];
  wire arm_in_range = op_distance[BRU_TIME_W-1] || (op_frame_distance <= FRAME_LAST);

  // ARM PLACEMENT
  // The bucket is chosen in the unlink cycle. An arm can get there after the wheel has passed
  // its deadline, because time moves while it waits in the deadline pipeline. It goes to the
  // bucket of the next tick, which the wheel cannot pass before the link.
  wire [BRU_TIME_W-1:0] arm_deadline = s1_payload_reg[PAYLOAD_W-1-:BRU_TIME_W];
  wire [BRU_TIME_W-1:0] deadline_distance = arm_deadline - wheel_time_reg;
  wire overdue = deadline_distance[BRU_TIME_W-1] || (deadline_distance == {BRU_TIME_W{1'b0}});
  wire [BLOCK_W-1:0] block_distance = arm_deadline[BRU_TIME_W-1:8] - wheel_time_reg[BRU_TIME_W-1:8];
  wire [FRAME_W-1:0] frame_distance = arm_deadline[BRU_TIME_W-1:14] -
      wheel_time_reg[BRU_TIME_W-1:14];
  wire place_level0 = (block_distance <= BLOCK_ONE);
  wire place_level1 = (frame_distance <= FRAME_ONE);
  wire [LIST_W-1:0] arm_bucket = overdue ? next_due_bucket :
      place_level0 ? {1'b0, arm_deadline[8:0]} :
      place_level1 ? {LEVEL1_TAG, arm_deadline[14:8]} : {LEVEL2_TAG, arm_deadline[19:14]};

  // BUCKET RAMS
  // A read names the bucket of the unlink, of the link or of the pending link in the cycle
  // before the step that needs it.
  wire [LIST_W-1:0] unlink_bucket = pending_is_node ? pending_bucket_reg : node_list;
  wire bucket_read_valid = (s1_read && (unlink_bucket != LIST_NONE)) || s1_unlink_arm || s1_cascade;
  wire [LIST_W-1:0] bucket_read = s1_read ? unlink_bucket :
      s1_unlink_arm ? arm_bucket : cascade_target;

  bru_timer_wheel_buckets #(
      .SLOT_W(SLOT_W),
      .LIST_W(LIST_W),
      .WALKS (WALKS)
  ) buckets (
      .clk                (clk),
      .rst                (rst),
      .s_remove_head_valid(head_remove),
      .s_remove_tail_valid(tail_remove),
      .s_remove_bucket    (s1_bucket_reg),
      .s_remove_head      (remove_next),
      .s_remove_tail      (held_prev_reg),
      .s_add_valid        (add_active),
      .s_add_head_valid   (head_add),
      .s_add_bucket       (add_bucket),
      .s_add_node         (add_node),
      .s_read_valid       (bucket_read_valid),
      .s_read_bucket      (bucket_read),
      .m_read_head        (read_head),
      .m_read_tail        (read_tail),
      .s_walk_bucket      ({level2_source, level1_source, odd_bucket, even_bucket}),
      .s_walk_wanted      ({level2_open, level1_open, odd_open, even_open}),
      .m_walk_ready       (walk_ready),
      .m_walk_head        (walk_heads),
      .m_walk_tail        (walk_tails)
  );

  // ISSUE
  // The unlink and the link of an arm, and the unlink of a cancel, follow their read directly.
  // Arms and cancels take turns with pops and cascades when both wait, so after an arm or a
  // cancel the stage may stay idle for a cycle until a walk can start.
  reg prefer_background_reg;
  wire issue_unlink = s1_read;
  wire issue_link = s1_unlink_arm;
  wire foreground_available = s_op_valid && !clear_reg && !s1_read && !s1_unlink_arm &&
      (s_op_cancel || arm_in_range);
  wire background_wanted = !clear_reg && ((!s1_cascade && pop_possible) || cascade_wanted);
  wire issue_foreground = foreground_available && (!background_wanted || !prefer_background_reg);
  wire issue_pop = !issue_foreground && pop_available;
  wire issue_cascade = !issue_foreground && !pop_available && cascade_available;

  assign s_op_ready = issue_foreground;
  assign fetch_enable = issue_foreground;
  assign fetch_address = s_op_slot;
  assign walk_enable = issue_pop || issue_cascade;
  assign walk_address = issue_pop ? pop_address : cascade_address;
  assign next_read_enable = fetch_enable || walk_enable;
  assign next_read_address = issue_foreground ? s_op_slot : walk_address;

  always @(posedge clk) begin
    if (rst) begin
      prefer_background_reg <= 1'b0;
    end else if (issue_foreground) begin
      prefer_background_reg <= 1'b1;
    end else if (issue_pop || issue_cascade) begin
      prefer_background_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_op_reg <= OP_NONE;
    end else if (issue_unlink) begin
      s1_op_reg <= (s1_op_reg == OP_READ_ARM) ? OP_UNLINK_ARM : OP_UNLINK_CANCEL;
    end else if (issue_link) begin
      s1_op_reg <= OP_LINK;
    end else if (issue_foreground) begin
      s1_op_reg <= s_op_cancel ? OP_READ_CANCEL : OP_READ_ARM;
    end else if (issue_pop) begin
      s1_op_reg <= OP_POP;
    end else if (issue_cascade) begin
      s1_op_reg <= OP_CASCADE;
    end else begin
      s1_op_reg <= OP_NONE;
    end
  end

  // The unlink takes the bucket just read, with the pending link of this cycle merged in.
  always @(posedge clk) begin
    if (issue_unlink) begin
      s1_bucket_reg <= unlink_bucket;
    end else if (issue_link) begin
      s1_bucket_reg <= arm_bucket;
    end else if (issue_foreground) begin
      s1_node_reg <= s_op_slot;
      s1_payload_reg <= {s_op_deadline, s_op_dest, s_op_pos, s_op_epoch};
    end else if (issue_pop) begin
      s1_node_reg   <= pop_address;
      s1_bucket_reg <= due_bucket;
    end else if (issue_cascade) begin
      s1_node_reg   <= cascade_address;
      s1_bucket_reg <= cascade_source;
      s1_level2_reg <= cascade_level2;
    end
  end

endmodule
