// Queue input with a register ahead of the FIFO, so a word is taken in the first cycle after reset.
module bru_pkt_builder_inlet #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  // INPUT REGISTER
  // The FIFO refuses words in the first cycle after reset, so each word waits here one cycle.
  reg              hold_valid_reg;
  reg  [WIDTH-1:0] hold_data_reg;
  wire             fifo_ready;

  wire             push = hold_valid_reg && fifo_ready;
  wire             accept = s_valid && s_ready;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else if (accept) begin
      hold_valid_reg <= 1'b1;
    end else if (push) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      hold_data_reg <= s_data;
    end
  end

  assign s_ready = !rst && (!hold_valid_reg || fifo_ready);

  // QUEUE
  bru_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hold_valid_reg),
      .s_ready(fifo_ready),
      .s_data (hold_data_reg),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Room is given by s_ready.
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
