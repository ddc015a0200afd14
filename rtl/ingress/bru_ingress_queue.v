// Per-stream queues of closed events, with each stream's head event held in flops.
module bru_ingress_queue #(
    parameter PAGES = 272  // staging pages and one spare page per stream
) (
    clk,
    rst,
    close_valid,
    close_stream,
    close_length,
    close_dest,
    close_payload_size,
    close_trunc,
    close_error,
    pop_valid,
    pop_stream,
    closed_count,
    queue_room,
    head_valid,
    head_load,
    head_length,
    head_dest,
    head_payload_size,
    head_trunc,
    head_error
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam PAGE_W = $clog2(PAGES);
  localparam LEN_W = PAGE_W + 9;
  localparam DESC_DEPTH = 64;  // queued events per stream behind the head
  localparam DESC_INDEX_W = 6;
  localparam DESC_COUNT_W = 7;
  localparam DESC_W = LEN_W + BRU_DEST_W + BRU_LEN_W + 2;
  localparam RAM_DEPTH = STREAMS * DESC_DEPTH;

  localparam [DESC_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [DESC_COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [DESC_COUNT_W-1:0] COUNT_ROOM = DESC_DEPTH;
  localparam [DESC_INDEX_W-1:0] INDEX_ONE = 1;

  input wire clk;
  input wire rst;
  input wire close_valid;
  input wire [STREAM_W-1:0] close_stream;
  input wire [LEN_W-1:0] close_length;
  input wire [BRU_DEST_W-1:0] close_dest;
  input wire [BRU_LEN_W-1:0] close_payload_size;
  input wire close_trunc;
  input wire close_error;
  input wire pop_valid;  // last fragment of the head event cut
  input wire [STREAM_W-1:0] pop_stream;
  output wire [STREAMS*DESC_COUNT_W-1:0] closed_count;
  output wire [STREAMS-1:0] queue_room;
  output wire [STREAMS-1:0] head_valid;
  output wire [STREAMS-1:0] head_load;  // head flops take a queued event
  output wire [STREAMS*LEN_W-1:0] head_length;
  output wire [STREAMS*BRU_DEST_W-1:0] head_dest;
  output wire [STREAMS*BRU_LEN_W-1:0] head_payload_size;
  output wire [STREAMS-1:0] head_trunc;
  output wire [STREAMS-1:0] head_error;

  // STATE
  reg [STREAMS-1:0] head_valid_reg;
  reg [STREAMS-1:0] refill_reg;  // queued event on its way to the head flops
  reg [STREAMS*DESC_COUNT_W-1:0] closed_reg;  // head, refill and queued events
  reg [STREAMS*DESC_COUNT_W-1:0] queued_reg;  // events in the RAM
  reg [STREAMS*DESC_INDEX_W-1:0] read_index_reg;
  reg [STREAMS*DESC_INDEX_W-1:0] write_index_reg;
  reg refill_valid_reg;
  reg [STREAM_W-1:0] refill_stream_reg;
  reg [STREAMS*LEN_W-1:0] head_length_reg;
  reg [STREAMS*BRU_DEST_W-1:0] head_dest_reg;
  reg [STREAMS*BRU_LEN_W-1:0] head_size_reg;
  reg [STREAMS-1:0] head_trunc_reg;
  reg [STREAMS-1:0] head_error_reg;

  // CLOSE PLACEMENT
  // A closed event goes straight to the head flops only when nothing older is queued,
  // being refilled or left in the head after this cycle's pop.
  wire [DESC_COUNT_W-1:0] close_queued = queued_reg[close_stream*DESC_COUNT_W+:DESC_COUNT_W];
  wire pop_hits_close = pop_valid && pop_stream == close_stream;
  wire close_head_kept = head_valid_reg[close_stream] && !pop_hits_close;
  wire close_direct = close_valid && close_queued == COUNT_ZERO && !refill_reg[close_stream] &&
      !close_head_kept;
  wire close_to_ram = close_valid && !close_direct;
  wire refill_start = pop_valid && queued_reg[pop_stream*DESC_COUNT_W+:DESC_COUNT_W] != COUNT_ZERO;

  wire [DESC_W-1:0] close_desc = {
    close_length, close_dest, close_payload_size, close_trunc, close_error
  };
  wire [DESC_W-1:0] refill_desc;

  bru_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(RAM_DEPTH)
  ) desc_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (close_to_ram),
      .write_address({close_stream, write_index_reg[close_stream*DESC_INDEX_W+:DESC_INDEX_W]}),
      .write_data   (close_desc),
      .read_enable  (refill_start),
      .read_address ({pop_stream, read_index_reg[pop_stream*DESC_INDEX_W+:DESC_INDEX_W]}),
      .read_data    (refill_desc)
  );

  wire [LEN_W-1:0] refill_length;
  wire [BRU_DEST_W-1:0] refill_dest;
  wire [BRU_LEN_W-1:0] refill_size;
  wire refill_trunc;
  wire refill_error;

  assign {refill_length, refill_dest, refill_size, refill_trunc, refill_error} = refill_desc;

  // NEXT STATE
  reg [STREAMS-1:0] close_hit;
  reg [STREAMS-1:0] pop_hit;
  reg [STREAMS-1:0] load_hit;
  integer stream;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      close_hit[stream] = close_valid && close_stream == stream[STREAM_W-1:0];
      pop_hit[stream]   = pop_valid && pop_stream == stream[STREAM_W-1:0];
      load_hit[stream]  = refill_valid_reg && refill_stream_reg == stream[STREAM_W-1:0];
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= {STREAMS{1'b0}};
      refill_reg <= {STREAMS{1'b0}};
      closed_reg <= {(STREAMS * DESC_COUNT_W) {1'b0}};
      queued_reg <= {(STREAMS * DESC_COUNT_W) {1'b0}};
      read_index_reg <= {(STREAMS * DESC_INDEX_W) {1'b0}};
      write_index_reg <= {(STREAMS * DESC_INDEX_W) {1'b0}};
      refill_valid_reg <= 1'b0;
    end else begin
      refill_valid_reg <= refill_start;
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if (close_hit[stream] && !pop_hit[stream]) begin
          closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] + COUNT_ONE;
        end else if (pop_hit[stream] && !close_hit[stream]) begin
          closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] - COUNT_ONE;
        end
        if (close_hit[stream] && close_to_ram && !(pop_hit[stream] && refill_start)) begin
          queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] + COUNT_ONE;
        end else if (pop_hit[stream] && refill_start && !(close_hit[stream] && close_to_ram)) begin
          queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] - COUNT_ONE;
        end
        if (close_hit[stream] && close_to_ram) begin
          write_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] <=
              write_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] + INDEX_ONE;
        end
        if (pop_hit[stream] && refill_start) begin
          read_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] <=
              read_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] + INDEX_ONE;
        end
        if ((close_hit[stream] && close_direct) || load_hit[stream]) begin
          head_valid_reg[stream] <= 1'b1;
        end else if (pop_hit[stream]) begin
          head_valid_reg[stream] <= 1'b0;
        end
        if (pop_hit[stream] && refill_start) begin
          refill_reg[stream] <= 1'b1;
        end else if (load_hit[stream]) begin
          refill_reg[stream] <= 1'b0;
        end
      end
    end
  end

  // HEAD DATA
  always @(posedge clk) begin
    if (refill_start) begin
      refill_stream_reg <= pop_stream;
    end
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      if (close_hit[stream] && close_direct) begin
        head_length_reg[stream*LEN_W+:LEN_W] <= close_length;
        head_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] <= close_dest;
        head_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= close_payload_size;
        head_trunc_reg[stream] <= close_trunc;
        head_error_reg[stream] <= close_error;
      end else if (load_hit[stream]) begin
        head_length_reg[stream*LEN_W+:LEN_W] <= refill_length;
        head_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] <= refill_dest;
        head_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= refill_size;
        head_trunc_reg[stream] <= refill_trunc;
        head_error_reg[stream] <= refill_error;
      end
    end
  end

  // OUTPUTS
  genvar lane;
  generate
    for (lane = 0; lane < STREAMS; lane = lane + 1) begin : room
      assign queue_room[lane] = closed_reg[lane*DESC_COUNT_W+:DESC_COUNT_W] <= COUNT_ROOM;
    end
  endgenerate

  assign closed_count = closed_reg;
  assign head_valid = head_valid_reg;
  assign head_load = load_hit;
  assign head_length = head_length_reg;
  assign head_dest = head_dest_reg;
  assign head_payload_size = head_size_reg;
  assign head_trunc = head_trunc_reg;
  assign head_error = head_error_reg;

endmodule
