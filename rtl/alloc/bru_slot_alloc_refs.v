// Reference table of the slots that a DRAM write or a retransmission read still holds.
module bru_slot_alloc_refs #(
    parameter WRITE_REFS = 64,
    parameter READ_REFS  = 32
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
  localparam LANES = 4;
  localparam FREE_LANES = LANES + 2;
  localparam ENTRIES = WRITE_REFS + READ_REFS;
  localparam READS_W = 2;
  localparam COUNT_W = 3;  // reads plus a take, less up to four drops
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [READS_W-1:0] READS_ONE = 1;
  localparam [READS_W-1:0] READS_ZERO = 0;

  // PORTS
  input wire clk;
  input wire rst;
  input wire [LANES-1:0] release_valid;
  input wire [LANES*BRU_SLOT_W-1:0] release_slot;
  input wire [LANES*BRU_DEST_W-1:0] release_dest;
  input wire [LANES-1:0] drop_valid;
  input wire [LANES*BRU_SLOT_W-1:0] drop_slot;
  input wire write_done_valid;
  input wire [BRU_SLOT_W-1:0] write_done_slot;
  input wire cancel_valid;
  input wire [BRU_SLOT_W-1:0] cancel_slot;
  input wire read_ref_valid;
  input wire [BRU_SLOT_W-1:0] read_ref_slot;
  output wire write_entry_ready;
  input wire alloc_valid;
  input wire [BRU_SLOT_W-1:0] alloc_slot;
  input wire [BRU_DEST_W-1:0] alloc_dest;
  output wire [FREE_LANES-1:0] free_valid;
  output wire [FREE_LANES*BRU_SLOT_W-1:0] free_slot;
  output wire [FREE_LANES*BRU_DEST_W-1:0] free_dest;

  // SAME-CYCLE OUTCOMES FOR ONE SLOT
  // Every event of one cycle is applied to the entry together. A read take counts before the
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
  //   write done + read take                      write reference gone, one read held
  //   two read drops, two reads held, released    freed now
  //   cancel                                      write reference dropped and released
  //   write done or drops leave no reference,     entry removed, slot stays allocated
  //     not released
  //
  // A freed entry waits as pending until its drain lane takes it, at one entry per cycle for
  // each half of the table, so the free list never sees more than six slots in one cycle.

  // ENTRY MATCHES AND NEXT STATE
  wire [LANES*ENTRIES-1:0] release_hit_matrix;
  wire [ENTRIES-1:0] read_ref_hit_vector;
  wire [ENTRIES-1:0] valid_vector;
  wire [ENTRIES-1:0] pending_vector;
  wire [ENTRIES*BRU_SLOT_W-1:0] slot_vector;
  wire [ENTRIES*BRU_DEST_W-1:0] dest_vector;

  wire [WRITE_REFS-1:0] write_candidate;
  wire [READ_REFS-1:0] read_candidate;
  reg [WRITE_REFS-1:0] write_candidate_reg;
  reg write_candidate_valid_reg;
  reg [READ_REFS-1:0] read_candidate_reg;
  reg read_candidate_valid_reg;
  reg [WRITE_REFS-1:0] write_drain_reg;
  reg [READ_REFS-1:0] read_drain_reg;

  wire read_ref_found = |read_ref_hit_vector;
  wire read_insert = read_ref_valid && !read_ref_found && read_candidate_valid_reg;

  // A release in the cycle of the first read take of its slot rides on the new read entry.
  reg [LANES-1:0] release_with_take;
  reg insert_released;
  reg [BRU_DEST_W-1:0] insert_dest;
  integer lane;

  always @* begin
    insert_released = 1'b0;
    insert_dest = {BRU_DEST_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      release_with_take[lane] = release_valid[lane] && read_ref_valid && !read_ref_found &&
          release_slot[lane*BRU_SLOT_W+:BRU_SLOT_W] == read_ref_slot;
      if (release_with_take[lane]) begin
        insert_released = 1'b1;
        insert_dest = release_dest[lane*BRU_DEST_W+:BRU_DEST_W];
      end
    end
  end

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
      wire read_ref_hit = live && read_ref_valid && read_ref_slot == slot_reg;
      wire [LANES-1:0] release_hit;
      wire [LANES-1:0] drop_hit;

      for (match_lane = 0; match_lane < LANES; match_lane = match_lane + 1) begin : lane_match
        assign release_hit[match_lane] = live && release_valid[match_lane] &&
            release_slot[match_lane*BRU_SLOT_W+:BRU_SLOT_W] == slot_reg;
        assign drop_hit[match_lane] = live && drop_valid[match_lane] &&
            drop_slot[match_lane*BRU_SLOT_W+:BRU_SLOT_W] == slot_reg;
        assign release_hit_matrix[match_lane*ENTRIES+entry] = release_hit[match_lane];
      end

      wire               insert_write;
      wire [READS_W-1:0] insert_reads;
      wire               insert_release_flag;

      // write entries start at allocation, read entries at a take on an untracked slot
      if (entry < WRITE_REFS) begin : write_side
        assign insert              = alloc_valid && write_candidate_reg[entry];
        assign drain               = write_drain_reg[entry];
        assign insert_write        = 1'b1;
        assign insert_reads        = READS_ZERO;
        assign insert_release_flag = 1'b0;
      end else begin : read_side
        assign insert              = read_insert && read_candidate_reg[entry-WRITE_REFS];
        assign drain               = read_drain_reg[entry-WRITE_REFS];
        assign insert_write        = 1'b0;
        assign insert_reads        = READS_ONE;
        assign insert_release_flag = insert_released;
      end

      // reference counts after this cycle's events
      reg     [   COUNT_W-1:0] drop_count;
      reg     [   COUNT_W-1:0] reads_after;
      reg                      write_after;
      reg                      released_after;
      reg     [BRU_DEST_W-1:0] dest_after;
      integer                  count_lane;

      always @* begin
        drop_count = COUNT_ZERO;
        dest_after = dest_reg;
        for (count_lane = 0; count_lane < LANES; count_lane = count_lane + 1) begin
          drop_count = drop_count + {{(COUNT_W - 1) {1'b0}}, drop_hit[count_lane]};
          if (release_hit[count_lane]) begin
            dest_after = release_dest[count_lane*BRU_DEST_W+:BRU_DEST_W];
          end
        end
        reads_after = {1'b0, reads_reg} + {{(COUNT_W - 1) {1'b0}}, read_ref_hit} - drop_count;
        write_after = write_reg && !write_done_hit && !cancel_hit;
        released_after = released_reg || (|release_hit) || cancel_hit;
      end

      wire unreferenced = !write_after && reads_after == COUNT_ZERO;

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
          write_reg    <= insert_write;
          reads_reg    <= insert_reads;
          released_reg <= insert_release_flag;
        end else if (drain) begin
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
          slot_reg <= (entry < WRITE_REFS) ? alloc_slot : read_ref_slot;
          dest_reg <= (entry < WRITE_REFS) ? alloc_dest : insert_dest;
        end else if (live) begin
          dest_reg <= dest_after;
        end
      end

      assign read_ref_hit_vector[entry] = read_ref_hit;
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
  wire [ READ_REFS-1:0] read_free_request = ~valid_vector[ENTRIES-1:WRITE_REFS] &
      ~read_candidate_reg;
  wire write_candidate_valid;
  wire read_candidate_valid;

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
      .COUNT(READ_REFS)
  ) read_free_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (read_free_request),
      .advance    (1'b0),
      .grant      (read_candidate),
      .grant_index(),
      .grant_valid(read_candidate_valid)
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
      read_candidate_reg        <= {READ_REFS{1'b0}};
      read_candidate_valid_reg  <= 1'b0;
      write_drain_reg           <= {WRITE_REFS{1'b0}};
      read_drain_reg            <= {READ_REFS{1'b0}};
    end else begin
      write_candidate_reg       <= write_candidate;
      write_candidate_valid_reg <= write_candidate_valid;
      read_candidate_reg        <= read_candidate;
      read_candidate_valid_reg  <= read_candidate_valid;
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
