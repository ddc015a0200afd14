// Handshake, list and wheel-time assertions for bru_timer_wheel.
module bru_timer_wheel_chk #(
    parameter int NUM_SLOTS = 16384,
    parameter int ARM_LANES = 4,
    parameter int BUCKETS   = 704
) (
    input logic                 clk,
    input logic                 rst,
    input logic [         31:0] s_time_us,
    input logic [ARM_LANES-1:0] s_arm_ready,
    input logic                 s_cancel_ready,
    input logic                 m_expire_valid,
    input logic                 m_expire_ready,
    input logic [         13:0] m_expire_slot,
    input logic [          4:0] m_expire_dest,
    input logic [         13:0] m_expire_pos,
    input logic [          7:0] m_expire_epoch,
    // list internals
    input logic                 clearing,
    input logic [         31:0] wheel_time,
    input logic [          2:0] stage1_op,
    input logic [         13:0] stage1_node,
    input logic [          9:0] stage1_bucket,
    input logic [          9:0] due_bucket,
    input logic                 remove_is_head,
    input logic                 unlink,
    input logic [          9:0] add_bucket,
    input logic                 add_active,
    input logic [  BUCKETS-1:0] occupied,
    input logic [          2:0] queue_count,
    input logic                 queue_push
);

  localparam logic [2:0] OP_ARM = 3'd1;
  localparam logic [2:0] OP_LINK = 3'd2;
  localparam logic [2:0] OP_POP = 3'd4;
  localparam logic [2:0] OP_CASCADE = 3'd5;

  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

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

  // LISTS
  walk_takes_head :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_POP || stage1_op == OP_CASCADE |-> remove_is_head)
  else $error("bru_timer_wheel_chk: pop or cascade of node %0d that is not a head", stage1_node);

  pop_from_due_bucket :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_POP |-> stage1_bucket == due_bucket)
  else $error("bru_timer_wheel_chk: pop from bucket %0d, due %0d", stage1_bucket, due_bucket);

  cascade_moves :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_CASCADE |-> add_bucket != stage1_bucket && add_bucket != due_bucket)
  else $error("bru_timer_wheel_chk: cascade into bucket %0d", add_bucket);

  link_after_arm :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_ARM |=> stage1_op == OP_LINK && $stable(
      stage1_node
  ))
  else $error("bru_timer_wheel_chk: arm of node %0d not followed by its link", stage1_node);

  link_in_range :
  assert property (@(posedge clk) disable iff (rst) add_active |-> add_bucket < 10'(BUCKETS))
  else $error("bru_timer_wheel_chk: link into bucket %0d", add_bucket);

  // The payload RAM has no bypass, so a walk never reads a node linked in the cycle before.
  walk_not_after_link :
  assert property (@(posedge clk) disable iff (rst)
      stage1_op == OP_POP || stage1_op == OP_CASCADE |-> $past(
      stage1_op
  ) != OP_LINK)
  else $error("bru_timer_wheel_chk: walk read right behind a link");

  // LINKED NODE COUNT
  // Every link adds one node and every unlink or pop takes one, so empty buckets mean no node.
  int linked = 0;
  always_ff @(posedge clk) begin
    if (rst) linked <= 0;
    else linked <= linked + int'(stage1_op == OP_LINK) - int'(unlink) - int'(stage1_op == OP_POP);
  end

  linked_in_range :
  assert property (@(posedge clk) disable iff (rst) linked >= 0 && linked <= NUM_SLOTS)
  else $error("bru_timer_wheel_chk: %0d nodes linked", linked);

  empty_wheel_has_no_node :
  assert property (@(posedge clk) disable iff (rst || clearing)
      occupied == '0 && stage1_op != OP_LINK && stage1_op != OP_ARM |-> linked == 0)
  else $error("bru_timer_wheel_chk: %0d nodes linked with every bucket empty", linked);

  // OUTPUT QUEUE
  queue_not_overfilled :
  assert property (@(posedge clk) disable iff (rst) queue_count <= 3'd4)
  else $error("bru_timer_wheel_chk: output queue holds %0d", queue_count);

  queue_push_has_room :
  assert property (@(posedge clk) disable iff (rst) queue_push |-> queue_count < 3'd4 ||
      m_expire_ready || !m_expire_valid)
  else $error("bru_timer_wheel_chk: expiry pushed into a full queue");

endmodule
