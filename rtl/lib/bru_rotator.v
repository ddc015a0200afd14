// Two-stage byte rotator: output byte i is input byte (i + shift) mod BYTES.
module bru_rotator #(
    parameter BYTES = 32
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     s_valid,
    input  wire [      8*BYTES-1:0] s_data,
    input  wire [$clog2(BYTES)-1:0] s_shift,
    output wire                     m_valid,
    output wire [      8*BYTES-1:0] m_data
);

  // PARAMETERS
  // BYTES is a power of two from 4 up. The first stage rotates by the low shift bits and the
  // second by the rest, one two-way byte mux per shift bit.
  localparam BYTE_W = 8;
  localparam DATA_W = BYTE_W * BYTES;
  localparam SHIFT_W = $clog2(BYTES);
  localparam FIRST_BITS = (SHIFT_W + 1) / 2;

  // FIRST STAGE
  genvar level;
  generate
    for (level = 0; level < FIRST_BITS; level = level + 1) begin : first_rotate
      localparam STEP = BYTE_W << level;
      wire [DATA_W-1:0] rotated;
      if (level == 0) begin : from_input
        assign rotated = s_shift[level] ? {s_data[STEP-1:0], s_data[DATA_W-1:STEP]} : s_data;
      end else begin : from_level
        wire [DATA_W-1:0] previous = first_rotate[level-1].rotated;
        assign rotated = s_shift[level] ? {previous[STEP-1:0], previous[DATA_W-1:STEP]} : previous;
      end
    end
  endgenerate

  reg                        first_valid_reg;
  reg [          DATA_W-1:0] first_data_reg;
  reg [SHIFT_W-1:FIRST_BITS] first_shift_reg;

  always @(posedge clk) begin
    if (rst) begin
      first_valid_reg <= 1'b0;
    end else begin
      first_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      first_data_reg  <= first_rotate[FIRST_BITS-1].rotated;
      first_shift_reg <= s_shift[SHIFT_W-1:FIRST_BITS];
    end
  end

  // SECOND STAGE
  generate
    for (level = FIRST_BITS; level < SHIFT_W; level = level + 1) begin : second_rotate
      localparam STEP = BYTE_W << level;
      wire [DATA_W-1:0] rotated;
      if (level == FIRST_BITS) begin : from_register
        assign rotated = first_shift_reg[level] ?
            {first_data_reg[STEP-1:0], first_data_reg[DATA_W-1:STEP]} : first_data_reg;
      end else begin : from_level
        wire [DATA_W-1:0] previous = second_rotate[level-1].rotated;
        assign rotated = first_shift_reg[level] ? {previous[STEP-1:0], previous[DATA_W-1:STEP]} :
            previous;
      end
    end
  endgenerate

  reg              m_valid_reg;
  reg [DATA_W-1:0] m_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= first_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (first_valid_reg) begin
      m_data_reg <= second_rotate[SHIFT_W-1].rotated;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
