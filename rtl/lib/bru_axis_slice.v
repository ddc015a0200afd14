// Full-throughput register slice with registered ready and a skid register.
module bru_axis_slice #(
    parameter WIDTH = 32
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

  // REGISTERS
  reg              m_valid_reg;
  reg              m_valid_next;
  reg  [WIDTH-1:0] m_data_reg;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              s_ready_reg;

  wire             accept = s_valid && s_ready_reg;
  wire             output_free = m_ready || !m_valid_reg;
  wire             load_output = output_free && (skid_valid_reg || accept);
  wire             load_skid = accept && !output_free;

  // NEXT STATE
  always @* begin
    m_valid_next = m_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (output_free) begin
      m_valid_next = skid_valid_reg || accept;
      skid_valid_next = 1'b0;
    end else if (accept) begin
      skid_valid_next = 1'b1;
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg <= 1'b0;
    end else begin
      m_valid_reg <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg <= !skid_valid_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (load_output) begin
      m_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (load_skid) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
