// Stream, splicer and builder models and the fairness window check for the scheduler test.

// LENGTHS FROM THE EVENT MIX
// An 8,192-byte event is cut into five 1,400-byte frames and one of 1,192 bytes. A
// destination is fed by one to three streams, each at a random point of its event, and
// takes their frames in round-robin order.
class dest_streams;
  int count;
  int phase [3];
  int turn;

  function new();
    count = $urandom_range(3, 1);
    foreach (phase[i]) phase[i] = $urandom_range(5, 0);
    turn = 0;
  endfunction

  function int next_length();
    int stream = turn;
    int length = (phase[stream] < 5) ? 1400 : 1192;
    phase[stream] = (phase[stream] + 1) % 6;
    turn = (turn + 1) % count;
    return length;
  endfunction
endclass

// ONE FRAME OF THE FAIRNESS RECORD
typedef struct {
  int dest;
  int wire_bytes;
} frame_t;

// FAIRNESS OVER EVERY WINDOW
// Each destination's wire bytes in every run of WINDOW consecutive frames are compared with
// its weighted share of the bytes of that run. The share uses weight = 2^16 / INV_WEIGHT.
class fairness_window;
  real weight[int];
  real worst_over;
  real worst_under;
  int  worst_over_dest;
  int  worst_under_dest;
  int  worst_over_start;
  int  worst_under_start;
  int  windows;

  function new();
    worst_over = 0.0;
    worst_under = 0.0;
    worst_over_dest = -1;
    worst_under_dest = -1;
    windows = 0;
  endfunction

  function void set_weight(int dest, int inv_weight);
    weight[dest] = 65536.0 / real'(inv_weight);
  endfunction

  function void check(const ref frame_t frames[$], input int window, input int first_start = 0);
    real total_weight = 0.0;
    int bytes[int];
    int window_bytes = 0;
    foreach (weight[dest]) begin
      total_weight += weight[dest];
      bytes[dest] = 0;
    end
    for (int index = 0; index < frames.size(); index++) begin
      bytes[frames[index].dest] += frames[index].wire_bytes;
      window_bytes += frames[index].wire_bytes;
      if (index >= window) begin
        bytes[frames[index-window].dest] -= frames[index-window].wire_bytes;
        window_bytes -= frames[index-window].wire_bytes;
      end
      if (index >= window - 1 + first_start) begin
        windows++;
        foreach (weight[dest]) begin
          real excess = real'(bytes[dest]) - weight[dest] / total_weight * real'(window_bytes);
          if (excess > worst_over) begin
            worst_over = excess;
            worst_over_dest = dest;
            worst_over_start = index - window + 1;
          end
          if (excess < worst_under) begin
            worst_under = excess;
            worst_under_dest = dest;
            worst_under_start = index - window + 1;
          end
        end
      end
    end
  endfunction
endclass

// REFERENCE ORDER
// Exact WF2Q+ in floating point on the same per-destination frame lengths: virtual time
// advances by wire bytes over the sum of the weights and jumps to the smallest start tag,
// and the eligible destination with the smallest finish tag, from its real next length,
// goes first. It shows how close any WF2Q+ order comes to the window bound.
class wf2q_reference;
  real inv_weight[int];
  int lengths[int][$];

  function void set_weight(int dest, int inv);
    inv_weight[dest] = real'(inv);
  endfunction

  function void add(int dest, int wire_bytes);
    lengths[dest].push_back(wire_bytes);
  endfunction

  function void order(ref frame_t frames[$]);
    real start[int];
    real system_inv = 0.0;
    real virtual_time = 0.0;
    bit backlogged = 1'b1;
    frames.delete();
    foreach (inv_weight[dest]) begin
      start[dest] = 0.0;
      system_inv += 1.0 / inv_weight[dest];
    end
    system_inv = 1.0 / system_inv;
    while (backlogged) begin
      int pick = -1;
      real best = 0.0;
      real smallest = 0.0;
      bit first = 1'b1;
      frame_t frame;
      foreach (inv_weight[dest]) begin
        if (lengths[dest].size() == 0) backlogged = 1'b0;
      end
      if (!backlogged) break;
      foreach (inv_weight[dest]) begin
        real finish = start[dest] + real'(lengths[dest][0]) * inv_weight[dest];
        if (start[dest] <= virtual_time && (pick < 0 || finish < best)) begin
          pick = dest;
          best = finish;
        end
        if (first || start[dest] < smallest) smallest = start[dest];
        first = 1'b0;
      end
      if (pick < 0) begin
        virtual_time = smallest;
        continue;
      end
      frame.dest = pick;
      frame.wire_bytes = lengths[pick].pop_front();
      frames.push_back(frame);
      start[pick] += real'(frame.wire_bytes) * inv_weight[pick];
      virtual_time += real'(frame.wire_bytes) * system_inv;
      first = 1'b1;
      foreach (inv_weight[dest]) begin
        if (first || start[dest] < smallest) smallest = start[dest];
        first = 1'b0;
      end
      if (smallest > virtual_time) virtual_time = smallest;
    end
  endfunction
endclass
