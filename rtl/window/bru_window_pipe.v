// Frame-state read-modify-write pipeline with due group forwarding, one word operation per cycle.
module bru_window_pipe (
    clk,
    rst,
    ack_op_valid,
    ack_op_ready,
    ack_op_cumulative,
    ack_op_dest,
    ack_op_gen,
    ack_op_word,
    ack_op_mask,
    ack_op_start,
    ack_op_last,
    ack_op_seq_word,
    ack_op_seq_next,
    ack_op_next_word,
    sweep_op_valid,
    sweep_op_ready,
    sweep_op_mark,
    sweep_op_drain,
    sweep_op_dest,
    sweep_op_gen,
    sweep_op_word,
    sweep_op_mask,
    sweep_op_last,
    record_op_valid,
    record_op_ready,
    record_op_dest,
    record_op_gen,
    record_op_live,
    record_op_word,
    record_op_entry,
    record_op_slot,
    record_op_length,
    nocopy_op_valid,
    nocopy_op_ready,
    nocopy_op_dest,
    nocopy_op_gen,
    nocopy_op_live,
    nocopy_op_word,
    nocopy_op_entry,
    nocopy_op_slot,
    nocopy_op_write,
    expire_op_valid,
    expire_op_ready,
    expire_op_dest,
    expire_op_gen,
    expire_op_live,
    expire_op_word,
    expire_op_entry,
    expire_op_slot,
    expire_op_epoch,
    pop_op_valid,
    pop_op_ready,
    pop_op_port,
    pop_op_dest,
    pop_op_gen,
    pop_op_group,
    pop_op_base_group,
    pop_op_offset,
    pop_op_others,
    dest_gen,
    dest_epoch,
    dest_retry_limit,
    dest_pop_hold,
    dest_base,
    dest_count,
    dest_region_base,
    dest_region_log2,
    update_valid,
    update_dest,
    update_base_write,
    update_base,
    update_advance,
    update_halt,
    update_dead,
    update_epoch,
    update_due_added,
    update_due_removed,
    ack_done_valid,
    ack_done_dest,
    sweep_done_valid,
    stat_hold,
    pump_miss_valid,
    pump_redirect_valid,
    pump_event_port,
    pump_event_dest,
    read_done_valid,
    read_done_port,
    summary,
    m_release_valid,
    m_release_slot,
    m_release_dest,
    m_read_valid,
    m_read_ready,
    m_read_port,
    m_read_slot,
    m_read_dest,
    m_read_seq,
    m_read_length,
    m_read_epoch,
    m_read_pos,
    m_read_retries,
    m_read_ref_valid,
    m_read_ref_slot,
    m_stat_expire_dropped,
    m_stat_expire_dest,
    m_stat_expiry,
    m_stat_expiry_dest
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  parameter NUM_DESTS = 1 << BRU_DEST_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam NUM_PORTS = 1 << BRU_PORT_W;
  localparam WORD_W = BRU_POS_W - 2;
  localparam GROUP_W = BRU_POS_W - 6;
  localparam WORDS = 1 << WORD_W;
  localparam GROUPS = 1 << GROUP_W;
  localparam WORD_IN_GROUP_W = 4;
  localparam BIT_W = 6;
  localparam GEN_W = 2;
  localparam LOG2_W = 4;
  localparam COUNT_W = 13;
  localparam ENTRY_W = BRU_FS_STATE_W + BRU_SLOT_W + BRU_RETRY_W + BRU_LEN_W;
  localparam FS_WORD_W = ENTRY_W * 4;
  localparam READ_DEPTH = NUM_PORTS;
  localparam READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam CONT_DEPTH = 8;
  localparam CONT_COUNT_W = $clog2(CONT_DEPTH + 1);
  localparam [BRU_SEQ_W-1:0] SEQ_WORD_STEP = 4;
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [LOG2_W-1:0] LOG2_WORD = 2;  // entries per word, log2

  // OPERATION KINDS (one-hot)
  localparam KIND_CLEAR = 0;
  localparam KIND_RECORD = 1;
  localparam KIND_EXPIRE = 2;
  localparam KIND_NOCOPY = 3;
  localparam KIND_POP = 4;
  localparam KIND_MARK = 5;
  localparam KIND_ACK_SELECT = 6;
  localparam KIND_ACK_CUMULATIVE = 7;
  localparam KIND_DRAIN = 8;
  localparam KINDS = 9;

  // OPERATION LAYOUT
  localparam OP_KIND_LSB = 0;
  localparam OP_DEST_LSB = OP_KIND_LSB + KINDS;
  localparam OP_GEN_LSB = OP_DEST_LSB + BRU_DEST_W;
  localparam OP_LIVE_LSB = OP_GEN_LSB + GEN_W;
  localparam OP_WORD_LSB = OP_LIVE_LSB + 1;
  localparam OP_GROUP_LSB = OP_WORD_LSB + WORD_W;
  localparam OP_MASK_LSB = OP_GROUP_LSB + GROUP_W;
  localparam OP_ENTRY_LSB = OP_MASK_LSB + 4;
  localparam OP_START_LSB = OP_ENTRY_LSB + 2;
  localparam OP_LAST_LSB = OP_START_LSB + 2;
  localparam OP_SLOT_LSB = OP_LAST_LSB + 1;
  localparam OP_LENGTH_LSB = OP_SLOT_LSB + BRU_SLOT_W;
  localparam OP_EPOCH_LSB = OP_LENGTH_LSB + BRU_LEN_W;
  localparam OP_SEQ_WORD_LSB = OP_EPOCH_LSB + BRU_EPOCH_W;
  localparam OP_SEQ_NEXT_LSB = OP_SEQ_WORD_LSB + BRU_SEQ_W - 2;
  localparam OP_NEXT_WORD_LSB = OP_SEQ_NEXT_LSB + BRU_SEQ_W;
  localparam OP_PORT_LSB = OP_NEXT_WORD_LSB + WORD_W;
  localparam OP_BASE_GROUP_LSB = OP_PORT_LSB + BRU_PORT_W;
  localparam OP_OFFSET_LSB = OP_BASE_GROUP_LSB + 1;
  localparam OP_OTHERS_LSB = OP_OFFSET_LSB + BIT_W;
  localparam OP_W = OP_OTHERS_LSB + 1;
  // A no-copy operation carries the kind of its report in the last bit, which it has no use for.
  localparam OP_NOCOPY_WRITE_LSB = OP_LAST_LSB;

  // READ DESCRIPTOR LAYOUT
  localparam READ_RETRIES_LSB = 0;
  localparam READ_POS_LSB = READ_RETRIES_LSB + BRU_RETRY_W;
  localparam READ_EPOCH_LSB = READ_POS_LSB + BRU_POS_W;
  localparam READ_LENGTH_LSB = READ_EPOCH_LSB + BRU_EPOCH_W;
  localparam READ_SEQ_LSB = READ_LENGTH_LSB + BRU_LEN_W;
  localparam READ_DEST_LSB = READ_SEQ_LSB + BRU_SEQ_W;
  localparam READ_SLOT_LSB = READ_DEST_LSB + BRU_DEST_W;
  localparam READ_PORT_LSB = READ_SLOT_LSB + BRU_SLOT_W;
  localparam READ_W = READ_PORT_LSB + BRU_PORT_W;

  // CONTINUATION LAYOUT
  localparam CONT_DEST_LSB = 0;
  localparam CONT_GEN_LSB = CONT_DEST_LSB + BRU_DEST_W;
  localparam CONT_WORD_LSB = CONT_GEN_LSB + GEN_W;
  localparam CONT_SEQ_WORD_LSB = CONT_WORD_LSB + WORD_W;
  localparam CONT_SEQ_NEXT_LSB = CONT_SEQ_WORD_LSB + BRU_SEQ_W - 2;
  localparam CONT_NEXT_WORD_LSB = CONT_SEQ_NEXT_LSB + BRU_SEQ_W;
  localparam CONT_W = CONT_NEXT_WORD_LSB + WORD_W;

  input wire clk;
  input wire rst;
  // ACK OPERATIONS
  input wire ack_op_valid;
  output wire ack_op_ready;
  input wire ack_op_cumulative;
  input wire [BRU_DEST_W-1:0] ack_op_dest;
  input wire [GEN_W-1:0] ack_op_gen;
  input wire [WORD_W-1:0] ack_op_word;
  input wire [3:0] ack_op_mask;
  input wire [1:0] ack_op_start;
  input wire ack_op_last;
  input wire [BRU_SEQ_W-3:0] ack_op_seq_word;
  input wire [BRU_SEQ_W-1:0] ack_op_seq_next;
  input wire [WORD_W-1:0] ack_op_next_word;
  // REGION CLEAR, REPLAY MARK AND DRAIN OPERATIONS
  input wire sweep_op_valid;
  output wire sweep_op_ready;
  input wire sweep_op_mark;
  input wire sweep_op_drain;
  input wire [BRU_DEST_W-1:0] sweep_op_dest;
  input wire [GEN_W-1:0] sweep_op_gen;
  input wire [WORD_W-1:0] sweep_op_word;
  input wire [3:0] sweep_op_mask;
  input wire sweep_op_last;
  // RECORD OPERATIONS
  input wire record_op_valid;
  output wire record_op_ready;
  input wire [BRU_DEST_W-1:0] record_op_dest;
  input wire [GEN_W-1:0] record_op_gen;
  input wire record_op_live;
  input wire [WORD_W-1:0] record_op_word;
  input wire [1:0] record_op_entry;
  input wire [BRU_SLOT_W-1:0] record_op_slot;
  input wire [BRU_LEN_W-1:0] record_op_length;
  // NO-COPY OPERATIONS
  input wire nocopy_op_valid;
  output wire nocopy_op_ready;
  input wire [BRU_DEST_W-1:0] nocopy_op_dest;
  input wire [GEN_W-1:0] nocopy_op_gen;
  input wire nocopy_op_live;
  input wire [WORD_W-1:0] nocopy_op_word;
  input wire [1:0] nocopy_op_entry;
  input wire [BRU_SLOT_W-1:0] nocopy_op_slot;
  input wire nocopy_op_write;  // the report is of a write, else of a read
  // EXPIRE OPERATIONS
  input wire expire_op_valid;
  output wire expire_op_ready;
  input wire [BRU_DEST_W-1:0] expire_op_dest;
  input wire [GEN_W-1:0] expire_op_gen;
  input wire expire_op_live;
  input wire [WORD_W-1:0] expire_op_word;
  input wire [1:0] expire_op_entry;
  input wire [BRU_SLOT_W-1:0] expire_op_slot;
  input wire [BRU_EPOCH_W-1:0] expire_op_epoch;
  // POP OPERATIONS
  input wire pop_op_valid;
  output wire pop_op_ready;
  input wire [BRU_PORT_W-1:0] pop_op_port;
  input wire [BRU_DEST_W-1:0] pop_op_dest;
  input wire [GEN_W-1:0] pop_op_gen;
  input wire [GROUP_W-1:0] pop_op_group;
  input wire pop_op_base_group;
  input wire [BIT_W-1:0] pop_op_offset;
  input wire pop_op_others;
  // DESTINATION STATE
  input wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  input wire [NUM_DESTS*BRU_EPOCH_W-1:0] dest_epoch;
  input wire [NUM_DESTS*BRU_RETRY_W-1:0] dest_retry_limit;
  input wire [NUM_DESTS-1:0] dest_pop_hold;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  input wire [NUM_DESTS*COUNT_W-1:0] dest_count;
  input wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  input wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  // DESTINATION UPDATES
  output wire update_valid;
  output wire [BRU_DEST_W-1:0] update_dest;
  output wire update_base_write;
  output wire [BRU_SEQ_W-1:0] update_base;
  output wire [2:0] update_advance;
  output wire update_halt;
  output wire update_dead;
  output wire [BRU_EPOCH_W-1:0] update_epoch;
  output wire [2:0] update_due_added;
  output wire [2:0] update_due_removed;
  output wire ack_done_valid;
  output wire [BRU_DEST_W-1:0] ack_done_dest;
  output wire sweep_done_valid;
  output wire stat_hold;
  // PUMP EVENTS
  output wire pump_miss_valid;
  output wire pump_redirect_valid;
  output wire [BRU_PORT_W-1:0] pump_event_port;
  output wire [BRU_DEST_W-1:0] pump_event_dest;
  output wire read_done_valid;
  output wire [BRU_PORT_W-1:0] read_done_port;
  output wire [GROUPS-1:0] summary;
  // RELEASES
  output wire [3:0] m_release_valid;
  output wire [4*BRU_SLOT_W-1:0] m_release_slot;
  output wire [4*BRU_DEST_W-1:0] m_release_dest;
  // RETRANSMISSION READS
  output wire m_read_valid;
  input wire m_read_ready;
  output wire [BRU_PORT_W-1:0] m_read_port;
  output wire [BRU_SLOT_W-1:0] m_read_slot;
  output wire [BRU_DEST_W-1:0] m_read_dest;
  output wire [BRU_SEQ_W-1:0] m_read_seq;
  output wire [BRU_LEN_W-1:0] m_read_length;
  output wire [BRU_EPOCH_W-1:0] m_read_epoch;
  output wire [BRU_POS_W-1:0] m_read_pos;
  output wire [BRU_RETRY_W-1:0] m_read_retries;
  output wire m_read_ref_valid;
  output wire [BRU_SLOT_W-1:0] m_read_ref_slot;
  output wire m_stat_expire_dropped;
  output wire [BRU_DEST_W-1:0] m_stat_expire_dest;
  output wire m_stat_expiry;
  output wire [BRU_DEST_W-1:0] m_stat_expiry_dest;

  // REGION MASK
  function [BRU_POS_W-1:0] region_mask;
    input [LOG2_W-1:0] log2;
    begin
      region_mask = ~({BRU_POS_W{1'b1}} << log2);
    end
  endfunction

  // FIRST SET BIT
  function [BIT_W:0] first_set;
    input [BRU_BITMAP_W-1:0] vector;
    integer position;
    begin
      first_set = {1'b0, {BIT_W{1'b0}}};
      for (position = BRU_BITMAP_W - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          first_set = {1'b1, position[BIT_W-1:0]};
        end
      end
    end
  endfunction

  // PIPELINE REGISTERS
  reg r0_valid;
  reg [OP_W-1:0] r0_op;
  reg r1_valid;
  reg [OP_W-1:0] r1_op;
  reg r1_due_from_write;
  reg r1_due_from_late;
  reg r2_valid;
  reg [OP_W-1:0] r2_op;
  reg [BRU_BITMAP_W-1:0] r2_due;
  reg r2_due_from_write;
  reg [BRU_BITMAP_W-1:0] r2_candidate;
  reg r2_redirect;
  reg r3_valid;
  reg [OP_W-1:0] r3_op;
  reg [BRU_BITMAP_W-1:0] r3_due;
  reg r3_due_from_write;
  reg r3_pop_found;
  reg r3_redirect;
  reg r4_valid;
  reg [OP_W-1:0] r4_op;
  reg [BRU_BITMAP_W-1:0] r4_due;
  reg r4_due_from_write;
  reg r4_entry_from_write;
  reg r4_entry_from_late;
  reg r4_pop_found;
  reg r4_redirect;

  // WRITE STAGE REGISTERS
  reg r5_valid;
  reg [KINDS-1:0] r5_kind;
  reg [BRU_DEST_W-1:0] r5_dest;
  reg [GEN_W-1:0] r5_gen;
  reg r5_live;
  reg [WORD_W-1:0] r5_word;
  reg [GROUP_W-1:0] r5_group;
  reg [FS_WORD_W-1:0] r5_entry_word;
  reg [BRU_BITMAP_W-1:0] r5_due;
  reg [3:0] r5_release;
  reg [4*BRU_SLOT_W-1:0] r5_release_slot;
  reg r5_pop_hit;
  reg r5_redirect;
  reg [BRU_PORT_W-1:0] r5_port;
  reg [BRU_SLOT_W-1:0] r5_pop_slot;
  reg [BRU_LEN_W-1:0] r5_pop_length;
  reg [BRU_RETRY_W-1:0] r5_pop_retries;
  reg [BRU_POS_W-1:0] r5_pop_pos;
  reg [BRU_EPOCH_W-1:0] r5_epoch;
  reg [BRU_SEQ_W-1:0] r5_pop_base;
  reg [BRU_POS_W-1:0] r5_pop_distance;
  reg r5_expire_dropped;
  reg r5_drop_release;  // a record dropped at intake, whose slot is released here
  reg [BRU_SLOT_W-1:0] r5_drop_slot;
  reg r5_dead;
  reg r5_halt;
  reg r5_base_write;
  reg [BRU_SEQ_W-1:0] r5_base;
  reg [2:0] r5_advance;
  reg r5_run_full;
  reg r5_last;
  reg [BRU_SEQ_W-1:0] r5_seq_next;
  reg [WORD_W-1:0] r5_next_word;
  reg [2:0] r5_due_added;
  reg [2:0] r5_due_removed;

  // LATE COPY FOR FORWARDING
  reg [FS_WORD_W-1:0] r6_entry_word;
  reg [BRU_BITMAP_W-1:0] r6_due;

  reg [GROUPS-1:0] summary_reg;

  // ISSUE
  // Sources in fixed priority: continuation, record, expiry, ack, sweep, no-copy, pop. A source
  // waits while a higher one is valid, and an operation issues only when the outputs it can
  // produce have space: a pop needs a read descriptor slot and the last operation of an ack
  // needs a continuation slot. A record goes ahead of acks, so no later ack overtakes it.
  //
  // An expiry is valid only once every ack taken up to its own cycle has issued all of its
  // word operations, and it then goes ahead of later acks. Acks and expiries of one frame are
  // therefore applied in the order they were taken, and an ack and an expiry taken in the same
  // cycle are applied ack first. The ack releases the frame, and the expiry then finds the
  // entry acknowledged or free and is dropped (m_stat_expire_dropped) with no retry count, due
  // bit or dead report. An expiry taken before the ack counts a retry and sets the due bit (or
  // reports dead at the limit), and the ack then releases the frame and clears the due bit.
  wire cont_valid;
  wire [CONT_W-1:0] cont_data;
  wire [CONT_COUNT_W-1:0] cont_count;
  wire cont_push;
  wire [CONT_W-1:0] cont_push_data;
  wire [READ_COUNT_W-1:0] read_count;
  reg [3:0] cont_inflight;
  reg [3:0] pop_inflight;
  wire cont_room = ({4'd0, cont_count} + {4'd0, cont_inflight}) < CONT_DEPTH;
  wire read_room = ({4'd0, read_count} + {4'd0, pop_inflight}) < READ_DEPTH;
  wire ack_needs_cont = ack_op_cumulative && ack_op_last;
  wire take_cont = cont_valid;
  wire take_record = !cont_valid && record_op_valid;
  wire take_expire = !cont_valid && !record_op_valid && expire_op_valid;
  wire higher_than_ack = cont_valid || record_op_valid || expire_op_valid;
  wire take_ack = !higher_than_ack && ack_op_valid;
  wire take_sweep = !higher_than_ack && !ack_op_valid && sweep_op_valid;
  wire higher_than_nocopy = higher_than_ack || ack_op_valid || sweep_op_valid;
  wire take_nocopy = !higher_than_nocopy && nocopy_op_valid;
  wire take_pop = !higher_than_nocopy && !nocopy_op_valid && pop_op_valid;
  wire issue_blocked = (take_ack && ack_needs_cont && !cont_room) || (take_pop && !read_room);
  wire                    issue = (take_cont || take_ack || take_sweep || take_record ||
      take_nocopy || take_expire || take_pop) && !issue_blocked;

  assign ack_op_ready    = take_ack && !issue_blocked;
  assign sweep_op_ready  = take_sweep;
  assign record_op_ready = take_record;
  assign nocopy_op_ready = take_nocopy;
  assign expire_op_ready = take_expire;
  assign pop_op_ready    = take_pop && !issue_blocked;

  reg [OP_W-1:0] issue_op;
  always @* begin
    issue_op = {OP_W{1'b0}};
    if (take_cont) begin
      issue_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] = 1'b1;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = cont_data[CONT_DEST_LSB+:BRU_DEST_W];
      issue_op[OP_GEN_LSB+:GEN_W] = cont_data[CONT_GEN_LSB+:GEN_W];
      issue_op[OP_LIVE_LSB] = 1'b1;
      issue_op[OP_WORD_LSB+:WORD_W] = cont_data[CONT_WORD_LSB+:WORD_W];
      issue_op[OP_LAST_LSB] = 1'b1;
      issue_op[OP_SEQ_WORD_LSB+:BRU_SEQ_W-2] = cont_data[CONT_SEQ_WORD_LSB+:BRU_SEQ_W-2];
      issue_op[OP_SEQ_NEXT_LSB+:BRU_SEQ_W] = cont_data[CONT_SEQ_NEXT_LSB+:BRU_SEQ_W];
      issue_op[OP_NEXT_WORD_LSB+:WORD_W] = cont_data[CONT_NEXT_WORD_LSB+:WORD_W];
    end else if (take_ack) begin
      issue_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] = ack_op_cumulative;
      issue_op[OP_KIND_LSB+KIND_ACK_SELECT] = !ack_op_cumulative;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = ack_op_dest;
      issue_op[OP_GEN_LSB+:GEN_W] = ack_op_gen;
      issue_op[OP_LIVE_LSB] = 1'b1;
      issue_op[OP_WORD_LSB+:WORD_W] = ack_op_word;
      issue_op[OP_MASK_LSB+:4] = ack_op_mask;
      issue_op[OP_START_LSB+:2] = ack_op_start;
      issue_op[OP_LAST_LSB] = ack_op_last;
      issue_op[OP_SEQ_WORD_LSB+:BRU_SEQ_W-2] = ack_op_seq_word;
      issue_op[OP_SEQ_NEXT_LSB+:BRU_SEQ_W] = ack_op_seq_next;
      issue_op[OP_NEXT_WORD_LSB+:WORD_W] = ack_op_next_word;
    end else if (take_sweep) begin
      issue_op[OP_KIND_LSB+KIND_MARK] = sweep_op_mark;
      issue_op[OP_KIND_LSB+KIND_DRAIN] = sweep_op_drain;
      issue_op[OP_KIND_LSB+KIND_CLEAR] = !sweep_op_mark && !sweep_op_drain;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = sweep_op_dest;
      issue_op[OP_GEN_LSB+:GEN_W] = sweep_op_gen;
      issue_op[OP_LIVE_LSB] = 1'b1;
      issue_op[OP_WORD_LSB+:WORD_W] = sweep_op_word;
      issue_op[OP_MASK_LSB+:4] = sweep_op_mask;
      issue_op[OP_LAST_LSB] = sweep_op_last;
    end else if (take_record) begin
      issue_op[OP_KIND_LSB+KIND_RECORD] = 1'b1;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = record_op_dest;
      issue_op[OP_GEN_LSB+:GEN_W] = record_op_gen;
      issue_op[OP_LIVE_LSB] = record_op_live;
      issue_op[OP_WORD_LSB+:WORD_W] = record_op_word;
      issue_op[OP_ENTRY_LSB+:2] = record_op_entry;
      issue_op[OP_SLOT_LSB+:BRU_SLOT_W] = record_op_slot;
      issue_op[OP_LENGTH_LSB+:BRU_LEN_W] = record_op_length;
    end else if (take_nocopy) begin
      issue_op[OP_KIND_LSB+KIND_NOCOPY] = 1'b1;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = nocopy_op_dest;
      issue_op[OP_GEN_LSB+:GEN_W] = nocopy_op_gen;
      issue_op[OP_LIVE_LSB] = nocopy_op_live;
      issue_op[OP_WORD_LSB+:WORD_W] = nocopy_op_word;
      issue_op[OP_ENTRY_LSB+:2] = nocopy_op_entry;
      issue_op[OP_SLOT_LSB+:BRU_SLOT_W] = nocopy_op_slot;
      issue_op[OP_NOCOPY_WRITE_LSB] = nocopy_op_write;
    end else if (take_expire) begin
      issue_op[OP_KIND_LSB+KIND_EXPIRE] = 1'b1;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = expire_op_dest;
      issue_op[OP_GEN_LSB+:GEN_W] = expire_op_gen;
      issue_op[OP_LIVE_LSB] = expire_op_live;
      issue_op[OP_WORD_LSB+:WORD_W] = expire_op_word;
      issue_op[OP_ENTRY_LSB+:2] = expire_op_entry;
      issue_op[OP_SLOT_LSB+:BRU_SLOT_W] = expire_op_slot;
      issue_op[OP_EPOCH_LSB+:BRU_EPOCH_W] = expire_op_epoch;
    end else begin
      issue_op[OP_KIND_LSB+KIND_POP] = 1'b1;
      issue_op[OP_DEST_LSB+:BRU_DEST_W] = pop_op_dest;
      issue_op[OP_GEN_LSB+:GEN_W] = pop_op_gen;
      issue_op[OP_LIVE_LSB] = 1'b1;
      issue_op[OP_PORT_LSB+:BRU_PORT_W] = pop_op_port;
      issue_op[OP_BASE_GROUP_LSB] = pop_op_base_group;
      issue_op[OP_OFFSET_LSB+:BIT_W] = pop_op_offset;
      issue_op[OP_OTHERS_LSB] = pop_op_others;
    end

    // The due group of a word operation follows from its word, and a pop names its group.
    if (take_pop) begin
      issue_op[OP_GROUP_LSB+:GROUP_W] = pop_op_group;
    end else begin
      issue_op[OP_GROUP_LSB+:GROUP_W] = issue_op[OP_WORD_LSB+WORD_IN_GROUP_W+:GROUP_W];
    end
  end

  // FIELD VIEWS
  wire [     GROUP_W-1:0] r0_group = r0_op[OP_GROUP_LSB+:GROUP_W];
  wire [     GROUP_W-1:0] r1_group = r1_op[OP_GROUP_LSB+:GROUP_W];
  wire [     GROUP_W-1:0] r2_group = r2_op[OP_GROUP_LSB+:GROUP_W];
  wire [     GROUP_W-1:0] r3_group = r3_op[OP_GROUP_LSB+:GROUP_W];
  wire [     GROUP_W-1:0] r4_group = r4_op[OP_GROUP_LSB+:GROUP_W];
  wire [      WORD_W-1:0] r3_word = r3_op[OP_WORD_LSB+:WORD_W];
  wire [      WORD_W-1:0] r4_word = r4_op[OP_WORD_LSB+:WORD_W];
  wire [       BIT_W-1:0] r1_offset = r1_op[OP_OFFSET_LSB+:BIT_W];
  wire                    r1_pop = r1_op[OP_KIND_LSB+KIND_POP];
  wire                    r1_base_group = r1_op[OP_BASE_GROUP_LSB];
  wire                    r1_others = r1_op[OP_OTHERS_LSB];
  wire                    r2_pop = r2_op[OP_KIND_LSB+KIND_POP];
  wire [  BRU_DEST_W-1:0] r4_dest = r4_op[OP_DEST_LSB+:BRU_DEST_W];
  wire [       KINDS-1:0] r4_kind = r4_op[OP_KIND_LSB+:KINDS];

  // DUE GROUP RAM
  wire [BRU_BITMAP_W-1:0] due_read_data;
  wire                    due_write = r5_valid;

  bru_ram_1r1w #(
      .WIDTH(BRU_BITMAP_W),
      .DEPTH(GROUPS)
  ) due_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (due_write),
      .write_address(r5_group),
      .write_data   (r5_due),
      .read_enable  (r0_valid),
      .read_address (r0_group),
      .read_data    (due_read_data)
  );

  // FRAME-STATE RAM
  wire [FS_WORD_W-1:0] entry_read_data;

  bru_ram_1r1w #(
      .WIDTH(FS_WORD_W),
      .DEPTH(WORDS)
  ) entry_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (r5_valid),
      .write_address(r5_word),
      .write_data   (r5_entry_word),
      .read_enable  (r3_valid),
      .read_address (r3_word),
      .read_data    (entry_read_data)
  );

  // DUE GROUP FORWARDING
  // Every stage up to the modify stage takes the write stage's new group word when an older
  // operation on the same group is being written. Stage 1 also takes the word written in the
  // cycle of its read, which the RAM returns old. The match flags are compared one stage ahead.
  wire [BRU_BITMAP_W-1:0] due_r1 = r1_due_from_write ? r5_due :
      (r1_due_from_late ? r6_due : due_read_data);
  wire [BRU_BITMAP_W-1:0] due_r2 = r2_due_from_write ? r5_due : r2_due;
  wire [BRU_BITMAP_W-1:0] due_r3 = r3_due_from_write ? r5_due : r3_due;
  wire [BRU_BITMAP_W-1:0] due_r4 = r4_due_from_write ? r5_due : r4_due;

  // ENTRY WORD FORWARDING
  wire [FS_WORD_W-1:0] entry_r4 = r4_entry_from_write ? r5_entry_word :
      (r4_entry_from_late ? r6_entry_word : entry_read_data);

  // POP CANDIDATES
  // In the group of base, frames at or after base come first. Frames below base in that group
  // are the newest of the window and come last, so with due frames in other groups the pop is
  // sent back to the pump to try the next group.
  wire [BRU_BITMAP_W-1:0] r1_upper = due_r1 & ({BRU_BITMAP_W{1'b1}} << r1_offset);
  wire r1_upper_any = |r1_upper;
  reg [BRU_BITMAP_W-1:0] r1_candidate;
  reg r1_redirect;

  always @* begin
    r1_candidate = due_r1;
    r1_redirect  = 1'b0;
    if (r1_base_group) begin
      if (r1_upper_any) begin
        r1_candidate = r1_upper;
      end else if (r1_others) begin
        r1_candidate = {BRU_BITMAP_W{1'b0}};
        r1_redirect  = 1'b1;
      end
    end
  end

  wire [BIT_W:0] r2_choice = first_set(r2_candidate);

  // PIPELINE ADVANCE
  always @(posedge clk) begin
    if (rst) begin
      r0_valid <= 1'b0;
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
      r4_valid <= 1'b0;
    end else begin
      r0_valid <= issue;
      r1_valid <= r0_valid;
      r2_valid <= r1_valid;
      r3_valid <= r2_valid;
      r4_valid <= r3_valid;
    end
  end

  always @(posedge clk) begin
    r0_op             <= issue_op;

    r1_op             <= r0_op;
    r1_due_from_write <= r4_valid && (r0_group == r4_group);
    r1_due_from_late  <= r5_valid && (r0_group == r5_group);

    r2_op             <= r1_op;
    r2_due            <= due_r1;
    r2_due_from_write <= r4_valid && (r1_group == r4_group);
    r2_candidate      <= r1_pop ? r1_candidate : {BRU_BITMAP_W{1'b0}};
    r2_redirect       <= r1_pop && r1_redirect;

    r3_op             <= r2_op;
    if (r2_pop) begin
      r3_op[OP_WORD_LSB+:WORD_W] <= {r2_group, r2_choice[BIT_W-1:2]};
      r3_op[OP_ENTRY_LSB+:2]     <= r2_choice[1:0];
    end
    r3_due              <= due_r2;
    r3_due_from_write   <= r4_valid && (r2_group == r4_group);
    r3_pop_found        <= r2_choice[BIT_W];
    r3_redirect         <= r2_redirect;

    r4_op               <= r3_op;
    r4_due              <= due_r3;
    r4_due_from_write   <= r4_valid && (r3_group == r4_group);
    r4_entry_from_write <= r4_valid && (r3_word == r4_word);
    r4_entry_from_late  <= r5_valid && (r3_word == r5_word);
    r4_pop_found        <= r3_pop_found;
    r4_redirect         <= r3_redirect;
  end

  // MODIFY STAGE
  wire [BRU_EPOCH_W-1:0] m_dest_epoch = dest_epoch[r4_dest*BRU_EPOCH_W+:BRU_EPOCH_W];
  wire [GEN_W-1:0] m_dest_gen = dest_gen[r4_dest*GEN_W+:GEN_W];
  wire [BRU_RETRY_W-1:0] m_dest_retry_limit = dest_retry_limit[r4_dest*BRU_RETRY_W+:BRU_RETRY_W];
  wire [BRU_SEQ_W-1:0] m_dest_base = dest_base[r4_dest*BRU_SEQ_W+:BRU_SEQ_W];
  wire [LOG2_W-1:0] m_dest_log2 = dest_region_log2[r4_dest*LOG2_W+:LOG2_W];
  wire m_live = r4_op[OP_LIVE_LSB] && (r4_op[OP_GEN_LSB+:GEN_W] == m_dest_gen);
  wire [BRU_POS_W-1:0] m_pos = {r4_word, r4_op[OP_ENTRY_LSB+:2]};
  wire [BRU_POS_W-1:0] m_distance = (m_pos - m_dest_base[BRU_POS_W-1:0]) & region_mask(m_dest_log2);
  wire [FS_WORD_W-1:0] m_entry_word;
  wire [BRU_BITMAP_W-1:0] m_due;
  wire [3:0] m_release;
  wire [4*BRU_SLOT_W-1:0] m_release_slot_lanes;
  wire m_pop_hit;
  wire [BRU_SLOT_W-1:0] m_pop_slot;
  wire [BRU_LEN_W-1:0] m_pop_length;
  wire [BRU_RETRY_W-1:0] m_pop_retries;
  wire m_expire_dropped;
  wire m_dead;
  wire m_halt;
  wire m_base_write;
  wire [2:0] m_run_end;
  wire [2:0] m_advance;
  wire [2:0] m_due_added;
  wire [2:0] m_due_removed;
  wire [BRU_SEQ_W-3:0] m_seq_word = r4_op[OP_SEQ_WORD_LSB+:BRU_SEQ_W-2];
  wire [BRU_SEQ_W-1:0] m_seq_next = r4_op[OP_SEQ_NEXT_LSB+:BRU_SEQ_W];

  bru_window_modify modify (
      .op_clear         (r4_kind[KIND_CLEAR]),
      .op_record        (r4_kind[KIND_RECORD]),
      .op_expire        (r4_kind[KIND_EXPIRE]),
      .op_nocopy        (r4_kind[KIND_NOCOPY]),
      .op_nocopy_write  (r4_op[OP_NOCOPY_WRITE_LSB]),
      .op_pop           (r4_kind[KIND_POP]),
      .op_mark          (r4_kind[KIND_MARK]),
      .op_drain         (r4_kind[KIND_DRAIN]),
      .op_ack_select    (r4_kind[KIND_ACK_SELECT]),
      .op_ack_cumulative(r4_kind[KIND_ACK_CUMULATIVE]),
      .op_live          (m_live),
      .op_mask          (r4_op[OP_MASK_LSB+:4]),
      .op_entry         (r4_op[OP_ENTRY_LSB+:2]),
      .op_start         (r4_op[OP_START_LSB+:2]),
      .op_word_in_group (r4_word[WORD_IN_GROUP_W-1:0]),
      .op_slot          (r4_op[OP_SLOT_LSB+:BRU_SLOT_W]),
      .op_length        (r4_op[OP_LENGTH_LSB+:BRU_LEN_W]),
      .op_epoch         (r4_op[OP_EPOCH_LSB+:BRU_EPOCH_W]),
      .op_pop_found     (r4_pop_found),
      .dest_epoch       (m_dest_epoch),
      .dest_retry_limit (m_dest_retry_limit),
      .dest_pop_hold    (dest_pop_hold[r4_dest[DEST_INDEX_W-1:0]]),
      .entry_word       (entry_r4),
      .due_word         (due_r4),
      .entry_word_new   (m_entry_word),
      .due_word_new     (m_due),
      .release_mask     (m_release),
      .release_slot     (m_release_slot_lanes),
      .pop_hit          (m_pop_hit),
      .pop_slot         (m_pop_slot),
      .pop_length       (m_pop_length),
      .pop_retries      (m_pop_retries),
      .expire_dropped   (m_expire_dropped),
      .dead             (m_dead),
      .halt             (m_halt),
      .base_write       (m_base_write),
      .run_end          (m_run_end),
      .advance          (m_advance),
      .due_added        (m_due_added),
      .due_removed      (m_due_removed)
  );

  // WRITE STAGE
  always @(posedge clk) begin
    if (rst) begin
      r5_valid <= 1'b0;
    end else begin
      r5_valid <= r4_valid;
    end
  end

  always @(posedge clk) begin
    r5_kind           <= r4_kind;
    r5_dest           <= r4_dest;
    r5_gen            <= r4_op[OP_GEN_LSB+:GEN_W];
    r5_live           <= m_live;
    r5_word           <= r4_word;
    r5_group          <= r4_group;
    r5_entry_word     <= m_entry_word;
    r5_due            <= m_due;
    r5_release        <= m_release;
    r5_release_slot   <= m_release_slot_lanes;
    r5_pop_hit        <= m_pop_hit;
    r5_redirect       <= r4_redirect && !dest_pop_hold[r4_dest[DEST_INDEX_W-1:0]];
    r5_port           <= r4_op[OP_PORT_LSB+:BRU_PORT_W];
    r5_pop_slot       <= m_pop_slot;
    r5_pop_length     <= m_pop_length;
    r5_pop_retries    <= m_pop_retries;
    r5_pop_pos        <= m_pos;
    r5_epoch          <= m_dest_epoch;
    r5_pop_base       <= m_dest_base;
    r5_pop_distance   <= m_distance;
    r5_expire_dropped <= m_expire_dropped;
    r5_drop_release   <= r4_kind[KIND_RECORD] && !r4_op[OP_LIVE_LSB];
    r5_drop_slot      <= r4_op[OP_SLOT_LSB+:BRU_SLOT_W];
    r5_dead           <= m_dead;
    r5_halt           <= m_halt;
    r5_base_write     <= m_base_write;
    r5_base           <= (m_run_end[2]) ? m_seq_next : {m_seq_word, m_run_end[1:0]};
    r5_advance        <= m_advance;
    r5_run_full       <= m_run_end[2];
    r5_last           <= r4_op[OP_LAST_LSB];
    r5_seq_next       <= m_seq_next;
    r5_next_word      <= r4_op[OP_NEXT_WORD_LSB+:WORD_W];
    r5_due_added      <= m_due_added;
    r5_due_removed    <= m_due_removed;
    r6_entry_word     <= r5_entry_word;
    r6_due            <= r5_due;
  end

  // SUMMARY BITS
  always @(posedge clk) begin
    if (rst) begin
      summary_reg <= {GROUPS{1'b0}};
    end else if (r5_valid) begin
      summary_reg[r5_group] <= |r5_due;
    end
  end

  assign summary = summary_reg;

  // IN-FLIGHT COUNTS
  always @* begin
    cont_inflight = 4'd0;
    pop_inflight  = 4'd0;
    if (r0_valid && r0_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] && r0_op[OP_LAST_LSB]) begin
      cont_inflight = cont_inflight + 4'd1;
    end
    if (r1_valid && r1_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] && r1_op[OP_LAST_LSB]) begin
      cont_inflight = cont_inflight + 4'd1;
    end
    if (r2_valid && r2_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] && r2_op[OP_LAST_LSB]) begin
      cont_inflight = cont_inflight + 4'd1;
    end
    if (r3_valid && r3_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] && r3_op[OP_LAST_LSB]) begin
      cont_inflight = cont_inflight + 4'd1;
    end
    if (r4_valid && r4_op[OP_KIND_LSB+KIND_ACK_CUMULATIVE] && r4_op[OP_LAST_LSB]) begin
      cont_inflight = cont_inflight + 4'd1;
    end
    if (r5_valid && r5_kind[KIND_ACK_CUMULATIVE] && r5_last) begin
      cont_inflight = cont_inflight + 4'd1;
    end
    if (r0_valid && r0_op[OP_KIND_LSB+KIND_POP]) begin
      pop_inflight = pop_inflight + 4'd1;
    end
    if (r1_valid && r1_pop) begin
      pop_inflight = pop_inflight + 4'd1;
    end
    if (r2_valid && r2_pop) begin
      pop_inflight = pop_inflight + 4'd1;
    end
    if (r3_valid && r3_op[OP_KIND_LSB+KIND_POP]) begin
      pop_inflight = pop_inflight + 4'd1;
    end
    if (r4_valid && r4_kind[KIND_POP]) begin
      pop_inflight = pop_inflight + 4'd1;
    end
    if (r5_valid && r5_kind[KIND_POP]) begin
      pop_inflight = pop_inflight + 4'd1;
    end
  end

  // ACK CONTINUATION
  // The last operation of an ack whose base run reached the end of its word continues over
  // acknowledged entries in the next word, unless base has reached next.
  wire [COUNT_W-1:0] w_dest_count = dest_count[r5_dest*COUNT_W+:COUNT_W];
  wire [WORD_W-1:0] w_region_word = dest_region_base[r5_dest*BRU_POS_W+2+:WORD_W];
  wire [LOG2_W-1:0] w_region_log2 = dest_region_log2[r5_dest*LOG2_W+:LOG2_W];
  wire [WORD_W-1:0] w_word_mask = ~({WORD_W{1'b1}} << (w_region_log2 - LOG2_WORD));
  wire [WORD_W-1:0] w_following_word = (w_region_word & ~w_word_mask) |
      ((r5_next_word + WORD_ONE) & w_word_mask);
  // A session restart between the modify and write stages turns the operation stale, so its
  // destination effects and outputs are dropped here as well.
  wire w_live = r5_live && (dest_gen[r5_dest*GEN_W+:GEN_W] == r5_gen);
  wire w_ack_last = r5_valid && r5_kind[KIND_ACK_CUMULATIVE] && r5_last;
  wire w_continue = w_ack_last && w_live && r5_run_full &&
      (w_dest_count != {{(COUNT_W - 3) {1'b0}}, r5_advance});

  assign cont_push = w_continue;
  assign cont_push_data = {
    w_following_word,
    r5_seq_next + SEQ_WORD_STEP,
    r5_seq_next[BRU_SEQ_W-1:2],
    r5_next_word,
    r5_gen,
    r5_dest
  };

  /* verilator lint_off PINCONNECTEMPTY */
  // The credit check at issue keeps this FIFO from filling, so s_ready is not used.
  bru_fifo #(
      .WIDTH(CONT_W),
      .DEPTH(CONT_DEPTH)
  ) cont_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cont_push),
      .s_ready(),
      .s_data (cont_push_data),
      .m_valid(cont_valid),
      .m_ready(take_cont),
      .m_data (cont_data),
      .count  (cont_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // READ DESCRIPTORS
  wire read_push = r5_valid && r5_pop_hit && w_live;
  wire [READ_W-1:0] read_push_data = {
    r5_port,
    r5_pop_slot,
    r5_dest,
    r5_pop_base + {{(BRU_SEQ_W - BRU_POS_W) {1'b0}}, r5_pop_distance},
    r5_pop_length,
    r5_epoch,
    r5_pop_pos,
    r5_pop_retries
  };
  wire [READ_W-1:0] read_data;

  /* verilator lint_off PINCONNECTEMPTY */
  // The credit check at issue keeps this FIFO from filling, so s_ready is not used.
  bru_fifo #(
      .WIDTH(READ_W),
      .DEPTH(READ_DEPTH)
  ) read_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_push),
      .s_ready(),
      .s_data (read_push_data),
      .m_valid(m_read_valid),
      .m_ready(m_read_ready),
      .m_data (read_data),
      .count  (read_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_read_port = read_data[READ_PORT_LSB+:BRU_PORT_W];
  assign m_read_slot = read_data[READ_SLOT_LSB+:BRU_SLOT_W];
  assign m_read_dest = read_data[READ_DEST_LSB+:BRU_DEST_W];
  assign m_read_seq = read_data[READ_SEQ_LSB+:BRU_SEQ_W];
  assign m_read_length = read_data[READ_LENGTH_LSB+:BRU_LEN_W];
  assign m_read_epoch = read_data[READ_EPOCH_LSB+:BRU_EPOCH_W];
  assign m_read_pos = read_data[READ_POS_LSB+:BRU_POS_W];
  assign m_read_retries = read_data[READ_RETRIES_LSB+:BRU_RETRY_W];
  assign read_done_valid = m_read_valid && m_read_ready;
  assign read_done_port = m_read_port;

  // OUTPUTS
  // A dropped record is the only operation of its cycle, so its release has lane 0 to itself.
  wire w_drop_release = r5_valid && r5_drop_release;

  assign m_release_valid = (r5_valid && w_live) ? r5_release : {3'b000, w_drop_release};
  assign m_release_slot = {
    r5_release_slot[4*BRU_SLOT_W-1:BRU_SLOT_W],
    w_drop_release ? r5_drop_slot : r5_release_slot[BRU_SLOT_W-1:0]
  };
  assign m_release_dest = {4{r5_dest}};
  assign m_read_ref_valid = read_push;
  assign m_read_ref_slot = r5_pop_slot;
  assign m_stat_expire_dropped = r5_valid && r5_kind[KIND_EXPIRE] && (r5_expire_dropped || !w_live);
  assign m_stat_expire_dest = r5_dest;
  assign m_stat_expiry = r5_valid && r5_kind[KIND_EXPIRE] && !r5_expire_dropped && w_live;
  assign m_stat_expiry_dest = r5_dest;

  assign update_valid = r5_valid && !r5_kind[KIND_CLEAR] && w_live;
  assign update_dest = r5_dest;
  assign update_base_write = r5_base_write;
  assign update_base = r5_base;
  assign update_advance = r5_advance;
  assign update_halt = r5_halt;
  assign update_dead = r5_dead;
  assign update_epoch = r5_epoch;
  assign update_due_added = r5_due_added;
  assign update_due_removed = r5_due_removed;
  assign ack_done_valid = w_ack_last && !w_continue;
  assign ack_done_dest = r5_dest;
  assign sweep_done_valid = r5_valid && (r5_kind[KIND_MARK] || r5_kind[KIND_DRAIN]) && r5_last;
  // An expiry in the modify stage reaches the statistics outputs in the next cycle, and an ack
  // decision waits for it so that m_stat_dest names a single destination.
  assign stat_hold = r4_valid && r4_kind[KIND_EXPIRE];
  assign pump_miss_valid = r5_valid && r5_kind[KIND_POP] && !(w_live && (r5_pop_hit || r5_redirect));
  assign pump_redirect_valid = r5_valid && r5_kind[KIND_POP] && w_live && !r5_pop_hit &&
      r5_redirect;
  assign pump_event_port = r5_port;
  assign pump_event_dest = r5_dest;

endmodule
