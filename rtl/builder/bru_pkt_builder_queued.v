// Count of frames per destination between descriptor and departure in one builder.
module bru_pkt_builder_queued #(
    parameter NUM_DESTS    = 32,
    parameter QUEUE_FRAMES = 32
) (
    clk,
    rst,
    s_new_valid,
    s_new_dest,
    s_retx_valid,
    s_retx_dest,
    s_done_valid,
    s_done_dest,
    m_dest_queued
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  // The new-frame queue, its input register, the retransmission taken into the header and
  // the frame in progress bound the count.
  localparam COUNT_W = $clog2(QUEUE_FRAMES + 4) + 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  input wire clk;
  input wire rst;
  input wire s_new_valid;
  input wire [BRU_DEST_W-1:0] s_new_dest;
  input wire s_retx_valid;
  input wire [BRU_DEST_W-1:0] s_retx_dest;
  input wire s_done_valid;
  input wire [BRU_DEST_W-1:0] s_done_dest;
  output reg [NUM_DESTS-1:0] m_dest_queued;

  // COUNTERS
  reg [NUM_DESTS*COUNT_W-1:0] count_reg;
  reg [NUM_DESTS*COUNT_W-1:0] count_next;
  reg [NUM_DESTS-1:0] queued_next;
  integer dest;

  always @* begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      count_next[dest*COUNT_W+:COUNT_W] = count_reg[dest*COUNT_W+:COUNT_W] +
          ((s_new_valid && s_new_dest == dest[BRU_DEST_W-1:0]) ? COUNT_ONE : COUNT_ZERO) +
          ((s_retx_valid && s_retx_dest == dest[BRU_DEST_W-1:0]) ? COUNT_ONE : COUNT_ZERO) -
          ((s_done_valid && s_done_dest == dest[BRU_DEST_W-1:0]) ? COUNT_ONE : COUNT_ZERO);
      queued_next[dest] = count_next[dest*COUNT_W+:COUNT_W] != COUNT_ZERO;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg     <= {(NUM_DESTS * COUNT_W) {1'b0}};
      m_dest_queued <= {NUM_DESTS{1'b0}};
    end else begin
      count_reg     <= count_next;
      m_dest_queued <= queued_next;
    end
  end

endmodule
