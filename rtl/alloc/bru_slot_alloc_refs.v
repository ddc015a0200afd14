// Reference table of the slots that a DRAM write or a read of the frame still holds.
module bru_slot_alloc_refs #(
    parameter WRITE_REFS = 64,
    parameter READ_REFS  = 249,
    parameter FIRST_REFS = 212
) (
    clk,
    rst,
    release_valid,
    release_slot,
    release_dest,
    drop_valid,
    drop_slot,
    write_done_valid,
    write_done_slot,
    cancel_valid,
    cancel_slot,
    read_ref_valid,
    read_ref_slot,
    write_entry_ready,
    alloc_valid,
    alloc_slot,
    alloc_dest,
    free_valid,
    free_slot,
    free_dest
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  // The read half is split by the lane that inserts: entries of pops first, then entries of
  // first copies.
  localparam LANES = 4;
  localparam TAKE_LANES = 2;
  localparam DROP_LANES = 5;
  localparam FREE_LANES = LANES + 2;
  localparam POP_REFS = READ_REFS - FIRST_REFS;
  localparam ENTRIES = WRITE_REFS + READ_REFS;
  localparam FIRST_BASE = WRITE_REFS + POP_REFS;
  // A slot holds a first copy or one pop of its expiries, and one pop per replay mark that
  // passed it. A read given up keeps its pop until its report is back, so more marks can meet.
  localparam READS_W = 3;
  localparam COUNT_W = 4;  // reads plus two takes, less up to five drops
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [READS_W-1:0] READS_ONE = 1;
  localparam [READS_W-1:0] READS_TWO = 2;
  localparam [READS_W-1:0] READS_ZERO = 0;

  // PORTS
  input wire clk;
  input wire rst;
  input wire [LANES-1:0] release_valid;
  input wire [LANES*BRU_SLOT_W-1:0] release_slot;
  input wire [LANES*BRU_DEST_W-1:0] release_dest;
  input wire [DROP_LANES-1:0] drop_valid;
  input wire [DROP_LANES*BRU_SLOT_W-1:0] drop_slot;
  input wire write_done_valid;
  input wire [BRU_SLOT_W-1:0] write_done_slot;
  input wire cancel_valid;
  input wire [BRU_SLOT_W-1:0] cancel_slot;
  input wire [TAKE_LANES-1:0] read_ref_valid;
  input wire [TAKE_LANES*BRU_SLOT_W-1:0] read_ref_slot;
  output wire write_entry_ready;
  input wire alloc_valid;
  input wire [BRU_SLOT_W-1:0] alloc_slot;
  input wire [BRU_DEST_W-1:0] alloc_dest;
  output wire [FREE_LANES-1:0] free_valid;
  output wire [FREE_LANES*BRU_SLOT_W-1:0] free_slot;
  output wire [FREE_LANES*BRU_DEST_W-1:0] free_dest;

  // SAME-CYCLE OUTCOMES FOR ONE SLOT
  // Every event of one cycle is applied to the entry together. Read takes count before the
  // drops of the cycle, and the release and cancel flags are tested after both.
  //
  //   events in one cycle                         outcome
  //   release, no entry                           freed now
  //   release, entry with a reference left        marked released, freed by the last drop
  //   release + last read drop                    freed now
  //   release + drop, a second read still held    marked released, freed by the later drop
  //   release + write done, no read held          freed now
  //   release + read take, no entry               new read entry, released, freed by its drop
  //   release + read take + read drop             read count unchanged, released, kept
  //   read take + read drop, not released         read count unchanged
  //   write done + last read drop, released       freed now
  //   read take on a write entry                  moved to a read entry with its write
  //                                               reference, release flag and this cycle's
  //                                               events
  //   two read drops, two reads held, released    freed now
  //   cancel                                      write reference dropped and released
  //   write done or drops leave no reference,     entry removed, slot stays allocated
  //     not released
  //
  // Write entries never hold a read, so the write half is bounded by the allocations whose
  // DRAM write is still open, and each read stripe by its own lane's references. A freed entry
  // waits as pending until its drain lane takes it, at one entry per cycle for each half of
  // the table, so the free list never sees more than six slots in one cycle.

  // LANE FIELDS
  wire [BRU_SLOT_W-1:0] take_slot[0:TAKE_LANES-1];
  wire [BRU_SLOT_W-1:0] lane_release_slot[0:LANES-1];
  wire [BRU_DEST_W-1:0] lane_release_dest[0:LANES-1];

  genvar field;
  generate
    for (field = 0; field < TAKE_LANES; field = field + 1) begin : take_fields
      assign take_slot[field] = read_ref_slot[field*BRU_SLOT_W+:BRU_SLOT_W];
    end
    for (field = 0; field < LANES; field = field + 1) begin : release_fields
      assign lane_release_slot[field] = release_slot[field*BRU_SLOT_W+:BRU_SLOT_W];
      assign lane_release_dest[field] = release_dest[field*BRU_DEST_W+:BRU_DEST_W];
    end
  endgenerate

  // ENTRY MATCHES
  wire [LANES*ENTRIES-1:0] release_hit_matrix;
  wire [TAKE_LANES*ENTRIES-1:0] take_hit_matrix;
  wire [ENTRIES-1:0] valid_vector;
  wire [ENTRIES-1:0] pending_vector;
  wire [ENTRIES*BRU_SLOT_W-1:0] slot_vector;
  wire [ENTRIES*BRU_DEST_W-1:0] dest_vector;
  wire [WRITE_REFS-1:0] moved_write_vector;
  wire [WRITE_REFS-1:0] moved_released_vector;
  wire [WRITE_REFS*BRU_DEST_W-1:0] moved_dest_vector;

  reg [WRITE_REFS-1:0] write_candidate_reg;
  reg write_candidate_valid_reg;
  reg [POP_REFS-1:0] pop_candidate_reg;
  reg pop_candidate_valid_reg;
  reg [FIRST_REFS-1:0] first_candidate_reg;
  reg first_candidate_valid_reg;
  reg [WRITE_REFS-1:0] write_drain_reg;
  reg [READ_REFS-1:0] read_drain_reg;

  // TAKE LANES
  // A take on a slot with a read entry counts there. Otherwise the lane inserts a read entry
  // in its own stripe, moving the slot's write entry if there is one. Two takes of one slot
  // in one cycle insert once, on lane 0, with two reads.
  reg [TAKE_LANES-1:0] take_read_found;
  reg [TAKE_LANES-1:0] take_write_found;
  reg [TAKE_LANES-1:0] take_insert;
  reg [TAKE_LANES*READS_W-1:0] insert_reads;
  reg [TAKE_LANES-1:0] insert_write;
  reg [TAKE_LANES-1:0] insert_released;
  reg [TAKE_LANES*BRU_DEST_W-1:0] insert_dest;
  reg [LANES-1:0] release_with_take;
  reg moved_write;
  reg moved_released;
  reg [BRU_DEST_W-1:0] moved_dest;
  integer take_lane;
  integer lane;
  integer write_entry;

  wire same_take = &read_ref_valid && take_slot[0] == take_slot[1];

  always @* begin
    release_with_take = {LANES{1'b0}};
    for (take_lane = 0; take_lane < TAKE_LANES; take_lane = take_lane + 1) begin
      take_read_found[take_lane] = |take_hit_matrix[take_lane*ENTRIES+WRITE_REFS+:READ_REFS];
      take_write_found[take_lane] = |take_hit_matrix[take_lane*ENTRIES+:WRITE_REFS];
      take_insert[take_lane] = read_ref_valid[take_lane] && !take_read_found[take_lane] &&
          !(take_lane == 1 && same_take);

      // state carried over from a moved write entry
      moved_write = 1'b0;
      moved_released = 1'b0;
      moved_dest = {BRU_DEST_W{1'b0}};
      for (write_entry = 0; write_entry < WRITE_REFS; write_entry = write_entry + 1) begin
        if (take_hit_matrix[take_lane*ENTRIES+write_entry]) begin
          moved_write = moved_write || moved_write_vector[write_entry];
          moved_released = moved_released || moved_released_vector[write_entry];
          moved_dest = moved_dest | moved_dest_vector[write_entry*BRU_DEST_W+:BRU_DEST_W];
        end
      end

      // a release of an untracked slot rides on the new entry
      insert_write[take_lane] = moved_write;
      insert_released[take_lane] = moved_released;
      insert_dest[take_lane*BRU_DEST_W+:BRU_DEST_W] = moved_dest;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (release_valid[lane] && take_insert[take_lane] && !take_write_found[take_lane] &&
            lane_release_slot[lane] == take_slot[take_lane]) begin
          release_with_take[lane] = 1'b1;
          insert_released[take_lane] = 1'b1;
          insert_dest[take_lane*BRU_DEST_W+:BRU_DEST_W] = lane_release_dest[lane];
        end
      end
      insert_reads[take_lane*READS_W+:READS_W] = (take_lane == 0 && same_take) ?
          READS_TWO : READS_ONE;
    end
  end

  wire pop_insert = take_insert[0] && pop_candidate_valid_reg;
  wire first_insert = take_insert[1] && first_candidate_valid_reg;

  // TABLE ENTRIES
  genvar entry;
  genvar match_lane;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : table_entry
      reg valid_reg;
      reg pending_reg;
      reg write_reg;
      reg released_reg;
      reg [READS_W-1:0] reads_reg;
      reg [BRU_SLOT_W-1:0] slot_reg;
      reg [BRU_DEST_W-1:0] dest_reg;

      wire insert;
      wire drain;
      wire live = valid_reg && !pending_reg;
      wire write_done_hit = live && write_done_valid && write_done_slot == slot_reg;
      wire cancel_hit = live && cancel_valid && cancel_slot == slot_reg;
      wire [LANES-1:0] release_hit;
      wire [DROP_LANES-1:0] drop_hit;
      wire [TAKE_LANES-1:0] take_hit;

      for (match_lane = 0; match_lane < LANES; match_lane = match_lane + 1) begin : release_match
        assign release_hit[match_lane] = live && release_valid[match_lane] &&
            lane_release_slot[match_lane] == slot_reg;
        assign release_hit_matrix[match_lane*ENTRIES+entry] = release_hit[match_lane];
      end
      for (match_lane = 0; match_lane < DROP_LANES; match_lane = match_lane + 1) begin : drop_match
        assign drop_hit[match_lane] = live && drop_valid[match_lane] &&
            drop_slot[match_lane*BRU_SLOT_W+:BRU_SLOT_W] == slot_reg;
      end
      for (match_lane = 0; match_lane < TAKE_LANES; match_lane = match_lane + 1) begin : take_match
        assign take_hit[match_lane] = live && read_ref_valid[match_lane] &&
            take_slot[match_lane] == slot_reg;
        assign take_hit_matrix[match_lane*ENTRIES+entry] = take_hit[match_lane];
      end

      // reference counts after this cycle's events
      reg     [   COUNT_W-1:0] drop_count;
      reg     [   COUNT_W-1:0] take_count;
      reg     [   COUNT_W-1:0] reads_after;
      reg                      write_after;
      reg                      released_after;
      reg     [BRU_DEST_W-1:0] dest_after;
      integer                  count_lane;

      always @* begin
        drop_count = COUNT_ZERO;
        take_count = COUNT_ZERO;
        dest_after = dest_reg;
        for (count_lane = 0; count_lane < DROP_LANES; count_lane = count_lane + 1) begin
          drop_count = drop_count + {{(COUNT_W - 1) {1'b0}}, drop_hit[count_lane]};
        end
        for (count_lane = 0; count_lane < TAKE_LANES; count_lane = count_lane + 1) begin
          take_count = take_count + {{(COUNT_W - 1) {1'b0}}, take_hit[count_lane]};
        end
        for (count_lane = 0; count_lane < LANES; count_lane = count_lane + 1) begin
          if (release_hit[count_lane]) begin
            dest_after = lane_release_dest[count_lane];
          end
        end
        reads_after = {{(COUNT_W - READS_W) {1'b0}}, reads_reg} + take_count - drop_count;
        write_after = write_reg && !write_done_hit && !cancel_hit;
        released_after = released_reg || (|release_hit) || cancel_hit;
      end

      wire unreferenced = !write_after && reads_after == COUNT_ZERO;
      wire [BRU_SLOT_W-1:0] insert_slot;
      wire [BRU_DEST_W-1:0] insert_dest_value;
      wire insert_write_value;
      wire insert_released_value;
      wire [READS_W-1:0] insert_reads_value;
      wire moved;

      // write entries start at allocation and move out at their first read take
      if (entry < WRITE_REFS) begin : write_side
        assign insert = alloc_valid && write_candidate_reg[entry];
        assign drain = write_drain_reg[entry];
        assign moved = |take_hit;
        assign insert_slot = alloc_slot;
        assign insert_dest_value = alloc_dest;
        assign insert_write_value = 1'b1;
        assign insert_released_value = 1'b0;
        assign insert_reads_value = READS_ZERO;
        assign moved_write_vector[entry] = write_after;
        assign moved_released_vector[entry] = released_after;
        assign moved_dest_vector[entry*BRU_DEST_W+:BRU_DEST_W] = dest_after;
      end else if (entry < FIRST_BASE) begin : pop_side
        assign insert = pop_insert && pop_candidate_reg[entry-WRITE_REFS];
        assign drain = read_drain_reg[entry-WRITE_REFS];
        assign moved = 1'b0;
        assign insert_slot = take_slot[0];
        assign insert_dest_value = insert_dest[0+:BRU_DEST_W];
        assign insert_write_value = insert_write[0];
        assign insert_released_value = insert_released[0];
        assign insert_reads_value = insert_reads[0+:READS_W];
      end else begin : first_side
        assign insert = first_insert && first_candidate_reg[entry-FIRST_BASE];
        assign drain = read_drain_reg[entry-WRITE_REFS];
        assign moved = 1'b0;
        assign insert_slot = take_slot[1];
        assign insert_dest_value = insert_dest[BRU_DEST_W+:BRU_DEST_W];
        assign insert_write_value = insert_write[1];
        assign insert_released_value = insert_released[1];
        assign insert_reads_value = insert_reads[READS_W+:READS_W];
      end

      always @(posedge clk) begin
        if (rst) begin
          valid_reg    <= 1'b0;
          pending_reg  <= 1'b0;
          write_reg    <= 1'b0;
          reads_reg    <= READS_ZERO;
          released_reg <= 1'b0;
        end else if (insert) begin
          valid_reg    <= 1'b1;
          pending_reg  <= 1'b0;
          write_reg    <= insert_write_value;
          reads_reg    <= insert_reads_value;
          released_reg <= insert_released_value;
        end else if (drain || moved) begin
          valid_reg   <= 1'b0;
          pending_reg <= 1'b0;
        end else if (live) begin
          valid_reg    <= !unreferenced || released_after;
          pending_reg  <= unreferenced && released_after;
          write_reg    <= write_after;
          reads_reg    <= reads_after[READS_W-1:0];
          released_reg <= released_after;
        end
      end

      // slot and destination of a free entry are don't-care
      always @(posedge clk) begin
        if (insert) begin
          slot_reg <= insert_slot;
          dest_reg <= insert_dest_value;
        end else if (live) begin
          dest_reg <= dest_after;
        end
      end

      assign valid_vector[entry] = valid_reg;
      assign pending_vector[entry] = pending_reg;
      assign slot_vector[entry*BRU_SLOT_W+:BRU_SLOT_W] = slot_reg;
      assign dest_vector[entry*BRU_DEST_W+:BRU_DEST_W] = dest_reg;
    end
  endgenerate

  // FREE ENTRY CANDIDATES
  // The candidate is registered, and the search leaves out the current candidate, which may
  // be taken in this cycle, so a candidate is always free in the cycle it is used. The search
  // sees registers only. With a single free entry the candidate is offered every other cycle.
  wire [WRITE_REFS-1:0] write_free_request = ~valid_vector[WRITE_REFS-1:0] & ~write_candidate_reg;
  wire [POP_REFS-1:0] pop_free_request = ~valid_vector[FIRST_BASE-1:WRITE_REFS] &
      ~pop_candidate_reg;
  wire [FIRST_REFS-1:0] first_free_request = ~valid_vector[ENTRIES-1:FIRST_BASE] &
      ~first_candidate_reg;
  wire [WRITE_REFS-1:0] write_candidate;
  wire [POP_REFS-1:0] pop_candidate;
  wire [FIRST_REFS-1:0] first_candidate;
  wire write_candidate_valid;
  wire pop_candidate_valid;
  wire first_candidate_valid;

  // The one-hot grant is used; the index output of the arbiter is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_rr_arbiter #(
      .COUNT(WRITE_REFS)
  ) write_free_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (write_free_request),
      .advance    (1'b0),
      .grant      (write_candidate),
      .grant_index(),
      .grant_valid(write_candidate_valid)
  );

  bru_rr_arbiter #(
      .COUNT(POP_REFS)
  ) pop_free_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (pop_free_request),
      .advance    (1'b0),
      .grant      (pop_candidate),
      .grant_index(),
      .grant_valid(pop_candidate_valid)
  );

  bru_rr_arbiter #(
      .COUNT(FIRST_REFS)
  ) first_free_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (first_free_request),
      .advance    (1'b0),
      .grant      (first_candidate),
      .grant_index(),
      .grant_valid(first_candidate_valid)
  );

  // DRAIN OF PENDING ENTRIES
  // The drain grant is registered and the entry is read out and cleared in the next cycle.
  // The search masks the entry under drain, which is still pending in that cycle.
  wire [WRITE_REFS-1:0] write_drain_grant;
  wire [ READ_REFS-1:0] read_drain_grant;
  wire                  write_drain_valid;
  wire                  read_drain_valid;
  wire [WRITE_REFS-1:0] write_drain_request = pending_vector[WRITE_REFS-1:0] & ~write_drain_reg;
  wire [ READ_REFS-1:0] read_drain_request = pending_vector[ENTRIES-1:WRITE_REFS] & ~read_drain_reg;

  bru_rr_arbiter #(
      .COUNT(WRITE_REFS)
  ) write_drain_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (write_drain_request),
      .advance    (1'b1),
      .grant      (write_drain_grant),
      .grant_index(),
      .grant_valid(write_drain_valid)
  );

  bru_rr_arbiter #(
      .COUNT(READ_REFS)
  ) read_drain_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (read_drain_request),
      .advance    (1'b1),
      .grant      (read_drain_grant),
      .grant_index(),
      .grant_valid(read_drain_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (rst) begin
      write_candidate_reg       <= {WRITE_REFS{1'b0}};
      write_candidate_valid_reg <= 1'b0;
      pop_candidate_reg         <= {POP_REFS{1'b0}};
      pop_candidate_valid_reg   <= 1'b0;
      first_candidate_reg       <= {FIRST_REFS{1'b0}};
      first_candidate_valid_reg <= 1'b0;
      write_drain_reg           <= {WRITE_REFS{1'b0}};
      read_drain_reg            <= {READ_REFS{1'b0}};
    end else begin
      write_candidate_reg       <= write_candidate;
      write_candidate_valid_reg <= write_candidate_valid;
      pop_candidate_reg         <= pop_candidate;
      pop_candidate_valid_reg   <= pop_candidate_valid;
      first_candidate_reg       <= first_candidate;
      first_candidate_valid_reg <= first_candidate_valid;
      write_drain_reg           <= write_drain_valid ? write_drain_grant : {WRITE_REFS{1'b0}};
      read_drain_reg            <= read_drain_valid ? read_drain_grant : {READ_REFS{1'b0}};
    end
  end

  // FREE LANES
  // Lanes 0 to 3 free released slots that hold no reference, lanes 4 and 5 drain pending
  // entries of the write and read halves.
  reg     [           FREE_LANES-1:0] free_valid_reg;
  reg     [FREE_LANES*BRU_SLOT_W-1:0] free_slot_reg;
  reg     [FREE_LANES*BRU_DEST_W-1:0] free_dest_reg;
  reg     [           BRU_SLOT_W-1:0] write_drain_slot;
  reg     [           BRU_DEST_W-1:0] write_drain_dest;
  reg     [           BRU_SLOT_W-1:0] read_drain_slot;
  reg     [           BRU_DEST_W-1:0] read_drain_dest;
  reg     [                LANES-1:0] release_free;
  integer                             drain_entry;
  integer                             free_lane;

  always @* begin
    write_drain_slot = {BRU_SLOT_W{1'b0}};
    write_drain_dest = {BRU_DEST_W{1'b0}};
    read_drain_slot  = {BRU_SLOT_W{1'b0}};
    read_drain_dest  = {BRU_DEST_W{1'b0}};
    for (drain_entry = 0; drain_entry < WRITE_REFS; drain_entry = drain_entry + 1) begin
      write_drain_slot = write_drain_slot | ({BRU_SLOT_W{write_drain_reg[drain_entry]}} &
          slot_vector[drain_entry*BRU_SLOT_W+:BRU_SLOT_W]);
      write_drain_dest = write_drain_dest | ({BRU_DEST_W{write_drain_reg[drain_entry]}} &
          dest_vector[drain_entry*BRU_DEST_W+:BRU_DEST_W]);
    end
    for (drain_entry = 0; drain_entry < READ_REFS; drain_entry = drain_entry + 1) begin
      read_drain_slot = read_drain_slot | ({BRU_SLOT_W{read_drain_reg[drain_entry]}} &
          slot_vector[(WRITE_REFS+drain_entry)*BRU_SLOT_W+:BRU_SLOT_W]);
      read_drain_dest = read_drain_dest | ({BRU_DEST_W{read_drain_reg[drain_entry]}} &
          dest_vector[(WRITE_REFS+drain_entry)*BRU_DEST_W+:BRU_DEST_W]);
    end
    for (free_lane = 0; free_lane < LANES; free_lane = free_lane + 1) begin
      release_free[free_lane] = release_valid[free_lane] &&
          !(|release_hit_matrix[free_lane*ENTRIES+:ENTRIES]) && !release_with_take[free_lane];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_valid_reg <= {FREE_LANES{1'b0}};
    end else begin
      free_valid_reg <= {|read_drain_reg, |write_drain_reg, release_free};
    end
  end

  always @(posedge clk) begin
    free_slot_reg <= {read_drain_slot, write_drain_slot, release_slot};
    free_dest_reg <= {read_drain_dest, write_drain_dest, release_dest};
  end

  assign write_entry_ready = write_candidate_valid_reg;
  assign free_valid        = free_valid_reg;
  assign free_slot         = free_slot_reg;
  assign free_dest         = free_dest_reg;

endmodule
