// DRAM MODEL
// A memory behind the AXI4 port. Every channel has random backpressure, write
// responses and read data come back after a random latency, read bursts of
// different IDs return out of order and interleave beat by beat, and one
// bandwidth budget in bytes per cycle is shared by W and R beats.
class bru_dram_observer;
  virtual function void aw_issue(longint addr, int len, int id);
  endfunction
  virtual function void write_done(longint addr, int len, int id, ref bit [255:0] data[$],
                                   ref bit [31:0] strb[$], input bit [1:0] resp,
                                   input longint t_aw);
  endfunction
  virtual function void ar_issue(longint addr, int len, int id);
  endfunction
  virtual function void read_done(longint addr, int len, int id, bit [1:0] resp);
  endfunction
endclass

// An error response is SLVERR, DECERR or EXOKAY, which the block never asks for
function automatic bit [1:0] bru_error_resp();
  return 2'(bru_urange(1, 3));
endfunction

class bru_dram_wr;
  bit     [  1:0] resp;
  int             id;
  longint         addr;
  int             len;
  longint         t_aw;
  longint         t_ready;
  bit             err;
  bit             held;  // B response waits for release_held_b()
  bit     [ 39:0] held_frame;  // {dest, seq} of the held attempt
  bit     [255:0] data    [$];
  bit     [ 31:0] strb    [$];
endclass

class bru_dram_rd;
  bit     [ 1:0] resp;
  int            id;
  longint        addr;
  int            len;
  int            beat;
  longint        t_ready;
  bit            err;
  bit            held;  // no R beat until the test releases it
  bit            chosen;  // a read of a frame of rd_fail_lat or rd_hold_from
  bit     [39:0] frame;  // {dest, seq} of the chosen frame
endclass

// Metadata word of a burst that starts a slot, as the DRAM model saw it
class bru_dram_meta;
  longint    t;
  int        slot;
  int        dest;
  bit [31:0] seq;
  bit [7:0]  epoch;
  int        pos;
  int        attempt;  // attempt of a frame of fail_writes_of, else 0
endclass

class bru_dram_model;
  virtual bru_axi_if vif;
  bru_cfg cfg;
  bru_dram_observer obs;
  bit [255:0] mem[longint];

  // KNOBS
  int aw_ready_ppm = 1000000;
  int w_ready_ppm = 1000000;
  int ar_ready_ppm = 1000000;
  int b_lat_min = 8;
  int b_lat_max = 40;
  int r_lat_min = 20;
  int r_lat_max = 200;
  real bw_bytes = 32.0;  // shared by reads and writes, bytes per cycle
  int wr_err_ppm = 0;
  int rd_err_ppm = 0;
  bit wr_err_corrupts = 1;  // a failed write leaves garbage behind
  bit out_of_order = 1;
  bit interleave = 1;
  int max_writes = 32;
  int max_reads = 32;
  bit check_area = 1;
  // Frames whose payload write fails: once the metadata burst of {dest, seq}
  // is written OKAY, every later burst into its slot that does not start
  // the slot gets an error response and leaves the old bytes in place,
  // until the metadata of another frame is written there
  bit fail_payload_of[bit [39:0]];
  int fail_b_lat[bit [39:0]];  // cycles to each error response, default b_lat
  // AWREADY and WREADY are held low in cycles [wr_hold_from, wr_hold_until)
  longint wr_hold_from = -1;
  longint wr_hold_until = -1;
  // Reads of chosen frames, named {dest, seq} by the metadata word the slot
  // holds at the AR. Every attempt of a frame in rd_fail_lat gets an error
  // response on every beat that many cycles after its AR, and the attempts
  // of a frame in rd_hold_from from that count on (0 is the first) get no R
  // beat until release_reads lets them go
  int rd_fail_lat[bit [39:0]];
  int rd_hold_from[bit [39:0]];
  // Frames {dest, seq} whose first n write attempts fail: every burst of such
  // an attempt, metadata included, gets an error response. An attempt starts
  // with the burst at the start of the slot.
  int fail_writes_of[bit [39:0]];
  // Attempt of such a frame whose B responses wait until release_held_b().
  // AWID is always 0, so every later B response waits behind them.
  int hold_b_attempt[bit [39:0]];
  bit log_meta = 0;  // keep meta_log

  // STATE
  real bw_credit = 0;
  bru_dram_wr aw_q[$];
  bit [255:0] wbuf_data[$];
  bit [31:0] wbuf_strb[$];
  bit wbuf_last[$];
  bru_dram_wr b_q[$];
  bru_dram_rd rd_q[$];
  bru_dram_wr b_cur;
  bru_dram_rd r_cur;
  bit r_hold;
  int stray_b = 0;  // responses for nothing the block issued
  int stray_r = 0;
  bit [39:0] failing_slot[int];  // slot to the frame whose payload fails
  int fail_seen[int];  // failed bursts per failing slot
  int rd_attempts[bit [39:0]];  // read bursts of each chosen frame
  bit [39:0] attempt_frame[int];  // slot to the frame of fail_writes_of written there
  int attempt_no[int];  // its attempt in progress, from 1
  bru_dram_meta meta_log[$];  // bursts that start a slot, with log_meta

  // COUNTERS
  longint writes = 0;
  longint reads = 0;
  longint wr_errors = 0;
  longint rd_errors = 0;
  longint w_beats = 0;
  longint r_beats = 0;
  longint payload_fails = 0;  // error responses given to failing payloads
  longint payload_rewrites = 0;  // bursts into a failing slot after its first error
  longint b_resps = 0;  // B responses the block took

  function new(virtual bru_axi_if vif, bru_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    obs = new();
  endfunction

  function void clear();
    aw_q.delete();
    wbuf_data.delete();
    wbuf_strb.delete();
    wbuf_last.delete();
    b_q.delete();
    rd_q.delete();
    b_cur  = null;
    r_cur  = null;
    r_hold = 0;
    failing_slot.delete();
    fail_seen.delete();
    rd_attempts.delete();
    attempt_frame.delete();
    attempt_no.delete();
  endfunction

  // Burst checks shared by AW and AR
  function void check_burst(string ch, longint addr, int len, int size, int burst);
    longint last = addr + (longint'(len + 1) << 5) - 1;
    if (size != 5) bru_log::error($sformatf("DRAM %s size %0d, expected 5", ch, size));
    if (burst != 1) bru_log::error($sformatf("DRAM %s burst type %0d, expected INCR", ch, burst));
    if (addr[4:0] != 0)
      bru_log::error($sformatf("DRAM %s address %0h not 32-byte aligned", ch, addr));
    if ((addr >> 12) != (last >> 12))
      bru_log::error($sformatf("DRAM %s burst %0h+%0d crosses 4 KB", ch, addr, len + 1));
    if (check_area) begin
      if (addr < cfg.dram_base || last >= cfg.slots_end())
        bru_log::error($sformatf(
                       "DRAM %s burst %0h..%0h outside the slots area %0h..%0h",
                       ch,
                       addr,
                       last,
                       cfg.dram_base,
                       cfg.slots_end() - 1
                       ));
      else if ((addr - cfg.dram_base) >> cfg.slot_log2 != (last - cfg.dram_base) >> cfg.slot_log2)
        bru_log::error($sformatf("DRAM %s burst %0h+%0d spans two slots", ch, addr, len + 1));
    end
  endfunction

  function bit [255:0] read_word(longint addr);
    longint w = addr >> 5;
    if (mem.exists(w)) return mem[w];
    return {8{addr[31:0] ^ 32'hdead_beef}};
  endfunction

  function void apply_write(bru_dram_wr wr);
    for (int i = 0; i <= wr.len; i++) begin
      longint w = (wr.addr >> 5) + i;
      bit [255:0] old = mem.exists(w) ? mem[w] : 0;
      bit [255:0] val = wr.data[i];
      if (wr.err) begin
        if (!wr_err_corrupts) continue;
        val = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      end
      for (int b = 0; b < 32; b++) if (wr.strb[i][b]) old[8*b+:8] = val[8*b+:8];
      mem[w] = old;
    end
  endfunction

  // W beats arrive before or after their AW, and never interleave
  function void match_writes();
    while (aw_q.size() != 0 && wbuf_data.size() != 0) begin
      bru_dram_wr wr = aw_q[0];
      bit last = wbuf_last.pop_front();
      wr.data.push_back(wbuf_data.pop_front());
      wr.strb.push_back(wbuf_strb.pop_front());
      if (last != (wr.data.size() == wr.len + 1))
        bru_log::error($sformatf(
                       "DRAM WLAST %0d on beat %0d of a %0d-beat burst at %0h",
                       last,
                       wr.data.size() - 1,
                       wr.len + 1,
                       wr.addr
                       ));
      if (wr.data.size() == wr.len + 1) begin
        int lat = bru_urange(b_lat_min, b_lat_max);
        bit keep_old = 0;
        void'(aw_q.pop_front());
        wr.err     = bru_chance(wr_err_ppm);
        if (fail_payload_of.size() != 0) targeted_failure(wr, lat, keep_old);
        if (fail_writes_of.size() != 0 || log_meta) failing_attempt(wr);
        wr.resp    = wr.err ? bru_error_resp() : 2'b00;
        wr.t_ready = bru_cycle() + lat;
        if (wr.err) wr_errors++;
        if (!keep_old) apply_write(wr);
        writes++;
        obs.write_done(wr.addr, wr.len, wr.id, wr.data, wr.strb, wr.resp, wr.t_aw);
        b_q.push_back(wr);
      end
    end
  endfunction

  function void targeted_failure(bru_dram_wr wr, ref int lat, ref bit keep_old);
    longint offset;
    int n;
    if (wr.addr < cfg.dram_base || wr.addr >= cfg.slots_end()) return;
    n = int'((wr.addr - cfg.dram_base) >> cfg.slot_log2);
    offset = wr.addr - cfg.slot_addr(n);
    if (offset == 0) begin
      bit [255:0] m = wr.data[0];
      bit [39:0] key = {8'(m[BRU_META_DEST_LSB+:BRU_DEST_W]), m[BRU_META_SEQ_LSB+:32]};
      if (failing_slot.exists(n) && failing_slot[n] == key) begin
        payload_rewrites++;
        wr.err = 0;
        return;
      end
      if (failing_slot.exists(n)) begin
        failing_slot.delete(n);
        fail_seen.delete(n);
      end
      if (fail_payload_of.exists(key)) begin
        failing_slot[n] = key;
        fail_seen[n] = 0;
        wr.err = 0;
      end
      return;
    end
    if (!failing_slot.exists(n)) return;
    if (fail_seen[n] != 0) payload_rewrites++;
    fail_seen[n]++;
    payload_fails++;
    wr.err = 1;
    keep_old = 1;
    if (fail_b_lat.exists(failing_slot[n])) lat = fail_b_lat[failing_slot[n]];
  endfunction

  function void targeted_read(bru_dram_rd rd);
    bit [255:0] m;
    bit [39:0] key;
    int n;
    if (rd.addr < cfg.dram_base || rd.addr >= cfg.slots_end()) return;
    n = int'((rd.addr - cfg.dram_base) >> cfg.slot_log2);
    m = read_word(cfg.slot_addr(n));
    key = {8'(m[BRU_META_DEST_LSB+:BRU_DEST_W]), m[BRU_META_SEQ_LSB+:32]};
    if (!rd_fail_lat.exists(key) && !rd_hold_from.exists(key)) return;
    if (!rd_attempts.exists(key)) rd_attempts[key] = 0;
    if (rd_fail_lat.exists(key)) begin
      rd.err = 1;
      rd.resp = bru_error_resp();
      rd.t_ready = bru_cycle() + rd_fail_lat[key];
    end
    rd.held = rd_hold_from.exists(key) && rd_attempts[key] >= rd_hold_from[key];
    rd.chosen = 1;
    rd.frame = key;
    rd_attempts[key]++;
  endfunction

  // Held reads of frame {dest, seq} answer from the next cycle on; returns
  // how many were let go
  function int release_reads(bit [39:0] key);
    int n = 0;
    foreach (rd_q[i])
    if (rd_q[i].chosen && rd_q[i].held && rd_q[i].frame == key) begin
      rd_q[i].held = 0;
      if (rd_q[i].t_ready < bru_cycle() + 1) rd_q[i].t_ready = bru_cycle() + 1;
      n++;
    end
    return n;
  endfunction

  function int held_reads(bit [39:0] key);
    int n = 0;
    foreach (rd_q[i]) if (rd_q[i].chosen && rd_q[i].held && rd_q[i].frame == key) n++;
    return n;
  endfunction

  // Outstanding reads of frame {dest, seq}, held or not
  function int reads_of(bit [39:0] key);
    int n = 0;
    foreach (rd_q[i]) if (rd_q[i].chosen && rd_q[i].frame == key) n++;
    return n;
  endfunction

  // Error responses for the failing attempts of fail_writes_of, the held
  // attempt of hold_b_attempt, and the metadata log
  function void failing_attempt(bru_dram_wr wr);
    longint offset;
    int n;
    if (wr.addr < cfg.dram_base || wr.addr >= cfg.slots_end()) return;
    n = int'((wr.addr - cfg.dram_base) >> cfg.slot_log2);
    offset = wr.addr - cfg.slot_addr(n);
    if (offset == 0) begin
      bit [255:0] m = wr.data[0];
      bit [39:0] key = {8'(m[BRU_META_DEST_LSB+:BRU_DEST_W]), m[BRU_META_SEQ_LSB+:32]};
      if (attempt_frame.exists(n) && attempt_frame[n] != key) begin
        attempt_frame.delete(n);
        attempt_no.delete(n);
      end
      if (fail_writes_of.exists(key)) begin
        attempt_frame[n] = key;
        attempt_no[n] = attempt_no.exists(n) ? attempt_no[n] + 1 : 1;
      end
      if (log_meta) begin
        bru_dram_meta r = new();
        r.t = bru_cycle();
        r.slot = n;
        r.dest = int'(m[BRU_META_DEST_LSB+:BRU_DEST_W]);
        r.seq = m[BRU_META_SEQ_LSB+:32];
        r.epoch = m[BRU_META_EPOCH_LSB+:8];
        r.pos = int'(m[BRU_META_POS_LSB+:BRU_POS_W]);
        r.attempt = attempt_no.exists(n) ? attempt_no[n] : 0;
        meta_log.push_back(r);
      end
    end
    if (!attempt_frame.exists(n)) return;
    begin
      bit [39:0] key = attempt_frame[n];
      if (attempt_no[n] <= fail_writes_of[key]) wr.err = 1;
      if (hold_b_attempt.exists(key) && hold_b_attempt[key] == attempt_no[n]) begin
        wr.held = 1;
        wr.held_frame = key;
      end
    end
  endfunction

  // B responses held so far and not yet released
  function int held_b();
    int k = 0;
    foreach (b_q[i]) if (b_q[i].held) k++;
    return k;
  endfunction

  function void release_held_b();
    foreach (b_q[i])
    if (b_q[i].held) begin
      b_q[i].held = 0;
      if (b_q[i].t_ready < bru_cycle()) b_q[i].t_ready = bru_cycle();
    end
  endfunction

  // Releases the held B responses of one frame; returns how many
  function int release_held_b_of(bit [39:0] key);
    int k = 0;
    foreach (b_q[i])
    if (b_q[i].held && b_q[i].held_frame == key) begin
      b_q[i].held = 0;
      if (b_q[i].t_ready < bru_cycle()) b_q[i].t_ready = bru_cycle();
      k++;
    end
    return k;
  endfunction

  function int held_b_of(bit [39:0] key);
    int k = 0;
    foreach (b_q[i]) if (b_q[i].held && b_q[i].held_frame == key) k++;
    return k;
  endfunction

  function void sample_handshakes();
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && b_cur == null && stray_b > 0) stray_b--;
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && r_cur == null && stray_r > 0) stray_r--;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      bru_dram_wr wr = new();
      wr.id   = vif.awid;
      wr.addr = vif.awaddr;
      wr.len  = vif.awlen;
      wr.t_aw = bru_cycle();
      check_burst("AW", wr.addr, wr.len, vif.awsize, vif.awburst);
      obs.aw_issue(wr.addr, wr.len, wr.id);
      aw_q.push_back(wr);
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      wbuf_data.push_back(vif.wdata);
      wbuf_strb.push_back(vif.wstrb);
      wbuf_last.push_back(vif.wlast);
      bw_credit -= 32;
      w_beats++;
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && b_cur != null) b_resps++;
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) b_cur = null;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      bru_dram_rd rd = new();
      rd.id      = vif.arid;
      rd.addr    = vif.araddr;
      rd.len     = vif.arlen;
      rd.beat    = 0;
      rd.err     = bru_chance(rd_err_ppm);
      rd.resp    = rd.err ? bru_error_resp() : 2'b00;
      rd.t_ready = bru_cycle() + bru_urange(r_lat_min, r_lat_max);
      if (rd_fail_lat.size() != 0 || rd_hold_from.size() != 0) targeted_read(rd);
      check_burst("AR", rd.addr, rd.len, vif.arsize, vif.arburst);
      foreach (rd_q[i])
      if (rd_q[i].id == rd.id)
        bru_log::error($sformatf("DRAM ARID %0d reused before its RLAST", rd.id));
      if (rd_q.size() >= 16) bru_log::error("DRAM more than 16 reads outstanding");
      obs.ar_issue(rd.addr, rd.len, rd.id);
      rd_q.push_back(rd);
      reads++;
      if (rd.err) rd_errors++;
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && r_cur != null) begin
      r_hold = 0;
      r_beats++;
      bw_credit -= 32;
      r_cur.beat++;
      if (r_cur.beat > r_cur.len) begin
        foreach (rd_q[i])
        if (rd_q[i] == r_cur) begin
          rd_q.delete(i);
          break;
        end
        obs.read_done(r_cur.addr, r_cur.len, r_cur.id, r_cur.resp);
        r_cur = null;
      end
    end
  endfunction

  // Oldest outstanding entry of each ID, in issue order
  function bit head_of_id_rd(int k);
    for (int i = 0; i < k; i++) if (rd_q[i].id == rd_q[k].id) return 0;
    return 1;
  endfunction

  function bit head_of_id_b(int k);
    for (int i = 0; i < k; i++) if (b_q[i].id == b_q[k].id) return 0;
    return 1;
  endfunction

  function void drive_b();
    int cand[$];
    if (b_cur != null) return;
    foreach (b_q[k])
    if (b_q[k].t_ready <= bru_cycle() && !b_q[k].held && head_of_id_b(k)) cand.push_back(k);
    if (cand.size() == 0) begin
      vif.bvalid = 0;
      return;
    end
    begin
      int k = out_of_order ? cand[$urandom%cand.size()] : cand[0];
      b_cur = b_q[k];
      b_q.delete(k);
      vif.bvalid = 1;
      vif.bid    = 4'(b_cur.id);
      vif.bresp  = b_cur.resp;
    end
  endfunction

  function void drive_r();
    int cand[$];
    bru_dram_rd rd;
    if (r_hold) return;
    if (bw_credit <= 0) begin
      vif.rvalid = 0;
      return;
    end
    if (r_cur != null && !interleave) rd = r_cur;
    else begin
      foreach (rd_q[k])
      if (rd_q[k].t_ready <= bru_cycle() && !rd_q[k].held && head_of_id_rd(k)) cand.push_back(k);
      if (cand.size() == 0) begin
        vif.rvalid = 0;
        r_cur = null;
        return;
      end
      rd = rd_q[out_of_order?cand[$urandom%cand.size()] : cand[0]];
    end
    r_cur  = rd;
    r_hold = 1;
    vif.rvalid = 1;
    vif.rid    = 4'(rd.id);
    vif.rlast  = rd.beat == rd.len;
    vif.rresp  = rd.resp;
    vif.rdata  = rd.err ? {8{$urandom}} : read_word(rd.addr + (longint'(rd.beat) << 5));
  endfunction

  // One B and one R beat for transactions nobody issued, from the next cycle
  function void drive_stray();
    if (stray_b > 0 && b_cur == null) begin
      vif.bvalid = 1;
      vif.bid    = 4'd0;
      vif.bresp  = 2'b00;
    end else if (b_cur == null) vif.bvalid = 0;
    if (stray_r > 0 && r_cur == null) begin
      vif.rvalid = 1;
      vif.rid    = 4'd5;
      vif.rresp  = 2'b00;
      vif.rlast  = 1;
      vif.rdata  = {8{32'h5747_a11e}};
    end else if (r_cur == null) vif.rvalid = 0;
  endfunction

  bit in_reset = 1;
  function void sample ();
    if (!vif.rst) sample_handshakes();
    in_reset = vif.rst_next;
    if (in_reset) clear();
  endfunction

  function bit write_held();
    return bru_cycle() >= wr_hold_from && bru_cycle() < wr_hold_until;
  endfunction

  function void drive();
    if (in_reset) begin
      vif.awready = 0;
      vif.wready  = 0;
      vif.arready = 0;
      vif.bvalid  = 0;
      vif.rvalid  = 0;
      return;
    end
    match_writes();
    bw_credit += bw_bytes;
    if (bw_credit > 64) bw_credit = 64;
    vif.awready = bru_chance(aw_ready_ppm) && (aw_q.size() + b_q.size() < max_writes) && !write_held();
    vif.wready  = bru_chance(w_ready_ppm) && bw_credit > 0 && wbuf_data.size() < 1024 && !write_held();
    vif.arready = bru_chance(ar_ready_ppm) && rd_q.size() < max_reads;
    if (stray_b > 0 || stray_r > 0) begin
      drive_stray();
      return;
    end
    drive_b();
    drive_r();
  endfunction
endclass
