// Record, expiry and no-copy inputs turned into frame-state word operations.
module bru_window_intake (
    clk,
    rst,
    run,
    s_record_valid,
    s_record_ready,
    s_record_dest,
    s_record_seq,
    s_record_slot,
    s_record_length,
    s_expire_valid,
    s_expire_ready,
    s_expire_slot,
    s_expire_dest,
    s_expire_pos,
    s_expire_epoch,
    s_nocopy_valid,
    s_nocopy_ready,
    s_nocopy_dest,
    s_nocopy_pos,
    s_nocopy_slot,
    s_nocopy_write,
    ack_order_taken,
    ack_order_take,
    ack_order_done,
    dest_base,
    dest_next,
    dest_enable,
    dest_clearing,
    dest_gen,
    dest_region_base,
    dest_region_log2,
    record_op_valid,
    record_op_ready,
    record_op_dest,
    record_op_gen,
    record_op_live,
    record_op_word,
    record_op_entry,
    record_op_slot,
    record_op_length,
    expire_op_valid,
    expire_op_ready,
    expire_op_dest,
    expire_op_gen,
    expire_op_live,
    expire_op_word,
    expire_op_entry,
    expire_op_slot,
    expire_op_epoch,
    nocopy_op_valid,
    nocopy_op_ready,
    nocopy_op_dest,
    nocopy_op_gen,
    nocopy_op_live,
    nocopy_op_word,
    nocopy_op_entry,
    nocopy_op_slot,
    nocopy_op_write,
    m_nocopy_taken_valid,
    m_nocopy_taken_slot,
    m_nocopy_taken_write,
    dest_intake_pending,
    m_err_record
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  parameter NUM_DESTS = 1 << BRU_DEST_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam WORD_W = BRU_POS_W - 2;
  localparam GEN_W = 2;
  localparam LOG2_W = 4;

  localparam ORDER_W = 6;
  localparam [ORDER_W-1:0] ORDER_ONE = 1;

  input wire clk;
  input wire rst;
  input wire run;
  // RECORD INPUT
  input wire s_record_valid;
  output wire s_record_ready;
  input wire [BRU_DEST_W-1:0] s_record_dest;
  input wire [BRU_SEQ_W-1:0] s_record_seq;
  input wire [BRU_SLOT_W-1:0] s_record_slot;
  input wire [BRU_LEN_W-1:0] s_record_length;
  // EXPIRY INPUT
  input wire s_expire_valid;
  output wire s_expire_ready;
  input wire [BRU_SLOT_W-1:0] s_expire_slot;
  input wire [BRU_DEST_W-1:0] s_expire_dest;
  input wire [BRU_POS_W-1:0] s_expire_pos;
  input wire [BRU_EPOCH_W-1:0] s_expire_epoch;
  // NO-COPY INPUT
  input wire s_nocopy_valid;
  output wire s_nocopy_ready;
  input wire [BRU_DEST_W-1:0] s_nocopy_dest;
  input wire [BRU_POS_W-1:0] s_nocopy_pos;
  input wire [BRU_SLOT_W-1:0] s_nocopy_slot;
  input wire s_nocopy_write;
  // ACK ORDER
  input wire [ORDER_W-1:0] ack_order_taken;
  input wire ack_order_take;
  input wire [ORDER_W-1:0] ack_order_done;
  // DESTINATION STATE
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_next;
  input wire [NUM_DESTS-1:0] dest_enable;
  input wire [NUM_DESTS-1:0] dest_clearing;
  input wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  input wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  input wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  // RECORD OPERATIONS
  output wire record_op_valid;
  input wire record_op_ready;
  output wire [BRU_DEST_W-1:0] record_op_dest;
  output wire [GEN_W-1:0] record_op_gen;
  output wire record_op_live;
  output wire [WORD_W-1:0] record_op_word;
  output wire [1:0] record_op_entry;
  output wire [BRU_SLOT_W-1:0] record_op_slot;
  output wire [BRU_LEN_W-1:0] record_op_length;
  // EXPIRE OPERATIONS
  output wire expire_op_valid;
  input wire expire_op_ready;
  output wire [BRU_DEST_W-1:0] expire_op_dest;
  output wire [GEN_W-1:0] expire_op_gen;
  output wire expire_op_live;
  output wire [WORD_W-1:0] expire_op_word;
  output wire [1:0] expire_op_entry;
  output wire [BRU_SLOT_W-1:0] expire_op_slot;
  output wire [BRU_EPOCH_W-1:0] expire_op_epoch;
  // NO-COPY OPERATIONS
  output wire nocopy_op_valid;
  input wire nocopy_op_ready;
  output wire [BRU_DEST_W-1:0] nocopy_op_dest;
  output wire [GEN_W-1:0] nocopy_op_gen;
  output wire nocopy_op_live;
  output wire [WORD_W-1:0] nocopy_op_word;
  output wire [1:0] nocopy_op_entry;
  output wire [BRU_SLOT_W-1:0] nocopy_op_slot;
  output wire nocopy_op_write;
  // TAKEN REPORTS
  output wire m_nocopy_taken_valid;
  output wire [BRU_SLOT_W-1:0] m_nocopy_taken_slot;
  output wire m_nocopy_taken_write;
  output reg [NUM_DESTS-1:0] dest_intake_pending;
  output reg m_err_record;

  // RECORD
  // A record must fall inside [base, next) of an enabled destination that is not being
  // cleared. Anything else is dropped and flagged on m_err_record. A dropped record still goes
  // down the pipeline, not live, so that the write stage releases its slot on a lane of its own
  // (a frame cut before its session ended holds a slot that no window entry will release).
  reg                   k0_valid;
  reg  [BRU_DEST_W-1:0] k0_dest;
  reg  [ BRU_SEQ_W-1:0] k0_seq;
  reg  [BRU_SLOT_W-1:0] k0_slot;
  reg  [ BRU_LEN_W-1:0] k0_length;

  reg                   k1_valid;
  reg  [BRU_DEST_W-1:0] k1_dest;
  reg  [ BRU_SEQ_W-1:0] k1_seq;
  reg  [BRU_SLOT_W-1:0] k1_slot;
  reg  [ BRU_LEN_W-1:0] k1_length;
  reg  [ BRU_SEQ_W-1:0] k1_base;
  reg  [ BRU_SEQ_W-1:0] k1_next;
  reg                   k1_live;
  reg  [     GEN_W-1:0] k1_gen;
  reg  [ BRU_POS_W-1:0] k1_region_base;
  reg  [    LOG2_W-1:0] k1_region_log2;

  reg                   k2_valid;
  reg  [BRU_DEST_W-1:0] k2_dest;
  reg  [ BRU_POS_W-1:0] k2_seq;
  reg  [BRU_SLOT_W-1:0] k2_slot;
  reg  [ BRU_LEN_W-1:0] k2_length;
  reg                   k2_live;
  reg  [     GEN_W-1:0] k2_gen;
  reg  [ BRU_POS_W-1:0] k2_region_base;
  reg  [    LOG2_W-1:0] k2_region_log2;
  reg  [ BRU_SEQ_W-1:0] k2_distance;
  reg  [ BRU_SEQ_W-1:0] k2_next_distance;

  reg                   k3_valid;
  reg                   k3_keep;
  reg  [BRU_DEST_W-1:0] k3_dest;
  reg  [BRU_SLOT_W-1:0] k3_slot;
  reg  [ BRU_LEN_W-1:0] k3_length;
  reg  [     GEN_W-1:0] k3_gen;
  reg  [    WORD_W-1:0] k3_word;
  reg  [           1:0] k3_entry;

  wire                  k3_advance = k3_valid && record_op_ready;
  wire                  k2_advance = k2_valid && (!k3_valid || k3_advance);
  wire                  k1_advance = k1_valid && (!k2_valid || k2_advance);
  wire                  k0_advance = k0_valid && (!k1_valid || k1_advance);
  wire                  k0_free = !k0_valid || k0_advance;
  wire                  record_take = run && s_record_valid && k0_free;
  wire [ BRU_POS_W-1:0] k2_mask = ~({BRU_POS_W{1'b1}} << k2_region_log2);
  wire [ BRU_POS_W-1:0] k2_pos = (k2_region_base & ~k2_mask) | (k2_seq & k2_mask);

  assign s_record_ready = run && k0_free;

  always @(posedge clk) begin
    if (rst) begin
      k0_valid     <= 1'b0;
      k1_valid     <= 1'b0;
      k2_valid     <= 1'b0;
      k3_valid     <= 1'b0;
      m_err_record <= 1'b0;
    end else begin
      if (k0_free) begin
        k0_valid <= record_take;
      end
      if (!k1_valid || k1_advance) begin
        k1_valid <= k0_valid;
      end
      if (!k2_valid || k2_advance) begin
        k2_valid <= k1_valid;
      end
      if (!k3_valid || k3_advance) begin
        k3_valid <= k2_valid;
      end
      m_err_record <= k3_valid && !k3_keep && record_op_ready;
    end
  end

  wire [DEST_INDEX_W-1:0] k0_index = k0_dest[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (k0_free) begin
      k0_dest   <= s_record_dest;
      k0_seq    <= s_record_seq;
      k0_slot   <= s_record_slot;
      k0_length <= s_record_length;
    end
    if (!k1_valid || k1_advance) begin
      k1_dest        <= k0_dest;
      k1_seq         <= k0_seq;
      k1_slot        <= k0_slot;
      k1_length      <= k0_length;
      k1_base        <= dest_base[k0_dest*BRU_SEQ_W+:BRU_SEQ_W];
      k1_next        <= dest_next[k0_dest*BRU_SEQ_W+:BRU_SEQ_W];
      k1_live        <= dest_enable[k0_index] && !dest_clearing[k0_index];
      k1_gen         <= dest_gen[k0_dest*GEN_W+:GEN_W];
      k1_region_base <= dest_region_base[k0_dest*BRU_POS_W+:BRU_POS_W];
      k1_region_log2 <= dest_region_log2[k0_dest*LOG2_W+:LOG2_W];
    end
    if (!k2_valid || k2_advance) begin
      k2_dest          <= k1_dest;
      k2_seq           <= k1_seq[BRU_POS_W-1:0];
      k2_slot          <= k1_slot;
      k2_length        <= k1_length;
      k2_live          <= k1_live;
      k2_gen           <= k1_gen;
      k2_region_base   <= k1_region_base;
      k2_region_log2   <= k1_region_log2;
      k2_distance      <= k1_seq - k1_base;
      k2_next_distance <= k1_next - k1_base;
    end
    if (!k3_valid || k3_advance) begin
      k3_keep   <= k2_live && (k2_distance < k2_next_distance);
      k3_dest   <= k2_dest;
      k3_slot   <= k2_slot;
      k3_length <= k2_length;
      k3_gen    <= k2_gen;
      k3_word   <= k2_pos[BRU_POS_W-1:2];
      k3_entry  <= k2_pos[1:0];
    end
  end

  assign record_op_valid  = k3_valid;
  assign record_op_dest   = k3_dest;
  assign record_op_gen    = k3_gen;
  assign record_op_live   = k3_keep;
  assign record_op_word   = k3_word;
  assign record_op_entry  = k3_entry;
  assign record_op_slot   = k3_slot;
  assign record_op_length = k3_length;

  // EXPIRY
  // An expiry carries the number of acks taken up to and including its own cycle, and it
  // issues only after all of them have issued their last word operation or were ignored.
  // Acks and expiries are therefore applied in the order they were accepted, an ack first
  // when both came in the same cycle.
  reg x0_valid;
  reg [BRU_DEST_W-1:0] x0_dest;
  reg [BRU_POS_W-1:0] x0_pos;
  reg [BRU_SLOT_W-1:0] x0_slot;
  reg [BRU_EPOCH_W-1:0] x0_epoch;
  reg [ORDER_W-1:0] x0_order;
  reg x1_valid;
  reg [BRU_DEST_W-1:0] x1_dest;
  reg [BRU_POS_W-1:0] x1_pos;
  reg [BRU_SLOT_W-1:0] x1_slot;
  reg [BRU_EPOCH_W-1:0] x1_epoch;
  reg [ORDER_W-1:0] x1_order;
  reg x1_live;
  reg [GEN_W-1:0] x1_gen;

  wire [ORDER_W-1:0] x1_lead = ack_order_done - x1_order;
  wire x1_eligible = !x1_lead[ORDER_W-1];
  wire x1_advance = x1_valid && x1_eligible && expire_op_ready;
  wire x0_advance = x0_valid && (!x1_valid || x1_advance);
  wire x0_free = !x0_valid || x0_advance;
  wire [ORDER_W-1:0] order_now = ack_order_taken + (ack_order_take ? ORDER_ONE : {ORDER_W{1'b0}});

  assign s_expire_ready = run && x0_free;

  always @(posedge clk) begin
    if (rst) begin
      x0_valid <= 1'b0;
      x1_valid <= 1'b0;
    end else begin
      if (x0_free) begin
        x0_valid <= run && s_expire_valid;
      end
      if (!x1_valid || x1_advance) begin
        x1_valid <= x0_valid;
      end
    end
  end

  wire [DEST_INDEX_W-1:0] x0_index = x0_dest[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (x0_free) begin
      x0_dest  <= s_expire_dest;
      x0_pos   <= s_expire_pos;
      x0_slot  <= s_expire_slot;
      x0_epoch <= s_expire_epoch;
      x0_order <= order_now;
    end
    if (!x1_valid || x1_advance) begin
      x1_dest  <= x0_dest;
      x1_pos   <= x0_pos;
      x1_slot  <= x0_slot;
      x1_epoch <= x0_epoch;
      x1_order <= x0_order;
      x1_live  <= dest_enable[x0_index] && !dest_clearing[x0_index];
      x1_gen   <= dest_gen[x0_dest*GEN_W+:GEN_W];
    end
  end

  assign expire_op_valid = x1_valid && x1_eligible;
  assign expire_op_dest  = x1_dest;
  assign expire_op_gen   = x1_gen;
  assign expire_op_live  = x1_live;
  assign expire_op_word  = x1_pos[BRU_POS_W-1:2];
  assign expire_op_entry = x1_pos[1:0];
  assign expire_op_slot  = x1_slot;
  assign expire_op_epoch = x1_epoch;

  // NO COPY
  reg                   n0_valid;
  reg  [BRU_DEST_W-1:0] n0_dest;
  reg  [ BRU_POS_W-1:0] n0_pos;
  reg  [BRU_SLOT_W-1:0] n0_slot;
  reg                   n0_write;
  reg                   n1_valid;
  reg  [BRU_DEST_W-1:0] n1_dest;
  reg  [ BRU_POS_W-1:0] n1_pos;
  reg  [BRU_SLOT_W-1:0] n1_slot;
  reg                   n1_write;
  reg                   n1_live;
  reg  [     GEN_W-1:0] n1_gen;

  wire                  n1_advance = n1_valid && nocopy_op_ready;
  wire                  n0_advance = n0_valid && (!n1_valid || n1_advance);
  wire                  n0_free = !n0_valid || n0_advance;
  assign s_nocopy_ready = run && n0_free;

  always @(posedge clk) begin
    if (rst) begin
      n0_valid <= 1'b0;
      n1_valid <= 1'b0;
    end else begin
      if (n0_free) begin
        n0_valid <= run && s_nocopy_valid;
      end
      if (!n1_valid || n1_advance) begin
        n1_valid <= n0_valid;
      end
    end
  end

  wire [DEST_INDEX_W-1:0] n0_index = n0_dest[DEST_INDEX_W-1:0];

  always @(posedge clk) begin
    if (n0_free) begin
      n0_dest  <= s_nocopy_dest;
      n0_pos   <= s_nocopy_pos;
      n0_slot  <= s_nocopy_slot;
      n0_write <= s_nocopy_write;
    end
    if (!n1_valid || n1_advance) begin
      n1_dest  <= n0_dest;
      n1_pos   <= n0_pos;
      n1_slot  <= n0_slot;
      n1_write <= n0_write;
      n1_live  <= dest_enable[n0_index] && !dest_clearing[n0_index];
      n1_gen   <= dest_gen[n0_dest*GEN_W+:GEN_W];
    end
  end

  assign nocopy_op_valid = n1_valid;
  assign nocopy_op_dest  = n1_dest;
  assign nocopy_op_gen   = n1_gen;
  assign nocopy_op_live  = n1_live;
  assign nocopy_op_word  = n1_pos[BRU_POS_W-1:2];
  assign nocopy_op_entry = n1_pos[1:0];
  assign nocopy_op_slot  = n1_slot;
  assign nocopy_op_write = n1_write;

  // TAKEN REPORTS
  // A report holds its slot reference until the pipeline takes it. Every report taken, live or
  // not, goes back to the memory interface in the next cycle, which then drops that reference.
  reg                  taken_valid_reg;
  reg [BRU_SLOT_W-1:0] taken_slot_reg;
  reg                  taken_write_reg;

  always @(posedge clk) begin
    if (rst) begin
      taken_valid_reg <= 1'b0;
    end else begin
      taken_valid_reg <= n1_advance;
    end
  end

  always @(posedge clk) begin
    taken_slot_reg  <= n1_slot;
    taken_write_reg <= n1_write;
  end

  assign m_nocopy_taken_valid = taken_valid_reg && !rst;
  assign m_nocopy_taken_slot  = taken_slot_reg;
  assign m_nocopy_taken_write = taken_write_reg;

  // PENDING OPERATIONS
  // Destinations with a record, expiry or no-copy mark that is still on its way to the
  // pipeline and was or may be found live. A first stage, ahead of the live snapshot, counts
  // whatever the state of its destination.
  integer d;

  always @* begin
    for (d = 0; d < NUM_DESTS; d = d + 1) begin
      dest_intake_pending[d] = (k0_valid && (k0_dest == d[BRU_DEST_W-1:0])) ||
          (k1_valid && k1_live && (k1_dest == d[BRU_DEST_W-1:0])) ||
          (k2_valid && k2_live && (k2_dest == d[BRU_DEST_W-1:0])) ||
          (k3_valid && k3_keep && (k3_dest == d[BRU_DEST_W-1:0])) ||
          (x0_valid && (x0_dest == d[BRU_DEST_W-1:0])) ||
          (x1_valid && x1_live && (x1_dest == d[BRU_DEST_W-1:0])) ||
          (n0_valid && (n0_dest == d[BRU_DEST_W-1:0])) ||
          (n1_valid && n1_live && (n1_dest == d[BRU_DEST_W-1:0]));
    end
  end

endmodule
