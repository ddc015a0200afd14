// One-write one-read RAM built from a grid of 128-word by 64-bit register file macros.
module bru_ram_macro #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_address,
    output wire [        WIDTH-1:0] read_data
);

  // TILE GEOMETRY
  localparam TILE_DEPTH = 128;
  localparam TILE_WIDTH = 64;
  localparam TILE_ADDRESS_W = 7;
  localparam ADDRESS_W = $clog2(DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_ADDRESS_W = TILE_ADDRESS_W + ROW_W;
  localparam PADDED_W = COLUMNS * TILE_WIDTH;

  wire [WIDE_ADDRESS_W-1:0] write_address_wide;
  wire [WIDE_ADDRESS_W-1:0] read_address_wide;
  wire [      PADDED_W-1:0] write_data_wide;
  wire [         ROW_W-1:0] write_row;
  wire [         ROW_W-1:0] read_row;
  wire [      PADDED_W-1:0] row_data           [0:ROWS-1];
  reg  [         ROW_W-1:0] read_row_reg;

  // ADDRESS AND DATA PADDING
  generate
    if (WIDE_ADDRESS_W > ADDRESS_W) begin : g_address_pad
      assign write_address_wide = {{(WIDE_ADDRESS_W - ADDRESS_W) {1'b0}}, write_address};
      assign read_address_wide  = {{(WIDE_ADDRESS_W - ADDRESS_W) {1'b0}}, read_address};
    end else begin : g_address_full
      assign write_address_wide = write_address;
      assign read_address_wide  = read_address;
    end

    if (PADDED_W > WIDTH) begin : g_data_pad
      assign write_data_wide = {{(PADDED_W - WIDTH) {1'b0}}, write_data};
    end else begin : g_data_full
      assign write_data_wide = write_data;
    end
  endgenerate

  assign write_row = write_address_wide[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
  assign read_row  = read_address_wide[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];

  // TILE GRID
  // Only the addressed row is enabled, so the other rows hold their last read word. The macro
  // must return the old word when the address being read is written in the same cycle.
  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeregfile_128x64 tile (
            .rclk     (clk),
            .ren_in   (read_enable && (read_row == row)),
            .raddr_in (read_address_wide[TILE_ADDRESS_W-1:0]),
            .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (write_enable && (write_row == row)),
            .waddr_in (write_address_wide[TILE_ADDRESS_W-1:0]),
            .wdata_in (write_data_wide[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end
  endgenerate

  // READ ROW SELECT
  always @(posedge clk) begin
    if (read_enable) begin
      read_row_reg <= read_row;
    end
  end

  assign read_data = row_data[read_row_reg][WIDTH-1:0];

endmodule
