// Charge engine: frame wire bytes to tag and virtual-time increments by radix-4 shift and add.
module bru_egress_sched_charge #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter WIRE_W = 14,
    parameter INV_W = 16,
    parameter SYSTEM_INV_W = 30,
    parameter TAG_W = 32,
    parameter CUT_DEPTH = 2,
    parameter RETX_DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_cut_valid,
    input  wire [   DEST_INDEX_W-1:0] s_cut_dest,
    input  wire [         WIRE_W-1:0] s_cut_wire,
    input  wire                       s_retx_valid,
    input  wire [   DEST_INDEX_W-1:0] s_retx_dest,
    input  wire [         WIRE_W-1:0] s_retx_wire,
    input  wire [NUM_DESTS*INV_W-1:0] s_inv,
    input  wire [   SYSTEM_INV_W-1:0] s_system_inv,
    input  wire [   SYSTEM_INV_W+1:0] s_system_inv_triple,
    output wire                       m_apply_valid,
    input  wire                       m_apply_ready,
    output wire [   DEST_INDEX_W-1:0] m_apply_dest,
    output wire                       m_apply_new,
    output wire [         WIRE_W-1:0] m_apply_wire,
    output wire [   WIRE_W+INV_W-1:0] m_apply_increment,
    output wire [          TAG_W-1:0] m_apply_advance
);

  // PARAMETERS
  // The tag increment (wire bytes times the inverse weight) is exact. The virtual-time
  // advance is wire bytes times the fixed-point system inverse weight, with the
  // fraction bits shifted out two per step, so it rounds down.
  localparam DIGITS = (WIRE_W + 1) / 2;
  localparam DIGIT_BITS = 2 * DIGITS;
  localparam INC_W = WIRE_W + INV_W;
  localparam STEP_W = $clog2(DIGITS + 1);
  localparam ENTRY_W = DEST_INDEX_W + WIRE_W;
  localparam [STEP_W-1:0] STEP_ONE = 1;
  localparam integer LAST_DIGIT = DIGITS - 1;
  localparam [STEP_W-1:0] STEP_LAST = LAST_DIGIT[STEP_W-1:0];
  localparam [1:0] DIGIT_ONE = 2'd1;
  localparam [1:0] DIGIT_TWO = 2'd2;
  localparam [1:0] DIGIT_THREE = 2'd3;

  // PENDING CHARGES
  wire cut_out_valid;
  wire cut_out_ready;
  wire [ENTRY_W-1:0] cut_out;
  wire retx_out_valid;
  wire retx_out_ready;
  wire [ENTRY_W-1:0] retx_out;

  // The queues never fill (the cut queue by construction, the retransmission queue by the
  // rate of frames on the port), so their ready and count outputs are left to the checker.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(CUT_DEPTH)
  ) cut_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_cut_valid),
      .s_ready(),
      .s_data ({s_cut_dest, s_cut_wire}),
      .m_valid(cut_out_valid),
      .m_ready(cut_out_ready),
      .m_data (cut_out),
      .count  ()
  );

  bru_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(RETX_DEPTH)
  ) retx_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_retx_valid),
      .s_ready(),
      .s_data ({s_retx_dest, s_retx_wire}),
      .m_valid(retx_out_valid),
      .m_ready(retx_out_ready),
      .m_data (retx_out),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENGINE STATE
  reg busy_reg;
  reg done_reg;
  reg [STEP_W-1:0] step_reg;
  reg [DEST_INDEX_W-1:0] dest_reg;
  reg new_reg;
  reg [WIRE_W-1:0] wire_reg;
  reg [DIGIT_BITS-1:0] high_digits_reg;  // most significant digit first
  reg [DIGIT_BITS-1:0] low_digits_reg;  // least significant digit first
  reg [INV_W-1:0] inv_reg;
  reg [INV_W+1:0] inv_triple_reg;
  reg [SYSTEM_INV_W-1:0] system_reg;
  reg [SYSTEM_INV_W+1:0] system_triple_reg;
  reg [INC_W-1:0] increment_reg;
  reg [TAG_W-1:0] advance_reg;

  // New-frame charges go first, because they end a cut in flight.
  wire finish = done_reg && m_apply_ready;
  wire engine_free = !busy_reg || finish;
  wire take_cut = engine_free && cut_out_valid;
  wire take_retx = engine_free && !cut_out_valid && retx_out_valid;
  wire load = take_cut || take_retx;
  wire [ENTRY_W-1:0] entry = take_cut ? cut_out : retx_out;
  wire [DEST_INDEX_W-1:0] entry_dest = entry[ENTRY_W-1:WIRE_W];
  wire [WIRE_W-1:0] entry_wire = entry[WIRE_W-1:0];
  wire [INV_W-1:0] entry_inv = s_inv[entry_dest*INV_W+:INV_W];
  wire [DIGIT_BITS-1:0] entry_digits = {{(DIGIT_BITS - WIRE_W) {1'b0}}, entry_wire};

  assign cut_out_ready  = take_cut;
  assign retx_out_ready = take_retx;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (load) begin
      busy_reg <= 1'b1;
      done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (finish) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else if (busy_reg && !done_reg) begin
      step_reg <= step_reg + STEP_ONE;
      done_reg <= step_reg == STEP_LAST;
    end
  end

  // PARTIAL PRODUCTS
  wire [1:0] high_digit = high_digits_reg[DIGIT_BITS-1:DIGIT_BITS-2];
  wire [1:0] low_digit = low_digits_reg[1:0];
  reg [INV_W+1:0] inv_part;
  reg [SYSTEM_INV_W+1:0] system_part;

  always @* begin
    case (high_digit)
      DIGIT_ONE:   inv_part = {2'b00, inv_reg};
      DIGIT_TWO:   inv_part = {1'b0, inv_reg, 1'b0};
      DIGIT_THREE: inv_part = inv_triple_reg;
      default:     inv_part = {(INV_W + 2) {1'b0}};
    endcase
    case (low_digit)
      DIGIT_ONE:   system_part = {2'b00, system_reg};
      DIGIT_TWO:   system_part = {1'b0, system_reg, 1'b0};
      DIGIT_THREE: system_part = system_triple_reg;
      default:     system_part = {(SYSTEM_INV_W + 2) {1'b0}};
    endcase
  end

  // The advance stays below the system inverse weight between steps, so the sum of it
  // and three times that weight fits in TAG_W bits. Its two low bits are the fraction
  // dropped at each step.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG_W-1:0] advance_sum = advance_reg + {{(TAG_W - SYSTEM_INV_W - 2) {1'b0}}, system_part};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (load) begin
      dest_reg          <= entry_dest;
      new_reg           <= take_cut;
      wire_reg          <= entry_wire;
      high_digits_reg   <= entry_digits;
      low_digits_reg    <= entry_digits;
      inv_reg           <= entry_inv;
      inv_triple_reg    <= {2'b00, entry_inv} + {1'b0, entry_inv, 1'b0};
      system_reg        <= s_system_inv;
      system_triple_reg <= s_system_inv_triple;
      increment_reg     <= {INC_W{1'b0}};
      advance_reg       <= {TAG_W{1'b0}};
    end else if (busy_reg && !done_reg) begin
      high_digits_reg <= {high_digits_reg[DIGIT_BITS-3:0], 2'b00};
      low_digits_reg <= {2'b00, low_digits_reg[DIGIT_BITS-1:2]};
      increment_reg <= {increment_reg[INC_W-3:0], 2'b00} + {{(INC_W - INV_W - 2) {1'b0}}, inv_part};
      advance_reg <= {2'b00, advance_sum[TAG_W-1:2]};
    end
  end

  assign m_apply_valid     = done_reg;
  assign m_apply_dest      = dest_reg;
  assign m_apply_new       = new_reg;
  assign m_apply_wire      = wire_reg;
  assign m_apply_increment = increment_reg;
  assign m_apply_advance   = advance_reg;

endmodule
