// Two-way stream broadcast: each word is taken once by both outputs.
module bru_axis_fork #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_a_valid,
    input  wire             m_a_ready,
    output wire [WIDTH-1:0] m_a_data,
    output wire             m_b_valid,
    input  wire             m_b_ready,
    output wire [WIDTH-1:0] m_b_data
);

  // An output that has taken the current word drops its valid until both
  // have taken it, so neither output sees the word twice.
  reg  a_taken_reg;
  reg  b_taken_reg;

  wire a_done = a_taken_reg || m_a_ready;
  wire b_done = b_taken_reg || m_b_ready;

  assign s_ready   = a_done && b_done;
  assign m_a_valid = s_valid && !a_taken_reg;
  assign m_b_valid = s_valid && !b_taken_reg;
  assign m_a_data  = s_data;
  assign m_b_data  = s_data;

  always @(posedge clk) begin
    if (rst || (s_valid && s_ready)) begin
      a_taken_reg <= 1'b0;
      b_taken_reg <= 1'b0;
    end else if (s_valid) begin
      a_taken_reg <= a_done;
      b_taken_reg <= b_done;
    end
  end

endmodule
