// Slot free list striped over eight RAM banks, with the timer cancel of every freed slot.
module bru_slot_alloc_free_list #(
    parameter NUM_SLOTS  = 16384,
    parameter FREE_LANES = 6
) (
    clk,
    rst,
    free_valid,
    free_slot,
    filling,
    slot_valid,
    slot_take,
    slot,
    m_cancel_valid,
    m_cancel_ready,
    m_cancel_slot
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  // Eight banks take the four release lanes and both drain lanes of one cycle at consecutive
  // list positions, so every push of a cycle lands in its own bank.
  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam BANK_DEPTH = NUM_SLOTS / BANKS;
  localparam ROW_W = $clog2(BANK_DEPTH);
  localparam POINTER_W = ROW_W + BANK_W + 1;
  localparam NUMBER_W = ROW_W + BANK_W;
  localparam OFFSET_W = $clog2(FREE_LANES + 1);
  localparam OUTPUT_DEPTH = 4;
  localparam OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam [OUTPUT_COUNT_W-1:0] OUTPUT_FULL = OUTPUT_DEPTH;
  localparam [ROW_W-1:0] ROW_ONE = 1;
  localparam ROW_LAST_VALUE = BANK_DEPTH - 1;
  localparam [ROW_W-1:0] ROW_LAST = ROW_LAST_VALUE[ROW_W-1:0];
  localparam [ROW_W-1:0] ROW_ZERO = 0;
  localparam [POINTER_W-1:0] POINTER_ONE = 1;
  localparam [POINTER_W-1:0] POINTER_ZERO = 0;
  localparam [POINTER_W-1:0] POINTER_FULL = NUM_SLOTS[POINTER_W-1:0];
  localparam [OFFSET_W-1:0] OFFSET_ZERO = 0;

  // PORTS
  input wire clk;
  input wire rst;
  input wire [FREE_LANES-1:0] free_valid;
  input wire [FREE_LANES*BRU_SLOT_W-1:0] free_slot;
  output wire filling;
  output wire slot_valid;
  input wire slot_take;
  output wire [BRU_SLOT_W-1:0] slot;
  output wire m_cancel_valid;
  input wire m_cancel_ready;
  output wire [BRU_SLOT_W-1:0] m_cancel_slot;

  // LIST POSITIONS
  // The list is one ring of NUM_SLOTS positions, position p in bank p[2:0] at row p / 8.
  // Slots between head and cancel_done are free with their timer cancelled and may be handed
  // out, those from cancel_done to cancel_read sit in the cancel queue, and those from
  // cancel_read to tail still wait for their cancel. Releases have no ready, so a burst of
  // releases waits here for the timer wheel rather than in a separate queue, and the ring
  // can never overflow because it holds each slot at most once.
  reg     [          POINTER_W-1:0] head_reg;
  reg     [          POINTER_W-1:0] cancel_done_reg;
  reg     [          POINTER_W-1:0] cancel_read_reg;
  reg     [          POINTER_W-1:0] tail_reg;
  reg                               filling_reg;
  reg     [              ROW_W-1:0] fill_row_reg;

  // PUSH
  // Valid lanes take consecutive positions from tail in lane order.
  reg     [FREE_LANES*OFFSET_W-1:0] lane_offset;
  reg     [           OFFSET_W-1:0] push_count;
  reg     [              BANKS-1:0] bank_write;
  reg     [        BANKS*ROW_W-1:0] bank_write_row;
  reg     [   BANKS*BRU_SLOT_W-1:0] bank_write_data;
  reg     [             BANK_W-1:0] bank_relative;
  integer                           lane;
  integer                           push_bank;
  integer                           read_bank;
  integer                           select_bank;

  wire    [             BANK_W-1:0] tail_bank = tail_reg[BANK_W-1:0];
  wire    [              ROW_W-1:0] tail_row = tail_reg[NUMBER_W-1:BANK_W];
  wire    [              ROW_W-1:0] tail_row_after = tail_row + ROW_ONE;

  always @* begin
    push_count = OFFSET_ZERO;
    for (lane = 0; lane < FREE_LANES; lane = lane + 1) begin
      lane_offset[lane*OFFSET_W+:OFFSET_W] = push_count;
      push_count = push_count + {{(OFFSET_W - 1) {1'b0}}, free_valid[lane]};
    end
    for (push_bank = 0; push_bank < BANKS; push_bank = push_bank + 1) begin
      bank_relative = push_bank[BANK_W-1:0] - tail_bank;
      bank_write[push_bank] = 1'b0;
      bank_write_row[push_bank*ROW_W+:ROW_W] = (push_bank[BANK_W-1:0] < tail_bank) ? tail_row_after :
          tail_row;
      bank_write_data[push_bank*BRU_SLOT_W+:BRU_SLOT_W] = {BRU_SLOT_W{1'b0}};
      for (lane = 0; lane < FREE_LANES; lane = lane + 1) begin
        if (free_valid[lane] &&
            lane_offset[lane*OFFSET_W+:OFFSET_W] == {{(OFFSET_W - BANK_W) {1'b0}}, bank_relative}) begin
          bank_write[push_bank] = 1'b1;
          bank_write_data[push_bank*BRU_SLOT_W+:BRU_SLOT_W] = free_slot[lane*BRU_SLOT_W+:BRU_SLOT_W];
        end
      end
      // the fill after reset writes slot {row, bank} to every bank at once
      if (filling_reg) begin
        bank_write[push_bank] = 1'b1;
        bank_write_row[push_bank*ROW_W+:ROW_W] = fill_row_reg;
        bank_write_data[push_bank*BRU_SLOT_W+:BRU_SLOT_W] = {
          {(BRU_SLOT_W - NUMBER_W) {1'b0}}, fill_row_reg, push_bank[BANK_W-1:0]
        };
      end
    end
  end

  // READS
  // Each bank has one read port for the cancel reader and the allocation prefetch. When both
  // need one bank in one cycle they take turns.
  wire [OUTPUT_COUNT_W-1:0] cancel_count;
  wire [OUTPUT_COUNT_W-1:0] prefetch_count;
  reg cancel_pending_reg;
  reg [BANK_W-1:0] cancel_bank_reg;
  reg prefetch_pending_reg;
  reg [BANK_W-1:0] prefetch_bank_reg;
  reg cancel_first_reg;
  wire [BANKS*BRU_SLOT_W-1:0] bank_read_data;
  reg [BANKS-1:0] bank_read;
  reg [BANKS*ROW_W-1:0] bank_read_row;

  wire cancel_space = cancel_count + {{(OUTPUT_COUNT_W - 1) {1'b0}}, cancel_pending_reg} <
      OUTPUT_FULL;
  wire prefetch_space = prefetch_count + {{(OUTPUT_COUNT_W - 1) {1'b0}}, prefetch_pending_reg} <
      OUTPUT_FULL;
  wire cancel_want = !filling_reg && cancel_read_reg != tail_reg && cancel_space;
  wire prefetch_want = !filling_reg && head_reg != cancel_done_reg && prefetch_space;
  wire same_bank = cancel_read_reg[BANK_W-1:0] == head_reg[BANK_W-1:0];
  wire conflict = cancel_want && prefetch_want && same_bank;
  wire cancel_go = cancel_want && (!conflict || cancel_first_reg);
  wire prefetch_go = prefetch_want && (!conflict || !cancel_first_reg);

  always @* begin
    for (read_bank = 0; read_bank < BANKS; read_bank = read_bank + 1) begin
      bank_read[read_bank] = 1'b0;
      bank_read_row[read_bank*ROW_W+:ROW_W] = head_reg[NUMBER_W-1:BANK_W];
      if (prefetch_go && head_reg[BANK_W-1:0] == read_bank[BANK_W-1:0]) begin
        bank_read[read_bank] = 1'b1;
      end
      if (cancel_go && cancel_read_reg[BANK_W-1:0] == read_bank[BANK_W-1:0]) begin
        bank_read[read_bank] = 1'b1;
        bank_read_row[read_bank*ROW_W+:ROW_W] = cancel_read_reg[NUMBER_W-1:BANK_W];
      end
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : slot_bank
      bru_ram_1r1w #(
          .WIDTH(BRU_SLOT_W),
          .DEPTH(BANK_DEPTH)
      ) ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (bank_write[bank_index]),
          .write_address(bank_write_row[bank_index*ROW_W+:ROW_W]),
          .write_data   (bank_write_data[bank_index*BRU_SLOT_W+:BRU_SLOT_W]),
          .read_enable  (bank_read[bank_index]),
          .read_address (bank_read_row[bank_index*ROW_W+:ROW_W]),
          .read_data    (bank_read_data[bank_index*BRU_SLOT_W+:BRU_SLOT_W])
      );
    end
  endgenerate

  reg [BRU_SLOT_W-1:0] cancel_read_data;
  reg [BRU_SLOT_W-1:0] prefetch_read_data;

  always @* begin
    cancel_read_data   = {BRU_SLOT_W{1'b0}};
    prefetch_read_data = {BRU_SLOT_W{1'b0}};
    for (select_bank = 0; select_bank < BANKS; select_bank = select_bank + 1) begin
      if (cancel_bank_reg == select_bank[BANK_W-1:0]) begin
        cancel_read_data = bank_read_data[select_bank*BRU_SLOT_W+:BRU_SLOT_W];
      end
      if (prefetch_bank_reg == select_bank[BANK_W-1:0]) begin
        prefetch_read_data = bank_read_data[select_bank*BRU_SLOT_W+:BRU_SLOT_W];
      end
    end
  end

  // OUTPUT QUEUES
  // Space is counted with the read in flight, so the pushes below always find s_ready high.
  wire cancel_fifo_valid;
  wire cancel_handshake = m_cancel_valid && m_cancel_ready;

  // s_ready is covered by the read credit above.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(BRU_SLOT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) cancel_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cancel_pending_reg),
      .s_ready(),
      .s_data (cancel_read_data),
      .m_valid(cancel_fifo_valid),
      .m_ready(m_cancel_ready && !rst),
      .m_data (m_cancel_slot),
      .count  (cancel_count)
  );

  bru_fifo #(
      .WIDTH(BRU_SLOT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) prefetch_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(prefetch_pending_reg),
      .s_ready(),
      .s_data (prefetch_read_data),
      .m_valid(slot_valid),
      .m_ready(slot_take),
      .m_data (slot),
      .count  (prefetch_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // POINTERS
  always @(posedge clk) begin
    if (rst) begin
      head_reg             <= POINTER_ZERO;
      cancel_done_reg      <= POINTER_ZERO;
      cancel_read_reg      <= POINTER_ZERO;
      tail_reg             <= POINTER_ZERO;
      filling_reg          <= 1'b1;
      fill_row_reg         <= ROW_ZERO;
      cancel_pending_reg   <= 1'b0;
      cancel_bank_reg      <= {BANK_W{1'b0}};
      prefetch_pending_reg <= 1'b0;
      prefetch_bank_reg    <= {BANK_W{1'b0}};
      cancel_first_reg     <= 1'b0;
    end else begin
      if (filling_reg) begin
        fill_row_reg <= fill_row_reg + ROW_ONE;
        if (fill_row_reg == ROW_LAST) begin
          filling_reg     <= 1'b0;
          tail_reg        <= POINTER_FULL;
          cancel_read_reg <= POINTER_FULL;
          cancel_done_reg <= POINTER_FULL;
        end
      end else begin
        tail_reg <= tail_reg + {{(POINTER_W - OFFSET_W) {1'b0}}, push_count};
        if (cancel_go) begin
          cancel_read_reg <= cancel_read_reg + POINTER_ONE;
        end
        if (cancel_handshake) begin
          cancel_done_reg <= cancel_done_reg + POINTER_ONE;
        end
      end
      if (prefetch_go) begin
        head_reg <= head_reg + POINTER_ONE;
      end
      cancel_pending_reg   <= cancel_go;
      cancel_bank_reg      <= cancel_read_reg[BANK_W-1:0];
      prefetch_pending_reg <= prefetch_go;
      prefetch_bank_reg    <= head_reg[BANK_W-1:0];
      if (conflict) begin
        cancel_first_reg <= !cancel_first_reg;
      end
    end
  end

  assign filling        = filling_reg;
  assign m_cancel_valid = cancel_fifo_valid && !rst;

endmodule
