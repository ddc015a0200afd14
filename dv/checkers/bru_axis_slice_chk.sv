// Handshake assertions for bru_axis_slice.
module bru_axis_slice_chk #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // RESET STATE
  // clocked keeps the first edge, which has no past, out of the check.
  logic clocked = 1'b0;
  always_ff @(posedge clk) begin
    clocked <= 1'b1;
  end

  reset_idle :
  assert property (@(posedge clk) clocked && $past(rst) |-> !m_valid && !s_ready)
  else $error("bru_axis_slice_chk: valid or ready high after reset");

  // OUTPUT HOLD
  output_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("bru_axis_slice_chk: m_valid or m_data changed before m_ready");

  // INPUT HOLD
  // The rule binds the source; it is checked here so that a broken source is caught at the slice.
  input_hold :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("bru_axis_slice_chk: s_valid or s_data changed before s_ready");

endmodule
