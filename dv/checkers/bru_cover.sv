// Cover points of the test plan, bound into the units that see each case.

// WINDOW TRACKER
module bru_window_cover #(
    parameter NUM_DESTS = 32,
    parameter NUM_PORTS = 4,
    parameter COUNT_W   = 13
) (
    input wire                         clk,
    input wire                         rst,
    input wire [        NUM_PORTS-1:0] ack_valid,
    input wire [        NUM_PORTS-1:0] ack_ready,
    input wire [      NUM_PORTS*5-1:0] ack_dest,
    input wire [     NUM_PORTS*32-1:0] ack_cum,
    input wire                         expire_valid,
    input wire                         expire_ready,
    input wire [                  4:0] expire_dest,
    input wire [                 13:0] expire_pos,
    input wire                         replay_take,
    input wire [                  4:0] replay_dest,
    input wire [     NUM_DESTS*32-1:0] dest_base,
    input wire [     NUM_DESTS*14-1:0] dest_region_base,
    input wire [      NUM_DESTS*4-1:0] dest_region_log2,
    input wire [NUM_DESTS*COUNT_W-1:0] dest_count,
    input wire [NUM_DESTS*COUNT_W-1:0] dest_limit
);

  reg seq_wrap;
  reg same_cycle;
  reg [4:0] dest;
  reg [31:0] base;
  reg [31:0] span;
  reg [13:0] mask;
  reg [13:0] offset;
  integer lane;
  always @(*) begin
    seq_wrap = 1'b0;
    same_cycle = 1'b0;
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin
      dest = ack_dest[lane*5+:5];
      base = dest_base[dest*32+:32];
      span = ack_cum[lane*32+:32] - base;
      mask = (14'd1 << dest_region_log2[dest*4+:4]) - 14'd1;
      offset = (expire_pos - dest_region_base[dest*14+:14] - (base[13:0] & mask)) & mask;
      if (ack_valid[lane] && ack_ready[lane] && span != 32'd0 && !span[31]) begin
        seq_wrap = seq_wrap | (ack_cum[lane*32+:32] < base);
        same_cycle = same_cycle | (expire_valid && expire_ready && expire_dest == dest &&
            {18'd0, offset} < span);
      end
    end
  end

  // Acks whose cumulative range crosses sequence number zero.
  cover_ack_seq_wrap : cover property (@(posedge clk) disable iff (rst) seq_wrap);

  // An ack that covers the frame whose expiry is taken in the same cycle.
  cover_ack_expiry_same_cycle : cover property (@(posedge clk) disable iff (rst) same_cycle);

  // A failover replay taken with the destination's window full.
  cover_replay_full_window :
  cover property (@(posedge clk) disable iff (rst)
      replay_take && dest_count[replay_dest*COUNT_W+:COUNT_W] != 0 &&
      dest_count[replay_dest*COUNT_W+:COUNT_W] >= dest_limit[replay_dest*COUNT_W+:COUNT_W]);

endmodule

// SLOT ALLOCATOR
module bru_slot_alloc_cover #(
    parameter LANES     = 4,
    parameter ENTRIES   = 228,
    parameter POP_FIRST = 64,
    parameter POP_LAST  = 95
) (
    input wire                     clk,
    input wire                     rst,
    input wire [LANES*ENTRIES-1:0] release_hit_matrix
);

  reg hit_pop_entry;
  integer lane;
  integer entry;
  always @(*) begin
    hit_pop_entry = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1)
    for (entry = POP_FIRST; entry <= POP_LAST; entry = entry + 1)
    hit_pop_entry = hit_pop_entry | release_hit_matrix[lane*ENTRIES+entry];
  end

  // An ack releases a slot whose retransmission read still holds a reference.
  cover_ack_during_read : cover property (@(posedge clk) disable iff (rst) hit_pop_entry);

endmodule

// INGRESS
// An event keeps the payload size of its start, so a PAYLOAD.SIZE write during an event can
// make its last fragment miss or falsely meet the exact-multiple point.
module bru_ingress_cover #(
    parameter LINKS = 4
) (
    input wire                   clk,
    input wire                   rst,
    input wire [      LINKS-1:0] frag_valid,
    input wire [   LINKS*14-1:0] frag_length,
    input wire [      LINKS-1:0] frag_first,
    input wire [      LINKS-1:0] frag_last,
    input wire [           13:0] payload_size
);

  reg zero_length;
  reg exact_multiple;
  integer link;
  always @(*) begin
    zero_length = 1'b0;
    exact_multiple = 1'b0;
    for (link = 0; link < LINKS; link = link + 1) begin
      zero_length = zero_length | (frag_valid[link] && frag_first[link] && frag_last[link] &&
          frag_length[link*14+:14] == 14'd0);
      exact_multiple = exact_multiple | (frag_valid[link] && !frag_first[link] &&
          frag_last[link] && frag_length[link*14+:14] == payload_size);
    end
  end

  // A zero-length event becomes one frame with an empty payload.
  cover_zero_length_event : cover property (@(posedge clk) disable iff (rst) zero_length);

  // An event of several frames and an exact multiple of the payload size.
  cover_exact_multiple_event : cover property (@(posedge clk) disable iff (rst) exact_multiple);

endmodule
