// Node RAM of the timer wheel in banks, each driven by its own gated address and write data.
module bru_timer_wheel_node_ram #(
    parameter WIDTH = 14,
    parameter DEPTH = 16384,
    parameter BANKS = 16
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_address,
    output wire [        WIDTH-1:0] read_data
);

  localparam ADDRESS_W = $clog2(DEPTH);

  generate
    if (BANKS > 1) begin : g_banked
      localparam BANK_W = $clog2(BANKS);
      localparam BANK_DEPTH = DEPTH / BANKS;
      localparam LOCAL_W = ADDRESS_W - BANK_W;

      wire [BANK_W-1:0] write_bank = write_address[ADDRESS_W-1-:BANK_W];
      wire [BANK_W-1:0] read_bank = read_address[ADDRESS_W-1-:BANK_W];
      wire [WIDTH-1:0] bank_data[0:BANKS-1];
      reg [BANK_W-1:0] read_bank_reg;

      // BANKS
      // The address and data of a bank are forced to zero unless the bank is accessed. Each bank
      // then has nets of its own, so no net drives the pins of every macro of the RAM.
      genvar bank;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_write = write_enable && (write_bank == bank);
        wire bank_read = read_enable && (read_bank == bank);

        bru_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(BANK_DEPTH)
        ) ram (
            .clk          (clk),
            .rst          (rst),
            .write_enable (bank_write),
            .write_address(write_address[LOCAL_W-1:0] & {LOCAL_W{bank_write}}),
            .write_data   (write_data & {WIDTH{bank_write}}),
            .read_enable  (bank_read),
            .read_address (read_address[LOCAL_W-1:0] & {LOCAL_W{bank_read}}),
            .read_data    (bank_data[bank])
        );
      end

      // READ BANK SELECT
      always @(posedge clk) begin
        if (read_enable) begin
          read_bank_reg <= read_bank;
        end
      end

      assign read_data = bank_data[read_bank_reg];
    end else begin : g_single
      bru_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (write_enable),
          .write_address(write_address),
          .write_data   (write_data),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (read_data)
      );
    end
  endgenerate

endmodule
