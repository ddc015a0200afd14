// Range and flag assertions for bru_dest_count.
module bru_dest_count_chk #(
    parameter NUM_DESTS  = 32,
    parameter DEST_W     = 5,
    parameter COUNT_W    = 6,
    parameter INCREMENTS = 1
) (
    input logic                         clk,
    input logic                         rst,
    input logic [       INCREMENTS-1:0] s_increment_valid,
    input logic [INCREMENTS*DEST_W-1:0] s_increment_dest,
    input logic                         s_decrement_valid,
    input logic [           DEST_W-1:0] s_decrement_dest,
    input logic [NUM_DESTS*COUNT_W-1:0] count,
    input logic [        NUM_DESTS-1:0] m_nonzero
);

  localparam int COUNT_MAX = (1 << COUNT_W) - 1;

  // NEXT COUNTS IN FULL RANGE
  logic [NUM_DESTS-1:0] wraps;
  logic [NUM_DESTS-1:0] held;

  always_comb begin
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      int total;
      total = int'(count[dest*COUNT_W+:COUNT_W]);
      for (int source = 0; source < INCREMENTS; source++) begin
        if (s_increment_valid[source] && int'(s_increment_dest[source*DEST_W+:DEST_W]) == dest) begin
          total++;
        end
      end
      if (s_decrement_valid && int'(s_decrement_dest) == dest) total--;
      wraps[dest] = total < 0 || total > COUNT_MAX;
      held[dest]  = count[dest*COUNT_W+:COUNT_W] != '0;
    end
  end

  // A decrement of an empty count or an increment of a full one is a caller's error.
  count_in_range :
  assert property (@(posedge clk) disable iff (rst) wraps == '0)
  else $error("bru_dest_count_chk: count leaves 0 to %0d, destinations %b", COUNT_MAX, wraps);

  flag_follows_count :
  assert property (@(posedge clk) disable iff (rst) m_nonzero == held)
  else $error("bru_dest_count_chk: non-zero flags %b for counts held at %b", m_nonzero, held);

endmodule
