// Timer wheel with one timer per DRAM slot, arm lanes from the builders and the expiry output.
module bru_timer_wheel (
    clk,
    rst,
    s_tick,
    s_time_us,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_rto_max,
    cfg_dest_backoff_cap,
    s_dest_rto,
    s_arm_valid,
    s_arm_ready,
    s_arm_slot,
    s_arm_dest,
    s_arm_pos,
    s_arm_epoch,
    s_arm_retries,
    s_cancel_valid,
    s_cancel_ready,
    s_cancel_slot,
    m_expire_valid,
    m_expire_ready,
    m_expire_slot,
    m_expire_dest,
    m_expire_pos,
    m_expire_epoch,
    m_stat_late,
    m_ready
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter NUM_SLOTS = 16384;
  parameter NUM_DESTS = 32;
  parameter ARM_LANES = 4;

  // SIZES
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam RTO_W = BRU_DEST_RTO_MAX_WIDTH;
  localparam CAP_W = BRU_DEST_CTRL_BACKOFF_CAP_WIDTH;
  localparam SHIFTED_W = RTO_W + 7;
  localparam REQUESTS = ARM_LANES + 1;  // the cancel is the last requester
  localparam REQUEST_W = $clog2(REQUESTS);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_INDEX_W = 2;
  localparam SPACE_W = 3;
  localparam ENTRY_W = SLOT_W + BRU_TIME_W + BRU_DEST_W + BRU_POS_W + BRU_EPOCH_W;
  localparam [RTO_W-1:0] DELTA_ONE = 1;
  localparam [BRU_TIME_W-1:0] LATE_GAP = 1;
  localparam [SPACE_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [SPACE_W-1:0] COUNT_ONE = 1;
  localparam [QUEUE_INDEX_W-1:0] INDEX_ONE = 1;

  input wire clk;
  input wire rst;
  // TIME
  // The wheel follows TIME_US itself and needs no tick pulse.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_tick;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BRU_TIME_W-1:0] s_time_us;
  // DESTINATION ROWS
  input wire cfg_dest_we;
  // Indices from NUM_DESTS up are refused at the register commit, so the bits above
  // DEST_INDEX_W are zero and not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RTO_W-1:0] cfg_dest_rto_max;
  input wire [CAP_W-1:0] cfg_dest_backoff_cap;
  input wire [NUM_DESTS*RTO_W-1:0] s_dest_rto;
  // ARMS
  // Slot fields are BRU_SLOT_W bits wide as on the other units, and the wheel keeps their low
  // SLOT_W bits. The bits above are zero when NUM_SLOTS is below the largest size.
  input wire [ARM_LANES-1:0] s_arm_valid;
  output wire [ARM_LANES-1:0] s_arm_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ARM_LANES*BRU_SLOT_W-1:0] s_arm_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ARM_LANES*BRU_DEST_W-1:0] s_arm_dest;
  input wire [ARM_LANES*BRU_POS_W-1:0] s_arm_pos;
  input wire [ARM_LANES*BRU_EPOCH_W-1:0] s_arm_epoch;
  input wire [ARM_LANES*BRU_RETRY_W-1:0] s_arm_retries;
  // CANCELS
  input wire s_cancel_valid;
  output wire s_cancel_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_SLOT_W-1:0] s_cancel_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  // EXPIRIES
  output wire m_expire_valid;
  input wire m_expire_ready;
  output wire [BRU_SLOT_W-1:0] m_expire_slot;
  output wire [BRU_DEST_W-1:0] m_expire_dest;
  output wire [BRU_POS_W-1:0] m_expire_pos;
  output wire [BRU_EPOCH_W-1:0] m_expire_epoch;
  output wire m_stat_late;
  output wire m_ready;  // bucket RAM cleared after reset

  wire clearing;
  wire run = !rst && !clearing;

  // DESTINATION ROWS
  reg [RTO_W-1:0] rto_max_reg[0:NUM_DESTS-1];
  reg [CAP_W-1:0] backoff_cap_reg[0:NUM_DESTS-1];
  wire [DEST_INDEX_W-1:0] row_index = cfg_dest_index[DEST_INDEX_W-1:0];
  integer dest;

  always @(posedge clk) begin
    if (rst) begin
      for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
        rto_max_reg[dest] <= BRU_DEST_RTO_MAX_RESET;
        backoff_cap_reg[dest] <= BRU_DEST_CTRL_BACKOFF_CAP_RESET;
      end
    end else if (cfg_dest_we) begin
      rto_max_reg[row_index] <= cfg_dest_rto_max;
      backoff_cap_reg[row_index] <= cfg_dest_backoff_cap;
    end
  end

  // REQUEST ARBITRATION
  wire a1_free;
  wire [REQUESTS-1:0] request;
  wire [REQUESTS-1:0] grant;
  wire [REQUEST_W-1:0] grant_index;
  wire grant_valid;

  bru_rr_arbiter #(
      .COUNT(REQUESTS)
  ) arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (a1_free && grant_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  wire [REQUESTS-1:0] taken = grant & {REQUESTS{a1_free}};

  // SLOT FIELDS
  wire [SLOT_W-1:0] arm_slot[0:ARM_LANES-1];
  wire [SLOT_W-1:0] cancel_slot = s_cancel_slot[SLOT_W-1:0];

  genvar lane;
  generate
    for (lane = 0; lane < ARM_LANES; lane = lane + 1) begin : g_slot
      assign arm_slot[lane] = s_arm_slot[lane*BRU_SLOT_W+:SLOT_W];
    end
  endgenerate

  // ARM LANES
  // Each lane holds one arm with TIME_US at its acceptance.
  reg [ARM_LANES-1:0] lane_valid_reg;
  reg [SLOT_W-1:0] lane_slot_reg[0:ARM_LANES-1];
  reg [BRU_DEST_W-1:0] lane_dest_reg[0:ARM_LANES-1];
  reg [BRU_POS_W-1:0] lane_pos_reg[0:ARM_LANES-1];
  reg [BRU_EPOCH_W-1:0] lane_epoch_reg[0:ARM_LANES-1];
  reg [BRU_RETRY_W-1:0] lane_retries_reg[0:ARM_LANES-1];
  reg [BRU_TIME_W-1:0] lane_time_reg[0:ARM_LANES-1];
  wire [ARM_LANES-1:0] lane_accept = s_arm_valid & s_arm_ready;

  assign s_arm_ready = {ARM_LANES{run}} & (~lane_valid_reg | taken[ARM_LANES-1:0]);

  generate
    for (lane = 0; lane < ARM_LANES; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        if (rst) begin
          lane_valid_reg[lane] <= 1'b0;
        end else if (lane_accept[lane]) begin
          lane_valid_reg[lane] <= 1'b1;
        end else if (taken[lane]) begin
          lane_valid_reg[lane] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (lane_accept[lane]) begin
          lane_slot_reg[lane] <= arm_slot[lane];
          lane_dest_reg[lane] <= s_arm_dest[lane*BRU_DEST_W+:BRU_DEST_W];
          lane_pos_reg[lane] <= s_arm_pos[lane*BRU_POS_W+:BRU_POS_W];
          lane_epoch_reg[lane] <= s_arm_epoch[lane*BRU_EPOCH_W+:BRU_EPOCH_W];
          lane_retries_reg[lane] <= s_arm_retries[lane*BRU_RETRY_W+:BRU_RETRY_W];
          lane_time_reg[lane] <= s_time_us;
        end
      end
    end
  endgenerate

  // CANCEL
  // A cancel waits behind every arm of the same slot that was accepted before it or with it, so
  // the lists see arms and cancels of one slot in the order they were taken.
  reg cancel_valid_reg;
  reg [SLOT_W-1:0] cancel_slot_reg;
  reg [ARM_LANES-1:0] cancel_wait_reg;
  wire cancel_accept = s_cancel_valid && s_cancel_ready;
  reg [ARM_LANES-1:0] cancel_wait_start;
  integer wait_lane;

  always @* begin
    for (wait_lane = 0; wait_lane < ARM_LANES; wait_lane = wait_lane + 1) begin
      cancel_wait_start[wait_lane] =
          (lane_valid_reg[wait_lane] && !taken[wait_lane] &&
           (lane_slot_reg[wait_lane] == cancel_slot)) ||
          (lane_accept[wait_lane] && (arm_slot[wait_lane] == cancel_slot));
    end
  end

  assign s_cancel_ready = run && (!cancel_valid_reg || taken[ARM_LANES]);
  wire [ARM_LANES-1:0] lane_waiting;
  assign request = {
    cancel_valid_reg && (cancel_wait_reg == {ARM_LANES{1'b0}}), lane_valid_reg & ~lane_waiting
  };

  always @(posedge clk) begin
    if (rst) begin
      cancel_valid_reg <= 1'b0;
      cancel_wait_reg  <= {ARM_LANES{1'b0}};
    end else if (cancel_accept) begin
      cancel_valid_reg <= 1'b1;
      cancel_wait_reg  <= cancel_wait_start;
    end else begin
      if (taken[ARM_LANES]) begin
        cancel_valid_reg <= 1'b0;
      end
      cancel_wait_reg <= cancel_wait_reg & ~taken[ARM_LANES-1:0];
    end
  end

  always @(posedge clk) begin
    if (cancel_accept) begin
      cancel_slot_reg <= cancel_slot;
    end
  end

  // ARM ORDER
  // An arm waits behind an older arm of the same slot in another lane and behind an older cancel
  // of it, because the round-robin pointer could otherwise serve it first.
  reg [ARM_LANES*ARM_LANES-1:0] lane_wait_reg;  // bit lane * ARM_LANES + other
  reg [ARM_LANES-1:0] lane_cancel_wait_reg;
  reg [ARM_LANES*ARM_LANES-1:0] lane_wait_start;
  reg [ARM_LANES-1:0] lane_cancel_wait_start;
  integer order_lane;
  integer order_other;

  always @* begin
    for (order_lane = 0; order_lane < ARM_LANES; order_lane = order_lane + 1) begin
      for (order_other = 0; order_other < ARM_LANES; order_other = order_other + 1) begin
        lane_wait_start[order_lane*ARM_LANES+order_other] =
            (order_other != order_lane) && lane_valid_reg[order_other] && !taken[order_other] &&
            (lane_slot_reg[order_other] == arm_slot[order_lane]);
      end
      lane_cancel_wait_start[order_lane] = cancel_valid_reg && !taken[ARM_LANES] &&
          (cancel_slot_reg == arm_slot[order_lane]);
    end
  end

  generate
    for (lane = 0; lane < ARM_LANES; lane = lane + 1) begin : g_order
      always @(posedge clk) begin
        if (rst) begin
          lane_wait_reg[lane*ARM_LANES+:ARM_LANES] <= {ARM_LANES{1'b0}};
          lane_cancel_wait_reg[lane] <= 1'b0;
        end else if (lane_accept[lane]) begin
          lane_wait_reg[lane*ARM_LANES+:ARM_LANES] <= lane_wait_start[lane*ARM_LANES+:ARM_LANES];
          lane_cancel_wait_reg[lane] <= lane_cancel_wait_start[lane];
        end else begin
          lane_wait_reg[lane*ARM_LANES+:ARM_LANES] <=
              lane_wait_reg[lane*ARM_LANES+:ARM_LANES] & ~taken[ARM_LANES-1:0];
          lane_cancel_wait_reg[lane] <= lane_cancel_wait_reg[lane] && !taken[ARM_LANES];
        end
      end

      assign lane_waiting[lane] = (lane_wait_reg[lane*ARM_LANES+:ARM_LANES] != {ARM_LANES{1'b0}}) ||
          lane_cancel_wait_reg[lane];
    end
  endgenerate

  // DEADLINE PIPELINE
  // A1 holds the granted request, A2 the RTO and shift, A3 the timeout and A4 the deadline.
  // Stages move when the next one is free; A1 takes a request only while it is empty.
  wire op_ready;
  reg  a1_valid_reg;
  reg  a2_valid_reg;
  reg  a3_valid_reg;
  reg  a4_valid_reg;
  wire a4_move = a4_valid_reg && op_ready;
  wire a3_move = a3_valid_reg && (!a4_valid_reg || a4_move);
  wire a2_move = a2_valid_reg && (!a3_valid_reg || a3_move);
  wire a1_move = a1_valid_reg && (!a2_valid_reg || a2_move);
  assign a1_free = !a1_valid_reg;

  reg a1_cancel_reg;
  reg [SLOT_W-1:0] a1_slot_reg;
  reg [BRU_DEST_W-1:0] a1_dest_reg;
  reg [BRU_POS_W-1:0] a1_pos_reg;
  reg [BRU_EPOCH_W-1:0] a1_epoch_reg;
  reg [BRU_RETRY_W-1:0] a1_retries_reg;
  reg [BRU_TIME_W-1:0] a1_time_reg;
  wire granted_cancel = (grant_index == ARM_LANES[REQUEST_W-1:0]);
  wire [QUEUE_INDEX_W-1:0] granted_lane = grant_index[QUEUE_INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      a1_valid_reg <= 1'b0;
    end else if (a1_free) begin
      a1_valid_reg <= grant_valid;
    end else if (a1_move) begin
      a1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (a1_free && grant_valid) begin
      a1_cancel_reg <= granted_cancel;
      a1_slot_reg <= granted_cancel ? cancel_slot_reg : lane_slot_reg[granted_lane];
      a1_dest_reg <= lane_dest_reg[granted_lane];
      a1_pos_reg <= lane_pos_reg[granted_lane];
      a1_epoch_reg <= lane_epoch_reg[granted_lane];
      a1_retries_reg <= lane_retries_reg[granted_lane];
      a1_time_reg <= lane_time_reg[granted_lane];
    end
  end

  // A2: RTO AND BACKOFF SHIFT
  reg a2_cancel_reg;
  reg [SLOT_W-1:0] a2_slot_reg;
  reg [BRU_DEST_W-1:0] a2_dest_reg;
  reg [BRU_POS_W-1:0] a2_pos_reg;
  reg [BRU_EPOCH_W-1:0] a2_epoch_reg;
  reg [BRU_TIME_W-1:0] a2_time_reg;
  reg [RTO_W-1:0] a2_rto_reg;
  reg [RTO_W-1:0] a2_rto_max_reg;
  reg [CAP_W-1:0] a2_shift_reg;
  wire [DEST_INDEX_W-1:0] a1_index = a1_dest_reg[DEST_INDEX_W-1:0];
  wire [CAP_W-1:0] a1_cap = backoff_cap_reg[a1_index];
  wire [CAP_W-1:0] a1_shift = (a1_retries_reg > {1'b0, a1_cap}) ? a1_cap :
      a1_retries_reg[CAP_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      a2_valid_reg <= 1'b0;
    end else if (a1_move) begin
      a2_valid_reg <= 1'b1;
    end else if (a2_move) begin
      a2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (a1_move) begin
      a2_cancel_reg <= a1_cancel_reg;
      a2_slot_reg <= a1_slot_reg;
      a2_dest_reg <= a1_dest_reg;
      a2_pos_reg <= a1_pos_reg;
      a2_epoch_reg <= a1_epoch_reg;
      a2_time_reg <= a1_time_reg;
      a2_rto_reg <= s_dest_rto[a1_index*RTO_W+:RTO_W];
      a2_rto_max_reg <= rto_max_reg[a1_index];
      a2_shift_reg <= a1_shift;
    end
  end

  // A3: TIMEOUT
  // The timeout is at least one tick, so a deadline is always ahead of the wheel.
  reg a3_cancel_reg;
  reg [SLOT_W-1:0] a3_slot_reg;
  reg [BRU_DEST_W-1:0] a3_dest_reg;
  reg [BRU_POS_W-1:0] a3_pos_reg;
  reg [BRU_EPOCH_W-1:0] a3_epoch_reg;
  reg [BRU_TIME_W-1:0] a3_time_reg;
  reg [RTO_W-1:0] a3_delta_reg;
  wire [SHIFTED_W-1:0] a2_shifted = {{(SHIFTED_W - RTO_W) {1'b0}}, a2_rto_reg} << a2_shift_reg;
  wire a2_over_max = (a2_shifted > {{(SHIFTED_W - RTO_W) {1'b0}}, a2_rto_max_reg});
  wire [RTO_W-1:0] a2_delta = a2_over_max ? a2_rto_max_reg : a2_shifted[RTO_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      a3_valid_reg <= 1'b0;
    end else if (a2_move) begin
      a3_valid_reg <= 1'b1;
    end else if (a3_move) begin
      a3_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (a2_move) begin
      a3_cancel_reg <= a2_cancel_reg;
      a3_slot_reg <= a2_slot_reg;
      a3_dest_reg <= a2_dest_reg;
      a3_pos_reg <= a2_pos_reg;
      a3_epoch_reg <= a2_epoch_reg;
      a3_time_reg <= a2_time_reg;
      a3_delta_reg <= (a2_delta == {RTO_W{1'b0}}) ? DELTA_ONE : a2_delta;
    end
  end

  // A4: DEADLINE
  reg a4_cancel_reg;
  reg [SLOT_W-1:0] a4_slot_reg;
  reg [BRU_DEST_W-1:0] a4_dest_reg;
  reg [BRU_POS_W-1:0] a4_pos_reg;
  reg [BRU_EPOCH_W-1:0] a4_epoch_reg;
  reg [BRU_TIME_W-1:0] a4_deadline_reg;

  always @(posedge clk) begin
    if (rst) begin
      a4_valid_reg <= 1'b0;
    end else if (a3_move) begin
      a4_valid_reg <= 1'b1;
    end else if (a4_move) begin
      a4_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (a3_move) begin
      a4_cancel_reg <= a3_cancel_reg;
      a4_slot_reg <= a3_slot_reg;
      a4_dest_reg <= a3_dest_reg;
      a4_pos_reg <= a3_pos_reg;
      a4_epoch_reg <= a3_epoch_reg;
      a4_deadline_reg <= a3_time_reg + {{(BRU_TIME_W - RTO_W) {1'b0}}, a3_delta_reg};
    end
  end

  // BUCKET LISTS
  wire [SPACE_W-1:0] queue_space;
  wire pop_valid;
  wire [SLOT_W-1:0] pop_slot;
  wire [BRU_TIME_W-1:0] pop_deadline;
  wire [BRU_DEST_W-1:0] pop_dest;
  wire [BRU_POS_W-1:0] pop_pos;
  wire [BRU_EPOCH_W-1:0] pop_epoch;
  wire kill_valid;
  wire [SLOT_W-1:0] kill_slot;

  bru_timer_wheel_lists #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPACE_W  (SPACE_W)
  ) lists (
      .clk              (clk),
      .rst              (rst),
      .s_time_us        (s_time_us),
      .s_op_valid       (a4_valid_reg),
      .s_op_ready       (op_ready),
      .s_op_cancel      (a4_cancel_reg),
      .s_op_slot        (a4_slot_reg),
      .s_op_deadline    (a4_deadline_reg),
      .s_op_dest        (a4_dest_reg),
      .s_op_pos         (a4_pos_reg),
      .s_op_epoch       (a4_epoch_reg),
      .s_expire_space   (queue_space),
      .m_expire_valid   (pop_valid),
      .m_expire_slot    (pop_slot),
      .m_expire_deadline(pop_deadline),
      .m_expire_dest    (pop_dest),
      .m_expire_pos     (pop_pos),
      .m_expire_epoch   (pop_epoch),
      .m_kill_valid     (kill_valid),
      .m_kill_slot      (kill_slot),
      .m_clearing       (clearing)
  );

  // SUPERSEDED EXPIRIES
  // A popped expiry is dropped while an arm or cancel of its slot waits in a lane, the cancel
  // register or the deadline pipeline. That operation replaces the timer anyway, and with every
  // input busy and a cascade running it reaches the lists up to about 35 cycles after it was
  // accepted, too late to unlink the old timer before its pop.
  reg [ARM_LANES-1:0] lane_holds_pop;
  integer hold_lane;

  always @* begin
    for (hold_lane = 0; hold_lane < ARM_LANES; hold_lane = hold_lane + 1) begin
      lane_holds_pop[hold_lane] = lane_valid_reg[hold_lane] &&
          (lane_slot_reg[hold_lane] == pop_slot);
    end
  end

  wire cancel_holds_pop = cancel_valid_reg && (cancel_slot_reg == pop_slot);
  wire pipeline_holds_pop = (a1_valid_reg && (a1_slot_reg == pop_slot)) ||
      (a2_valid_reg && (a2_slot_reg == pop_slot)) || (a3_valid_reg && (a3_slot_reg == pop_slot)) ||
      (a4_valid_reg && (a4_slot_reg == pop_slot));
  wire pop_superseded = (lane_holds_pop != {ARM_LANES{1'b0}}) || cancel_holds_pop ||
      pipeline_holds_pop;
  wire queue_push = pop_valid && !pop_superseded;

  // OUTPUT QUEUE
  // A cancel removes its slot's expiry while the expiry waits here. Once on the output it stays.
  reg [ENTRY_W-1:0] queue_entry_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_alive_reg;
  reg [SPACE_W-1:0] queue_count_reg;
  reg [QUEUE_INDEX_W-1:0] queue_read_reg;
  reg [QUEUE_INDEX_W-1:0] queue_write_reg;
  reg [QUEUE_DEPTH-1:0] queue_kill;
  integer entry;

  always @* begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      queue_kill[entry] = kill_valid && (queue_entry_reg[entry][ENTRY_W-1-:SLOT_W] == kill_slot);
    end
  end

  reg out_valid_reg;
  reg [ENTRY_W-1:0] out_entry_reg;
  wire queue_take = (queue_count_reg != {SPACE_W{1'b0}}) && (!out_valid_reg || m_expire_ready);
  wire head_alive = queue_alive_reg[queue_read_reg] && !queue_kill[queue_read_reg];

  assign queue_space = QUEUE_FULL - queue_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      queue_count_reg <= {SPACE_W{1'b0}};
      queue_read_reg  <= {QUEUE_INDEX_W{1'b0}};
      queue_write_reg <= {QUEUE_INDEX_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_write_reg <= queue_write_reg + INDEX_ONE;
      end
      if (queue_take) begin
        queue_read_reg <= queue_read_reg + INDEX_ONE;
      end
      if (queue_push && !queue_take) begin
        queue_count_reg <= queue_count_reg + COUNT_ONE;
      end else if (!queue_push && queue_take) begin
        queue_count_reg <= queue_count_reg - COUNT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_alive_reg <= {QUEUE_DEPTH{1'b0}};
    end else begin
      queue_alive_reg <= queue_alive_reg & ~queue_kill;
      if (queue_push) begin
        queue_alive_reg[queue_write_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_entry_reg[queue_write_reg] <= {pop_slot, pop_deadline, pop_dest, pop_pos, pop_epoch};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (queue_take) begin
      out_valid_reg <= head_alive;
    end else if (m_expire_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (queue_take) begin
      out_entry_reg <= queue_entry_reg[queue_read_reg];
    end
  end

  wire [SLOT_W-1:0] out_slot;
  wire [BRU_TIME_W-1:0] out_deadline;
  assign {out_slot, out_deadline, m_expire_dest, m_expire_pos, m_expire_epoch} = out_entry_reg;

  generate
    if (SLOT_W < BRU_SLOT_W) begin : g_slot_pad
      assign m_expire_slot = {{(BRU_SLOT_W - SLOT_W) {1'b0}}, out_slot};
    end else begin : g_slot_full
      assign m_expire_slot = out_slot;
    end
  endgenerate
  assign m_expire_valid = out_valid_reg;

  // LATE EXPIRIES
  // An expiry is late when TIME_US at its transfer is more than one tick past its deadline.
  reg late_check_reg;
  reg [BRU_TIME_W-1:0] late_deadline_reg;
  reg [BRU_TIME_W-1:0] late_time_reg;
  reg late_gap_valid_reg;
  reg [BRU_TIME_W-1:0] late_gap_reg;
  reg late_reg;

  always @(posedge clk) begin
    if (rst) begin
      late_check_reg <= 1'b0;
      late_gap_valid_reg <= 1'b0;
      late_reg <= 1'b0;
    end else begin
      late_check_reg <= out_valid_reg && m_expire_ready;
      late_gap_valid_reg <= late_check_reg;
      late_reg <= late_gap_valid_reg && !late_gap_reg[BRU_TIME_W-1] && (late_gap_reg > LATE_GAP);
    end
  end

  always @(posedge clk) begin
    late_deadline_reg <= out_deadline;
    late_time_reg <= s_time_us;
    late_gap_reg <= late_time_reg - late_deadline_reg;
  end

  assign m_stat_late = late_reg;
  assign m_ready = run;

endmodule
