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

  input wire clk;
  input wire rst;
  input wire s_new_valid;
  input wire [BRU_DEST_W-1:0] s_new_dest;
  input wire s_retx_valid;
  input wire [BRU_DEST_W-1:0] s_retx_dest;
  input wire s_done_valid;
  input wire [BRU_DEST_W-1:0] s_done_dest;
  output wire [NUM_DESTS-1:0] m_dest_queued;

  // COUNTERS
  wire [1:0] increment_valid = {s_retx_valid, s_new_valid};
  wire [2*BRU_DEST_W-1:0] increment_dest = {s_retx_dest, s_new_dest};

  bru_dest_count #(
      .NUM_DESTS (NUM_DESTS),
      .DEST_W    (BRU_DEST_W),
      .COUNT_W   (COUNT_W),
      .INCREMENTS(2)
  ) count (
      .clk              (clk),
      .rst              (rst),
      .s_increment_valid(increment_valid),
      .s_increment_dest (increment_dest),
      .s_decrement_valid(s_done_valid),
      .s_decrement_dest (s_done_dest),
      .m_nonzero        (m_dest_queued)
  );

endmodule
