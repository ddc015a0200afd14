// FRONT-END LINK SOURCE
// Sixteen streams share one link. Beats of the streams interleave in random
// runs, each stream stops within the XOFF reaction time unless it is set to
// ignore XOFF, and the lanes past TKEEP carry random bytes.
class bru_link_source;
  virtual bru_link_if vif;
  int link;
  bru_event_sink sink;  // reference model
  bru_stream_gen gen[16];
  bru_event cur[16];
  int pos[16];
  longint next_start[16];
  int src_index[16];
  int xoff_delay = 16;  // cycles from XOFF to the last beat started
  int idle_ppm = 50000;  // link idle between runs
  int run_max = 8;  // beats of one stream in a row
  bit stopped = 0;
  bit [15:0] xoff_hist[$];
  int run_stream = -1;
  int run_left = 0;
  longint beats = 0;
  longint bytes_sent = 0;
  longint xoff_violations = 0;  // beats sent under XOFF by ignoring streams

  function new(virtual bru_link_if vif, int link);
    this.vif  = vif;
    this.link = link;
    foreach (gen[t]) begin
      gen[t]        = new();
      cur[t]        = null;
      pos[t]        = 0;
      next_start[t] = 0;
      src_index[t]  = 0;
    end
  endfunction

  function bit busy();
    foreach (gen[t]) if (cur[t] != null || gen[t].count > 0) return 1;
    return vif.tvalid === 1'b1;
  endfunction

  // XOFF as the front end acts on it
  function bit blocked(int t);
    if (gen[t].ignore_xoff) return 0;
    if (xoff_hist.size() == 0) return 0;
    return xoff_hist[0][t];
  endfunction

  function void start_event(int t);
    bru_event ev = new();
    ev.stream      = link * 16 + t;
    ev.src_index   = src_index[t]++;
    ev.length      = gen[t].pick_size();
    ev.seed        = $urandom;
    ev.tuser_error = gen[t].last_tuser;
    ev.ignore_xoff = gen[t].ignore_xoff;
    gen[t].count--;
    cur[t]        = ev;
    pos[t]        = 0;
    next_start[t] = bru_cycle() + gen[t].period + bru_urange(0, gen[t].jitter);
  endfunction

  function bit has_beat(int t);
    if (cur[t] != null) return 1;
    return gen[t].count > 0 && bru_cycle() >= next_start[t];
  endfunction

  function int pick_stream();
    int cand[$];
    if (run_left > 0 && run_stream >= 0 && has_beat(run_stream) && !blocked(run_stream)) begin
      run_left--;
      return run_stream;
    end
    for (int t = 0; t < 16; t++) if (has_beat(t) && !blocked(t)) cand.push_back(t);
    if (cand.size() == 0) return -1;
    if (bru_chance(idle_ppm)) return -1;
    run_stream = cand[$urandom%cand.size()];
    run_left   = bru_urange(0, run_max - 1);
    return run_stream;
  endfunction

  function void drive_beat(int t);
    bru_event ev;
    int left;
    int n;
    bit [63:0] data;
    if (cur[t] == null) start_event(t);
    ev = cur[t];
    left = ev.length - pos[t];
    n = left > 8 ? 8 : left;
    data = ev.beat(pos[t]);
    for (int i = n; i < 8; i++) data[8*i+:8] = 8'($urandom);
    vif.tvalid = 1;
    vif.tdest  = 4'(t);
    vif.tdata  = data;
    vif.tkeep  = 8'((16'h1 << n) - 1);
    vif.tlast  = left <= 8;
    vif.tuser  = (left <= 8) ? ev.tuser_error : 1'($urandom);
  endfunction

  function void accept_beat();
    int t = vif.tdest;
    bru_event ev = cur[t];
    int n = ev.length - pos[t] > 8 ? 8 : ev.length - pos[t];
    if (gen[t].ignore_xoff && xoff_hist.size() != 0 && xoff_hist[0][t]) xoff_violations++;
    if (pos[t] == 0) begin
      ev.t_first = bru_cycle();
      if (sink != null) sink.event_start(ev);
    end
    pos[t] += n;
    beats++;
    bytes_sent += n;
    if (vif.tlast) begin
      ev.t_last   = bru_cycle();
      ev.complete = 1;
      if (sink != null) sink.event_end(ev);
      cur[t] = null;
    end
  endfunction

  // Events in progress at a reset are cut short and never resumed
  function void abort_all();
    foreach (cur[t]) begin
      if (cur[t] != null) begin
        cur[t].aborted = 1;
        if (sink != null && pos[t] != 0) sink.event_abort(cur[t]);
        cur[t] = null;
      end
    end
    run_left = 0;
  endfunction

  // Posedge half of a cycle: handshakes of the edge, then reset
  bit in_reset = 1;
  bit held = 0;
  function void sample ();
    held = 0;
    if (!vif.rst) begin
      held = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
      xoff_hist.push_back(vif.xoff);
      while (xoff_hist.size() > xoff_delay) void'(xoff_hist.pop_front());
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) accept_beat();
    end
    in_reset = vif.rst_next;
    if (in_reset) begin
      xoff_hist.delete();
      abort_all();
    end
  endfunction

  // Negedge half: the beat of the next cycle
  function void drive();
    int t;
    if (in_reset) begin
      vif.tvalid = 0;
      return;
    end
    if (held) return;
    t = stopped ? -1 : pick_stream();
    if (t < 0) begin
      vif.tvalid = 0;
      vif.tdata  = {$urandom, $urandom};
    end else drive_beat(t);
  endfunction
endclass
