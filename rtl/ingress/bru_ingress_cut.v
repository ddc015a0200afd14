// Frame-ready test, cut acceptance and fragment descriptors of one link.
module bru_ingress_cut #(
    parameter PAGES = 272  // staging pages and one spare page per stream
) (
    clk,
    rst,
    closed_count,
    head_valid,
    head_load,
    head_length,
    head_dest,
    head_payload_size,
    head_trunc,
    head_error,
    open_flags,
    open_length,
    open_payload_size,
    open_dest,
    stream_dest,
    s_cut_valid,
    s_cut_ready,
    s_cut_stream,
    walk_room,
    m_stream_ready,
    m_stream_dest,
    m_dest_ready,
    m_frag_valid,
    m_frag_length,
    m_frag_first,
    m_frag_last,
    m_frag_trunc,
    m_frag_error,
    m_frag_shift,
    pop_valid,
    pop_stream,
    walk_valid,
    walk_stream,
    walk_rows,
    walk_end
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam DESTS = 32;
  localparam PAGE_W = $clog2(PAGES);
  localparam LEN_W = PAGE_W + 9;
  localparam DESC_COUNT_W = 7;
  localparam SHIFT_W = 3;
  localparam SPAN_W = BRU_LEN_W + 1;  // shift plus length
  localparam ROWS_W = SPAN_W - BRU_DATA_BYTES_LOG2;  // 256-bit words of a fragment
  localparam END_W = 3;  // 64-bit words of the last row taken by the cut, 0 to 4
  localparam STALE_W = 2;

  localparam [DESC_COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [STALE_W-1:0] STALE_ONE = 1;
  localparam [STALE_W-1:0] STALE_ZERO = 0;
  // Ready waits for the recomputation to pass the length and ready stages.
  localparam [STALE_W-1:0] STALE_START = 2;
  localparam [SPAN_W-1:0] ROUND_ROW = BRU_DATA_BYTES - 1;
  localparam [SPAN_W-1:0] ROUND_WORD = BRU_LINK_BYTES - 1;
  localparam [5:0] ROW_BYTES = BRU_DATA_BYTES;

  input wire clk;
  input wire rst;
  input wire [STREAMS*DESC_COUNT_W-1:0] closed_count;
  input wire [STREAMS-1:0] head_valid;
  input wire [STREAMS-1:0] head_load;
  input wire [STREAMS*LEN_W-1:0] head_length;
  input wire [STREAMS*BRU_DEST_W-1:0] head_dest;
  input wire [STREAMS*BRU_LEN_W-1:0] head_payload_size;
  input wire [STREAMS-1:0] head_trunc;
  input wire [STREAMS-1:0] head_error;
  input wire [STREAMS-1:0] open_flags;
  input wire [STREAMS*LEN_W-1:0] open_length;
  input wire [STREAMS*BRU_LEN_W-1:0] open_payload_size;
  input wire [STREAMS*BRU_DEST_W-1:0] open_dest;
  input wire [STREAMS*BRU_DEST_W-1:0] stream_dest;
  input wire s_cut_valid;
  output wire s_cut_ready;
  input wire [STREAM_W-1:0] s_cut_stream;
  input wire walk_room;
  output wire [STREAMS-1:0] m_stream_ready;
  output wire [STREAMS*BRU_DEST_W-1:0] m_stream_dest;
  output wire [DESTS-1:0] m_dest_ready;
  output wire m_frag_valid;
  output wire [BRU_LEN_W-1:0] m_frag_length;
  output wire m_frag_first;
  output wire m_frag_last;
  output wire m_frag_trunc;
  output wire m_frag_error;
  output wire [SHIFT_W-1:0] m_frag_shift;
  output wire pop_valid;
  output wire [STREAM_W-1:0] pop_stream;
  output wire walk_valid;
  output wire [STREAM_W-1:0] walk_stream;
  output wire [ROWS_W-1:0] walk_rows;
  output wire [END_W-1:0] walk_end;

  // CUT STATE
  reg [STREAMS*LEN_W-1:0] cut_reg;  // bytes of the head event already cut
  reg [STREAMS*SHIFT_W-1:0] shift_reg;
  reg [STREAMS-1:0] first_reg;
  reg [STREAMS*STALE_W-1:0] stale_reg;

  // REMAINING BYTES
  reg [STREAMS-1:0] remaining_valid_reg;
  reg [STREAMS-1:0] remaining_complete_reg;
  reg [STREAMS*LEN_W-1:0] remaining_bytes_reg;
  reg [STREAMS*BRU_LEN_W-1:0] remaining_size_reg;

  // FRAGMENT LENGTH
  reg [STREAMS-1:0] size_ready_reg;
  reg [STREAMS-1:0] size_last_reg;
  reg [STREAMS*BRU_LEN_W-1:0] size_length_reg;
  reg [STREAMS*BRU_DEST_W-1:0] size_dest_reg;

  // FRAGMENT
  reg [STREAMS-1:0] ready_reg;
  reg [STREAMS*BRU_DEST_W-1:0] dest_reg;
  reg [DESTS-1:0] dest_ready_reg;
  reg [STREAMS*BRU_LEN_W-1:0] frag_length_reg;
  reg [STREAMS-1:0] frag_first_reg;
  reg [STREAMS-1:0] frag_last_reg;
  reg [STREAMS-1:0] frag_trunc_reg;
  reg [STREAMS-1:0] frag_error_reg;
  reg [STREAMS*SHIFT_W-1:0] frag_shift_reg;
  reg [STREAMS*ROWS_W-1:0] frag_rows_reg;
  reg [STREAMS*END_W-1:0] frag_end_reg;
  reg [STREAMS-1:0] frag_emit_reg;
  reg [STREAMS*LEN_W-1:0] frag_next_cut_reg;
  reg [STREAMS*SHIFT_W-1:0] frag_next_shift_reg;

  // ACCEPT
  wire [STREAM_W-1:0] pick = s_cut_stream;
  wire cut_ready = !rst && ready_reg[pick] && walk_room;
  wire accept = s_cut_valid && cut_ready;
  wire pick_last = frag_last_reg[pick];

  reg [STREAMS-1:0] clear_now;
  integer stream;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      clear_now[stream] = (accept && pick == stream[STREAM_W-1:0]) || head_load[stream];
    end
  end

  // REMAINING BYTES STAGE
  // The head is a closed event whenever one is queued, and otherwise the open event.
  always @(posedge clk) begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      if (closed_count[stream*DESC_COUNT_W+:DESC_COUNT_W] != COUNT_ZERO) begin
        remaining_valid_reg[stream] <= head_valid[stream];
        remaining_complete_reg[stream] <= 1'b1;
        remaining_bytes_reg[stream*LEN_W+:LEN_W] <= head_length[stream*LEN_W+:LEN_W] -
            cut_reg[stream*LEN_W+:LEN_W];
        remaining_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= head_payload_size[stream*BRU_LEN_W+:BRU_LEN_W];
      end else begin
        remaining_valid_reg[stream] <= open_flags[stream];
        remaining_complete_reg[stream] <= 1'b0;
        remaining_bytes_reg[stream*LEN_W+:LEN_W] <= open_length[stream*LEN_W+:LEN_W] -
            cut_reg[stream*LEN_W+:LEN_W];
        remaining_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= open_payload_size[stream*BRU_LEN_W+:BRU_LEN_W];
      end
    end
  end

  // FRAGMENT LENGTH STAGE
  reg [LEN_W-1:0] remaining_bytes;
  reg [LEN_W-1:0] remaining_size;
  reg [STREAMS-1:0] size_last_next;
  reg [STREAMS-1:0] size_ready_next;
  reg [STREAMS*BRU_LEN_W-1:0] size_length_next;
  reg [STREAMS*BRU_DEST_W-1:0] size_dest_next;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      remaining_bytes = remaining_bytes_reg[stream*LEN_W+:LEN_W];
      remaining_size = {
        {(LEN_W - BRU_LEN_W) {1'b0}}, remaining_size_reg[stream*BRU_LEN_W+:BRU_LEN_W]
      };
      size_last_next[stream] = remaining_complete_reg[stream] && remaining_bytes <= remaining_size;
      size_ready_next[stream] = remaining_valid_reg[stream] &&
          (remaining_complete_reg[stream] || remaining_bytes > remaining_size);
      size_length_next[stream*BRU_LEN_W+:BRU_LEN_W] = size_last_next[stream] ?
          remaining_bytes[BRU_LEN_W-1:0] : remaining_size_reg[stream*BRU_LEN_W+:BRU_LEN_W];
      if (closed_count[stream*DESC_COUNT_W+:DESC_COUNT_W] != COUNT_ZERO) begin
        size_dest_next[stream*BRU_DEST_W+:BRU_DEST_W] = head_dest[stream*BRU_DEST_W+:BRU_DEST_W];
      end else if (open_flags[stream]) begin
        size_dest_next[stream*BRU_DEST_W+:BRU_DEST_W] = open_dest[stream*BRU_DEST_W+:BRU_DEST_W];
      end else begin
        size_dest_next[stream*BRU_DEST_W+:BRU_DEST_W] = stream_dest[stream*BRU_DEST_W+:BRU_DEST_W];
      end
    end
  end

  always @(posedge clk) begin
    size_last_reg   <= size_last_next;
    size_ready_reg  <= size_ready_next;
    size_length_reg <= size_length_next;
    size_dest_reg   <= size_dest_next;
  end

  // FRAGMENT STAGE
  // Shift, cut count and flags come from the cut state, which only changes with a restart
  // of the stale count, so they always match the length stage when ready is set.
  reg [BRU_LEN_W-1:0] length;
  reg [SHIFT_W-1:0] shift;
  reg last;
  // Sums are shifted down to rows or words, so their low bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SPAN_W-1:0] span_rows;
  reg [5:0] end_sum;
  reg [5:0] end_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [5:0] end_bytes;  // bytes of the last row up to the fragment end, 1 to 32
  reg [STREAMS-1:0] ready_next;
  reg [STREAMS*ROWS_W-1:0] frag_rows_next;
  reg [STREAMS*END_W-1:0] frag_end_next;
  reg [STREAMS-1:0] frag_emit_next;
  reg [STREAMS*LEN_W-1:0] frag_next_cut_next;
  reg [STREAMS*SHIFT_W-1:0] frag_next_shift_next;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      ready_next[stream] = size_ready_reg[stream] &&
          stale_reg[stream*STALE_W+:STALE_W] == STALE_ZERO && !clear_now[stream];
      length = size_length_reg[stream*BRU_LEN_W+:BRU_LEN_W];
      shift = shift_reg[stream*SHIFT_W+:SHIFT_W];
      last = size_last_reg[stream];
      span_rows = {1'b0, length} + ({{(SPAN_W - SHIFT_W) {1'b0}}, shift} + ROUND_ROW);
      end_sum = {1'b0, length[4:0]} + {3'b000, shift};
      end_bytes = end_sum[4:0] == 5'd0 ? ROW_BYTES : {1'b0, end_sum[4:0]};
      end_round = end_bytes + ROUND_WORD[5:0];
      frag_rows_next[stream*ROWS_W+:ROWS_W] = span_rows[SPAN_W-1:5];
      frag_end_next[stream*END_W+:END_W] = last ? end_round[5:3] : end_bytes[5:3];
      frag_emit_next[stream] = length != {BRU_LEN_W{1'b0}};
      frag_next_cut_next[stream*LEN_W+:LEN_W] = cut_reg[stream*LEN_W+:LEN_W] +
          {{(LEN_W - BRU_LEN_W) {1'b0}}, length};
      frag_next_shift_next[stream*SHIFT_W+:SHIFT_W] = end_sum[SHIFT_W-1:0];
    end
  end

  always @(posedge clk) begin
    frag_length_reg <= size_length_reg;
    frag_first_reg <= first_reg;
    frag_last_reg <= size_last_reg;
    frag_trunc_reg <= size_last_reg & head_trunc;
    frag_error_reg <= size_last_reg & head_error;
    frag_shift_reg <= shift_reg;
    frag_rows_reg <= frag_rows_next;
    frag_end_reg <= frag_end_next;
    frag_emit_reg <= frag_emit_next;
    frag_next_cut_reg <= frag_next_cut_next;
    frag_next_shift_reg <= frag_next_shift_next;
    dest_reg <= size_dest_reg;
  end

  // READY VECTORS
  reg [DESTS-1:0] dest_ready_next;
  integer dest;

  always @* begin
    for (dest = 0; dest < DESTS; dest = dest + 1) begin
      dest_ready_next[dest] = 1'b0;
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if (ready_next[stream] &&
            size_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] == dest[BRU_DEST_W-1:0]) begin
          dest_ready_next[dest] = 1'b1;
        end
      end
    end
  end

  // CONTROL
  reg frag_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      cut_reg <= {(STREAMS * LEN_W) {1'b0}};
      shift_reg <= {(STREAMS * SHIFT_W) {1'b0}};
      first_reg <= {STREAMS{1'b1}};
      stale_reg <= {STREAMS{STALE_START}};
      ready_reg <= {STREAMS{1'b0}};
      dest_ready_reg <= {DESTS{1'b0}};
      frag_valid_reg <= 1'b0;
    end else begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if (clear_now[stream]) begin
          stale_reg[stream*STALE_W+:STALE_W] <= STALE_START;
        end else if (stale_reg[stream*STALE_W+:STALE_W] != STALE_ZERO) begin
          stale_reg[stream*STALE_W+:STALE_W] <= stale_reg[stream*STALE_W+:STALE_W] - STALE_ONE;
        end
      end
      if (accept) begin
        cut_reg[pick*LEN_W+:LEN_W] <= pick_last ? {LEN_W{1'b0}} :
            frag_next_cut_reg[pick*LEN_W+:LEN_W];
        shift_reg[pick*SHIFT_W+:SHIFT_W] <= pick_last ? {SHIFT_W{1'b0}} :
            frag_next_shift_reg[pick*SHIFT_W+:SHIFT_W];
        first_reg[pick] <= pick_last;
      end
      ready_reg <= ready_next;
      dest_ready_reg <= dest_ready_next;
      frag_valid_reg <= accept;
    end
  end

  // DESCRIPTOR
  reg [BRU_LEN_W-1:0] out_length_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg out_trunc_reg;
  reg out_error_reg;
  reg [SHIFT_W-1:0] out_shift_reg;

  always @(posedge clk) begin
    if (accept) begin
      out_length_reg <= frag_length_reg[pick*BRU_LEN_W+:BRU_LEN_W];
      out_first_reg  <= frag_first_reg[pick];
      out_last_reg   <= pick_last;
      out_trunc_reg  <= frag_trunc_reg[pick];
      out_error_reg  <= frag_error_reg[pick];
      out_shift_reg  <= frag_shift_reg[pick*SHIFT_W+:SHIFT_W];
    end
  end

  // OUTPUTS
  assign s_cut_ready = cut_ready;
  assign m_stream_ready = rst ? {STREAMS{1'b0}} : ready_reg;
  assign m_stream_dest = dest_reg;
  assign m_dest_ready = rst ? {DESTS{1'b0}} : dest_ready_reg;
  assign m_frag_valid = frag_valid_reg && !rst;
  assign m_frag_length = out_length_reg;
  assign m_frag_first = out_first_reg;
  assign m_frag_last = out_last_reg;
  assign m_frag_trunc = out_trunc_reg;
  assign m_frag_error = out_error_reg;
  assign m_frag_shift = out_shift_reg;
  assign pop_valid = accept && pick_last;
  assign pop_stream = pick;
  // An empty fragment always ends on a word boundary, so it has nothing to read or release.
  assign walk_valid = accept && frag_emit_reg[pick];
  assign walk_stream = pick;
  assign walk_rows = frag_rows_reg[pick*ROWS_W+:ROWS_W];
  assign walk_end = frag_end_reg[pick*END_W+:END_W];

endmodule
