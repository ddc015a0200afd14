// DRAM slot allocator with per-destination quotas, slot references and timer cancels.
module bru_slot_alloc #(
    parameter NUM_SLOTS  = 16384,
    parameter NUM_DESTS  = 32,
    parameter WRITE_REFS = 64,
    parameter READ_REFS  = 249,
    parameter FIRST_REFS = 212
) (
    clk,
    rst,
    cfg_dest_we,
    cfg_dest_index,
    cfg_dest_quota,
    s_alloc_valid,
    s_alloc_ready,
    s_alloc_dest,
    m_alloc_rsp_valid,
    m_alloc_rsp_ok,
    m_alloc_rsp_slot,
    s_cancel_valid,
    s_cancel_slot,
    s_write_done_valid,
    s_write_done_slot,
    s_release_valid,
    s_release_slot,
    s_release_dest,
    s_read_ref_valid,
    s_read_ref_slot,
    s_read_drop_valid,
    s_read_drop_slot,
    m_cancel_valid,
    m_cancel_ready,
    m_cancel_slot,
    m_dest_room,
    m_dest_occupancy,
    m_dest_empty,
    m_fill_done
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  // A slot's entry starts in the write part at allocation and moves to the first-copy part at
  // the record of its frame, with the write reference, so WRITE_REFS covers only the frames the
  // splicer holds between allocation and record. A request is refused while no write entry is
  // free, so that part cannot overflow. Each read part holds its references and 8 entries more
  // for the free candidate and for entries that wait for their drain.
  //
  // FIRST_REFS (212) holds the entries moved at the record: 132 first copies (four new-frame
  // queues of QUEUE_FRAMES 32 and the frame in progress on each port), 43 write references
  // whose first copy has left (32 write-buffer frames, one metadata word offered, 8 writes given
  // up whose no-copy report is not yet back and 2 completions on their way here) and 29 pops
  // that find the entry still there.
  //
  // READ_REFS - FIRST_REFS (37) holds the other pops: 16 contexts and read no-copy reports of
  // the memory interface, which stop pops while they are full, 4 reads in the tracker's read
  // queue, 4 frames being sent and 5 read reports past the read no-copy queue (two tracker
  // intake stages, the taken output, the memory interface's drop register and the drop input
  // here).
  localparam QUOTA_W = 15;
  localparam LANES = 4;
  localparam TAKE_LANES = 2;
  localparam DROP_LANES = 5;
  localparam FREE_LANES = LANES + 2;
  localparam FREE_COUNT_W = $clog2(FREE_LANES + 1);
  localparam [QUOTA_W-1:0] QUOTA_ZERO = 0;
  localparam [QUOTA_W-1:0] QUOTA_ONE = 1;
  localparam [FREE_COUNT_W-1:0] FREE_COUNT_ZERO = 0;
  localparam [FREE_COUNT_W-1:0] FREE_COUNT_ONE = 1;

  // PORTS
  input wire clk;
  input wire rst;
  input wire cfg_dest_we;
  input wire [BRU_DEST_W-1:0] cfg_dest_index;
  input wire [QUOTA_W-1:0] cfg_dest_quota;
  input wire s_alloc_valid;
  output wire s_alloc_ready;
  input wire [BRU_DEST_W-1:0] s_alloc_dest;
  output wire m_alloc_rsp_valid;
  output wire m_alloc_rsp_ok;
  output wire [BRU_SLOT_W-1:0] m_alloc_rsp_slot;
  input wire s_cancel_valid;
  input wire [BRU_SLOT_W-1:0] s_cancel_slot;
  input wire s_write_done_valid;
  input wire [BRU_SLOT_W-1:0] s_write_done_slot;
  input wire [LANES-1:0] s_release_valid;
  input wire [LANES*BRU_SLOT_W-1:0] s_release_slot;
  input wire [LANES*BRU_DEST_W-1:0] s_release_dest;
  input wire [TAKE_LANES-1:0] s_read_ref_valid;
  input wire [TAKE_LANES*BRU_SLOT_W-1:0] s_read_ref_slot;
  input wire [DROP_LANES-1:0] s_read_drop_valid;
  input wire [DROP_LANES*BRU_SLOT_W-1:0] s_read_drop_slot;
  output wire m_cancel_valid;
  input wire m_cancel_ready;
  output wire [BRU_SLOT_W-1:0] m_cancel_slot;
  output wire [NUM_DESTS-1:0] m_dest_room;
  output wire [NUM_DESTS*QUOTA_W-1:0] m_dest_occupancy;
  output wire [NUM_DESTS-1:0] m_dest_empty;
  output wire m_fill_done;

  // EVENT INPUTS
  reg [                LANES-1:0] release_valid_reg;
  reg [     LANES*BRU_SLOT_W-1:0] release_slot_reg;
  reg [     LANES*BRU_DEST_W-1:0] release_dest_reg;
  reg [           DROP_LANES-1:0] drop_valid_reg;
  reg [DROP_LANES*BRU_SLOT_W-1:0] drop_slot_reg;
  reg                             write_done_valid_reg;
  reg [           BRU_SLOT_W-1:0] write_done_slot_reg;
  reg                             cancel_valid_reg;
  reg [           BRU_SLOT_W-1:0] cancel_slot_reg;
  reg [           TAKE_LANES-1:0] read_ref_valid_reg;
  reg [TAKE_LANES*BRU_SLOT_W-1:0] read_ref_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      release_valid_reg    <= {LANES{1'b0}};
      drop_valid_reg       <= {DROP_LANES{1'b0}};
      write_done_valid_reg <= 1'b0;
      cancel_valid_reg     <= 1'b0;
      read_ref_valid_reg   <= {TAKE_LANES{1'b0}};
    end else begin
      release_valid_reg    <= s_release_valid;
      drop_valid_reg       <= s_read_drop_valid;
      write_done_valid_reg <= s_write_done_valid;
      cancel_valid_reg     <= s_cancel_valid;
      read_ref_valid_reg   <= s_read_ref_valid;
    end
  end

  always @(posedge clk) begin
    release_slot_reg    <= s_release_slot;
    release_dest_reg    <= s_release_dest;
    drop_slot_reg       <= s_read_drop_slot;
    write_done_slot_reg <= s_write_done_slot;
    cancel_slot_reg     <= s_cancel_slot;
    read_ref_slot_reg   <= s_read_ref_slot;
  end

  // QUOTAS
  // quota_less_one and quota_nonzero give the room test for a second allocation to the same
  // destination in back-to-back cycles, before the first one reaches the occupancy count.
  reg     [NUM_DESTS*QUOTA_W-1:0] quota_reg;
  reg     [NUM_DESTS*QUOTA_W-1:0] quota_less_one_reg;
  reg     [        NUM_DESTS-1:0] quota_nonzero_reg;
  integer                         quota_dest;

  always @(posedge clk) begin
    if (rst) begin
      quota_reg          <= {(NUM_DESTS * QUOTA_W) {1'b0}};
      quota_less_one_reg <= {(NUM_DESTS * QUOTA_W) {1'b0}};
      quota_nonzero_reg  <= {NUM_DESTS{1'b0}};
    end else if (cfg_dest_we) begin
      for (quota_dest = 0; quota_dest < NUM_DESTS; quota_dest = quota_dest + 1) begin
        if (cfg_dest_index == quota_dest[BRU_DEST_W-1:0]) begin
          quota_reg[quota_dest*QUOTA_W+:QUOTA_W]          <= cfg_dest_quota;
          quota_less_one_reg[quota_dest*QUOTA_W+:QUOTA_W] <= cfg_dest_quota - QUOTA_ONE;
          quota_nonzero_reg[quota_dest]                   <= cfg_dest_quota != QUOTA_ZERO;
        end
      end
    end
  end

  // SLOT REQUEST
  // A request is taken every cycle, decided in the next and answered in the one after.
  wire                     filling;
  wire                     slot_valid;
  wire    [BRU_SLOT_W-1:0] slot;
  wire                     write_entry_ready;
  reg                      request_valid_reg;
  reg     [BRU_DEST_W-1:0] request_dest_reg;
  reg                      last_grant_reg;
  reg     [BRU_DEST_W-1:0] last_dest_reg;
  reg     [ NUM_DESTS-1:0] room_reg;
  reg     [ NUM_DESTS-1:0] room_second_reg;
  reg                      room_select;
  reg                      response_valid_reg;
  reg                      response_ok_reg;
  reg     [BRU_SLOT_W-1:0] response_slot_reg;
  integer                  room_dest;

  // room_reg trails the occupancy by one cycle, so the room test after a grant to the same
  // destination in the previous cycle uses room_second_reg, which allows for that grant.
  always @* begin
    room_select = 1'b0;
    for (room_dest = 0; room_dest < NUM_DESTS; room_dest = room_dest + 1) begin
      if (request_dest_reg == room_dest[BRU_DEST_W-1:0]) begin
        room_select = (last_grant_reg && last_dest_reg == request_dest_reg) ?
            room_second_reg[room_dest] : room_reg[room_dest];
      end
    end
  end

  wire pool_ready = !filling && slot_valid && write_entry_ready;
  wire grant = request_valid_reg && pool_ready && room_select;

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg  <= 1'b0;
      last_grant_reg     <= 1'b0;
      response_valid_reg <= 1'b0;
      response_ok_reg    <= 1'b0;
    end else begin
      request_valid_reg  <= s_alloc_valid;
      last_grant_reg     <= grant;
      response_valid_reg <= request_valid_reg;
      response_ok_reg    <= grant;
    end
  end

  always @(posedge clk) begin
    request_dest_reg  <= s_alloc_dest;
    last_dest_reg     <= request_dest_reg;
    response_slot_reg <= grant ? slot : {BRU_SLOT_W{1'b0}};
  end

  // REFERENCES
  wire [FREE_LANES-1:0] free_valid;
  wire [FREE_LANES*BRU_SLOT_W-1:0] free_slot;
  wire [FREE_LANES*BRU_DEST_W-1:0] free_dest;

  bru_slot_alloc_refs #(
      .WRITE_REFS(WRITE_REFS),
      .READ_REFS (READ_REFS),
      .FIRST_REFS(FIRST_REFS)
  ) references (
      .clk              (clk),
      .rst              (rst),
      .release_valid    (release_valid_reg),
      .release_slot     (release_slot_reg),
      .release_dest     (release_dest_reg),
      .drop_valid       (drop_valid_reg),
      .drop_slot        (drop_slot_reg),
      .write_done_valid (write_done_valid_reg),
      .write_done_slot  (write_done_slot_reg),
      .cancel_valid     (cancel_valid_reg),
      .cancel_slot      (cancel_slot_reg),
      .read_ref_valid   (read_ref_valid_reg),
      .read_ref_slot    (read_ref_slot_reg),
      .write_entry_ready(write_entry_ready),
      .alloc_valid      (grant),
      .alloc_slot       (slot),
      .alloc_dest       (request_dest_reg),
      .free_valid       (free_valid),
      .free_slot        (free_slot),
      .free_dest        (free_dest)
  );

  // FREE LIST AND TIMER CANCELS
  bru_slot_alloc_free_list #(
      .NUM_SLOTS (NUM_SLOTS),
      .FREE_LANES(FREE_LANES)
  ) free_list (
      .clk           (clk),
      .rst           (rst),
      .free_valid    (free_valid),
      .free_slot     (free_slot),
      .filling       (filling),
      .slot_valid    (slot_valid),
      .slot_take     (grant),
      .slot          (slot),
      .m_cancel_valid(m_cancel_valid),
      .m_cancel_ready(m_cancel_ready),
      .m_cancel_slot (m_cancel_slot)
  );

  // OCCUPANCY
  // Frees are counted per destination in one cycle and applied in the next, so the count may
  // stay high for two cycles after a free but never runs low.
  reg     [     NUM_DESTS*QUOTA_W-1:0] occupancy_reg;
  reg     [     NUM_DESTS*QUOTA_W-1:0] occupancy_next;
  reg     [NUM_DESTS*FREE_COUNT_W-1:0] free_count_reg;
  reg     [NUM_DESTS*FREE_COUNT_W-1:0] free_count_next;
  reg     [               QUOTA_W-1:0] occupancy_delta;
  integer                              count_dest;
  integer                              count_lane;
  integer                              update_dest;

  always @* begin
    for (count_dest = 0; count_dest < NUM_DESTS; count_dest = count_dest + 1) begin
      free_count_next[count_dest*FREE_COUNT_W+:FREE_COUNT_W] = FREE_COUNT_ZERO;
      for (count_lane = 0; count_lane < FREE_LANES; count_lane = count_lane + 1) begin
        if (free_valid[count_lane] &&
            free_dest[count_lane*BRU_DEST_W+:BRU_DEST_W] == count_dest[BRU_DEST_W-1:0]) begin
          free_count_next[count_dest*FREE_COUNT_W+:FREE_COUNT_W] =
              free_count_next[count_dest*FREE_COUNT_W+:FREE_COUNT_W] + FREE_COUNT_ONE;
        end
      end
    end
  end

  always @* begin
    for (update_dest = 0; update_dest < NUM_DESTS; update_dest = update_dest + 1) begin
      occupancy_delta = {
        {(QUOTA_W - 1) {1'b0}}, grant && request_dest_reg == update_dest[BRU_DEST_W-1:0]
      } - {{(QUOTA_W - FREE_COUNT_W) {1'b0}},
           free_count_reg[update_dest*FREE_COUNT_W+:FREE_COUNT_W]};
      occupancy_next[update_dest*QUOTA_W+:QUOTA_W] =
          occupancy_reg[update_dest*QUOTA_W+:QUOTA_W] + occupancy_delta;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_count_reg  <= {(NUM_DESTS * FREE_COUNT_W) {1'b0}};
      occupancy_reg   <= {(NUM_DESTS * QUOTA_W) {1'b0}};
      room_reg        <= {NUM_DESTS{1'b0}};
      room_second_reg <= {NUM_DESTS{1'b0}};
    end else begin
      free_count_reg <= free_count_next;
      occupancy_reg  <= occupancy_next;
      for (update_dest = 0; update_dest < NUM_DESTS; update_dest = update_dest + 1) begin
        room_reg[update_dest] <= occupancy_reg[update_dest*QUOTA_W+:QUOTA_W] <
            quota_reg[update_dest*QUOTA_W+:QUOTA_W];
        room_second_reg[update_dest] <= quota_nonzero_reg[update_dest] &&
            occupancy_reg[update_dest*QUOTA_W+:QUOTA_W] <
            quota_less_one_reg[update_dest*QUOTA_W+:QUOTA_W];
      end
    end
  end

  // EMPTY FLAGS
  // A destination holds no slot when its count is zero and no request of it is being
  // decided. The flag falls in the cycle after a grant, before the splicer can reserve the
  // frame's sequence number, and it rises only once the last free has reached the count.
  reg [NUM_DESTS-1:0] empty_reg;
  integer empty_dest;

  always @(posedge clk) begin
    if (rst) begin
      empty_reg <= {NUM_DESTS{1'b1}};
    end else begin
      for (empty_dest = 0; empty_dest < NUM_DESTS; empty_dest = empty_dest + 1) begin
        empty_reg[empty_dest] <= occupancy_reg[empty_dest*QUOTA_W+:QUOTA_W] == QUOTA_ZERO &&
            !(request_valid_reg && request_dest_reg == empty_dest[BRU_DEST_W-1:0]);
      end
    end
  end

  assign s_alloc_ready     = !rst;
  assign m_alloc_rsp_valid = response_valid_reg && !rst;
  assign m_alloc_rsp_ok    = response_ok_reg;
  assign m_alloc_rsp_slot  = response_slot_reg;
  // room also needs the fill done and a free write entry, the other reasons for a refusal
  assign m_dest_room       = (pool_ready && !rst) ? room_reg : {NUM_DESTS{1'b0}};
  assign m_dest_occupancy  = occupancy_reg;
  assign m_dest_empty      = empty_reg;
  assign m_fill_done       = !filling && !rst;

endmodule
