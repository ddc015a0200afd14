// Grant history of a port: the last 63 committed frames and the bytes of each destination in them.
module bru_egress_sched_history #(
    parameter NUM_DESTS = 32,
    parameter DEST_INDEX_W = 5,
    parameter WIRE_W = 14,
    parameter SUM_W = 20,
    parameter RUN_W = 32
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_enter_valid,
    input  wire [   DEST_INDEX_W-1:0] s_enter_dest,
    input  wire [         WIRE_W-1:0] s_enter_wire,
    output wire [NUM_DESTS*SUM_W-1:0] m_bytes,
    output wire [          SUM_W-1:0] m_total,
    output wire [          RUN_W-1:0] m_run,
    output wire [NUM_DESTS*RUN_W-1:0] m_last
);

  // PARAMETERS
  // The ring has one free entry, so the entry that leaves is read in the cycle its
  // successor is written.
  localparam ENTRIES = 64;
  localparam HELD = ENTRIES - 1;
  localparam POINTER_W = 6;
  localparam COUNT_W = 6;
  localparam [POINTER_W-1:0] POINTER_ONE = 1;
  localparam [POINTER_W-1:0] POINTER_TWO = 2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_HELD = HELD[COUNT_W-1:0];
  localparam [SUM_W-1:0] SUM_ZERO = 0;

  // RING
  reg [DEST_INDEX_W-1:0] dest_ring[0:ENTRIES-1];
  reg [WIRE_W-1:0] wire_ring[0:ENTRIES-1];
  reg [POINTER_W-1:0] write_reg;
  reg [COUNT_W-1:0] count_reg;

  reg [DEST_INDEX_W-1:0] leave_dest_reg;
  reg [WIRE_W-1:0] leave_bytes_reg;

  wire leave = s_enter_valid && count_reg == COUNT_HELD;
  wire [SUM_W-1:0] leave_wire = leave ? {{(SUM_W - WIRE_W) {1'b0}}, leave_bytes_reg} : SUM_ZERO;
  wire [SUM_W-1:0] enter_wire = {{(SUM_W - WIRE_W) {1'b0}}, s_enter_wire};

  always @(posedge clk) begin
    if (rst) begin
      write_reg <= {POINTER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else if (s_enter_valid) begin
      write_reg <= write_reg + POINTER_ONE;
      if (!leave) begin
        count_reg <= count_reg + COUNT_ONE;
      end
    end
  end

  // Entries beyond the count are never read, so the ring itself needs no reset.
  always @(posedge clk) begin
    if (s_enter_valid) begin
      dest_ring[write_reg] <= s_enter_dest;
      wire_ring[write_reg] <= s_enter_wire;
    end
  end

  // OLDEST ENTRY
  // The oldest entry is read a cycle ahead, because the pointer fans out to every ring word
  // and the sums leave no time for that read. An enter moves it on by one. The entry read
  // is never the one written in the same cycle.
  wire [POINTER_W-1:0] next_oldest = write_reg + (s_enter_valid ? POINTER_TWO : POINTER_ONE);

  always @(posedge clk) begin
    leave_dest_reg  <= dest_ring[next_oldest];
    leave_bytes_reg <= wire_ring[next_oldest];
  end

  // SUMS
  // The entering and the leaving frame are taken in one update. The run total counts every
  // frame of the port and wraps, and each destination keeps its value after the
  // destination's last frame, so the difference is what the port sent since then.
  reg [SUM_W-1:0] total_reg;
  reg [RUN_W-1:0] run_reg;

  wire [RUN_W-1:0] run_next = run_reg + {{(RUN_W - WIRE_W) {1'b0}}, s_enter_wire};

  always @(posedge clk) begin
    if (rst) begin
      total_reg <= SUM_ZERO;
      run_reg   <= {RUN_W{1'b0}};
    end else if (s_enter_valid) begin
      total_reg <= total_reg + enter_wire - leave_wire;
      run_reg   <= run_next;
    end
  end

  genvar dest;
  generate
    for (dest = 0; dest < NUM_DESTS; dest = dest + 1) begin : sum
      localparam [DEST_INDEX_W-1:0] INDEX = dest;

      reg [SUM_W-1:0] bytes_reg;
      reg [RUN_W-1:0] last_reg;

      wire [SUM_W-1:0] added = (s_enter_dest == INDEX) ? enter_wire : SUM_ZERO;
      wire [SUM_W-1:0] removed = (leave_dest_reg == INDEX) ? leave_wire : SUM_ZERO;

      always @(posedge clk) begin
        if (rst) begin
          bytes_reg <= SUM_ZERO;
        end else if (s_enter_valid) begin
          bytes_reg <= bytes_reg + added - removed;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          last_reg <= {RUN_W{1'b0}};
        end else if (s_enter_valid && s_enter_dest == INDEX) begin
          last_reg <= run_next;
        end
      end

      assign m_bytes[dest*SUM_W+:SUM_W] = bytes_reg;
      assign m_last[dest*RUN_W+:RUN_W] = last_reg;
    end
  endgenerate

  assign m_total = total_reg;
  assign m_run = run_reg;

endmodule
