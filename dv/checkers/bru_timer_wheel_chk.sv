// Handshake, list and wheel-time assertions for bru_timer_wheel.
module bru_timer_wheel_chk #(
    parameter int NUM_SLOTS = 16384,
    parameter int ARM_LANES = 4,
    parameter int BUCKETS   = 704,
    parameter int NODE_W    = $clog2(NUM_SLOTS)  // node numbers inside the lists
) (
    input logic                    clk,
    input logic                    rst,
    input logic [            31:0] s_time_us,
    input logic [   ARM_LANES-1:0] s_arm_valid,
    input logic [   ARM_LANES-1:0] s_arm_ready,
    input logic [ARM_LANES*14-1:0] s_arm_slot,
    input logic [ ARM_LANES*5-1:0] s_arm_dest,
    input logic [ARM_LANES*14-1:0] s_arm_pos,
    input logic [ ARM_LANES*8-1:0] s_arm_epoch,
    input logic                    s_cancel_valid,
    input logic                    s_cancel_ready,
    input logic [            13:0] s_cancel_slot,
    input logic                    m_expire_valid,
    input logic                    m_expire_ready,
    input logic [            13:0] m_expire_slot,
    input logic [             4:0] m_expire_dest,
    input logic [            13:0] m_expire_pos,
    input logic [             7:0] m_expire_epoch,
    input logic [            31:0] expire_deadline,
    // list internals
    input logic                    clearing,
    input logic [            31:0] wheel_time,
    input logic                    advance,
    input logic [             2:0] stage1_op,
    input logic [      NODE_W-1:0] stage1_node,
    input logic [            58:0] stage1_payload,   // deadline, destination, position, epoch
    input logic                    stage1_level2,
    input logic [             9:0] stage1_bucket,
    input logic [             9:0] due_bucket,
    input logic                    remove_is_head,
    input logic                    remove_is_tail,
    input logic                    unlink,
    input logic [      NODE_W-1:0] add_node,
    input logic [             9:0] add_bucket,
    input logic                    add_active,
    input logic                    head_remove,
    input logic                    head_add,
    input logic                    tail_remove,
    input logic [             3:0] walk_ready,
    input logic [    4*NODE_W-1:0] walk_heads,
    input logic                    pending_valid,
    input logic [     BUCKETS-1:0] occupied,
    input logic [             2:0] queue_count,
    input logic                    queue_push
);

  localparam logic [2:0] OP_NONE = 3'd0;
  localparam logic [2:0] OP_READ_ARM = 3'd1;
  localparam logic [2:0] OP_READ_CANCEL = 3'd2;
  localparam logic [2:0] OP_UNLINK_ARM = 3'd3;
  localparam logic [2:0] OP_UNLINK_CANCEL = 3'd4;
  localparam logic [2:0] OP_LINK = 3'd5;
  localparam logic [2:0] OP_POP = 3'd6;
  localparam logic [2:0] OP_CASCADE = 3'd7;
  localparam logic [9:0] LIST_NONE = 10'h3ff;

  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  // SLOT RANGE
  // The wheel keeps the low bits of a slot field, so every accepted slot must be below NUM_SLOTS.
  logic slot_out_of_range;
  always_comb begin
    slot_out_of_range = s_cancel_valid && int'(s_cancel_slot) >= NUM_SLOTS;
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      if (s_arm_valid[lane] && int'(s_arm_slot[lane*14+:14]) >= NUM_SLOTS) slot_out_of_range = 1'b1;
    end
  end

  slot_in_range :
  assert property (@(posedge clk) disable iff (rst) !slot_out_of_range)
  else $error("bru_timer_wheel_chk: arm or cancel of a slot at or above %0d", NUM_SLOTS);

  wire walk = stage1_op == OP_POP || stage1_op == OP_CASCADE;

  // HANDSHAKES
  expire_held :
  assert property (@(posedge clk) disable iff (rst)
      m_expire_valid && !m_expire_ready |=> m_expire_valid &&
      $stable(
      {m_expire_slot, m_expire_dest, m_expire_pos, m_expire_epoch}
  ))
  else $error("bru_timer_wheel_chk: expiry dropped or changed while held");

  no_ready_in_reset :
  assert property (@(posedge clk) clocked && rst |-> s_arm_ready == '0 && !s_cancel_ready)
  else $error("bru_timer_wheel_chk: input ready during reset");

  no_ready_while_clearing :
  assert property (@(posedge clk) disable iff (rst)
      clearing |-> s_arm_ready == '0 && !s_cancel_ready)
  else $error("bru_timer_wheel_chk: input ready while the lists are cleared");

  // WHEEL TIME
  wheel_time_not_ahead :
  assert property (@(posedge clk) disable iff (rst || clearing) !clocked || $signed(
      s_time_us - wheel_time
  ) >= 0)
  else $error("bru_timer_wheel_chk: wheel time %0d ahead of TIME_US %0d", wheel_time, s_time_us);

  wheel_time_steps :
  assert property (@(posedge clk) disable iff (rst || clearing) clocked && !$past(
      clearing
  ) && !$past(
      rst
  ) |-> wheel_time - $past(
      wheel_time
  ) <= 32'd1)
  else $error("bru_timer_wheel_chk: wheel time jumped");

  // Level 0 holds the current block from the wheel time on and the next block. A bucket of the
  // current block behind the wheel, or a cascade source bucket of the current block or frame,
  // would hold timers that the wheel has passed.
  logic [511:0] behind;
  always_comb begin
    for (int index = 0; index < 512; index++) begin
      behind[index] = (index[8] == wheel_time[8]) && (index[7:0] < wheel_time[7:0]);
    end
  end

  no_timer_behind_wheel :
  assert property (@(posedge clk) disable iff (rst || clearing) (occupied[511:0] & behind) == '0)
  else
    $error("bru_timer_wheel_chk: a level-0 bucket behind wheel time %0d holds timers", wheel_time);

  no_timer_in_passed_source :
  assert property (@(posedge clk) disable iff (rst || clearing)
      !occupied[{3'b100, wheel_time[14:8]}] && !occupied[{4'b1010, wheel_time[19:14]}])
  else $error("bru_timer_wheel_chk: a cascade source of the current block or frame holds timers");

  // A cascaded node is linked in the cycle after its removal. The block does not end before.
  block_waits_for_link :
  assert property (@(posedge clk) disable iff (rst || clearing)
      pending_valid && (&wheel_time[7:0]) |-> !advance)
  else $error("bru_timer_wheel_chk: wheel left a block with a cascaded node unlinked");

  // LISTS
  walk_takes_head :
  assert property (@(posedge clk) disable iff (rst) walk |-> remove_is_head)
  else $error("bru_timer_wheel_chk: pop or cascade of node %0d that is not a head", stage1_node);

  pop_from_due_bucket :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_POP |-> stage1_bucket == due_bucket)
  else $error("bru_timer_wheel_chk: pop from bucket %0d, due %0d", stage1_bucket, due_bucket);

  cascade_links_next :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_CASCADE |=> pending_valid && add_node == $past(
      stage1_node
  ) && add_bucket != $past(
      stage1_bucket
  ) && add_bucket != due_bucket)
  else $error("bru_timer_wheel_chk: cascade of node %0d not linked below", $past(stage1_node));

  // A pending link shares its cycle only with steps that write no RAM and remove from another
  // bucket.
  pending_link_alone :
  assert property (@(posedge clk) disable iff (rst) pending_valid |->
      (stage1_op == OP_NONE || stage1_op == OP_READ_ARM || stage1_op == OP_READ_CANCEL ||
       (stage1_op == OP_CASCADE && stage1_bucket != add_bucket)))
  else
    $error(
        "bru_timer_wheel_chk: pending link of node %0d meets stage-1 op %0d", add_node, stage1_op
    );

  arm_sequence :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_READ_ARM |=> stage1_op == OP_UNLINK_ARM && $stable(
      stage1_node
  ) ##1 stage1_op == OP_LINK && $stable(
      stage1_node
  ))
  else $error("bru_timer_wheel_chk: arm of node %0d not unlinked and linked in turn", stage1_node);

  cancel_sequence :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_READ_CANCEL |=> stage1_op == OP_UNLINK_CANCEL && $stable(
      stage1_node
  ))
  else $error("bru_timer_wheel_chk: cancel of node %0d not unlinked", stage1_node);

  link_in_range :
  assert property (@(posedge clk) disable iff (rst) add_active |-> add_bucket < 10'(BUCKETS))
  else $error("bru_timer_wheel_chk: link into bucket %0d", add_bucket);

  // The payload RAM has no bypass, so a walk never reads a node linked in the cycle before.
  walk_not_after_link :
  assert property (@(posedge clk) disable iff (rst) walk && $past(
      stage1_op
  ) == OP_LINK |-> $past(
      stage1_node
  ) != stage1_node)
  else $error("bru_timer_wheel_chk: walk read of node %0d right behind its link", stage1_node);

  // A placement is at most one step old when the link lands.
  no_step_during_link :
  assert property (@(posedge clk) disable iff (rst) stage1_op == OP_LINK |-> !advance)
  else $error("bru_timer_wheel_chk: wheel stepped during a link");

  // MEMBERSHIP MODEL
  // The bucket of every node, kept from the list steps. An unlink must name the bucket that
  // holds its node, and a bucket is occupied exactly while it holds a node.
  localparam int LIMBO = 1024;  // cascaded, link pending
  int member[NUM_SLOTS];
  int count[BUCKETS];
  int linked;
  int touched_remove;
  int touched_add;

  always_ff @(posedge clk) begin
    touched_remove <= -1;
    touched_add <= -1;
    if (rst || clearing) begin
      for (int node = 0; node < NUM_SLOTS; node++) member[node] <= int'(LIST_NONE);
      for (int index = 0; index < BUCKETS; index++) count[index] <= 0;
      linked <= 0;
    end else begin
      if (unlink || walk) begin
        count[stage1_bucket] <= count[stage1_bucket] - 1;
        member[stage1_node] <= (stage1_op == OP_CASCADE) ? LIMBO : int'(LIST_NONE);
        touched_remove <= int'(stage1_bucket);
      end
      if (add_active) begin
        count[add_bucket] <= count[add_bucket] + 1;
        member[add_node] <= int'(add_bucket);
        touched_add <= int'(add_bucket);
      end
      linked <= linked + int'(stage1_op == OP_LINK) - int'(unlink) - int'(stage1_op == OP_POP);
    end
  end

  unlink_from_own_bucket :
  assert property (@(posedge clk) disable iff (rst || clearing)
      stage1_op == OP_UNLINK_ARM || stage1_op == OP_UNLINK_CANCEL |->
      int'(stage1_bucket) == member[stage1_node])
  else
    $error(
        "bru_timer_wheel_chk: unlink of node %0d from bucket %0d, model %0d",
        stage1_node,
        stage1_bucket,
        member[stage1_node]
    );

  walk_from_own_bucket :
  assert property (@(posedge clk) disable iff (rst || clearing)
      walk |-> int'(stage1_bucket) == member[stage1_node])
  else
    $error(
        "bru_timer_wheel_chk: walk takes node %0d of bucket %0d from bucket %0d",
        stage1_node,
        member[stage1_node],
        stage1_bucket
    );

  tail_is_last :
  assert property (@(posedge clk) disable iff (rst || clearing)
      walk |-> remove_is_tail == (count[stage1_bucket] == 1))
  else
    $error(
        "bru_timer_wheel_chk: bucket %0d ends at node %0d with %0d nodes",
        stage1_bucket,
        stage1_node,
        count[stage1_bucket]
    );

  occupied_matches_remove :
  assert property (@(posedge clk) disable iff (rst || clearing) touched_remove >= 0 |->
      occupied[touched_remove] == (count[touched_remove] != 0))
  else
    $error(
        "bru_timer_wheel_chk: bucket %0d occupied %0d with %0d nodes",
        touched_remove,
        occupied[touched_remove],
        count[touched_remove]
    );

  occupied_matches_add :
  assert property (@(posedge clk) disable iff (rst || clearing) touched_add >= 0 |->
      occupied[touched_add] && count[touched_add] != 0)
  else $error("bru_timer_wheel_chk: bucket %0d empty after a link", touched_add);

  linked_in_range :
  assert property (@(posedge clk) disable iff (rst) linked >= 0 && linked <= NUM_SLOTS)
  else $error("bru_timer_wheel_chk: %0d nodes linked", linked);

  empty_wheel_has_no_node :
  assert property (@(posedge clk) disable iff (rst || clearing)
      occupied == '0 && !pending_valid |-> linked == 0)
  else $error("bru_timer_wheel_chk: %0d nodes linked with every bucket empty", linked);

  // OUTPUT QUEUE
  queue_not_overfilled :
  assert property (@(posedge clk) disable iff (rst) queue_count <= 3'd4)
  else $error("bru_timer_wheel_chk: output queue holds %0d", queue_count);

  // OPERATIONS IN FLIGHT
  // Arms and cancels accepted and not yet read by the lists, per slot. A popped expiry is
  // dropped exactly when its slot has one in flight, because that operation replaces it.
  localparam int EVENTS = ARM_LANES + 2;
  int in_flight[NUM_SLOTS];
  logic [13:0] event_slot[EVENTS];
  int event_delta[EVENTS];

  always_comb begin
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      event_slot[lane]  = s_arm_slot[lane*14+:14];
      event_delta[lane] = int'(s_arm_valid[lane] && s_arm_ready[lane]);
    end
    event_slot[ARM_LANES] = s_cancel_slot;
    event_delta[ARM_LANES] = int'(s_cancel_valid && s_cancel_ready);
    event_slot[ARM_LANES+1] = stage1_node;
    event_delta[ARM_LANES+1] = -int'(stage1_op == OP_READ_ARM || stage1_op == OP_READ_CANCEL);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int node = 0; node < NUM_SLOTS; node++) in_flight[node] <= 0;
    end else begin
      for (int index = 0; index < EVENTS; index++) begin
        int total;
        total = 0;
        for (int other = 0; other < EVENTS; other++) begin
          if (event_slot[other] == event_slot[index]) total += event_delta[other];
        end
        if (total != 0) in_flight[event_slot[index]] <= in_flight[event_slot[index]] + total;
      end
    end
  end

  expiry_dropped_when_superseded :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_POP |-> queue_push == (in_flight[stage1_node] == 0))
  else
    $error(
        "bru_timer_wheel_chk: expiry of slot %0d with %0d operations in flight, pushed %0d",
        stage1_node,
        in_flight[stage1_node],
        queue_push
    );

  in_flight_not_negative :
  assert property (@(posedge clk) disable iff (rst) in_flight[stage1_node] >= 0)
  else $error("bru_timer_wheel_chk: slot %0d read with no operation accepted", stage1_node);

  queue_push_has_room :
  assert property (@(posedge clk) disable iff (rst) queue_push |-> queue_count < 3'd4 ||
      m_expire_ready || !m_expire_valid)
  else $error("bru_timer_wheel_chk: expiry pushed into a full queue");

  // BUCKET RAMS
  // A walk in stage 1 takes the cached head of its bucket. The heads of level 1 have a RAM bank of
  // their own, so the two head writes of a cycle never meet in one bank.
  function automatic logic level1_bucket(logic [9:0] bucket);
    return bucket[9:7] == 3'b100;
  endfunction

  wire [1:0] walk_cache = (stage1_op == OP_POP) ? {1'b0, stage1_bucket[0]} :
      stage1_level2 ? 2'd3 : 2'd2;

  walk_from_cache :
  assert property (@(posedge clk) disable iff (rst) walk |-> walk_ready[walk_cache] &&
      walk_heads[walk_cache*NODE_W+:NODE_W] == stage1_node)
  else $error("bru_timer_wheel_chk: walk of node %0d not from its cached head", stage1_node);

  one_head_write_per_bank :
  assert property (@(posedge clk) disable iff (rst) head_remove && head_add |-> level1_bucket(
      stage1_bucket
  ) != level1_bucket(
      add_bucket
  ))
  else
    $error(
        "bru_timer_wheel_chk: head writes of buckets %0d and %0d in one bank",
        stage1_bucket,
        add_bucket
    );

  one_tail_write :
  assert property (@(posedge clk) disable iff (rst) !(tail_remove && add_active))
  else $error("bru_timer_wheel_chk: two tail writes in one cycle");

  // ARM ORDER
  // Arms and cancels of one slot reach the lists in the order they were accepted. Arms accepted
  // in one cycle may come in either order, and a cancel of the same cycle comes after them. An
  // arm is known by its destination, position and epoch.
  typedef struct {
    longint accepted;
    bit cancel;
    logic [26:0] tag;
  } order_t;

  order_t order[int][$];
  longint cycle_count = 0;
  bit order_ok;

  function automatic bit order_front_arm(int slot, logic [26:0] tag);
    if (!order.exists(slot) || order[slot].size() == 0) return 1'b0;
    foreach (order[slot][index]) begin
      if (order[slot][index].accepted != order[slot][0].accepted || order[slot][index].cancel)
        return 1'b0;
      if (order[slot][index].tag == tag) begin
        order[slot].delete(index);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit order_front_cancel(int slot);
    if (!order.exists(slot) || order[slot].size() == 0 || !order[slot][0].cancel) return 1'b0;
    void'(order[slot].pop_front());
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    order_ok <= 1'b1;
    if (rst) begin
      order.delete();
    end else begin
      if (stage1_op == OP_READ_ARM) begin
        order_ok <= order_front_arm(int'(stage1_node), stage1_payload[26:0]);
      end else if (stage1_op == OP_READ_CANCEL) begin
        order_ok <= order_front_cancel(int'(stage1_node));
      end
      for (int lane = 0; lane < ARM_LANES; lane++) begin
        if (s_arm_valid[lane] && s_arm_ready[lane]) begin
          order[int'(s_arm_slot[lane*14+:14])].push_back(
              '{cycle_count, 1'b0,
              {s_arm_dest[lane*5+:5], s_arm_pos[lane*14+:14], s_arm_epoch[lane*8+:8]}});
        end
      end
      if (s_cancel_valid && s_cancel_ready) begin
        order[int'(s_cancel_slot)].push_back('{cycle_count, 1'b1, 27'd0});
      end
    end
  end

  arm_order_kept :
  assert property (@(posedge clk) disable iff (rst) order_ok)
  else $error("bru_timer_wheel_chk: an arm or cancel reached the lists out of its accept order");

  // TIMER LIFETIME
  // No expiry leaves before its deadline. One slot at a time is tracked from an arm accepted
  // while nothing else of that slot is in flight: unless another arm or cancel of the slot is
  // accepted, its timer expires exactly once and at most one tick after its deadline. Lateness
  // is checked only while ticks are at least LONG_TICK cycles and the output has not been held
  // off since the arm, because dense buckets at short ticks and a held output may delay it. An
  // arm or cancel of the slot accepted RACE_CYCLES or more before the deadline tick removes it.
  localparam int LONG_TICK = 256;
  localparam int TRACK_IDLE = 0;
  localparam int TRACK_ACCEPTED = 1;
  localparam int TRACK_ARMED = 2;
  localparam int TRACK_FIRED = 3;
  localparam int TRACK_SUPERSEDED = 4;
  localparam int RACE_CYCLES = 24;

  int track_state;
  logic [13:0] track_slot;
  logic [58:0] track_payload;
  bit track_quiet;
  longint track_superseded_at;
  bit track_removed;
  int tick_length;
  int last_tick_length;
  logic [31:0] last_time;

  wire [31:0] track_deadline = track_payload[58:27];
  wire expire_taken = m_expire_valid && m_expire_ready;
  wire track_hit = expire_taken && m_expire_slot == track_slot &&
      {expire_deadline, m_expire_dest, m_expire_pos, m_expire_epoch} == track_payload;
  wire track_overdue = $signed(s_time_us - track_deadline) > 1;
  wire track_lateness_checked = track_state == TRACK_ARMED && track_quiet &&
      last_tick_length >= LONG_TICK;
  logic track_touched;
  logic start_found;
  logic [13:0] start_slot;

  always_comb begin
    track_touched = s_cancel_valid && s_cancel_ready && s_cancel_slot == track_slot;
    start_found = 1'b0;
    start_slot = '0;
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      if (s_arm_valid[lane] && s_arm_ready[lane]) begin
        if (s_arm_slot[lane*14+:14] == track_slot) track_touched = 1'b1;
        if (!start_found) begin
          start_found = 1'b1;
          start_slot  = s_arm_slot[lane*14+:14];
        end
      end
    end
  end

  function automatic bit start_alone(logic [13:0] slot);
    int count;
    count = int'(s_cancel_valid && s_cancel_ready && s_cancel_slot == slot);
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      count += int'(s_arm_valid[lane] && s_arm_ready[lane] && s_arm_slot[lane*14+:14] == slot);
    end
    return count == 1 && in_flight[slot] == 0;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_length <= 0;
      last_tick_length <= 0;
    end else if (s_time_us != last_time) begin
      tick_length <= 1;
      last_tick_length <= tick_length;
    end else begin
      tick_length <= tick_length + 1;
    end
    last_time <= s_time_us;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      track_state <= TRACK_IDLE;
      track_slot  <= '0;
    end else if (track_state == TRACK_ARMED && track_touched) begin
      track_state <= TRACK_SUPERSEDED;
      track_superseded_at <= cycle_count;
      track_removed <= 1'b0;
    end else if (track_state != TRACK_IDLE && track_touched) begin
      track_state <= TRACK_IDLE;
    end else begin
      case (track_state)
        TRACK_IDLE:
        if (start_found && start_alone(start_slot)) begin
          track_state <= TRACK_ACCEPTED;
          track_slot  <= start_slot;
          track_quiet <= 1'b1;
        end
        TRACK_ACCEPTED:
        if (stage1_op == OP_READ_ARM && stage1_node == track_slot) begin
          track_state   <= TRACK_ARMED;
          track_payload <= stage1_payload;
        end
        TRACK_ARMED: if (track_hit) track_state <= TRACK_FIRED;
        TRACK_FIRED: if ($signed(s_time_us - track_deadline) > 64) track_state <= TRACK_IDLE;
        TRACK_SUPERSEDED: begin
          if (s_time_us == track_deadline && last_time != track_deadline &&
              cycle_count - track_superseded_at >= RACE_CYCLES) begin
            track_removed <= 1'b1;
          end
          if (track_hit || $signed(s_time_us - track_deadline) > 64) track_state <= TRACK_IDLE;
        end
        default: ;
      endcase
      if (m_expire_valid && !m_expire_ready) track_quiet <= 1'b0;
    end
  end


  expiry_not_early :
  assert property (@(posedge clk) disable iff (rst) expire_taken |-> $signed(
      s_time_us - expire_deadline
  ) >= 0)
  else
    $error(
        "bru_timer_wheel_chk: slot %0d expired at %0d before its deadline %0d",
        m_expire_slot,
        s_time_us,
        expire_deadline
    );

  tracked_timer_once :
  assert property (@(posedge clk) disable iff (rst) track_state == TRACK_FIRED |-> !track_hit)
  else $error("bru_timer_wheel_chk: timer of slot %0d expired twice", track_slot);

  tracked_timer_in_time :
  assert property (@(posedge clk) disable iff (rst) track_lateness_checked |-> !track_overdue)
  else
    $error(
        "bru_timer_wheel_chk: timer of slot %0d due %0d not expired at %0d",
        track_slot,
        track_deadline,
        s_time_us
    );

  tracked_timer_removed :
  assert property (@(posedge clk) disable iff (rst)
      track_state == TRACK_SUPERSEDED && track_removed |-> !track_hit)
  else $error("bru_timer_wheel_chk: slot %0d fired after a replacement in time", track_slot);

  tracked_timer_checked :
  cover property (@(posedge clk) disable iff (rst) track_lateness_checked && track_hit);

endmodule
