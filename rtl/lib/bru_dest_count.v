// Per-destination up/down counters of event pulses with a registered non-zero flag.
module bru_dest_count #(
    parameter NUM_DESTS  = 32,
    parameter DEST_W     = 5,
    parameter COUNT_W    = 6,
    parameter INCREMENTS = 1
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [       INCREMENTS-1:0] s_increment_valid,
    input  wire [INCREMENTS*DEST_W-1:0] s_increment_dest,
    input  wire                         s_decrement_valid,
    input  wire [           DEST_W-1:0] s_decrement_dest,
    output reg  [        NUM_DESTS-1:0] m_nonzero
);

  // PARAMETERS
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // COUNTERS
  // A pulse whose destination is NUM_DESTS or above changes no counter.
  reg [NUM_DESTS*COUNT_W-1:0] count_reg;
  reg [NUM_DESTS*COUNT_W-1:0] count_next;
  reg [NUM_DESTS-1:0] nonzero_next;
  reg [COUNT_W-1:0] step;
  integer dest;
  integer source;

  always @* begin
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin
      step = COUNT_ZERO;
      for (source = 0; source < INCREMENTS; source = source + 1) begin
        if (s_increment_valid[source] &&
            s_increment_dest[source*DEST_W+:DEST_W] == dest[DEST_W-1:0]) begin
          step = step + COUNT_ONE;
        end
      end
      if (s_decrement_valid && s_decrement_dest == dest[DEST_W-1:0]) begin
        step = step - COUNT_ONE;
      end
      count_next[dest*COUNT_W+:COUNT_W] = count_reg[dest*COUNT_W+:COUNT_W] + step;
      nonzero_next[dest] = count_next[dest*COUNT_W+:COUNT_W] != COUNT_ZERO;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {(NUM_DESTS * COUNT_W) {1'b0}};
      m_nonzero <= {NUM_DESTS{1'b0}};
    end else begin
      count_reg <= count_next;
      m_nonzero <= nonzero_next;
    end
  end

endmodule
