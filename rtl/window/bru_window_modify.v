// Modify stage that turns one operation and its current words into new words and outputs.
module bru_window_modify (
    op_clear,
    op_record,
    op_expire,
    op_nocopy,
    op_nocopy_write,
    op_pop,
    op_mark,
    op_drain,
    op_ack_select,
    op_ack_cumulative,
    op_live,
    op_mask,
    op_entry,
    op_start,
    op_word_in_group,
    op_slot,
    op_length,
    op_epoch,
    op_pop_found,
    dest_epoch,
    dest_retry_limit,
    dest_pop_hold,
    entry_word,
    due_word,
    entry_word_new,
    due_word_new,
    release_mask,
    release_slot,
    pop_hit,
    pop_slot,
    pop_length,
    pop_retries,
    expire_dropped,
    dead,
    halt,
    base_write,
    run_end,
    advance,
    due_added,
    due_removed
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ENTRY LAYOUT
  localparam STATE_LSB = 0;
  localparam SLOT_LSB = STATE_LSB + BRU_FS_STATE_W;
  localparam RETRIES_LSB = SLOT_LSB + BRU_SLOT_W;
  localparam LENGTH_LSB = RETRIES_LSB + BRU_RETRY_W;
  localparam ENTRY_W = LENGTH_LSB + BRU_LEN_W;
  localparam ENTRIES = 4;
  localparam [BRU_RETRY_W-1:0] RETRY_ONE = 1;

  // OPERATION
  input wire op_clear;
  input wire op_record;
  input wire op_expire;
  input wire op_nocopy;
  input wire op_nocopy_write;  // the report is of a write, else of a read
  input wire op_pop;
  input wire op_mark;
  input wire op_drain;
  input wire op_ack_select;
  input wire op_ack_cumulative;
  input wire op_live;
  input wire [3:0] op_mask;
  input wire [1:0] op_entry;
  input wire [1:0] op_start;
  input wire [3:0] op_word_in_group;
  input wire [BRU_SLOT_W-1:0] op_slot;
  input wire [BRU_LEN_W-1:0] op_length;
  input wire [BRU_EPOCH_W-1:0] op_epoch;
  input wire op_pop_found;
  // DESTINATION STATE
  input wire [BRU_EPOCH_W-1:0] dest_epoch;
  input wire [BRU_RETRY_W-1:0] dest_retry_limit;
  input wire dest_pop_hold;
  // CURRENT WORDS
  input wire [ENTRY_W*4-1:0] entry_word;
  input wire [BRU_BITMAP_W-1:0] due_word;
  // NEW WORDS
  output reg [ENTRY_W*4-1:0] entry_word_new;
  output reg [BRU_BITMAP_W-1:0] due_word_new;
  // RESULTS
  output reg [3:0] release_mask;
  output wire [BRU_SLOT_W*4-1:0] release_slot;
  output reg pop_hit;
  output reg [BRU_SLOT_W-1:0] pop_slot;
  output reg [BRU_LEN_W-1:0] pop_length;
  output reg [BRU_RETRY_W-1:0] pop_retries;
  output reg expire_dropped;
  output reg dead;
  output reg halt;
  output reg base_write;
  output reg [2:0] run_end;
  output reg [2:0] advance;
  output reg [2:0] due_added;
  output reg [2:0] due_removed;

  // FIELDS
  reg     [BRU_FS_STATE_W-1:0] state        [0:ENTRIES-1];
  reg     [    BRU_SLOT_W-1:0] slot         [0:ENTRIES-1];
  reg     [   BRU_RETRY_W-1:0] retries      [0:ENTRIES-1];
  reg     [     BRU_LEN_W-1:0] length       [0:ENTRIES-1];
  reg     [BRU_FS_STATE_W-1:0] state_new    [0:ENTRIES-1];
  reg     [   BRU_RETRY_W-1:0] retries_new  [0:ENTRIES-1];
  reg     [               3:0] due_old;
  reg     [               3:0] due_new;
  reg     [               3:0] holding;
  reg     [               3:0] passable;
  reg     [               3:0] entry_select;
  reg                          run_open;
  reg                          expire_match;
  reg                          nocopy_match;
  reg                          nocopy_needed;
  integer                      j;

  always @* begin
    for (j = 0; j < ENTRIES; j = j + 1) begin
      state[j]   = entry_word[j*ENTRY_W+STATE_LSB+:BRU_FS_STATE_W];
      slot[j]    = entry_word[j*ENTRY_W+SLOT_LSB+:BRU_SLOT_W];
      retries[j] = entry_word[j*ENTRY_W+RETRIES_LSB+:BRU_RETRY_W];
      length[j]  = entry_word[j*ENTRY_W+LENGTH_LSB+:BRU_LEN_W];
      holding[j] = (state[j] == BRU_FS_INFLIGHT) || (state[j] == BRU_FS_NOCOPY);
    end
    due_old = due_word[op_word_in_group*4+:4];
    entry_select = 4'b0001 << op_entry;
  end

  genvar lane;
  generate
    for (lane = 0; lane < ENTRIES; lane = lane + 1) begin : release_lane
      assign release_slot[lane*BRU_SLOT_W+:BRU_SLOT_W] = slot[lane];
    end
  endgenerate

  // OPERATION RESULTS
  always @* begin
    for (j = 0; j < ENTRIES; j = j + 1) begin
      state_new[j]   = state[j];
      retries_new[j] = retries[j];
    end
    entry_word_new = entry_word;
    due_new = due_old;
    release_mask = 4'b0000;
    pop_hit = 1'b0;
    pop_slot = slot[op_entry];
    pop_length = length[op_entry];
    pop_retries = retries[op_entry];
    expire_dropped = 1'b0;
    dead = 1'b0;
    halt = 1'b0;
    base_write = 1'b0;
    run_end = {1'b0, op_start};
    advance = 3'd0;
    expire_match = op_live && holding[op_entry] && (slot[op_entry] == op_slot) &&
        (op_epoch == dest_epoch);
    passable = 4'b0000;
    run_open = 1'b1;

    // RECORD
    if (op_record && op_live) begin
      state_new[op_entry] = BRU_FS_INFLIGHT;
      retries_new[op_entry] = {BRU_RETRY_W{1'b0}};
      due_new = due_old & ~entry_select;
    end

    // EXPIRE
    // A matching expiry of an entry without a copy halts, and one at the retry limit only reports dead.
    if (op_expire) begin
      if (!expire_match) begin
        expire_dropped = 1'b1;
      end else if (state[op_entry] == BRU_FS_NOCOPY) begin
        halt = 1'b1;
      end else if (retries[op_entry] >= dest_retry_limit) begin
        dead = 1'b1;
      end else begin
        retries_new[op_entry] = retries[op_entry] + RETRY_ONE;
        due_new = due_old | entry_select;
      end
    end

    // NO COPY
    // A read is only made to send the frame again, so a read report halts the destination,
    // also when a write report of the same frame has marked the entry first. A write report
    // halts only for a frame that has expired. A pop clears the due bit before the read is
    // given up, so the retry count also marks an expired frame.
    nocopy_match = op_nocopy && op_live && holding[op_entry] && (slot[op_entry] == op_slot);
    if (nocopy_match && (state[op_entry] == BRU_FS_INFLIGHT)) begin
      state_new[op_entry] = BRU_FS_NOCOPY;
    end
    nocopy_needed = !op_nocopy_write || ((state[op_entry] == BRU_FS_INFLIGHT) &&
        (due_old[op_entry] || (retries[op_entry] != {BRU_RETRY_W{1'b0}})));
    if (nocopy_match && nocopy_needed) begin
      due_new = due_old & ~entry_select;
      halt = 1'b1;
    end

    // POP
    // The bit was chosen stages earlier, so an ack in between may have cleared it and the pop is
    // skipped. A pop of a destination held since its choice is skipped too and keeps the due bit.
    if (op_pop && op_live && op_pop_found && due_old[op_entry] && !dest_pop_hold) begin
      pop_hit = 1'b1;
      due_new = due_old & ~entry_select;
    end

    // REPLAY MARK
    // The standby has received none of the frames, so acknowledged ones are sent again too.
    if (op_mark && op_live) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (op_mask[j] && ((state[j] == BRU_FS_INFLIGHT) || (state[j] == BRU_FS_ACKED))) begin
          state_new[j] = BRU_FS_INFLIGHT;
          retries_new[j] = {BRU_RETRY_W{1'b0}};
          due_new[j] = 1'b1;
        end
        if (op_mask[j] && (state[j] == BRU_FS_NOCOPY)) begin
          halt = 1'b1;
        end
      end
    end

    // SELECTIVE ACK
    // The entry keeps its slot, so a failover can still replay the frame.
    if (op_ack_select && op_live) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (op_mask[j] && holding[j]) begin
          state_new[j] = BRU_FS_ACKED;
          due_new[j]   = 1'b0;
        end
      end
    end

    // CUMULATIVE ACK AND BASE ADVANCE
    // Base runs from op_start over cumulative entries and entries acknowledged earlier, and every
    // entry it passes is freed and releases its slot.
    if (op_ack_cumulative && op_live) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        passable[j] = op_mask[j] || (state[j] == BRU_FS_ACKED);
        if (op_mask[j]) begin
          due_new[j] = 1'b0;
        end
      end
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (j >= op_start) begin
          if (run_open && passable[j]) begin
            release_mask[j] = state[j] != BRU_FS_FREE;
            state_new[j] = BRU_FS_FREE;
            run_end = j[2:0] + 3'd1;
          end else begin
            run_open = 1'b0;
          end
        end
      end
      advance = run_end - {1'b0, op_start};
      base_write = run_end != {1'b0, op_start};
    end

    // DRAIN
    // An ended session frees its whole window, and every entry that holds a slot releases it.
    if (op_drain && op_live) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (op_mask[j]) begin
          release_mask[j] = state[j] != BRU_FS_FREE;
          state_new[j] = BRU_FS_FREE;
          due_new[j] = 1'b0;
        end
      end
    end

    // WORD ASSEMBLY
    for (j = 0; j < ENTRIES; j = j + 1) begin
      entry_word_new[j*ENTRY_W+STATE_LSB+:BRU_FS_STATE_W] = state_new[j];
      entry_word_new[j*ENTRY_W+RETRIES_LSB+:BRU_RETRY_W]  = retries_new[j];
    end
    if (op_record && op_live) begin
      entry_word_new[op_entry*ENTRY_W+SLOT_LSB+:BRU_SLOT_W]  = op_slot;
      entry_word_new[op_entry*ENTRY_W+LENGTH_LSB+:BRU_LEN_W] = op_length;
    end

    due_word_new = due_word;
    due_word_new[op_word_in_group*4+:4] = due_new;

    // REGION CLEAR
    // A clear wipes its word and the whole due group, which lies inside the same region.
    if (op_clear) begin
      entry_word_new = {ENTRY_W * 4{1'b0}};
      due_word_new   = {BRU_BITMAP_W{1'b0}};
    end
  end

  // DUE COUNT CHANGE
  always @* begin
    due_added   = 3'd0;
    due_removed = 3'd0;
    for (j = 0; j < ENTRIES; j = j + 1) begin
      if (due_new[j] && !due_old[j]) begin
        due_added = due_added + 3'd1;
      end
      if (!due_new[j] && due_old[j]) begin
        due_removed = due_removed + 3'd1;
      end
    end
  end

endmodule
