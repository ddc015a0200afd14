// Per-port egress scheduler: weighted fair grants of new frames, pacing and pop gating.
module bru_egress_sched (
    clk,
    rst,
    cfg_port_rate_25g,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_enable,
    cfg_dest_port,
    cfg_dest_inv_weight,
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
    s_retx_sent_dest,
    s_retx_sent_length,
    s_pop_valid,
    s_pop_dest,
    s_pop_length,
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
  localparam INV_W = 16;
  localparam RATE_W = 16;
  localparam BURST_W = 16;
  localparam CREDIT_WORDS_W = 9;
  localparam WIRE_W = BRU_LEN_W;
  localparam TAG_W = 32;
  localparam INC_W = WIRE_W + INV_W;
  localparam SYSTEM_INV_W = 30;
  localparam GENERATION_W = 4;
  localparam WORDS_W = $clog2(QUEUE_WORDS + 1);
  localparam FRAMES_W = $clog2(QUEUE_FRAMES + 1);
  localparam SUM_WORDS_W = WORDS_W + 2;
  localparam RESERVE_WORDS = BRU_MAX_PAYLOAD_WORDS + 1;
  localparam WORD_BYTES_LOG2 = BRU_DATA_BYTES_LOG2;
  localparam [WIRE_W-1:0] WIRE_OVERHEAD = BRU_WIRE_OVERHEAD;
  localparam [WIRE_W-1:0] WIRE_MAX = BRU_MAX_PAYLOAD + BRU_WIRE_OVERHEAD;
  localparam NOMINAL_SHIFT = 10;  // first finish estimate of a session, 1 KB of wire
  localparam [SUM_WORDS_W-1:0] RESERVE_SUM = RESERVE_WORDS;
  localparam [SUM_WORDS_W-1:0] UNUSED_BASE = RESERVE_WORDS - 1;  // reservation less the descriptor
  localparam [SUM_WORDS_W-1:0] SUM_ZERO = 0;
  localparam [SUM_WORDS_W-1:0] WORDS_FULL = QUEUE_WORDS;
  localparam [FRAMES_W-1:0] FRAMES_FULL = QUEUE_FRAMES;
  localparam [FRAMES_W-1:0] FRAMES_ZERO = 0;
  localparam [BRU_PORT_W-1:0] OWN_PORT = PORT;
  localparam [BRU_DEST_W:0] DEST_LIMIT = NUM_DESTS[BRU_DEST_W:0];
  localparam [INV_W-1:0] INV_RESET = 256;
  localparam [RATE_W-1:0] RATE_RESET = 3125;
  localparam [BURST_W-1:0] BURST_RESET = 16384;
  localparam [RATE_W-1:0] RETX_RATE_RESET = 3125;

  // Every outstanding cut charge belongs to a destination with a cut in flight, and each
  // such cut holds one queue reservation, so this depth never overflows.
  localparam CUTS_BY_WORDS = QUEUE_WORDS / RESERVE_WORDS;
  localparam CUTS_BY_FRAMES = (QUEUE_FRAMES < NUM_DESTS) ? QUEUE_FRAMES : NUM_DESTS;
  localparam CUTS_MAX = (CUTS_BY_WORDS < CUTS_BY_FRAMES) ? CUTS_BY_WORDS : CUTS_BY_FRAMES;
  localparam CUT_CHARGE_DEPTH = (CUTS_MAX > 2) ? CUTS_MAX : 2;
  localparam RETX_CHARGE_DEPTH = 4;

  input wire clk;
  input wire rst;

  // CONFIGURATION
  input wire cfg_port_rate_25g;
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire cfg_dest_enable;
  input wire [BRU_PORT_W-1:0] cfg_dest_port;
  input wire [INV_W-1:0] cfg_dest_inv_weight;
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
  input wire [BRU_DEST_W-1:0] s_cut_done_dest;
  input wire [BRU_LEN_W-1:0] s_cut_done_length;

  // QUEUE CREDIT, RETRANSMISSIONS AND TIME
  input wire s_queue_credit_valid;
  input wire [CREDIT_WORDS_W-1:0] s_queue_credit_words;
  input wire s_retx_sent_valid;
  input wire [BRU_DEST_W-1:0] s_retx_sent_dest;
  input wire [BRU_LEN_W-1:0] s_retx_sent_length;
  input wire s_pop_valid;
  input wire [BRU_DEST_W-1:0] s_pop_dest;
  input wire [BRU_LEN_W-1:0] s_pop_length;
  input wire s_tick;
  input wire s_refill_valid;
  input wire [BRU_DEST_W-1:0] s_refill_dest;
  output wire [NUM_DESTS-1:0] m_dest_cut_busy;
  output wire [NUM_DESTS-1:0] m_dest_pop_allow;

  // INTERNAL WIRES
  wire [NUM_DESTS*TAG_W-1:0] lead;
  wire [NUM_DESTS*INC_W-1:0] estimate;
  wire [GENERATION_W-1:0] lead_generation;
  wire [GENERATION_W-1:0] generation;
  wire [NUM_DESTS-1:0] linger;
  wire period_end;
  wire [SYSTEM_INV_W-1:0] system_inv;
  wire [SYSTEM_INV_W+1:0] system_inv_triple;
  wire result_valid;
  wire [DEST_INDEX_W-1:0] result_dest;
  wire [TAG_W-1:0] result_key;
  wire result_grant;
  wire [GENERATION_W-1:0] result_generation;
  wire apply_valid;
  wire apply_ready;
  wire [DEST_INDEX_W-1:0] apply_dest;
  wire apply_new;
  wire [WIRE_W-1:0] apply_wire;
  wire [INC_W-1:0] apply_increment;
  wire [TAG_W-1:0] apply_advance;
  wire apply_fire = apply_valid && apply_ready;
  wire jump;

  // DESTINATION ROWS
  reg [NUM_DESTS-1:0] enable_reg;
  reg [NUM_DESTS*BRU_PORT_W-1:0] port_reg;
  reg [NUM_DESTS*INV_W-1:0] inv_reg;
  reg [NUM_DESTS*BURST_W-1:0] burst_reg;
  reg [NUM_DESTS*RATE_W-1:0] retx_rate_reg;
  reg [NUM_DESTS*RATE_W-1:0] rate_reg;  // effective intake rates
  reg start_valid_reg;
  reg [DEST_INDEX_W-1:0] start_dest_reg;
  reg [INV_W-1:0] start_inv_reg;
  reg write_valid_reg;
  reg [DEST_INDEX_W-1:0] write_dest_reg;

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
      enable_reg <= {NUM_DESTS{1'b0}};
      port_reg   <= {(NUM_DESTS * BRU_PORT_W) {1'b0}};
      inv_reg    <= {NUM_DESTS{INV_RESET}};
      burst_reg  <= {NUM_DESTS{BURST_RESET}};
      retx_rate_reg <= {NUM_DESTS{RETX_RATE_RESET}};
    end else if (row_write) begin
      enable_reg[row_dest] <= cfg_dest_enable;
      port_reg[row_dest*BRU_PORT_W+:BRU_PORT_W] <= cfg_dest_port;
      inv_reg[row_dest*INV_W+:INV_W] <= cfg_dest_inv_weight;
      burst_reg[row_dest*BURST_W+:BURST_W] <= cfg_dest_intake_burst;
      retx_rate_reg[row_dest*RATE_W+:RATE_W] <= cfg_dest_retx_rate;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rate_reg <= {NUM_DESTS{RATE_RESET}};
    end else begin
      rate_reg <= s_dest_intake_rate;
    end
  end

  // A rising enable starts a session: the tag meets the virtual time and the intake and
  // retransmit buckets are filled one cycle after the row lands.
  always @(posedge clk) begin
    if (rst) begin
      start_valid_reg <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      start_valid_reg <= row_write && cfg_dest_enable && !enable_reg[row_dest];
      write_valid_reg <= row_write;
    end
  end

  always @(posedge clk) begin
    if (row_write) begin
      start_dest_reg <= row_dest;
      start_inv_reg  <= cfg_dest_inv_weight;
      write_dest_reg <= row_dest;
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
  wire [NUM_DESTS-1:0] intake_credit;
  wire [NUM_DESTS-1:0] pop_credit;
  wire port_credit;
  wire grant;
  reg [NUM_DESTS-1:0] busy_reg;  // one cut in flight
  reg [NUM_DESTS-1:0] busy_next;
  wire [NUM_DESTS-1:0] own_port;
  reg [NUM_DESTS-1:0] eligible_reg;

  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : port_match
      assign own_port[dest] = port_reg[dest*BRU_PORT_W+:BRU_PORT_W] == OWN_PORT;
    end
  endgenerate

  reg [NUM_DESTS-1:0] want_reg;  // would take a cut but for intake credit
  wire [NUM_DESTS-1:0] want = s_dest_ready & s_dest_window_room & s_dest_quota_room &
      s_dest_resolved & ~s_dest_halted & enable_reg & own_port;
  wire [NUM_DESTS-1:0] eligible = want & intake_credit & ~busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      eligible_reg <= {NUM_DESTS{1'b0}};
      want_reg     <= {NUM_DESTS{1'b0}};
    end else begin
      eligible_reg <= eligible;
      want_reg     <= want;
    end
  end

  // PULSE INPUTS
  reg done_valid_reg;
  reg done_ok_reg;
  reg [DEST_INDEX_W-1:0] done_dest_reg;
  reg [WIRE_W-1:0] done_length_reg;
  reg retx_valid_reg;
  reg [DEST_INDEX_W-1:0] retx_dest_reg;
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
      retx_dest_reg   <= s_retx_sent_dest[DEST_INDEX_W-1:0];
      retx_length_reg <= s_retx_sent_length;
    end
    if (s_queue_credit_valid) begin
      credit_words_reg <= s_queue_credit_words;
    end
  end

  // RETRANSMISSION POPS
  // Only pops of this port's destinations are charged. A pop takes the destination's pop
  // allowance away at once, before its charge reaches the buckets. Pops reach the buckets
  // one cycle late, and so do grants for the turn rule, so a pop in the cycle the cut
  // request rises counts as after the cut.
  reg pop_valid_reg;
  reg [DEST_INDEX_W-1:0] pop_dest_reg;
  reg [WIRE_W-1:0] pop_wire_reg;
  reg [NUM_DESTS-1:0] allow_reg;
  reg turn_grant_reg;
  reg [DEST_INDEX_W-1:0] m_cut_dest_reg;

  wire [DEST_INDEX_W-1:0] pop_dest = s_pop_dest[DEST_INDEX_W-1:0];
  wire pop_own = s_pop_valid && dest_in_range(s_pop_dest) && own_port[pop_dest];
  wire [NUM_DESTS-1:0] pop_hold = ({{(NUM_DESTS - 1) {1'b0}}, pop_own} << pop_dest) |
      ({{(NUM_DESTS - 1) {1'b0}}, pop_valid_reg} << pop_dest_reg);

  always @(posedge clk) begin
    if (rst) begin
      pop_valid_reg  <= 1'b0;
      allow_reg      <= {NUM_DESTS{1'b0}};
      turn_grant_reg <= 1'b0;
    end else begin
      pop_valid_reg  <= pop_own;
      turn_grant_reg <= grant;
      allow_reg      <= enable_reg & own_port & pop_credit & ~pop_hold;
    end
  end

  always @(posedge clk) begin
    if (s_pop_valid) begin
      pop_dest_reg <= pop_dest;
      pop_wire_reg <= s_pop_length + WIRE_OVERHEAD;
    end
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
  reg retx_charge_valid_reg;
  reg [DEST_INDEX_W-1:0] retx_charge_dest_reg;
  reg [WIRE_W-1:0] retx_charge_wire_reg;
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
      cut_charge_valid_reg  <= 1'b0;
      retx_charge_valid_reg <= 1'b0;
      result_valid_reg      <= 1'b0;
      return_words_reg      <= SUM_ZERO;
      return_frame_reg      <= 1'b0;
      builder_words_reg     <= SUM_ZERO;
      builder_frame_reg     <= 1'b0;
    end else begin
      cut_charge_valid_reg  <= done_frame;
      retx_charge_valid_reg <= retx_valid_reg;
      result_valid_reg      <= done_valid_reg;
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
    cut_charge_dest_reg  <= done_dest_reg;
    cut_charge_wire_reg  <= done_wire;
    retx_charge_dest_reg <= retx_dest_reg;
    retx_charge_wire_reg <= retx_wire;
    result_ok_reg        <= done_ok_reg;
    result_reserved_reg  <= last_wire_reg[done_dest_reg*WIRE_W+:WIRE_W];
  end

  // LAST WIRE LENGTHS
  // Each destination's last frame length is the amount its next grant takes from the
  // port bucket before the cut result is known.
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

  // VIRTUAL TIME RATE
  bru_egress_sched_vtime #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .INV_W       (INV_W),
      .SYSTEM_INV_W(SYSTEM_INV_W),
      .INV_RESET   (INV_RESET)
  ) vtime (
      .clk                (clk),
      .rst                (rst),
      .s_write_valid      (write_valid_reg),
      .s_write_dest       (write_dest_reg),
      .s_inv              (inv_reg),
      .s_linger           (linger),
      .m_period_end       (period_end),
      .m_system_inv       (system_inv),
      .m_system_inv_triple(system_inv_triple)
  );

  // CHARGES
  bru_egress_sched_charge #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .WIRE_W      (WIRE_W),
      .INV_W       (INV_W),
      .SYSTEM_INV_W(SYSTEM_INV_W),
      .TAG_W       (TAG_W),
      .CUT_DEPTH   (CUT_CHARGE_DEPTH),
      .RETX_DEPTH  (RETX_CHARGE_DEPTH)
  ) charge (
      .clk                (clk),
      .rst                (rst),
      .s_cut_valid        (cut_charge_valid_reg),
      .s_cut_dest         (cut_charge_dest_reg),
      .s_cut_wire         (cut_charge_wire_reg),
      .s_retx_valid       (retx_charge_valid_reg),
      .s_retx_dest        (retx_charge_dest_reg),
      .s_retx_wire        (retx_charge_wire_reg),
      .s_inv              (inv_reg),
      .s_system_inv       (system_inv),
      .s_system_inv_triple(system_inv_triple),
      .m_apply_valid      (apply_valid),
      .m_apply_ready      (apply_ready),
      .m_apply_dest       (apply_dest),
      .m_apply_new        (apply_new),
      .m_apply_wire       (apply_wire),
      .m_apply_increment  (apply_increment),
      .m_apply_advance    (apply_advance)
  );

  // INTAKE AND RETRANSMIT BUCKETS
  bru_egress_sched_intake #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .RATE_W      (RATE_W),
      .BURST_W     (BURST_W),
      .WIRE_W      (WIRE_W),
      .RETX_DEPTH  (WIRE_MAX)
  ) intake (
      .clk           (clk),
      .rst           (rst),
      .s_tick        (s_tick),
      .s_rate        (rate_reg),
      .s_burst       (burst_reg),
      .s_retx_rate   (retx_rate_reg),
      .s_start_valid (start_valid_reg),
      .s_start_dest  (start_dest_reg),
      .s_refill_valid(refill_valid_reg),
      .s_refill_dest (refill_dest_reg),
      .s_apply_valid (apply_valid),
      .s_apply_new   (apply_new),
      .s_apply_dest  (apply_dest),
      .s_apply_wire  (apply_wire),
      .m_apply_ready (apply_ready),
      .s_pop_valid   (pop_valid_reg),
      .s_pop_dest    (pop_dest_reg),
      .s_pop_wire    (pop_wire_reg),
      .s_want        (want_reg),
      .s_grant_valid (turn_grant_reg),
      .s_grant_dest  (m_cut_dest_reg),
      .m_credit      (intake_credit),
      .m_pop_credit  (pop_credit)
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
      .s_retx_valid     (retx_charge_valid_reg),
      .s_retx_bytes     (retx_charge_wire_reg),
      .m_credit         (port_credit)
  );

  // TAGS AND SEARCH
  wire [NUM_DESTS-1:0] active = eligible_reg | busy_reg;
  wire [INC_W-1:0] start_estimate = {
    {(INC_W - INV_W - NOMINAL_SHIFT) {1'b0}}, start_inv_reg, {NOMINAL_SHIFT{1'b0}}
  };

  bru_egress_sched_tags #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .TAG_W       (TAG_W),
      .INC_W       (INC_W),
      .GENERATION_W(GENERATION_W)
  ) tags (
      .clk              (clk),
      .rst              (rst),
      .s_apply_valid    (apply_fire),
      .s_apply_dest     (apply_dest),
      .s_apply_new      (apply_new),
      .s_apply_increment(apply_increment),
      .s_apply_advance  (apply_advance),
      .s_jump_valid     (jump),
      .s_jump_advance   (result_key),
      .s_grant_valid    (grant),
      .s_start_valid    (start_valid_reg),
      .s_start_dest     (start_dest_reg),
      .s_start_estimate (start_estimate),
      .s_active         (active),
      .s_period_end     (period_end),
      .m_lead           (lead),
      .m_estimate       (estimate),
      .m_lead_generation(lead_generation),
      .m_generation     (generation),
      .m_linger         (linger)
  );

  bru_egress_sched_search #(
      .NUM_DESTS   (NUM_DESTS),
      .DEST_INDEX_W(DEST_INDEX_W),
      .TAG_W       (TAG_W),
      .INC_W       (INC_W),
      .GENERATION_W(GENERATION_W)
  ) search (
      .clk         (clk),
      .rst         (rst),
      .s_eligible  (eligible_reg),
      .s_lead      (lead),
      .s_estimate  (estimate),
      .s_generation(lead_generation),
      .m_valid     (result_valid),
      .m_dest      (result_dest),
      .m_key       (result_key),
      .m_grant     (result_grant),
      .m_generation(result_generation)
  );

  // QUEUE CREDITS
  reg [SUM_WORDS_W-1:0] free_words_reg;
  reg [FRAMES_W-1:0] free_frames_reg;
  reg m_cut_valid_reg;

  wire queue_credit = free_words_reg >= RESERVE_WORDS && free_frames_reg != FRAMES_ZERO;
  // A grant takes its reservation one cycle later, which is safe because the next grant
  // waits for a fresh search.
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
  // A search result counts only if no tag, virtual time or grant changed since its
  // snapshot. The winner is checked again against this cycle's inputs.
  wire result_fresh = result_valid && result_generation == generation;

  assign grant = result_fresh && result_grant && eligible[result_dest] && port_credit &&
      queue_credit && !m_cut_valid_reg;

  // The virtual time moves to the search key when it is out of step with the tags: up to
  // the smallest start tag when no tag has reached it, and down to the smallest finish
  // tag when a finish tag lies behind it, which undoes an overshoot after the backlogged
  // set has grown and the rate has not caught up yet.
  wire key_negative = result_key[TAG_W-1];
  wire key_zero = result_key == {TAG_W{1'b0}};

  assign jump = result_fresh && !apply_fire && (result_grant ? key_negative :
      !key_negative && !key_zero);

  always @* begin
    busy_next = busy_reg;
    if (grant) begin
      busy_next[result_dest] = 1'b1;
    end
    if (done_refused) begin
      busy_next[done_dest_reg] = 1'b0;
    end
    if (apply_fire && apply_new) begin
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
