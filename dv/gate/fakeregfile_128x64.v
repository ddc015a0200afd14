// Simulation model of the ASAP7 fakeregfile_128x64 macro with the pins of its Liberty view.
`timescale 1ns / 1ps
module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam WORDS = 128;
  localparam BITS = 64;
  localparam ADDRESS_W = 7;

  input wire rclk;
  input wire ren_in;
  input wire [ADDRESS_W-1:0] raddr_in;
  output reg [BITS-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDRESS_W-1:0] waddr_in;
  input wire [BITS-1:0] wdata_in;
  input wire [BITS-1:0] wmask_in;

  reg [BITS-1:0] memory[0:WORDS-1];

  // READ PORT
  // The output changes only on an enabled read, so a row that is not read keeps its last word.
  // Both ports update with nonblocking assignments, so a read of the word being written returns
  // the old word, as the RAM wrapper expects. An unknown enable makes the output unknown.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= memory[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {BITS{1'bx}};
    end
  end

  // WRITE PORT
  // A set mask bit writes its data bit. An unknown enable or address leaves the words unknown.
  integer word;
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        memory[word] <= {BITS{1'bx}};
      end
    end
  end

endmodule
