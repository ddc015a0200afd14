// Free list ring proof harness for bru_slot_alloc_free_list at a small slot count.
module bru_slot_alloc_free_list_formal #(
    parameter SLOT_W     = 5,
    parameter NUM_SLOTS  = 16,
    parameter FREE_LANES = 6
) (
    input logic                         clk,
    input logic                         rst,
    input logic [       FREE_LANES-1:0] free_valid,
    input logic [FREE_LANES*SLOT_W-1:0] free_slot,
    input logic                         slot_take,
    input logic                         m_cancel_ready
);

  // The shared definitions hold every field of the block and most are not used here.
  `include "bru_defs.vh"

  // The slot width of the proof is set in the copy of the definitions that the proof reads.
  if (SLOT_W != BRU_SLOT_W) begin : slot_width_check
    $error("SLOT_W %0d differs from BRU_SLOT_W %0d", SLOT_W, BRU_SLOT_W);
  end

  localparam POINTER_W = $clog2(NUM_SLOTS) + 1;
  localparam OUTPUT_COUNT_W = 3;

  logic              filling;
  logic              slot_valid;
  logic [SLOT_W-1:0] slot;
  logic              m_cancel_valid;
  logic [SLOT_W-1:0] m_cancel_slot;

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
      .slot_take     (slot_take),
      .slot          (slot),
      .m_cancel_valid(m_cancel_valid),
      .m_cancel_ready(m_cancel_ready),
      .m_cancel_slot (m_cancel_slot)
  );

  // RESET AT START
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // SLOT MODEL
  // out: handed out and not yet returned; awaiting_cancel: returned, timer cancel not yet taken.
  logic [NUM_SLOTS-1:0] out;
  logic [NUM_SLOTS-1:0] awaiting_cancel;
  logic [NUM_SLOTS-1:0] returned_now;

  wire take = slot_take && slot_valid;
  wire cancel_taken = m_cancel_valid && m_cancel_ready;

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      returned_now[index] = 1'b0;
      for (int lane = 0; lane < FREE_LANES; lane++) begin
        if (free_valid[lane] && free_slot[lane*SLOT_W+:SLOT_W] == index) returned_now[index] = 1'b1;
      end
    end
  end

  // out_number counts takes less returns, and with the listed and prefetched slots it must
  // make up the whole pool.
  logic [POINTER_W-1:0] out_number;
  logic [POINTER_W-1:0] return_count;
  always_comb begin
    return_count = '0;
    for (int lane = 0; lane < FREE_LANES; lane++) return_count = return_count + free_valid[lane];
  end

  always_ff @(posedge clk) begin
    if (rst) out_number <= '0;
    else out_number <= out_number + take - return_count;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out             <= '0;
      awaiting_cancel <= '0;
    end else begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (returned_now[index]) begin
          out[index]             <= 1'b0;
          awaiting_cancel[index] <= 1'b1;
        end
        if (cancel_taken && m_cancel_slot == index) awaiting_cancel[index] <= 1'b0;
        if (take && slot == index) out[index] <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // Only slots that are out come back, each on one lane, and a slot is taken only when one is
  // offered after the fill, as the allocator does.
  logic return_legal;
  always_comb begin
    return_legal = 1'b1;
    for (int lane = 0; lane < FREE_LANES; lane++) begin
      if (free_valid[lane]) begin
        if (free_slot[lane*SLOT_W+:SLOT_W] >= NUM_SLOTS) return_legal = 1'b0;
        else if (!out[free_slot[lane*SLOT_W+:SLOT_W]]) return_legal = 1'b0;
        for (int other = 0; other < lane; other++) begin
          if (free_valid[other] && free_slot[other*SLOT_W+:SLOT_W] == free_slot[lane*SLOT_W+:SLOT_W]) begin
            return_legal = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      assume (return_legal);
      assume (!slot_take || (slot_valid && !filling));
      assume (return_count <= out_number);
    end
  end

  // TRACKED SLOT
  // The ownership invariants are kept for one slot, picked freely in the first cycle, so they
  // hold for every slot without relating slots to each other.
  logic [SLOT_W-1:0] tracked;
  always_ff @(posedge clk) begin
    if (!started) tracked <= free_slot[SLOT_W-1:0];
  end

  always_comb begin
    if (started) assume (tracked < NUM_SLOTS);
  end

  // OWNERSHIP AND ACCOUNTING
  // Every slot is out, listed between head and tail, or read ahead into the prefetch queue.
  wire [POINTER_W-1:0] listed = free_list.tail_reg - free_list.head_reg;
  wire [POINTER_W-1:0] prefetched = free_list.prefetch_count + free_list.prefetch_pending_reg;

  always_comb begin
    if (started && !rst) begin
      if (take) take_in_range : assert (slot < NUM_SLOTS);
      if (take && slot == tracked) take_fresh : assert (!out[tracked] && !awaiting_cancel[tracked]);
      if (cancel_taken) cancel_in_range : assert (m_cancel_slot < NUM_SLOTS);
      if (cancel_taken && m_cancel_slot == tracked) cancel_once : assert (awaiting_cancel[tracked]);
      if (!filling) begin
        slots_accounted : assert ({1'b0, listed} + prefetched + out_number == NUM_SLOTS);
      end
    end
  end

  // RING INVARIANTS
  // Induction needs where every slot sits. ring holds the list positions in bank and row order,
  // a listed position is one in [head, tail), and it is clean (its timer cancel is done) when it
  // lies before cancel_done.
  localparam BANKS = 8;
  localparam ROWS = NUM_SLOTS / BANKS;
  localparam QUEUE_DEPTH = 4;

  logic [SLOT_W-1:0] ring[NUM_SLOTS];
  logic [SLOT_W-1:0] bank_read[BANKS];
  logic [SLOT_W-1:0] prefetch_entry[QUEUE_DEPTH];
  logic [SLOT_W-1:0] cancel_entry[QUEUE_DEPTH];

  genvar bank;
  genvar row;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : ring_bank
      for (row = 0; row < ROWS; row = row + 1) begin : ring_row
        assign ring[row*BANKS+bank] = free_list.slot_bank[bank].ram.memory[row];
      end
      assign bank_read[bank] = free_list.slot_bank[bank].ram.read_data_reg;
    end
  endgenerate

  wire [1:0] prefetch_read_pointer = free_list.prefetch_queue.flop_storage.read_pointer_reg;
  wire [1:0] cancel_read_pointer = free_list.cancel_queue.flop_storage.read_pointer_reg;
  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      prefetch_entry[entry] =
          free_list.prefetch_queue.flop_storage.storage[prefetch_read_pointer + entry[1:0]];
      cancel_entry[entry] = free_list.cancel_queue.flop_storage.storage[cancel_read_pointer + entry[1:0]];
    end
  end

  wire [POINTER_W-1:0] head = free_list.head_reg;
  wire [POINTER_W-1:0] cancel_done = free_list.cancel_done_reg;
  wire [POINTER_W-1:0] cancel_read = free_list.cancel_read_reg;
  wire [POINTER_W-1:0] tail = free_list.tail_reg;
  wire [POINTER_W-1:0] clean = cancel_done - head;
  wire [POINTER_W-1:0] queued = cancel_read - cancel_done;
  wire [POINTER_W-1:0] waiting = tail - cancel_read;
  wire [OUTPUT_COUNT_W-1:0] prefetch_count = free_list.prefetch_count;
  wire [OUTPUT_COUNT_W-1:0] cancel_count = free_list.cancel_count;
  wire prefetch_pending = free_list.prefetch_pending_reg;
  wire cancel_pending = free_list.cancel_pending_reg;
  wire [2:0] prefetch_bank = free_list.prefetch_bank_reg;
  wire [2:0] cancel_bank = free_list.cancel_bank_reg;
  wire [SLOT_W-1:0] prefetch_data = bank_read[prefetch_bank];
  wire [SLOT_W-1:0] cancel_data = bank_read[cancel_bank];
  wire [POINTER_W-1:0] head_before = head - 1'b1;
  wire [POINTER_W-1:0] cancel_read_before = cancel_read - 1'b1;

  // Places that hold a free slot: the listed positions, the prefetch queue and its read in flight.
  localparam PLACES = NUM_SLOTS + QUEUE_DEPTH + 1;

  logic [SLOT_W-1:0] place_slot [PLACES];
  logic              place_valid[PLACES];
  logic              place_clean[PLACES];

  always_comb begin
    for (int position = 0; position < NUM_SLOTS; position++) begin
      automatic logic [POINTER_W-2:0] offset = position[POINTER_W-2:0] - head[POINTER_W-2:0];
      place_slot[position]  = ring[position];
      place_valid[position] = {1'b0, offset} < listed;
      place_clean[position] = {1'b0, offset} < clean;
    end
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      place_slot[NUM_SLOTS+entry]  = prefetch_entry[entry];
      place_valid[NUM_SLOTS+entry] = entry < prefetch_count;
      place_clean[NUM_SLOTS+entry] = 1'b1;
    end
    place_slot[PLACES-1]  = prefetch_data;
    place_valid[PLACES-1] = prefetch_pending;
    place_clean[PLACES-1] = 1'b1;
  end

  logic [4:0] tracked_found;
  always_comb begin
    tracked_found = '0;
    for (int place = 0; place < PLACES; place++) begin
      if (place_valid[place] && place_slot[place] == tracked) tracked_found = tracked_found + 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      prefetch_fifo_pointers :
      assert (free_list.prefetch_queue.flop_storage.write_pointer_reg ==
          prefetch_read_pointer + prefetch_count[1:0]);
      cancel_fifo_pointers :
      assert (free_list.cancel_queue.flop_storage.write_pointer_reg ==
          cancel_read_pointer + cancel_count[1:0]);
      prefetch_fifo_ready :
      assert (free_list.prefetch_queue.s_ready_reg == (prefetch_count != QUEUE_DEPTH) ||
                                    (prefetch_count == 0 && !prefetch_pending));
      cancel_fifo_ready :
      assert (free_list.cancel_queue.s_ready_reg == (cancel_count != QUEUE_DEPTH) ||
                                  (cancel_count == 0 && !cancel_pending));
      if (filling) begin
        fill_idle :
        assert (out == '0 && out_number == '0 && awaiting_cancel == '0 && head == '0 && prefetch_count == '0 &&
                            !prefetch_pending && cancel_count == '0 && !cancel_pending);
        if (free_list.fill_row_reg != 0) begin
          for (int index = 0; index < BANKS; index++) assert (ring[index] == index);
        end
      end else begin
        ring_order :
        assert ({2'b00, clean} + {2'b00, queued} + {2'b00, waiting} == {2'b00, listed} &&
                             listed <= NUM_SLOTS);
        cancel_queue_count : assert (cancel_count + cancel_pending == queued);
        queue_bound :
        assert (prefetch_count + prefetch_pending <= QUEUE_DEPTH &&
                              cancel_count + cancel_pending <= QUEUE_DEPTH);
        if (prefetch_pending) prefetch_bank_place : assert (prefetch_bank == head_before[2:0]);
        if (cancel_pending) begin
          cancel_bank_place : assert (cancel_bank == cancel_read_before[2:0]);
          cancel_pending_data : assert (cancel_data == ring[cancel_read_before[POINTER_W-2:0]]);
        end
        if (prefetch_pending && cancel_pending) bank_apart : assert (prefetch_bank != cancel_bank);
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          automatic logic [POINTER_W-1:0] position = cancel_done + entry[POINTER_W-1:0];
          if (entry < cancel_count) assert (cancel_entry[entry] == ring[position[POINTER_W-2:0]]);
        end
        for (int place = 0; place < PLACES; place++) begin
          if (place_valid[place]) assert (place_slot[place] < NUM_SLOTS);
        end
        tracked_not_both : assert (!(out[tracked] && awaiting_cancel[tracked]));
        tracked_places : assert (tracked_found == (out[tracked] ? 5'd0 : 5'd1));
        for (int place = 0; place < PLACES; place++) begin
          if (place_valid[place] && place_slot[place] == tracked) begin
            assert (awaiting_cancel[tracked] == !place_clean[place]);
          end
        end
      end
    end
  end

endmodule
