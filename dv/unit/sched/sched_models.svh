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

// SHARE OF A CHANGING SET
// Each frame of a member destination is shared out among the members of that moment by
// their weights of that moment, so a destination that joins late earns a share only from
// its join, and a weight commit applies from the frame after it. Frames of destinations
// outside the set (a stalled or rate-limited one) count in the window but earn no share.
// Over a run with one fixed set this is the weighted share of the fairness target.
typedef struct {
  int dest;
  int wire_bytes;
  int cycle;
} timed_frame_t;

class share_window;
  int  from_cycle [int][$];
  int  to_cycle   [int][$];
  int  inv_cycle  [int][$];
  int  inv_value  [int][$];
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

  // The destination is a member from one cycle up to another (exclusive).
  function void member(int dest, int from, int to = 32'h7fffffff);
    from_cycle[dest].push_back(from);
    to_cycle[dest].push_back(to);
  endfunction

  function void weight(int dest, int from, int inv);
    inv_cycle[dest].push_back(from);
    inv_value[dest].push_back(inv);
  endfunction

  function bit is_member(int dest, int cycle);
    if (!from_cycle.exists(dest)) return 1'b0;
    foreach (from_cycle[dest][index]) begin
      if (cycle >= from_cycle[dest][index] && cycle < to_cycle[dest][index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function real weight_at(int dest, int cycle);
    int inv;
    inv = 0;
    foreach (inv_cycle[dest][index]) if (cycle >= inv_cycle[dest][index]) inv = inv_value[dest][index];
    return 65536.0 / real'(inv);
  endfunction

  // Windows whose first frame is at or after first_cycle are checked.
  function void check(const ref timed_frame_t frames[$], input int window, input int first_cycle = 0);
    real share[$][int];
    real part[int];
    real owed[int];
    int bytes[int];
    real total;
    real excess;
    int cycle;
    int old;
    foreach (from_cycle[dest]) begin
      owed[dest] = 0.0;
      bytes[dest] = 0;
    end
    foreach (frames[index]) begin
      total = 0.0;
      part.delete();
      cycle = frames[index].cycle;
      if (is_member(frames[index].dest, cycle)) begin
        foreach (from_cycle[dest]) if (is_member(dest, cycle)) total += weight_at(dest, cycle);
        foreach (from_cycle[dest]) begin
          if (is_member(dest, cycle))
            part[dest] = weight_at(dest, cycle) / total * real'(frames[index].wire_bytes);
        end
      end
      share.push_back(part);
    end
    for (int index = 0; index < frames.size(); index++) begin
      if (from_cycle.exists(frames[index].dest)) bytes[frames[index].dest] += frames[index].wire_bytes;
      foreach (share[index][dest]) owed[dest] += share[index][dest];
      if (index >= window) begin
        old = index - window;
        if (from_cycle.exists(frames[old].dest)) bytes[frames[old].dest] -= frames[old].wire_bytes;
        foreach (share[old][dest]) owed[dest] -= share[old][dest];
      end
      if (index >= window - 1 && frames[index-window+1].cycle >= first_cycle) begin
        windows++;
        foreach (from_cycle[dest]) begin
          // a destination is judged in the windows that end while it is a member
          if (!is_member(dest, frames[index].cycle)) continue;
          excess = real'(bytes[dest]) - owed[dest];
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
