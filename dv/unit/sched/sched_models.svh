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
