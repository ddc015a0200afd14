// Per-port egress scheduler: sliding-window deficit grants of new frames, pacing and pop gating.
module bru_egress_sched (
    clk,
    rst,
    cfg_port_rate_25g,
    cfg_port_retx_share,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_port,
    cfg_dest_weight,
    cfg_dest_intake_burst,
    cfg_dest_retx_rate,
    s_dest_intake_rate,
    s_dest_ready,
    s_dest_window_room,
    s_dest_quota_room,
    s_dest_resolved,
    s_dest_halted,
    m_cut_valid,
    m_cut_ready,
    m_cut_dest,
    s_cut_done_valid,
    s_cut_done_ok,
    s_cut_done_dest,
    s_cut_done_length,
    s_queue_credit_valid,
    s_queue_credit_words,
    s_retx_sent_valid,
    s_retx_sent_length,
    s_pop_valid,
    s_pop_dest,
    s_pop_length,
    s_pop_retries,
    s_expiry_valid,
    s_expiry_dest,
    s_tick,
    s_refill_valid,
    s_refill_dest,
    m_dest_cut_busy,
    m_dest_pop_allow
);

  parameter PORT = 0;
  parameter NUM_DESTS = 32;  // a power of two
  parameter CLK_MHZ = 533;
  parameter QUEUE_WORDS = 576;
  parameter QUEUE_FRAMES = 32;

  `include "bru_defs.vh"

  // PARAMETERS
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam WEIGHT_W = 8;
  localparam WEIGHT_SUM_W = WEIGHT_W + DEST_INDEX_W;
  localparam SHARE_W = 8;
  localparam RATE_W = 16;
  localparam BURST_W = 16;
  localparam CREDIT_WORDS_W = 9;
  localparam WIRE_W = BRU_LEN_W;
  localparam SUM_W = 20;  // 64 maximum frames and the cuts in flight
  localparam RUN_W = 32;
  localparam LANES = (NUM_DESTS < 8) ? NUM_DESTS : 8;
  localparam PORT_FILL_W = SHARE_W + 12;  // share times a port rate of up to 3,125 bytes per us
  localparam FILL_W = PORT_FILL_W;
  localparam DEPTH_W = WIRE_W + WEIGHT_W;
  localparam CHARGE_W = WIRE_W + WEIGHT_SUM_W;
  localparam PART_W = 32;
  localparam WORDS_W = $clog2(QUEUE_WORDS + 1);
  localparam FRAMES_W = $clog2(QUEUE_FRAMES + 1);
  localparam SUM_WORDS_W = WORDS_W + 2;
  localparam RESERVE_WORDS = BRU_MAX_PAYLOAD_WORDS + 1;
  localparam WORD_BYTES_LOG2 = BRU_DATA_BYTES_LOG2;
  localparam [WIRE_W-1:0] WIRE_OVERHEAD = BRU_WIRE_OVERHEAD;
  localparam [WIRE_W-1:0] WIRE_MAX = BRU_MAX_PAYLOAD + BRU_WIRE_OVERHEAD;
  localparam [SUM_WORDS_W-1:0] RESERVE_SUM = RESERVE_WORDS;
  localparam [SUM_WORDS_W-1:0] UNUSED_BASE = RESERVE_WORDS - 1;  // reservation less the descriptor
  localparam [SUM_WORDS_W-1:0] SUM_ZERO = 0;
  localparam [SUM_W-1:0] SUM_ZERO_BYTES = 0;
  localparam [SUM_WORDS_W-1:0] WORDS_FULL = QUEUE_WORDS;
  localparam [FRAMES_W-1:0] FRAMES_FULL = QUEUE_FRAMES;
  localparam [FRAMES_W-1:0] FRAMES_ZERO = 0;
  localparam [BRU_PORT_W-1:0] OWN_PORT = PORT;
  localparam [BRU_DEST_W:0] DEST_LIMIT = NUM_DESTS[BRU_DEST_W:0];
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 1;
  localparam [RATE_W-1:0] RATE_RESET = 3125;
  localparam [BURST_W-1:0] BURST_RESET = 16384;
  localparam [RATE_W-1:0] RETX_RATE_RESET = 3125;

  // Every outstanding cut charge belongs to a destination with a cut in flight, and each
  // such cut holds one queue reservation, so this depth never overflows.
  localparam CUTS_BY_WORDS = QUEUE_WORDS / RESERVE_WORDS;
  localparam CUTS_BY_FRAMES = (QUEUE_FRAMES < NUM_DESTS) ? QUEUE_FRAMES : NUM_DESTS;
  localparam CUTS_MAX = (CUTS_BY_WORDS < CUTS_BY_FRAMES) ? CUTS_BY_WORDS : CUTS_BY_FRAMES;
  localparam CUT_CHARGE_DEPTH = (CUTS_MAX > 2) ? CUTS_MAX : 2;

  input wire clk;
  input wire rst;

  // CONFIGURATION
  input wire cfg_port_rate_25g;
  input wire [SHARE_W-1:0] cfg_port_retx_share;
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire cfg_dest_enable;
  input wire [BRU_PORT_W-1:0] cfg_dest_port;
  input wire [WEIGHT_W-1:0] cfg_dest_weight;
  input wire [BURST_W-1:0] cfg_dest_intake_burst;
  input wire [RATE_W-1:0] cfg_dest_retx_rate;
  input wire [NUM_DESTS*RATE_W-1:0] s_dest_intake_rate;

  // ELIGIBILITY INPUTS
  input wire [NUM_DESTS-1:0] s_dest_ready;
  input wire [NUM_DESTS-1:0] s_dest_window_room;
  input wire [NUM_DESTS-1:0] s_dest_quota_room;
  input wire [NUM_DESTS-1:0] s_dest_resolved;
  input wire [NUM_DESTS-1:0] s_dest_halted;

  // CUT REQUEST AND RESULT
  output wire m_cut_valid;
  input wire m_cut_ready;
  output wire [BRU_DEST_W-1:0] m_cut_dest;
  input wire s_cut_done_valid;
  input wire s_cut_done_ok;
  // Destinations from NUM_DESTS up are never cut, so the bits above DEST_INDEX_W are zero and
  // not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] s_cut_done_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BRU_LEN_W-1:0] s_cut_done_length;

  // QUEUE CREDIT, RETRANSMISSIONS AND TIME
  input wire s_queue_credit_valid;
  input wire [CREDIT_WORDS_W-1:0] s_queue_credit_words;
  input wire s_retx_sent_valid;
  input wire [BRU_LEN_W-1:0] s_retx_sent_length;
  input wire s_pop_valid;
  input wire [BRU_DEST_W-1:0] s_pop_dest;
  input wire [BRU_LEN_W-1:0] s_pop_length;
  input wire [BRU_RETRY_W-1:0] s_pop_retries;
  input wire s_expiry_valid;  // an expiry that counted a retry or a dead server
  input wire [BRU_DEST_W-1:0] s_expiry_dest;
  input wire s_tick;
  input wire s_refill_valid;
  input wire [BRU_DEST_W-1:0] s_refill_dest;
  output wire [NUM_DESTS-1:0] m_dest_cut_busy;
  output wire [NUM_DESTS-1:0] m_dest_pop_allow;

  // INTERNAL WIRES
  wire [NUM_DESTS*SUM_W-1:0] history_bytes;
  wire [SUM_W-1:0] history_total;
  wire [RUN_W-1:0] history_run;
  wire [NUM_DESTS*RUN_W-1:0] history_last;
  wire [NUM_DESTS*FILL_W-1:0] part_fill;
  wire [NUM_DESTS*DEPTH_W-1:0] part_depth;
  wire [PORT_FILL_W-1:0] port_fill;
  wire [WEIGHT_SUM_W-1:0] enabled_weights;
  wire result_valid;
  wire [DEST_INDEX_W-1:0] result_dest;
  wire apply_valid;
  wire apply_ready;
  wire [DEST_INDEX_W-1:0] apply_dest;
  wire [WIRE_W-1:0] apply_wire;
  wire apply_fire = apply_valid && apply_ready;

  // DESTINATION ROWS
  reg [NUM_DESTS-1:0] enable_reg;
  reg [NUM_DESTS*BRU_PORT_W-1:0] port_reg;
  reg [NUM_DESTS*WEIGHT_W-1:0] weight_reg;
  reg [NUM_DESTS*BURST_W-1:0] burst_reg;
  reg [NUM_DESTS*RATE_W-1:0] retx_rate_reg;
  reg [NUM_DESTS*RATE_W-1:0] rate_reg;  // effective intake rates
  reg [SHARE_W-1:0] share_reg;
  reg start_valid_reg;
  reg write_valid_reg;
  reg write_settle_reg;  // the written row's fill and depth are not in yet
  reg [DEST_INDEX_W-1:0] start_dest_reg;
  reg [DEPTH_W-1:0] start_depth_reg;

  // Indices from NUM_DESTS up name no destination of this scheduler.
  function dest_in_range;
    input [BRU_DEST_W-1:0] index;
    begin
      dest_in_range = {1'b0, index} < DEST_LIMIT;
    end
  endfunction

  wire row_write = cfg_dest_we && dest_in_range(cfg_dest_index);
  wire [DEST_INDEX_W-1:0] row_dest = cfg_dest_index[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      enable_reg    <= {NUM_DESTS{1'b0}};
      port_reg      <= {(NUM_DESTS * BRU_PORT_W) {1'b0}};
      weight_reg    <= {NUM_DESTS{WEIGHT_RESET}};
      burst_reg     <= {NUM_DESTS{BURST_RESET}};
      retx_rate_reg <= {NUM_DESTS{RETX_RATE_RESET}};
    end else if (row_write) begin
      enable_reg[row_dest] <= cfg_dest_enable;
      port_reg[row_dest*BRU_PORT_W+:BRU_PORT_W] <= cfg_dest_port;
      weight_reg[row_dest*WEIGHT_W+:WEIGHT_W] <= cfg_dest_weight;
      burst_reg[row_dest*BURST_W+:BURST_W] <= cfg_dest_intake_burst;
      retx_rate_reg[row_dest*RATE_W+:RATE_W] <= cfg_dest_retx_rate;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rate_reg  <= {NUM_DESTS{RATE_RESET}};
      share_reg <= {SHARE_W{1'b0}};
    end else begin
      rate_reg  <= s_dest_intake_rate;
      share_reg <= cfg_port_retx_share;
    end
  end

  // A rising enable starts a session: the intake and retransmit buckets are filled one
  // cycle after the row lands, the retransmit bucket to the depth of the row's weight.
  always @(posedge clk) begin
    if (rst) begin
      start_valid_reg  <= 1'b0;
      write_valid_reg  <= 1'b0;
      write_settle_reg <= 1'b0;
    end else begin
      start_valid_reg  <= row_write && cfg_dest_enable && !enable_reg[row_dest];
      write_valid_reg  <= row_write;
      write_settle_reg <= write_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (row_write) begin
      start_dest_reg  <= row_dest;
      start_depth_reg <= WIRE_MAX * cfg_dest_weight;
    end
  end

  // INTAKE REFILL
  // A session of a destination of this port that the tracker takes fills its intake bucket.
  reg refill_valid_reg;
  reg [DEST_INDEX_W-1:0] refill_dest_reg;

  wire [DEST_INDEX_W-1:0] refill_dest = s_refill_dest[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      refill_valid_reg <= 1'b0;
    end else begin
      refill_valid_reg <= s_refill_valid && dest_in_range(s_refill_dest) &&
          port_reg[refill_dest*BRU_PORT_W+:BRU_PORT_W] == OWN_PORT;
    end
  end

  always @(posedge clk) begin
    if (s_refill_valid) begin
      refill_dest_reg <= refill_dest;
    end
  end

  // ELIGIBILITY
  // A destination is backlogged while it wants a cut or has one in flight. One whose intake
  // bucket is negative is left out, because its weight would otherwise be handed out to the
  // others in equal parts and the heavier ones would fall short of their shares.
  wire [NUM_DESTS-1:0] intake_credit;
  wire [NUM_DESTS-1:0] pop_credit;
  wire port_credit;
  wire grant;
  reg [NUM_DESTS-1:0] busy_reg;  // one cut in flight
  reg [NUM_DESTS-1:0] busy_next;
  wire [NUM_DESTS-1:0] own_port;
  reg [NUM_DESTS-1:0] eligible_reg;
  reg [NUM_DESTS-1:0] backlogged_reg;

  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : port_match
      assign own_port[dest] = port_reg[dest*BRU_PORT_W+:BRU_PORT_W] == OWN_PORT;
    end
  endgenerate

  wire [NUM_DESTS-1:0] want = s_dest_ready & s_dest_window_room & s_dest_quota_room &
      s_dest_resolved & ~s_dest_halted & enable_reg & own_port;
  wire [NUM_DESTS-1:0] eligible = want & intake_credit & ~busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      eligible_reg   <= {NUM_DESTS{1'b0}};
      backlogged_reg <= {NUM_DESTS{1'b0}};
    end else begin
      eligible_reg   <= eligible;
      backlogged_reg <= (want & intake_credit) | busy_reg;
    end
  end

  // PULSE INPUTS
  reg done_valid_reg;
  reg done_ok_reg;
  reg [DEST_INDEX_W-1:0] done_dest_reg;
  reg [WIRE_W-1:0] done_length_reg;
  reg retx_valid_reg;
  reg [WIRE_W-1:0] retx_length_reg;
  reg credit_valid_reg;
  reg [CREDIT_WORDS_W-1:0] credit_words_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg   <= 1'b0;
      retx_valid_reg   <= 1'b0;
      credit_valid_reg <= 1'b0;
    end else begin
      done_valid_reg   <= s_cut_done_valid;
      retx_valid_reg   <= s_retx_sent_valid;
      credit_valid_reg <= s_queue_credit_valid;
    end
  end

  always @(posedge clk) begin
    if (s_cut_done_valid) begin
      done_ok_reg     <= s_cut_done_ok;
      done_dest_reg   <= s_cut_done_dest[DEST_INDEX_W-1:0];
      done_length_reg <= s_cut_done_length;
    end
    if (s_retx_sent_valid) begin
      retx_length_reg <= s_retx_sent_length;
    end
    if (s_queue_credit_valid) begin
      credit_words_reg <= s_queue_credit_words;
    end
  end

  // RETRANSMISSION POPS
  // Only pops of this port's destinations are charged. A pop reaches the intake bucket one
  // cycle after the handshake and, with its wire bytes times the enabled weight sum, the
  // retransmit bucket a cycle later. Its destination's allowance is held low until then.
  reg pop_valid_reg;
  reg [DEST_INDEX_W-1:0] pop_dest_reg;
  reg [WIRE_W-1:0] pop_wire_reg;
  reg pop_replay_reg;
  reg retx_charge_valid_reg;
  reg [DEST_INDEX_W-1:0] retx_charge_dest_reg;
  reg [CHARGE_W-1:0] retx_charge_reg;
  reg [NUM_DESTS-1:0] allow_reg;
  reg [DEST_INDEX_W-1:0] m_cut_dest_reg;

  wire [DEST_INDEX_W-1:0] pop_dest = s_pop_dest[DEST_INDEX_W-1:0];
  wire pop_own = s_pop_valid && dest_in_range(s_pop_dest) && own_port[pop_dest];
  wire [NUM_DESTS-1:0] pop_hold = ({{(NUM_DESTS - 1) {1'b0}}, pop_own} << pop_dest) |
      ({{(NUM_DESTS - 1) {1'b0}}, pop_valid_reg} << pop_dest_reg) |
      ({{(NUM_DESTS - 1) {1'b0}}, retx_charge_valid_reg} << retx_charge_dest_reg);

  always @(posedge clk) begin
    if (rst) begin
      pop_valid_reg         <= 1'b0;
      retx_charge_valid_reg <= 1'b0;
      allow_reg             <= {NUM_DESTS{1'b0}};
    end else begin
      pop_valid_reg         <= pop_own;
      retx_charge_valid_reg <= pop_valid_reg;
      allow_reg             <= enable_reg & own_port & pop_credit & ~pop_hold;
    end
  end

  // EXPIRIES
  reg expiry_valid_reg;
  reg [DEST_INDEX_W-1:0] expiry_dest_reg;

  wire [DEST_INDEX_W-1:0] expiry_dest = s_expiry_dest[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      expiry_valid_reg <= 1'b0;
    end else begin
      expiry_valid_reg <= s_expiry_valid && dest_in_range(s_expiry_dest) && own_port[expiry_dest];
    end
  end

  always @(posedge clk) begin
    if (s_expiry_valid) begin
      expiry_dest_reg <= expiry_dest;
    end
  end

  always @(posedge clk) begin
    if (s_pop_valid) begin
      pop_dest_reg   <= pop_dest;
      pop_wire_reg   <= s_pop_length + WIRE_OVERHEAD;
      pop_replay_reg <= s_pop_retries == {BRU_RETRY_W{1'b0}};
    end
    retx_charge_dest_reg <= pop_dest_reg;
    retx_charge_reg      <= pop_wire_reg * enabled_weights;
  end

  // CUT RESULTS
  // A frame returns the reserved words it does not use, a refusal returns the whole
  // reservation and its frame.
  wire done_frame = done_valid_reg && done_ok_reg;
  wire done_refused = done_valid_reg && !done_ok_reg;
  wire done_partial = |done_length_reg[WORD_BYTES_LOG2-1:0];
  wire [SUM_WORDS_W-1:0] done_words = {
    {(SUM_WORDS_W + WORD_BYTES_LOG2 - WIRE_W) {1'b0}}, done_length_reg[WIRE_W-1:WORD_BYTES_LOG2]
  } + {{(SUM_WORDS_W - 1) {1'b0}}, done_partial};

  reg cut_charge_valid_reg;
  reg [DEST_INDEX_W-1:0] cut_charge_dest_reg;
  reg [WIRE_W-1:0] cut_charge_wire_reg;
  reg retx_sent_valid_reg;
  reg [WIRE_W-1:0] retx_sent_wire_reg;
  reg [NUM_DESTS*WIRE_W-1:0] last_wire_reg;
  reg reserve_valid_reg;
  reg [WIRE_W-1:0] reserve_bytes_reg;
  reg result_valid_reg;
  reg result_ok_reg;
  reg [WIRE_W-1:0] result_reserved_reg;
  reg [SUM_WORDS_W-1:0] return_words_reg;
  reg return_frame_reg;
  reg [SUM_WORDS_W-1:0] builder_words_reg;
  reg builder_frame_reg;

  wire [WIRE_W-1:0] done_wire = done_length_reg + WIRE_OVERHEAD;
  wire [WIRE_W-1:0] retx_wire = retx_length_reg + WIRE_OVERHEAD;

  always @(posedge clk) begin
    if (rst) begin
      cut_charge_valid_reg <= 1'b0;
      retx_sent_valid_reg  <= 1'b0;
      result_valid_reg     <= 1'b0;
      return_words_reg     <= SUM_ZERO;
      return_frame_reg     <= 1'b0;
      builder_words_reg    <= SUM_ZERO;
      builder_frame_reg    <= 1'b0;
    end else begin
      cut_charge_valid_reg <= done_frame;
      retx_sent_valid_reg  <= retx_valid_reg;
      result_valid_reg     <= done_valid_reg;
      if (done_frame) begin
        return_words_reg <= UNUSED_BASE - done_words;
      end else if (done_refused) begin
        return_words_reg <= RESERVE_SUM;
      end else begin
        return_words_reg <= SUM_ZERO;
      end
      return_frame_reg <= done_refused;
      builder_words_reg <= credit_valid_reg ?
          {{(SUM_WORDS_W - CREDIT_WORDS_W) {1'b0}}, credit_words_reg} : SUM_ZERO;
      builder_frame_reg <= credit_valid_reg;
    end
  end

  always @(posedge clk) begin
    cut_charge_dest_reg <= done_dest_reg;
    cut_charge_wire_reg <= done_wire;
    retx_sent_wire_reg  <= retx_wire;
    result_ok_reg       <= done_ok_reg;
    result_reserved_reg <= last_wire_reg[done_dest_reg*WIRE_W+:WIRE_W];
  end

  // LAST WIRE LENGTHS
  // Each destination's last frame length is the amount its next grant takes from the
  // port bucket before the cut result is known, and its next frame in the excess.
  always @(posedge clk) begin
    if (rst) begin
      last_wire_reg     <= {NUM_DESTS{WIRE_MAX}};
      reserve_valid_reg <= 1'b0;
    end else begin
      if (done_frame) begin
        last_wire_reg[done_dest_reg*WIRE_W+:WIRE_W] <= done_wire;
      end
      reserve_valid_reg <= grant;
    end
  end

  always @(posedge clk) begin
    reserve_bytes_reg <= last_wire_reg[result_dest*WIRE_W+:WIRE_W];
  end

  // NEXT FRAMES
  // A destination that has sent no frame on the port since reset is expected to send one
  // like the port's last, so a late starter is not held back by a maximum frame.
  reg [NUM_DESTS-1:0] sent_reg;
  reg [WIRE_W-1:0] port_wire_reg;
  wire [NUM_DESTS*WIRE_W-1:0] next_wire;

  always @(posedge clk) begin
    if (rst) begin
      sent_reg      <= {NUM_DESTS{1'b0}};
      port_wire_reg <= WIRE_MAX;
    end else if (done_frame) begin
      sent_reg[done_dest_reg] <= 1'b1;
      port_wire_reg <= done_wire;
    end
  end

  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : next_frame
      assign next_wire[dest*WIRE_W+:WIRE_W] = sent_reg[dest] ?
          last_wire_reg[dest*WIRE_W+:WIRE_W] : port_wire_reg;
    end
  endgenerate

  // CUT CHARGES
  // Every queued charge belongs to a destination with a cut in flight, so the queue never
  // fills; the checker asserts room.
  wire cut_queue_valid;
  wire [DEST_INDEX_W+WIRE_W-1:0] cut_queue_data;

  bru_fifo #(
      .WIDTH(DEST_INDEX_W + WIRE_W),
      .DEPTH(CUT_CHARGE_DEPTH)
  ) cut_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cut_charge_valid_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data ({cut_charge_dest_reg, cut_charge_wire_reg}),
      .m_valid(cut_queue_valid),
      .m_ready(apply_ready),
      .m_data (cut_queue_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign apply_valid = cut_queue_valid;
  assign apply_dest  = cut_queue_data[WIRE_W+:DEST_INDEX_W];
  assign apply_wire  = cut_queue_data[WIRE_W-1:0];

  // GRANT HISTORY
  bru_egress_sched_history #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .WIRE_W      (WIRE_W),
      .SUM_W       (SUM_W),
      .RUN_W       (RUN_W)
  ) history (
      .clk          (clk),
      .rst          (rst),
      .s_enter_valid(done_frame),
      .s_enter_dest (done_dest_reg),
      .s_enter_wire (done_wire),
      .m_bytes      (history_bytes),
      .m_total      (history_total),
      .m_run        (history_run),
      .m_last       (history_last)
  );

  // CUTS IN FLIGHT
  // A granted cut counts as its destination's last frame until its result, so a decision
  // made while cuts are in flight sees them. The grant's amount is added a cycle after the
  // grant and taken back when the result arrives.
  reg [SUM_W-1:0] pending_reg;

  wire [SUM_W-1:0] pending_added = reserve_valid_reg ?
      {{(SUM_W - WIRE_W) {1'b0}}, reserve_bytes_reg} : SUM_ZERO_BYTES;
  wire [SUM_W-1:0] pending_removed = done_valid_reg ?
      {{(SUM_W - WIRE_W) {1'b0}}, last_wire_reg[done_dest_reg*WIRE_W+:WIRE_W]} : SUM_ZERO_BYTES;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= SUM_ZERO_BYTES;
    end else begin
      pending_reg <= pending_reg + pending_added - pending_removed;
    end
  end

  // DECISION
  // A cut result and the pending amount of a grant change the sums at the end of their
  // cycle, so they abort the running sweep.
  bru_egress_sched_sweep #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .WIRE_W      (WIRE_W),
      .SUM_W       (SUM_W),
      .RUN_W       (RUN_W),
      .WEIGHT_W    (WEIGHT_W),
      .LANES       (LANES)
  ) sweep (
      .clk         (clk),
      .rst         (rst),
      .s_bytes     (history_bytes),
      .s_total     (history_total),
      .s_pending   (pending_reg),
      .s_run       (history_run),
      .s_last      (history_last),
      .s_next      (next_wire),
      .s_weight    (weight_reg),
      .s_backlogged(backlogged_reg),
      .s_eligible  (eligible_reg),
      .s_abort     (done_valid_reg || reserve_valid_reg),
      .s_take      (grant),
      .m_valid     (result_valid),
      .m_dest      (result_dest)
  );

  // RETRANSMIT SHARE
  bru_egress_sched_share #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .WEIGHT_W    (WEIGHT_W),
      .SHARE_W     (SHARE_W),
      .PORT_FILL_W (PORT_FILL_W),
      .FILL_W      (FILL_W),
      .DEPTH_W     (DEPTH_W),
      .FRAME_MAX   (WIRE_MAX)
  ) share (
      .clk         (clk),
      .rst         (rst),
      .s_rate_25g  (cfg_port_rate_25g),
      .s_share     (share_reg),
      .s_write_valid(write_valid_reg),
      .s_write_dest(start_dest_reg),
      .s_enabled   (enable_reg & own_port),
      .s_weight    (weight_reg),
      .m_weight_sum(enabled_weights),
      .m_port_fill (port_fill),
      .m_fill      (part_fill),
      .m_depth     (part_depth)
  );

  // INTAKE AND RETRANSMIT BUCKETS
  bru_egress_sched_intake #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .RATE_W      (RATE_W),
      .BURST_W     (BURST_W),
      .WIRE_W      (WIRE_W),
      .PORT_FILL_W (PORT_FILL_W),
      .FILL_W      (FILL_W),
      .DEPTH_W     (DEPTH_W),
      .CHARGE_W    (CHARGE_W),
      .PART_W      (PART_W),
      .FRAME_MAX   (WIRE_MAX)
  ) intake (
      .clk                (clk),
      .rst                (rst),
      .s_tick             (s_tick),
      .s_rate             (rate_reg),
      .s_burst            (burst_reg),
      .s_retx_rate        (retx_rate_reg),
      .s_part_fill        (part_fill),
      .s_part_depth       (part_depth),
      .s_port_fill        (port_fill),
      .s_part_hold        (row_write || write_valid_reg || write_settle_reg),
      .s_start_valid      (start_valid_reg),
      .s_start_dest       (start_dest_reg),
      .s_start_depth      (start_depth_reg),
      .s_refill_valid     (refill_valid_reg),
      .s_refill_dest      (refill_dest_reg),
      .s_apply_valid      (apply_valid),
      .s_apply_dest       (apply_dest),
      .s_apply_wire       (apply_wire),
      .m_apply_ready      (apply_ready),
      .s_pop_valid        (pop_valid_reg),
      .s_pop_dest         (pop_dest_reg),
      .s_pop_wire         (pop_wire_reg),
      .s_pop_replay       (pop_replay_reg),
      .s_expiry_valid     (expiry_valid_reg),
      .s_expiry_dest      (expiry_dest_reg),
      .s_part_charge_valid(retx_charge_valid_reg),
      .s_part_charge_dest (retx_charge_dest_reg),
      .s_part_charge      (retx_charge_reg),
      .m_credit           (intake_credit),
      .m_pop_credit       (pop_credit)
  );

  // PORT BUCKET
  bru_egress_sched_pace #(
      .CLK_MHZ(CLK_MHZ),
      .WIRE_W (WIRE_W)
  ) pace (
      .clk              (clk),
      .rst              (rst),
      .s_rate_25g       (cfg_port_rate_25g),
      .s_reserve_valid  (reserve_valid_reg),
      .s_reserve_bytes  (reserve_bytes_reg),
      .s_result_valid   (result_valid_reg),
      .s_result_ok      (result_ok_reg),
      .s_result_bytes   (cut_charge_wire_reg),
      .s_result_reserved(result_reserved_reg),
      .s_retx_valid     (retx_sent_valid_reg),
      .s_retx_bytes     (retx_sent_wire_reg),
      .m_credit         (port_credit)
  );

  // QUEUE CREDITS
  reg [SUM_WORDS_W-1:0] free_words_reg;
  reg [FRAMES_W-1:0] free_frames_reg;
  reg m_cut_valid_reg;

  wire queue_credit = free_words_reg >= RESERVE_WORDS && free_frames_reg != FRAMES_ZERO;
  // A grant takes its reservation one cycle later, which is safe because a grant uses up
  // the decision and the next one comes from a later sweep.
  wire [SUM_WORDS_W-1:0] words_sum = free_words_reg + return_words_reg + builder_words_reg -
      (reserve_valid_reg ? RESERVE_SUM : SUM_ZERO);
  wire [FRAMES_W-1:0] frames_sum = free_frames_reg + {{(FRAMES_W - 1) {1'b0}}, return_frame_reg} +
      {{(FRAMES_W - 1) {1'b0}}, builder_frame_reg} - {{(FRAMES_W - 1) {1'b0}}, reserve_valid_reg};

  always @(posedge clk) begin
    if (rst) begin
      free_words_reg  <= WORDS_FULL;
      free_frames_reg <= FRAMES_FULL;
    end else begin
      free_words_reg  <= words_sum;
      free_frames_reg <= frames_sum;
    end
  end

  // GRANT
  // The held decision is checked again against this cycle's eligibility and credits.
  assign grant = result_valid && eligible[result_dest] && port_credit && queue_credit &&
      !m_cut_valid_reg && !reserve_valid_reg;

  always @* begin
    busy_next = busy_reg;
    if (grant) begin
      busy_next[result_dest] = 1'b1;
    end
    if (done_refused) begin
      busy_next[done_dest_reg] = 1'b0;
    end
    if (apply_fire) begin
      busy_next[apply_dest] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= {NUM_DESTS{1'b0}};
      m_cut_valid_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
      if (grant) begin
        m_cut_valid_reg <= 1'b1;
      end else if (m_cut_ready) begin
        m_cut_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      m_cut_dest_reg <= result_dest;
    end
  end

  // FRAMES NOT YET CREDITED
  // A cut frame carries no destination on its way into the builder, which sees the
  // destination only with the descriptor after the payload. Its destination therefore stays
  // busy here until the builder returns its queue credit, which follows the descriptor.
  // Credits come back in the order of the cut results, so a queue of destinations names the
  // frame of each credit.
  wire unsent_valid;
  wire [NUM_DESTS-1:0] unsent;
  wire [DEST_INDEX_W-1:0] unsent_head;

  bru_fifo #(
      .WIDTH(DEST_INDEX_W),
      .DEPTH(QUEUE_FRAMES)
  ) unsent_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(done_frame),
      // Every frame in the queue holds one of the QUEUE_FRAMES frame credits; the checker
      // asserts room.
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (done_dest_reg),
      .m_valid(unsent_valid),
      .m_ready(credit_valid_reg),
      .m_data (unsent_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bru_dest_count #(
      .NUM_DESTS (NUM_DESTS),
      .DEST_W    (DEST_INDEX_W),
      .COUNT_W   (FRAMES_W),
      .INCREMENTS(1)
  ) unsent_count (
      .clk              (clk),
      .rst              (rst),
      .s_increment_valid(done_frame),
      .s_increment_dest (done_dest_reg),
      .s_decrement_valid(credit_valid_reg && unsent_valid),
      .s_decrement_dest (unsent_head),
      .m_nonzero        (unsent)
  );

  assign m_cut_valid = m_cut_valid_reg && !rst;
  assign m_cut_dest = {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, m_cut_dest_reg};
  assign m_dest_cut_busy = busy_reg | unsent;
  assign m_dest_pop_allow = allow_reg & {NUM_DESTS{!rst}};

endmodule
