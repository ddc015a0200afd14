// TRANSPORT REFERENCE MODEL
// Predicts, for every event the link sources hand over, its event number,
// the destinations and payload sizes it may be cut with (two of each when a
// commit lands near the event's start), and so the frames and bytes each
// server must receive.
class bru_exp;
  bru_event        ev;
  bit       [31:0] event_no;
  int              dests                                          [$];
  int              psizes                                         [$];
  bit              may_trunc;
  bit              dropped;  // stream disabled at the event start
  bit              may_lose;  // cut in a session that has ended
  // delivery state
  bit              started;
  bit              done;
  int              got_dest                                            = -1;
  int              psize                                               = 0;
  int              next_off                                            = 0;
  int              frames                                              = 0;
  bit              truncated;

  // Frames the event is cut into with payload size p
  function int frame_count(int p);
    if (ev.length == 0) return 1;
    return (ev.length + p - 1) / p;
  endfunction

  function string sprint();
    return $sformatf("stream %0d event %0d (%s)", ev.stream, event_no, ev.sprint());
  endfunction
endclass

class bru_change;
  longint t;
  int     value;
endclass

class bru_ref_model extends bru_event_sink;
  bru_cfg cfg;
  bru_exp by_no[64][bit [31:0]];
  bru_exp order[64][$];
  bit [31:0] next_no[64];
  bru_change dest_log[64][$];
  bru_change enable_log[64][$];
  bru_change psize_log[$];
  int init_dest[64];
  int init_enable[64];
  int init_psize;
  int settle = 400;  // cycles in which a commit may or may not be seen
  bit all_may_trunc = 0;
  longint events = 0;
  longint dropped = 0;
  longint bytes = 0;

  function new(bru_cfg cfg);
    this.cfg = cfg;
    clear();
  endfunction

  // Reset of the block: numbering and settings start again
  function void clear();
    foreach (by_no[s]) begin
      by_no[s].delete();
      order[s].delete();
      next_no[s] = 0;
      dest_log[s].delete();
      enable_log[s].delete();
      init_dest[s]   = 0;
      init_enable[s] = 0;
    end
    psize_log.delete();
    init_psize = cfg.payload_size;
  endfunction

  function bru_change change(int value);
    bru_change c = new();
    c.t = bru_cycle();
    c.value = value;
    return c;
  endfunction

  // Register driver notes every committed setting here
  function void note_stream(int s, bit enable, int dest);
    enable_log[s].push_back(change(enable));
    dest_log[s].push_back(change(dest));
  endfunction

  function void note_payload(int size);
    psize_log.push_back(change(size));
  endfunction

  // Values a setting may have for an event that starts at cycle t
  function void values_at(ref bru_change q[$], input int init, input longint t, ref int vals[$]);
    int v = init;
    vals.delete();
    foreach (q[i]) if (q[i].t <= t - settle) v = q[i].value;
    vals.push_back(v);
    foreach (q[i])
    if (q[i].t > t - settle && q[i].t <= t + settle) begin
      bit seen = 0;
      foreach (vals[k]) if (vals[k] == q[i].value) seen = 1;
      if (!seen) vals.push_back(q[i].value);
    end
  endfunction

  virtual function void event_start(bru_event ev);
    int s = ev.stream;
    int en[$];
    bru_exp e;
    values_at(enable_log[s], init_enable[s], ev.t_first, en);
    if (en.size() != 1)
      bru_log::warn($sformatf("stream %0d enable changed near an event start", s));
    e = new();
    e.ev = ev;
    e.may_trunc = ev.ignore_xoff || all_may_trunc;
    if (en[0] == 0 && en.size() == 1) begin
      e.dropped = 1;
      dropped++;
      return;
    end
    e.event_no = next_no[s]++;
    values_at(dest_log[s], init_dest[s], ev.t_first, e.dests);
    values_at(psize_log, init_psize, ev.t_first, e.psizes);
    by_no[s][e.event_no] = e;
    order[s].push_back(e);
    events++;
    bytes += ev.length;
  endfunction

  virtual function void event_end(bru_event ev);
  endfunction

  virtual function void event_abort(bru_event ev);
  endfunction

  function bru_exp lookup(int s, bit [31:0] no);
    if (s < 0 || s >= 64) return null;
    if (!by_no[s].exists(no)) return null;
    return by_no[s][no];
  endfunction
endclass
