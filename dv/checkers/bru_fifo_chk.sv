// Handshake and occupancy assertions for bru_fifo.
module bru_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_FULL = DEPTH;

  logic push;
  logic pop;
  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  int unsigned count_expected;
  always_ff @(posedge clk) begin
    count_expected <= int'(count) + (push ? 1 : 0) - (pop ? 1 : 0);
  end

  // RESET STATE
  // clocked keeps the first edge, which has no past, out of the check.
  logic clocked = 1'b0;
  always_ff @(posedge clk) begin
    clocked <= 1'b1;
  end

  reset_empty :
  assert property (@(posedge clk) clocked && $past(rst) |-> count == 0 && !m_valid && !s_ready)
  else $error("bru_fifo_chk: not empty and idle after reset");

  // OCCUPANCY
  count_range :
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_FULL)
  else $error("bru_fifo_chk: count %0d above depth %0d", count, DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (rst) count == COUNT_FULL |-> !s_ready)
  else $error("bru_fifo_chk: s_ready high while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst) count == 0 |-> !m_valid)
  else $error("bru_fifo_chk: m_valid high while empty");

  valid_when_filled :
  assert property (@(posedge clk) disable iff (rst) count != 0 |-> m_valid)
  else $error("bru_fifo_chk: m_valid low while count is %0d", count);

  count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> count == count_expected)
  else $error("bru_fifo_chk: count %0d, expected %0d from push and pop", count, count_expected);

  ready_when_room :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && count != COUNT_FULL |-> s_ready)
  else $error("bru_fifo_chk: s_ready low with count %0d below depth", count);

  // ORDER
  // A queue of the accepted words: every word leaves once, in order and unchanged.
  logic [WIDTH-1:0] accepted[$];
  always_ff @(posedge clk) begin
    if (rst) begin
      accepted.delete();
    end else begin
      if (pop && accepted.size() != 0) void'(accepted.pop_front());
      if (push) accepted.push_back(s_data);
    end
  end

  order_kept :
  assert property (@(posedge clk) disable iff (rst) pop |-> accepted.size() != 0 && m_data == accepted[0])
  else $error("bru_fifo_chk: popped word differs from the oldest accepted word");

  count_matches_words :
  assert property (@(posedge clk) disable iff (rst) int'(count) == accepted.size())
  else $error("bru_fifo_chk: count %0d, %0d words accepted and not popped", count, accepted.size());

  // OUTPUT HOLD
  output_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("bru_fifo_chk: m_valid or m_data changed before m_ready");

endmodule
