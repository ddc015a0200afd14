// Retransmit share token bucket of one port.
module bru_pkt_builder_share (
    clk,
    rst,
    cfg_port_retx_share,
    cfg_port_rate_25g,
    s_time_lsb,
    s_charge_valid,
    s_charge_length,
    m_credit
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The bucket counts 1/256 byte, so one microsecond adds share times the port rate in bytes
  // per microsecond (3,125 at 25 Gb/s, 1,250 at 10 Gb/s). A frame costs its wire bytes shifted
  // by eight.
  localparam SHARE_W = 8;
  localparam FILL_W = 20;
  localparam BUCKET_W = 24;
  localparam FRACTION_W = 8;
  localparam WIRE_W = BRU_LEN_W;
  localparam [WIRE_W-1:0] WIRE_OVERHEAD = BRU_WIRE_OVERHEAD;
  localparam [BUCKET_W-1:0] BUCKET_CAP = (BRU_MAX_PAYLOAD + BRU_WIRE_OVERHEAD) << FRACTION_W;
  localparam [BUCKET_W-1:0] BUCKET_ZERO = 0;

  input wire clk;
  input wire rst;
  input wire [SHARE_W-1:0] cfg_port_retx_share;
  input wire cfg_port_rate_25g;
  input wire s_time_lsb;  // bit 0 of the microsecond time
  input wire s_charge_valid;
  input wire [BRU_LEN_W-1:0] s_charge_length;
  output wire m_credit;

  // FILL PER MICROSECOND
  // 3,125 is 2^11 + 2^10 + 2^5 + 2^4 + 2^2 + 1 and 1,250 is 2^10 + 2^7 + 2^6 + 2^5 + 2^1, one
  // add per stage over three stages. The share is a level, so the delay does not matter.
  wire [FILL_W-1:0] share_wide = {{(FILL_W - SHARE_W) {1'b0}}, cfg_port_retx_share};
  reg  [FILL_W-1:0] term_high_reg;
  reg  [FILL_W-1:0] term_middle_reg;
  reg  [FILL_W-1:0] term_low_reg;
  reg  [FILL_W-1:0] partial_reg;
  reg  [FILL_W-1:0] term_late_reg;
  reg  [FILL_W-1:0] fill_reg;

  always @(posedge clk) begin
    if (cfg_port_rate_25g) begin
      term_high_reg   <= (share_wide << 11) + (share_wide << 10);
      term_middle_reg <= (share_wide << 5) + (share_wide << 4);
      term_low_reg    <= (share_wide << 2) + share_wide;
    end else begin
      term_high_reg   <= (share_wide << 10) + (share_wide << 7);
      term_middle_reg <= (share_wide << 6) + (share_wide << 5);
      term_low_reg    <= share_wide << 1;
    end
    partial_reg   <= term_high_reg + term_middle_reg;
    term_late_reg <= term_low_reg;
    fill_reg      <= partial_reg + term_late_reg;
  end

  // MICROSECOND TICK
  reg time_lsb_reg;
  reg tick_pending_reg;

  wire tick = s_time_lsb != time_lsb_reg;

  // CHARGE
  reg charge_valid_reg;
  reg [WIRE_W-1:0] charge_length_reg;
  reg charge_pending_reg;
  reg [BUCKET_W-1:0] cost_reg;
  wire [WIRE_W-1:0] wire_bytes = charge_length_reg + WIRE_OVERHEAD;

  always @(posedge clk) begin
    if (s_charge_valid) begin
      charge_length_reg <= s_charge_length;
    end
    if (charge_valid_reg) begin
      cost_reg <= {{(BUCKET_W - WIRE_W - FRACTION_W) {1'b0}}, wire_bytes, {FRACTION_W{1'b0}}};
    end
  end

  // BUCKET
  // A charge goes first and a pending tick waits a cycle. A fill may take the level past the
  // cap for one cycle, where the next idle cycle clamps it, so no cycle holds an add and a
  // compare in series.
  reg  [BUCKET_W-1:0] bucket_reg;
  wire                over_cap = !bucket_reg[BUCKET_W-1] && bucket_reg > BUCKET_CAP;
  wire [BUCKET_W-1:0] fill_wide = {{(BUCKET_W - FILL_W) {1'b0}}, fill_reg};

  always @(posedge clk) begin
    if (rst) begin
      time_lsb_reg       <= 1'b0;
      tick_pending_reg   <= 1'b0;
      charge_valid_reg   <= 1'b0;
      charge_pending_reg <= 1'b0;
      bucket_reg         <= BUCKET_ZERO;
    end else begin
      time_lsb_reg     <= s_time_lsb;
      charge_valid_reg <= s_charge_valid;
      if (charge_valid_reg) begin
        charge_pending_reg <= 1'b1;
      end else if (charge_pending_reg) begin
        charge_pending_reg <= 1'b0;
      end
      if (tick) begin
        tick_pending_reg <= 1'b1;
      end else if (!charge_pending_reg) begin
        tick_pending_reg <= 1'b0;
      end
      if (charge_pending_reg) begin
        bucket_reg <= bucket_reg - cost_reg;
      end else if (tick_pending_reg) begin
        bucket_reg <= bucket_reg + fill_wide;
      end else if (over_cap) begin
        bucket_reg <= BUCKET_CAP;
      end
    end
  end

  assign m_credit = !bucket_reg[BUCKET_W-1] && bucket_reg != BUCKET_ZERO;

endmodule
