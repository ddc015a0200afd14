// Timer lifetime proof harness for bru_timer_wheel at two slots, with one tracked slot.
module bru_timer_wheel_formal #(
    parameter NUM_SLOTS = 2,
    parameter NUM_DESTS = 2,
    parameter ARM_LANES = 2,
    parameter RTO_TICKS = 1,  // RTO of the tracked destination
    parameter LATE_CYCLES = 12,  // cycles from the deadline tick to the expiry, at most
    parameter OPS_MAX = 4,  // arms and cancels accepted after reset, at most
    parameter [31:0] START_TIME = 32'h0000_00fe  // TIME_US in the first cycle
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic [                           31:0] s_time_us,
    input logic [               NUM_DESTS*16-1:0] s_dest_rto,
    input logic [                  ARM_LANES-1:0] s_arm_valid,
    input logic [ARM_LANES*$clog2(NUM_SLOTS)-1:0] s_arm_slot,
    input logic [                ARM_LANES*5-1:0] s_arm_dest,
    input logic [               ARM_LANES*14-1:0] s_arm_pos,
    input logic [                ARM_LANES*8-1:0] s_arm_epoch,
    input logic [                ARM_LANES*4-1:0] s_arm_retries,
    input logic                                   s_cancel_valid,
    input logic [          $clog2(NUM_SLOTS)-1:0] s_cancel_slot,
    input logic                                   m_expire_ready,
    input logic [          $clog2(NUM_SLOTS)-1:0] pick_slot
);

  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam FIELD_W = 14;  // slot field on the wheel ports
  localparam TAG_W = 27;

  // The free slot inputs are SLOT_W bits, and the bits above them in each field are zero.
  logic [ARM_LANES*FIELD_W-1:0] arm_slot_field;
  logic [          FIELD_W-1:0] cancel_slot_field;

  always_comb begin
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      arm_slot_field[lane*FIELD_W+:FIELD_W] = FIELD_W'(s_arm_slot[lane*SLOT_W+:SLOT_W]);
    end
    cancel_slot_field = FIELD_W'(s_cancel_slot);
  end

  logic [ARM_LANES-1:0] s_arm_ready;
  logic                 s_cancel_ready;
  logic                 m_expire_valid;
  logic [  FIELD_W-1:0] m_expire_slot;
  logic [          4:0] m_expire_dest;
  logic [         13:0] m_expire_pos;
  logic [          7:0] m_expire_epoch;
  logic                 m_stat_late;
  logic                 m_ready;

  bru_timer_wheel #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_DESTS(NUM_DESTS),
      .ARM_LANES(ARM_LANES)
  ) wheel (
      .clk                 (clk),
      .rst                 (rst),
      .s_tick              (1'b0),
      .s_time_us           (s_time_us),
      .cfg_dest_we         (1'b0),
      .cfg_dest_index      (5'd0),
      .cfg_dest_rto_max    (16'd0),
      .cfg_dest_backoff_cap(3'd0),
      .s_dest_rto          (s_dest_rto),
      .s_arm_valid         (s_arm_valid),
      .s_arm_ready         (s_arm_ready),
      .s_arm_slot          (arm_slot_field),
      .s_arm_dest          (s_arm_dest),
      .s_arm_pos           (s_arm_pos),
      .s_arm_epoch         (s_arm_epoch),
      .s_arm_retries       (s_arm_retries),
      .s_cancel_valid      (s_cancel_valid),
      .s_cancel_ready      (s_cancel_ready),
      .s_cancel_slot       (cancel_slot_field),
      .m_expire_valid      (m_expire_valid),
      .m_expire_ready      (m_expire_ready),
      .m_expire_slot       (m_expire_slot),
      .m_expire_dest       (m_expire_dest),
      .m_expire_pos        (m_expire_pos),
      .m_expire_epoch      (m_expire_epoch),
      .m_stat_late         (m_stat_late),
      .m_ready             (m_ready)
  );

  // RESET AT START
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // TIME AND DESTINATION ROWS
  // TIME_US starts at START_TIME and steps by one at most once per cycle. Timeouts stay below
  // 2^10 ticks with at most one retry, so timers are placed in level 0 or level 1. The tracked
  // destination 0 has an RTO of RTO_TICKS. Rows keep their reset values.
  logic [31:0] last_time;

  always_ff @(posedge clk) last_time <= s_time_us;

  always_comb begin
    if (started) begin
      assume (s_time_us == last_time || s_time_us == last_time + 32'd1);
    end else begin
      assume (s_time_us == START_TIME);
    end
    assume (s_dest_rto[15:0] == RTO_TICKS);
    for (int dest = 0; dest < NUM_DESTS; dest++) assume (s_dest_rto[dest*16+10+:6] == 6'd0);
    for (int lane = 0; lane < ARM_LANES; lane++) assume (s_arm_retries[lane*4+1+:3] == 3'd0);
  end

  // FEW OPERATIONS
  logic [3:0] accepted;

  always_ff @(posedge clk) begin
    if (!started || rst) begin
      accepted <= 4'd0;
    end else begin
      accepted <= accepted +
          4'($countones({s_arm_valid & s_arm_ready, s_cancel_valid && s_cancel_ready}));
    end
  end

  always_comb begin
    if (accepted >= OPS_MAX) assume (s_arm_valid == '0 && !s_cancel_valid);
  end

  // PAYLOAD
  // The wheel only carries destination, position and epoch, so arms use few values of them.
  always_comb begin
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      assume (s_arm_dest[lane*5+:5] < NUM_DESTS);
      assume (s_arm_pos[lane*14+:14] < 14'd4);
      assume (s_arm_epoch[lane*8+:8] == 8'd0);
    end
  end

  // TRACKED SLOT
  // A free input sampled in the first cycle and then held.
  logic [SLOT_W-1:0] tracked_slot;

  always_ff @(posedge clk) begin
    if (!started) tracked_slot <= pick_slot;
  end

  // Operations of the tracked slot accepted in this cycle. The environment accepts at most one
  // per cycle, arms it on destination 0 with no retry, and gives every later arm a tag of its own.
  logic [ARM_LANES-1:0] tracked_arm_lane;
  logic tracked_arm;
  logic tracked_cancel;
  logic [TAG_W-1:0] tracked_arm_tag;

  always_comb begin
    tracked_arm = 1'b0;
    tracked_arm_tag = '0;
    for (int lane = 0; lane < ARM_LANES; lane++) begin
      tracked_arm_lane[lane] = s_arm_valid[lane] && s_arm_ready[lane] &&
          s_arm_slot[lane*SLOT_W+:SLOT_W] == tracked_slot;
      if (tracked_arm_lane[lane]) begin
        tracked_arm = 1'b1;
        tracked_arm_tag = {s_arm_dest[lane*5+:5], s_arm_pos[lane*14+:14], s_arm_epoch[lane*8+:8]};
      end
    end
    tracked_cancel = s_cancel_valid && s_cancel_ready && s_cancel_slot == tracked_slot;
  end

  // SHADOW OF THE FIRST TRACKED ARM
  logic armed;  // the first arm of the tracked slot since reset was accepted
  logic [TAG_W-1:0] tag;
  logic [31:0] accept_time;
  logic superseded;  // a later arm or cancel of the slot was accepted
  logic entered;  // the arm has left the deadline pipeline for the lists
  logic [31:0] deadline;
  logic [1:0] entering;  // the arm entered the lists one or two cycles ago
  logic placed_early;  // placed while TIME_US was before the deadline
  logic [7:0] due_cycles;  // cycles since TIME_US reached the deadline
  logic fired;
  logic ready_held;  // m_expire_ready high in every cycle since the arm

  wire expire_taken = m_expire_valid && m_expire_ready;
  wire tracked_expiry = expire_taken && m_expire_slot == tracked_slot &&
      {m_expire_dest, m_expire_pos, m_expire_epoch} == tag;

  // The lists take an operation from the last deadline stage and place an arm two cycles later.
  // Operations of one slot reach the lists in the order they were accepted, so the first arm of
  // the slot to leave the stage is the tracked one. A cancel accepted before it may leave first.
  wire enter_now = armed && !entered && wheel.a4_valid_reg && wheel.op_ready &&
      !wheel.a4_cancel_reg && wheel.a4_slot_reg == tracked_slot;

  always_comb begin
    if (started && !rst) begin
      assume ($countones({tracked_arm_lane, tracked_cancel}) <= 1);
      for (int lane = 0; lane < ARM_LANES; lane++) begin
        if (s_arm_valid[lane] && s_arm_slot[lane*SLOT_W+:SLOT_W] == tracked_slot) begin
          assume (s_arm_dest[lane*5+:5] == 5'd0 && s_arm_retries[lane*4+:4] == 4'd0);
          if (armed) begin
            assume ({s_arm_dest[lane*5+:5], s_arm_pos[lane*14+:14], s_arm_epoch[lane*8+:8]} != tag);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!started || rst) begin
      armed <= 1'b0;
      superseded <= 1'b0;
      entered <= 1'b0;
      entering <= 2'b00;
      placed_early <= 1'b0;
      due_cycles <= 8'd0;
      fired <= 1'b0;
    end else begin
      if (!armed && tracked_arm) begin
        armed <= 1'b1;
        tag <= tracked_arm_tag;
        accept_time <= s_time_us;
        ready_held <= 1'b1;
      end else if (armed && (tracked_arm || tracked_cancel)) begin
        superseded <= 1'b1;
      end
      if (enter_now) begin
        entered  <= 1'b1;
        deadline <= wheel.a4_deadline_reg;
      end
      entering <= {entering[0], enter_now};
      if (entering[1] && $signed(s_time_us - deadline) < 0) placed_early <= 1'b1;
      if (entered && $signed(s_time_us - deadline) >= 0 && due_cycles != 8'hff) begin
        due_cycles <= due_cycles + 8'd1;
      end
      if (!m_expire_ready) ready_held <= 1'b0;
      if (armed && tracked_expiry) fired <= 1'b1;
    end
  end

  // ASSERTIONS
  // Until the first arm the tag is unknown, and the environment may use any tag on the slot.
  // TIMER_WHEEL_ORDER selects the deadline and delivery count, otherwise the delivery time is
  // checked, because the two need different depths.
  always_comb begin
`ifdef TIMER_WHEEL_ORDER
    if (started && !rst && enter_now) begin
      deadline_of_arm : assert (wheel.a4_deadline_reg == accept_time + RTO_TICKS);
    end
    if (started && !rst && armed && tracked_expiry) begin
      not_early : assert (entered && $signed(s_time_us - deadline) >= 0);
      at_most_once : assert (!fired);
    end
`else
    if (started && !rst && placed_early && !superseded && !fired && ready_held && m_expire_ready) begin
      in_time : assert (due_cycles < LATE_CYCLES);
    end
`endif
  end

endmodule
