// MAC MODEL
// Transmit side drains at the port's line rate, counting preamble, FCS and
// gap around each frame, with optional random backpressure on top. Receive
// side sends queued frames at the same line rate.
class bru_frame_sink;
  virtual function void frame_tx(int port, ref bytes_t f);
  endfunction
  // A frame the block took in whole on the MAC receive side
  virtual function void frame_rx(int port, ref bytes_t f, input bit bad);
  endfunction
endclass

class bru_mac_model;
  virtual bru_mac_if vif;
  int                port;
  bru_cfg            cfg;
  bru_frame_sink     sinks[$];
  localparam int FRAME_EXTRA = 24;  // preamble 8, FCS 4, gap 12
  localparam int MIN_FRAME = 60;  // before the FCS

  // KNOBS
  int     tx_ready_ppm       = 1000000;  // extra backpressure
  bit     tx_line_rate       = 1;
  int     tx_fifo_bytes      = 0;  // a transmit FIFO drained at line rate, 0 for none
  bit     rx_line_rate       = 1;
  int     rx_gap_ppm         = 0;  // random idle beats inside received frames

  // STATE
  real    tx_credit          = 0;
  real    rx_credit          = 0;
  bytes_t tx_frame;
  bytes_t rx_q          [$];
  bit     rx_bad_q      [$];
  bytes_t rx_cur;
  bit     rx_cur_bad;
  int     rx_pos;
  bit     rx_hold;

  // COUNTERS
  longint tx_frames          = 0;
  longint tx_bytes           = 0;
  longint rx_frames          = 0;
  longint first_tx_cycle     = -1;
  longint frame_start        = 0;  // cycle of the first beat of the frame in progress
  longint last_tx_cycle      = 0;
  longint tx_stall_cycles    = 0;  // valid high and ready low
  longint tx_idle_cycles     = 0;  // valid low between frames

  function new(virtual bru_mac_if vif, int port, bru_cfg cfg);
    this.vif  = vif;
    this.port = port;
    this.cfg  = cfg;
  endfunction

  // Queue a frame for the receive side, bad sets TUSER on its last beat
  function void rx_send(bytes_t f, bit bad = 0);
    rx_q.push_back(f);
    rx_bad_q.push_back(bad);
  endfunction

  function bit rx_busy();
    return rx_q.size() != 0 || rx_cur.size() != 0;
  endfunction

  function void tx_sample();
    int n = 0;
    bit [7:0] keep = vif.tx_tkeep;
    bit seen_zero = 0;
    if (tx_frame.size() == 0) frame_start = bru_cycle();
    for (int i = 0; i < 8; i++) begin
      if (keep[i]) begin
        if (seen_zero)
          bru_log::error($sformatf("MAC%0d TX TKEEP %02h not packed from lane 0", port, keep));
        tx_frame.push_back(vif.tx_tdata[8*i+:8]);
        n++;
      end else seen_zero = 1;
    end
    if (n == 0) bru_log::error($sformatf("MAC%0d TX beat with TKEEP zero", port));
    if (!vif.tx_tlast && keep != 8'hff)
      bru_log::error($sformatf("MAC%0d TX TKEEP %02h on a beat that is not the last", port, keep));
    tx_credit -= n;
    if (vif.tx_tlast) begin
      int len = tx_frame.size();
      tx_credit -= FRAME_EXTRA + (len < MIN_FRAME ? MIN_FRAME - len : 0);
      tx_frames++;
      tx_bytes += len;
      if (first_tx_cycle < 0) first_tx_cycle = bru_cycle();
      last_tx_cycle = bru_cycle();
      foreach (sinks[i]) sinks[i].frame_tx(port, tx_frame);
      tx_frame.delete();
    end
  endfunction

  function void rx_drive();
    bit [63:0] data;
    bit [7:0] keep;
    int n;
    if (rx_hold) return;
    if (rx_cur.size() == 0) begin
      if (rx_q.size() == 0 || (rx_line_rate && rx_credit < 0)) begin
        vif.rx_tvalid = 0;
        return;
      end
      rx_cur = rx_q.pop_front();
      rx_cur_bad = rx_bad_q.pop_front();
      rx_pos = 0;
    end
    if ((rx_line_rate && rx_credit < 0) || bru_chance(rx_gap_ppm)) begin
      vif.rx_tvalid = 0;
      return;
    end
    n = rx_cur.size() - rx_pos;
    if (n > 8) n = 8;
    data = {$urandom, $urandom};
    for (int i = 0; i < n; i++) data[8*i+:8] = rx_cur[rx_pos+i];
    keep = 8'((16'h1 << n) - 1);
    vif.rx_tvalid = 1;
    vif.rx_tdata = data;
    vif.rx_tkeep = keep;
    vif.rx_tlast = rx_pos + n == rx_cur.size();
    vif.rx_tuser = (rx_pos + n == rx_cur.size()) ? rx_cur_bad : 1'b0;
    rx_hold = 1;
  endfunction

  function void rx_sample();
    int n;
    if (!(vif.rx_tvalid === 1'b1 && vif.rx_tready === 1'b1)) return;
    rx_hold = 0;
    n = rx_cur.size() - rx_pos;
    if (n > 8) n = 8;
    rx_credit -= n;
    rx_pos += n;
    if (rx_pos == rx_cur.size()) begin
      rx_credit -= FRAME_EXTRA + (rx_cur.size() < MIN_FRAME ? MIN_FRAME - rx_cur.size() : 0);
      rx_frames++;
      foreach (sinks[i]) sinks[i].frame_rx(port, rx_cur, rx_cur_bad);
      rx_cur.delete();
    end
  endfunction

  function void clear();
    tx_frame.delete();
    rx_q.delete();
    rx_bad_q.delete();
    rx_cur.delete();
    rx_hold   = 0;
    tx_credit = 0;
    rx_credit = 0;
    tx_frames = 0;
    tx_bytes  = 0;
  endfunction

  bit in_reset = 0;
  function void sample ();
    if (!vif.rst) begin
      if (vif.tx_tvalid === 1'b1 && vif.tx_tready !== 1'b1) tx_stall_cycles++;
      if (vif.tx_tvalid !== 1'b1 && tx_frame.size() == 0) tx_idle_cycles++;
      if (vif.tx_tvalid === 1'b1 && vif.tx_tready === 1'b1) tx_sample();
      rx_sample();
    end
    // Frames queued while rst is high go out in the first cycle after it
    if (vif.rst_next && !in_reset) clear();
    in_reset = vif.rst_next;
  endfunction

  function void drive();
    real rate;
    if (in_reset) begin
      vif.tx_tready = 0;
      vif.rx_tvalid = 0;
      return;
    end
    rate = cfg.port_bytes_per_clk(port);
    tx_credit += rate;
    if (tx_credit > rate && tx_credit > real'(tx_fifo_bytes))
      tx_credit = rate > real'(tx_fifo_bytes) ? rate : real'(tx_fifo_bytes);
    rx_credit += rate;
    if (rx_credit > rate) rx_credit = rate;
    vif.tx_tready = (!tx_line_rate || tx_credit > 0) && bru_chance(tx_ready_ppm);
    rx_drive();
  endfunction
endclass
