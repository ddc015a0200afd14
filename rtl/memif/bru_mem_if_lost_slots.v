// Map of the slots whose latest DRAM write was given up, one bit per slot.
module bru_mem_if_lost_slots (
    clk,
    rst,
    mark_valid,
    mark_slot,
    mark_lost,
    lookup_valid,
    lookup_slot,
    lookup_lost
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam BIT_W = 6;  // 64 slots per RAM word
  localparam WORD_BITS = 1 << BIT_W;
  localparam WORD_ADDRESS_W = BRU_SLOT_W - BIT_W;
  localparam WORDS = 1 << WORD_ADDRESS_W;

  // PORTS
  input wire clk;
  input wire rst;
  input wire mark_valid;  // a write ended, OKAY or given up
  input wire [BRU_SLOT_W-1:0] mark_slot;
  input wire mark_lost;
  input wire lookup_valid;
  input wire [BRU_SLOT_W-1:0] lookup_slot;
  output wire lookup_lost;  // the cycle after the lookup

  // MARK UPDATE
  // Each mark is a read-modify-write of its 64-bit word: read in the cycle of the mark, written
  // in the next. A mark of the same word one cycle later reads the RAM before that write lands,
  // so it takes the written word instead.
  reg update_valid_reg;
  reg [BRU_SLOT_W-1:0] update_slot_reg;
  reg update_lost_reg;
  reg written_valid_reg;
  reg [BRU_SLOT_W-1:0] written_slot_reg;
  reg written_lost_reg;
  reg [WORD_BITS-1:0] written_word_reg;
  wire [WORD_BITS-1:0] update_read_word;
  reg [WORD_BITS-1:0] update_word;

  wire update_forward = written_valid_reg &&
      written_slot_reg[BRU_SLOT_W-1:BIT_W] == update_slot_reg[BRU_SLOT_W-1:BIT_W];

  always @* begin
    update_word = update_forward ? written_word_reg : update_read_word;
    update_word[update_slot_reg[BIT_W-1:0]] = update_lost_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      update_valid_reg  <= 1'b0;
      written_valid_reg <= 1'b0;
    end else begin
      update_valid_reg  <= mark_valid;
      written_valid_reg <= update_valid_reg;
    end
  end

  always @(posedge clk) begin
    update_slot_reg  <= mark_slot;
    update_lost_reg  <= mark_lost;
    written_slot_reg <= update_slot_reg;
    written_lost_reg <= update_lost_reg;
    written_word_reg <= update_word;
  end

  // Two copies, so the lookups never wait for the update reads.
  bru_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(WORDS)
  ) update_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (update_valid_reg),
      .write_address(update_slot_reg[BRU_SLOT_W-1:BIT_W]),
      .write_data   (update_word),
      .read_enable  (mark_valid),
      .read_address (mark_slot[BRU_SLOT_W-1:BIT_W]),
      .read_data    (update_read_word)
  );

  wire [WORD_BITS-1:0] lookup_read_word;

  bru_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(WORDS)
  ) lookup_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (update_valid_reg),
      .write_address(update_slot_reg[BRU_SLOT_W-1:BIT_W]),
      .write_data   (update_word),
      .read_enable  (lookup_valid),
      .read_address (lookup_slot[BRU_SLOT_W-1:BIT_W]),
      .read_data    (lookup_read_word)
  );

  // LOOKUP
  // The answer covers every mark made up to the cycle of the lookup. The marks of that cycle
  // and of the cycle before are not yet in the word read, so they are compared here, the
  // newer first.
  reg [BRU_SLOT_W-1:0] lookup_slot_reg;

  always @(posedge clk) begin
    if (lookup_valid) begin
      lookup_slot_reg <= lookup_slot;
    end
  end

  assign lookup_lost = (update_valid_reg && update_slot_reg == lookup_slot_reg) ?
      update_lost_reg : (written_valid_reg && written_slot_reg == lookup_slot_reg) ?
      written_lost_reg : lookup_read_word[lookup_slot_reg[BIT_W-1:0]];

endmodule
