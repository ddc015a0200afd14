// Statistics counters: small flop accumulators per counter flushed into 64-bit counters in RAM.
module bru_stats #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    read_valid,
    read_address,
    read_done,
    read_data,
    s_stat_link_event,
    s_stat_link_truncated,
    s_stat_link_disabled_beat,
    s_stat_link_framing_error,
    s_stat_link_tuser_error,
    s_stat_port_frame,
    s_stat_port_bytes,
    s_stat_port_retx,
    s_stat_port_dest,
    s_stat_port_ack,
    s_stat_port_ack_dropped,
    s_stat_port_junk,
    s_stat_port_bad_checksum,
    s_stat_port_filtered,
    s_stat_dest_frame,
    s_stat_dest_frame_index,
    s_stat_dest_ack,
    s_stat_dest_ack_ignored,
    s_stat_dest_ack_index,
    s_stat_dest_expiry,
    s_stat_dest_expiry_index,
    s_stat_write_retry,
    s_stat_write_fail,
    s_stat_read_error,
    s_stat_unexpected,
    s_stat_expire_dropped,
    s_stat_dead_report,
    s_stat_failover,
    s_stat_failover_index,
    s_stat_halt,
    s_stat_backoff,
    s_stat_backoff_index,
    s_stat_late_expiry,
    s_stat_arp_request,
    s_stat_arp_reply,
    s_stat_arp_answered,
    s_stat_arp_limited,
    s_stat_arp_fail,
    s_stat_arp_fail_index
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  // Counter slot {row, counter} matches the register layout, eight counters per row:
  // rows 0 and 1 global, rows 2 to 5 links, rows 6 to 9 ports, then one row per destination.
  localparam WORD_W = 32;
  localparam COUNTER_W = 64;
  localparam ADDRESS_W = 16;
  localparam LINKS = BRU_STAT_LINK_COUNT;
  localparam PORTS = BRU_STAT_PORT_COUNT;
  localparam ROW_GLOBAL = 0;
  localparam GLOBAL_ROWS = 2;
  localparam ROW_LINK = ROW_GLOBAL + GLOBAL_ROWS;
  localparam ROW_PORT = ROW_LINK + LINKS;
  localparam ROW_DEST = ROW_PORT + PORTS;
  localparam ROWS = ROW_DEST + NUM_DESTS;
  localparam ROW_SLOTS = 8;
  localparam ROW_SLOT_W = 3;
  localparam SLOTS = ROWS * ROW_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam ROW_W = SLOT_W - ROW_SLOT_W;
  localparam ROW_OFFSET_W = 6;
  localparam HALF_BIT = 2;  // address bit that selects the high half

  // COUNTER POSITIONS
  function integer counter_of;
    input [ROW_SLOT_W-1:0] offset_bits;
    begin
      counter_of = {{(32 - ROW_SLOT_W) {1'b0}}, offset_bits};
    end
  endfunction

  localparam integer GLOBAL_COUNTERS = {25'd0, BRU_STAT_GLOBAL_EXPIRIES_LO_OFFSET} / ROW_SLOTS + 1;
  localparam integer LINK_COUNTERS = counter_of(
      BRU_STAT_LINK_TUSER_ERRORS_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  ) + 1;
  localparam integer PORT_COUNTERS = counter_of(
      BRU_STAT_PORT_FILTERED_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  ) + 1;
  localparam integer DEST_COUNTERS = counter_of(
      BRU_STAT_DEST_ARP_FAILURES_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  ) + 1;
  localparam integer PORT_BYTES_SLOT = counter_of(
      BRU_STAT_PORT_TX_BYTES_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer PORT_RETX_SLOT = counter_of(
      BRU_STAT_PORT_RETX_FRAMES_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_RETX_SLOT = counter_of(
      BRU_STAT_DEST_RETX_FRAMES_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_FRAMES_SLOT = counter_of(
      BRU_STAT_DEST_FRAMES_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_ACKS_SLOT = counter_of(
      BRU_STAT_DEST_ACKS_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_IGNORED_SLOT = counter_of(
      BRU_STAT_DEST_ACKS_IGNORED_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_EXPIRIES_SLOT = counter_of(
      BRU_STAT_DEST_EXPIRIES_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_BACKOFFS_SLOT = counter_of(
      BRU_STAT_DEST_BACKOFFS_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  localparam integer DEST_FAILOVERS_SLOT = counter_of(
      BRU_STAT_DEST_FAILOVERS_LO_OFFSET[ROW_OFFSET_W-1:ROW_SLOT_W]
  );
  // A register read takes one issue cycle and stalls the sweep for at most two,
  // and reads come at least five cycles apart, so every slot is flushed within
  // 2.5 sweeps (840 cycles at full size). With at most four events, or eight
  // bytes on average plus one frame, per cycle, sixteen bits hold what a counter
  // gathers between flushes.
  localparam DELTA_W = 16;
  localparam INCREMENT_W = BRU_LEN_W;
  localparam [ROW_W-1:0] FIRST_LINK_ROW = ROW_LINK;
  localparam [ROW_W-1:0] FIRST_PORT_ROW = ROW_PORT;
  localparam [ROW_W-1:0] FIRST_DEST_ROW = ROW_DEST;
  localparam [ROW_SLOT_W:0] GLOBAL_FIRST_COUNTERS = ROW_SLOTS;
  localparam integer GLOBAL_SECOND = GLOBAL_COUNTERS - ROW_SLOTS;
  localparam [ROW_SLOT_W:0] GLOBAL_SECOND_COUNTERS = GLOBAL_SECOND[ROW_SLOT_W:0];
  localparam [ROW_SLOT_W:0] LINK_READ_COUNTERS = LINK_COUNTERS[ROW_SLOT_W:0];
  localparam [ROW_SLOT_W:0] PORT_READ_COUNTERS = PORT_COUNTERS[ROW_SLOT_W:0];
  localparam [ROW_SLOT_W:0] DEST_READ_COUNTERS = DEST_COUNTERS[ROW_SLOT_W:0];
  localparam integer DEST_END_VALUE = {{(32 - ADDRESS_W) {1'b0}}, BRU_STAT_DEST_BASE} +
      NUM_DESTS * BRU_STAT_DEST_STRIDE;
  localparam [ADDRESS_W-1:0] DEST_END = DEST_END_VALUE[ADDRESS_W-1:0];
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam integer SLOT_LAST_VALUE = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_VALUE[SLOT_W-1:0];
  localparam [WORD_W-1:0] WORD_ZERO = 0;

  // PORTS
  input wire clk;
  input wire rst;
  input wire read_valid;
  input wire [ADDRESS_W-1:0] read_address;
  output wire read_done;
  output wire [WORD_W-1:0] read_data;
  input wire [LINKS-1:0] s_stat_link_event;
  input wire [LINKS-1:0] s_stat_link_truncated;
  input wire [LINKS-1:0] s_stat_link_disabled_beat;
  input wire [LINKS-1:0] s_stat_link_framing_error;
  input wire [LINKS-1:0] s_stat_link_tuser_error;
  input wire [PORTS-1:0] s_stat_port_frame;
  input wire [PORTS*BRU_LEN_W-1:0] s_stat_port_bytes;
  input wire [PORTS-1:0] s_stat_port_retx;
  input wire [PORTS*BRU_DEST_W-1:0] s_stat_port_dest;
  input wire [PORTS-1:0] s_stat_port_ack;
  input wire [PORTS-1:0] s_stat_port_ack_dropped;
  input wire [PORTS-1:0] s_stat_port_junk;
  input wire [PORTS-1:0] s_stat_port_bad_checksum;
  input wire [PORTS-1:0] s_stat_port_filtered;
  input wire s_stat_dest_frame;
  input wire [BRU_DEST_W-1:0] s_stat_dest_frame_index;
  input wire s_stat_dest_ack;
  input wire s_stat_dest_ack_ignored;
  input wire [BRU_DEST_W-1:0] s_stat_dest_ack_index;
  input wire s_stat_dest_expiry;
  input wire [BRU_DEST_W-1:0] s_stat_dest_expiry_index;
  input wire s_stat_write_retry;
  input wire s_stat_write_fail;
  input wire s_stat_read_error;
  input wire s_stat_unexpected;
  input wire s_stat_expire_dropped;
  input wire s_stat_dead_report;
  input wire s_stat_failover;
  input wire [BRU_DEST_W-1:0] s_stat_failover_index;
  input wire s_stat_halt;
  input wire s_stat_backoff;
  input wire [BRU_DEST_W-1:0] s_stat_backoff_index;
  input wire s_stat_late_expiry;
  input wire s_stat_arp_request;
  input wire s_stat_arp_reply;
  input wire s_stat_arp_answered;
  input wire s_stat_arp_limited;
  input wire s_stat_arp_fail;
  input wire [BRU_DEST_W-1:0] s_stat_arp_fail_index;

  // EVENT INPUTS
  // Events are registered, grouped as counter-major vectors in register order.
  reg [GLOBAL_COUNTERS-1:0] global_reg;
  reg [LINK_COUNTERS*LINKS-1:0] link_reg;
  reg [PORT_COUNTERS*PORTS-1:0] port_reg;
  reg [PORTS*BRU_LEN_W-1:0] port_bytes_reg;
  reg [PORTS*BRU_DEST_W-1:0] port_dest_reg;
  reg frame_reg;
  reg ack_reg;
  reg ignored_reg;
  reg expiry_reg;
  reg failover_reg;
  reg backoff_reg;
  reg arp_fail_reg;
  reg [BRU_DEST_W-1:0] failover_index_reg;
  reg [BRU_DEST_W-1:0] backoff_index_reg;
  reg [BRU_DEST_W-1:0] arp_fail_index_reg;
  reg [BRU_DEST_W-1:0] frame_index_reg;
  reg [BRU_DEST_W-1:0] ack_index_reg;
  reg [BRU_DEST_W-1:0] expiry_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      global_reg   <= {GLOBAL_COUNTERS{1'b0}};
      link_reg     <= {LINK_COUNTERS * LINKS{1'b0}};
      port_reg     <= {PORT_COUNTERS * PORTS{1'b0}};
      frame_reg    <= 1'b0;
      ack_reg      <= 1'b0;
      ignored_reg  <= 1'b0;
      expiry_reg   <= 1'b0;
      failover_reg <= 1'b0;
      backoff_reg  <= 1'b0;
      arp_fail_reg <= 1'b0;
    end else begin
      global_reg <= {
        s_stat_dest_expiry,
        s_stat_arp_fail,
        s_stat_arp_limited,
        s_stat_arp_answered,
        s_stat_arp_reply,
        s_stat_arp_request,
        s_stat_late_expiry,
        s_stat_backoff,
        s_stat_halt,
        s_stat_failover,
        s_stat_dead_report,
        s_stat_expire_dropped,
        s_stat_unexpected,
        s_stat_read_error,
        s_stat_write_fail,
        s_stat_write_retry
      };
      link_reg <= {
        s_stat_link_tuser_error,
        s_stat_link_framing_error,
        s_stat_link_disabled_beat,
        s_stat_link_truncated,
        s_stat_link_event
      };
      port_reg <= {
        s_stat_port_filtered,
        s_stat_port_bad_checksum,
        s_stat_port_junk,
        s_stat_port_ack_dropped,
        s_stat_port_ack,
        s_stat_port_retx,
        s_stat_port_frame,
        s_stat_port_frame
      };
      frame_reg <= s_stat_dest_frame;
      ack_reg <= s_stat_dest_ack;
      ignored_reg <= s_stat_dest_ack_ignored;
      expiry_reg <= s_stat_dest_expiry;
      failover_reg <= s_stat_failover;
      backoff_reg <= s_stat_backoff;
      arp_fail_reg <= s_stat_arp_fail;
    end
  end

  always @(posedge clk) begin
    port_bytes_reg   <= s_stat_port_bytes;
    port_dest_reg    <= s_stat_port_dest;
    frame_index_reg  <= s_stat_dest_frame_index;
    ack_index_reg    <= s_stat_dest_ack_index;
    expiry_index_reg <= s_stat_dest_expiry_index;
    failover_index_reg <= s_stat_failover_index;
    backoff_index_reg <= s_stat_backoff_index;
    arp_fail_index_reg <= s_stat_arp_fail_index;
  end

  // FLUSH ISSUE
  // One slot per cycle enters the read-add-write pipeline: a register read of a low
  // half first, else the sweep. A slot is never issued while it is still in the
  // pipeline, so no result needs forwarding.
  reg request_low_reg;
  reg request_other_reg;
  reg request_high_reg;
  reg [SLOT_W-1:0] request_slot_reg;
  reg read_pending_reg;
  reg [SLOT_W-1:0] sweep_reg;
  reg stage_one_valid_reg;
  reg stage_one_read_reg;
  reg [SLOT_W-1:0] stage_one_slot_reg;
  reg stage_two_valid_reg;
  reg stage_two_read_reg;
  reg [SLOT_W-1:0] stage_two_slot_reg;

  wire read_waiting = request_low_reg || read_pending_reg;
  wire read_conflict = (stage_one_valid_reg && stage_one_slot_reg == request_slot_reg) ||
      (stage_two_valid_reg && stage_two_slot_reg == request_slot_reg);
  wire sweep_conflict = (stage_one_valid_reg && stage_one_slot_reg == sweep_reg) ||
      (stage_two_valid_reg && stage_two_slot_reg == sweep_reg);
  wire issue_read = read_waiting && !read_conflict;
  wire issue_sweep = !issue_read && !sweep_conflict;
  wire issue = issue_read || issue_sweep;
  wire [SLOT_W-1:0] issue_slot = issue_read ? request_slot_reg : sweep_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
      sweep_reg <= {SLOT_W{1'b0}};
      stage_one_valid_reg <= 1'b0;
      stage_one_read_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_waiting && !issue_read;
      if (issue_sweep) begin
        sweep_reg <= (sweep_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : sweep_reg + SLOT_ONE;
      end
      stage_one_valid_reg <= issue;
      stage_one_read_reg  <= issue_read;
    end
  end

  always @(posedge clk) begin
    stage_one_slot_reg <= issue_slot;
  end

  // ACCUMULATORS
  // increments and deltas are flat vectors of DELTA_W bits per slot. Slots
  // without a counter have a zero increment that nothing reads.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS*DELTA_W-1:0] increments;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS*DELTA_W-1:0] deltas;

  genvar slot;
  genvar lane;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : counter_slot
      localparam ROW = slot / ROW_SLOTS;
      localparam COUNTER = slot % ROW_SLOTS;
      localparam GLOBAL_INDEX = (ROW - ROW_GLOBAL) * ROW_SLOTS + COUNTER;
      localparam IS_GLOBAL = ROW < ROW_LINK && GLOBAL_INDEX < GLOBAL_COUNTERS;
      localparam IS_LINK = ROW >= ROW_LINK && ROW < ROW_PORT && COUNTER < LINK_COUNTERS;
      localparam IS_PORT = ROW >= ROW_PORT && ROW < ROW_DEST && COUNTER < PORT_COUNTERS;
      localparam IS_DEST = ROW >= ROW_DEST && COUNTER < DEST_COUNTERS;
      localparam IS_BYTES = IS_PORT && COUNTER == PORT_BYTES_SLOT;
      localparam integer LINK = ROW - ROW_LINK;
      localparam integer PORT = ROW - ROW_PORT;
      localparam integer DEST = ROW - ROW_DEST;

      wire [INCREMENT_W-1:0] increment;

      if (IS_GLOBAL) begin : global_counter
        assign increment = {{(INCREMENT_W - 1) {1'b0}}, global_reg[GLOBAL_INDEX]};
      end else if (IS_LINK) begin : link_counter
        assign increment = {{(INCREMENT_W - 1) {1'b0}}, link_reg[COUNTER*LINKS+LINK]};
      end else if (IS_BYTES) begin : byte_counter
        assign increment = port_reg[COUNTER*PORTS+PORT] ?
            port_bytes_reg[PORT*BRU_LEN_W+:BRU_LEN_W] : {INCREMENT_W{1'b0}};
      end else if (IS_PORT) begin : port_counter
        assign increment = {{(INCREMENT_W - 1) {1'b0}}, port_reg[COUNTER*PORTS+PORT]};
      end else if (IS_DEST && COUNTER == DEST_RETX_SLOT) begin : retx_counter
        // Up to one retransmission per port for the same destination in a cycle.
        wire [PORTS-1:0] hits;
        for (lane = 0; lane < PORTS; lane = lane + 1) begin : port_lane
          assign hits[lane] = port_reg[PORT_RETX_SLOT*PORTS+lane] &&
              port_dest_reg[lane*BRU_DEST_W+:BRU_DEST_W] == DEST[BRU_DEST_W-1:0];
        end
        assign increment = {{(INCREMENT_W - 2) {1'b0}}, 2'b00} +
            {{(INCREMENT_W - 1) {1'b0}}, hits[0]} + {{(INCREMENT_W - 1) {1'b0}}, hits[1]} +
            {{(INCREMENT_W - 1) {1'b0}}, hits[2]} + {{(INCREMENT_W - 1) {1'b0}}, hits[3]};
      end else if (IS_DEST) begin : dest_counter
        localparam [BRU_DEST_W-1:0] INDEX = DEST[BRU_DEST_W-1:0];
        wire hit = (COUNTER == DEST_FRAMES_SLOT) ? frame_reg && frame_index_reg == INDEX :
            (COUNTER == DEST_ACKS_SLOT) ? ack_reg && ack_index_reg == INDEX :
            (COUNTER == DEST_IGNORED_SLOT) ? ignored_reg && ack_index_reg == INDEX :
            (COUNTER == DEST_EXPIRIES_SLOT) ? expiry_reg && expiry_index_reg == INDEX :
            (COUNTER == DEST_BACKOFFS_SLOT) ? backoff_reg && backoff_index_reg == INDEX :
            (COUNTER == DEST_FAILOVERS_SLOT) ? failover_reg && failover_index_reg == INDEX :
            arp_fail_reg && arp_fail_index_reg == INDEX;
        assign increment = {{(INCREMENT_W - 1) {1'b0}}, hit};
      end else begin : no_counter
        assign increment = {INCREMENT_W{1'b0}};
      end

      assign increments[slot*DELTA_W+:DELTA_W] = {{(DELTA_W - INCREMENT_W) {1'b0}}, increment};

      if (IS_GLOBAL || IS_LINK || IS_PORT || IS_DEST) begin : accumulator
        reg [DELTA_W-1:0] delta_reg;
        wire flush = issue && issue_slot == slot;

        always @(posedge clk) begin
          if (rst) begin
            delta_reg <= {DELTA_W{1'b0}};
          end else begin
            delta_reg <= (flush ? {DELTA_W{1'b0}} : delta_reg) + increments[slot*DELTA_W+:DELTA_W];
          end
        end

        assign deltas[slot*DELTA_W+:DELTA_W] = delta_reg;
      end else begin : no_accumulator
        assign deltas[slot*DELTA_W+:DELTA_W] = {DELTA_W{1'b0}};
      end
    end
  endgenerate

  // A slot's RAM word holds its count only after its first flush since reset.
  reg [SLOTS-1:0] written_reg;

  always @(posedge clk) begin
    if (rst) begin
      written_reg <= {SLOTS{1'b0}};
    end else if (issue) begin
      written_reg[issue_slot] <= 1'b1;
    end
  end

  // STAGE ONE: LOW HALF
  reg [DELTA_W-1:0] stage_one_delta_reg;
  reg stage_one_written_reg;
  wire [COUNTER_W-1:0] ram_data;

  always @(posedge clk) begin
    stage_one_delta_reg   <= deltas[issue_slot*DELTA_W+:DELTA_W];
    stage_one_written_reg <= written_reg[issue_slot];
  end

  wire [COUNTER_W-1:0] stage_one_base = stage_one_written_reg ? ram_data : {COUNTER_W{1'b0}};
  wire [WORD_W:0] low_sum = {1'b0, stage_one_base[WORD_W-1:0]} +
      {{(WORD_W + 1 - DELTA_W) {1'b0}}, stage_one_delta_reg};

  // STAGE TWO: CARRY INTO THE HIGH HALF
  reg [WORD_W-1:0] stage_two_low_reg;
  reg stage_two_carry_reg;
  reg [WORD_W-1:0] stage_two_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_two_valid_reg <= 1'b0;
      stage_two_read_reg  <= 1'b0;
    end else begin
      stage_two_valid_reg <= stage_one_valid_reg;
      stage_two_read_reg  <= stage_one_valid_reg && stage_one_read_reg;
    end
  end

  always @(posedge clk) begin
    stage_two_slot_reg  <= stage_one_slot_reg;
    stage_two_low_reg   <= low_sum[WORD_W-1:0];
    stage_two_carry_reg <= low_sum[WORD_W];
    stage_two_high_reg  <= stage_one_base[COUNTER_W-1:WORD_W];
  end

  wire [WORD_W-1:0] high_sum = stage_two_high_reg + {{(WORD_W - 1) {1'b0}}, stage_two_carry_reg};

  bru_ram_1r1w #(
      .WIDTH(COUNTER_W),
      .DEPTH(SLOTS)
  ) counters (
      .clk          (clk),
      .rst          (rst),
      .write_enable (stage_two_valid_reg),
      .write_address(stage_two_slot_reg),
      .write_data   ({high_sum, stage_two_low_reg}),
      .read_enable  (issue),
      .read_address (issue_slot),
      .read_data    (ram_data)
  );

  // REGISTER READS
  // A low half read returns the flushed count and copies its high half into the
  // latch that every high half read returns.
  reg [ROW_W-1:0] row;
  reg row_valid;
  reg [ROW_SLOT_W:0] counters_in_row;
  wire [ROW_W-1:0] address_row = read_address[ROW_OFFSET_W+:ROW_W];
  wire [ROW_W-1:0] link_row = address_row - BRU_STAT_LINK_BASE[ROW_OFFSET_W+:ROW_W];
  wire [ROW_W-1:0] port_row = address_row - BRU_STAT_PORT_BASE[ROW_OFFSET_W+:ROW_W];
  wire [ROW_W-1:0] dest_row = address_row - BRU_STAT_DEST_BASE[ROW_OFFSET_W+:ROW_W];
  wire [ROW_SLOT_W-1:0] counter = read_address[ROW_SLOT_W+2:3];
  wire high_half = read_address[HALF_BIT];
  wire read_counter = row_valid && {1'b0, counter} < counters_in_row;

  always @* begin
    row = {ROW_W{1'b0}};
    row_valid = 1'b0;
    counters_in_row = {(ROW_SLOT_W + 1) {1'b0}};
    if (read_address >= BRU_STAT_GLOBAL_BASE &&
        read_address < BRU_STAT_GLOBAL_BASE + BRU_STAT_GLOBAL_COUNT * BRU_STAT_GLOBAL_STRIDE) begin
      row = {{(ROW_W - 1) {1'b0}}, read_address[ROW_OFFSET_W]};
      row_valid = 1'b1;
      counters_in_row = read_address[ROW_OFFSET_W] ? GLOBAL_SECOND_COUNTERS : GLOBAL_FIRST_COUNTERS;
    end else if (read_address >= BRU_STAT_LINK_BASE &&
                 read_address < BRU_STAT_LINK_BASE + LINKS * BRU_STAT_LINK_STRIDE) begin
      row = FIRST_LINK_ROW + link_row;
      row_valid = 1'b1;
      counters_in_row = LINK_READ_COUNTERS;
    end else if (read_address >= BRU_STAT_PORT_BASE &&
                 read_address < BRU_STAT_PORT_BASE + PORTS * BRU_STAT_PORT_STRIDE) begin
      row = FIRST_PORT_ROW + port_row;
      row_valid = 1'b1;
      counters_in_row = PORT_READ_COUNTERS;
    end else if (read_address >= BRU_STAT_DEST_BASE && read_address < DEST_END) begin
      row = FIRST_DEST_ROW + dest_row;
      row_valid = 1'b1;
      counters_in_row = DEST_READ_COUNTERS;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      request_low_reg   <= 1'b0;
      request_other_reg <= 1'b0;
    end else begin
      request_low_reg   <= read_valid && read_counter && !high_half;
      request_other_reg <= read_valid && !(read_counter && !high_half);
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      request_high_reg <= read_counter && high_half;
      request_slot_reg <= {row, counter};
    end
  end

  reg [WORD_W-1:0] latch_reg;

  always @(posedge clk) begin
    if (rst) begin
      latch_reg <= WORD_ZERO;
    end else if (stage_two_read_reg) begin
      latch_reg <= high_sum;
    end
  end

  assign read_done = stage_two_read_reg || request_other_reg;
  assign read_data = stage_two_read_reg ? stage_two_low_reg :
      (request_high_reg ? latch_reg : WORD_ZERO);

endmodule
