// One-write one-read RAM with registered read data that returns old data on a same-address write.
module bru_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter FORCE_MACRO = 0  // macros also below the flip-flop limit
) (
    input  wire                     clk,
    // Reset is kept for a uniform library port list; the array has no control state.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_address,
    output wire [        WIDTH-1:0] read_data
);

  // STORAGE
  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] read_data_reg;

  // MACRO SELECT
  localparam MACRO_MIN_BITS = 4096;
`ifdef BRU_ASAP7_MACROS
  localparam MACROS_PRESENT = 1;
`else
  localparam MACROS_PRESENT = 0;
`endif
  localparam USE_MACRO = MACROS_PRESENT != 0 &&
      (FORCE_MACRO != 0 || WIDTH * DEPTH > MACRO_MIN_BITS);

  generate
    if (USE_MACRO) begin : g_macro
      bru_ram_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) macro (
          .clk          (clk),
          .write_enable (write_enable),
          .write_address(write_address),
          .write_data   (write_data),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (read_data)
      );
    end else begin : g_array
      // Both ports use nonblocking updates, so a read of the address being written sees the old word.
      always @(posedge clk) begin
        if (write_enable) begin
          memory[write_address] <= write_data;
        end
        if (read_enable) begin
          read_data_reg <= memory[read_address];
        end
      end

      assign read_data = read_data_reg;
    end
  endgenerate

endmodule
