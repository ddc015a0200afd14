// RTT estimator test: random samples, session starts and row writes against a per-destination model, and steady and jittered round trips against the timer's firing margin.
module tb_rtt;

  localparam int NUM_DESTS = 32;
  localparam int APPLY_DELAY = 3;  // cycles before a sample can no longer be dropped by a clear
  localparam int SETTLE = 8;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int READ_AHEAD_US = 2;  // lead of the timer's firing before its deadline
  localparam int MARGIN_US = READ_AHEAD_US + 2;  // G
  localparam int WARM_SAMPLES = 40;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [            31:0] s_time_us = 32'd1000;
  logic                    cfg_dest_we = 1'b0;
  logic [             4:0] cfg_dest_index = '0;
  logic                    cfg_dest_enable = 1'b0;
  logic [            15:0] cfg_dest_rto_min = '0;
  logic [            15:0] cfg_dest_rto_max = '0;
  logic                    s_sample_valid = 1'b0;
  logic [             4:0] s_sample_dest = '0;
  logic [            31:0] s_sample_echo = '0;
  logic                    s_session_valid = 1'b0;
  logic [             4:0] s_session_dest = '0;
  logic [NUM_DESTS*16-1:0] m_dest_rto;
  logic [NUM_DESTS*16-1:0] m_dest_srtt;
  logic [   NUM_DESTS-1:0] m_dest_srtt_valid;

  bru_rtt #(
      .NUM_DESTS(NUM_DESTS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_time_us        (s_time_us),
      .cfg_dest_we      (cfg_dest_we),
      .cfg_dest_index   (cfg_dest_index),
      .cfg_dest_enable  (cfg_dest_enable),
      .cfg_dest_rto_min (cfg_dest_rto_min),
      .cfg_dest_rto_max (cfg_dest_rto_max),
      .s_sample_valid   (s_sample_valid),
      .s_sample_dest    (s_sample_dest),
      .s_sample_echo    (s_sample_echo),
      .s_session_valid  (s_session_valid),
      .s_session_dest   (s_session_dest),
      .m_dest_rto       (m_dest_rto),
      .m_dest_srtt      (m_dest_srtt),
      .m_dest_srtt_valid(m_dest_srtt_valid)
  );

  int errors = 0;
  longint samples = 0;
  longint dropped = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // MODEL
  // SRTT in 1/8 us and RTTVAR in 1/4 us
  int srtt8  [NUM_DESTS];
  int rttvar4[NUM_DESTS];
  bit valid  [NUM_DESTS];
  bit enable [NUM_DESTS];
  int rto_min[NUM_DESTS];
  int rto_max[NUM_DESTS];

  typedef struct {
    longint at;
    int dest;
    int sample;
  } sample_t;
  sample_t pending[$];

  function automatic void model_reset();
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      valid[dest]   = 1'b0;
      enable[dest]  = 1'b0;
      rto_min[dest] = 200;
      rto_max[dest] = 10000;
    end
    pending.delete();
  endfunction

  function automatic void apply(int dest, int sample);
    int error;
    samples++;
    if (!valid[dest]) begin
      srtt8[dest]   = 8 * sample;
      rttvar4[dest] = 2 * sample;
      valid[dest]   = 1'b1;
      return;
    end
    error = sample - srtt8[dest] / 8;
    rttvar4[dest] = rttvar4[dest] + ((error < 0) ? -error : error) - rttvar4[dest] / 4;
    srtt8[dest] = srtt8[dest] + sample - srtt8[dest] / 8;
  endfunction

  function automatic int expected_srtt(int dest);
    return srtt8[dest] / 8;
  endfunction

  function automatic int expected_rto(int dest);
    int srtt_up;
    int spread;
    int sum;
    if (!valid[dest]) return rto_max[dest];
    srtt_up = (srtt8[dest] + 7) / 8;
    spread  = rttvar4[dest] + READ_AHEAD_US;
    if (spread < MARGIN_US) spread = MARGIN_US;
    sum = srtt_up + spread;
    if (sum > rto_max[dest]) return rto_max[dest];
    if (sum < rto_min[dest]) return rto_min[dest];
    return sum;
  endfunction

  // The model sees inputs at the clock edge the DUT sees them.
  always @(posedge clk) begin
    if (rst) begin
      model_reset();
    end else begin
      while (pending.size() != 0 && pending[0].at + APPLY_DELAY <= cycle) begin
        sample_t entry;
        entry = pending.pop_front();
        apply(entry.dest, entry.sample);
      end
      if (s_sample_valid) begin
        sample_t entry;
        logic [31:0] age;
        age = s_time_us - s_sample_echo;
        entry.at = cycle;
        entry.dest = s_sample_dest;
        entry.sample = (age > 65535) ? 65535 : int'(age);
        pending.push_back(entry);
      end
      if (s_session_valid) clear(s_session_dest);
      if (cfg_dest_we) begin
        if (cfg_dest_enable && !enable[cfg_dest_index]) clear(cfg_dest_index);
        enable[cfg_dest_index]  = cfg_dest_enable;
        rto_min[cfg_dest_index] = cfg_dest_rto_min;
        rto_max[cfg_dest_index] = cfg_dest_rto_max;
      end
    end
  end

  // A clear drops the destination's samples of this cycle and the two before.
  function automatic void clear(int dest);
    sample_t kept[$];
    foreach (pending[index]) begin
      if (pending[index].dest == dest && pending[index].at + APPLY_DELAY > cycle) dropped++;
      else kept.push_back(pending[index]);
    end
    pending = kept;
    valid[dest] = 1'b0;
  endfunction

  task automatic compare(string phase);
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      if (m_dest_srtt_valid[dest] !== valid[dest]) begin
        fail($sformatf(
             "%s: destination %0d SRTT valid %0b, expected %0b",
             phase,
             dest,
             m_dest_srtt_valid[dest],
             valid[dest]
             ));
      end
      if (valid[dest] && m_dest_srtt[dest*16+:16] !== 16'(expected_srtt(dest))) begin
        fail($sformatf(
             "%s: destination %0d SRTT %0d, expected %0d",
             phase,
             dest,
             m_dest_srtt[dest*16+:16],
             expected_srtt(
                 dest
             )
             ));
      end
      if (m_dest_rto[dest*16+:16] !== 16'(expected_rto(dest))) begin
        fail($sformatf(
             "%s: destination %0d RTO %0d, expected %0d",
             phase,
             dest,
             m_dest_rto[dest*16+:16],
             expected_rto(
                 dest
             )
             ));
      end
    end
  endtask

  // DRIVERS
  task automatic row(int dest, bit on, int minimum, int maximum);
    cfg_dest_we <= 1'b1;
    cfg_dest_index <= dest[4:0];
    cfg_dest_enable <= on;
    cfg_dest_rto_min <= minimum[15:0];
    cfg_dest_rto_max <= maximum[15:0];
    @(negedge clk);
    cfg_dest_we <= 1'b0;
  endtask

  task automatic settle_and_compare(string phase);
    s_sample_valid <= 1'b0;
    s_session_valid <= 1'b0;
    cfg_dest_we <= 1'b0;
    repeat (SETTLE) @(negedge clk);
    compare(phase);
  endtask

  int rtt_mean[NUM_DESTS];

  task automatic random_cycle(int focus);
    int dest;
    int choice = $urandom_range(99);
    s_time_us <= s_time_us + $urandom_range(3);
    s_sample_valid <= 1'b0;
    s_session_valid <= 1'b0;
    cfg_dest_we <= 1'b0;
    dest = ($urandom_range(3) == 0) ? $urandom_range(NUM_DESTS - 1) : focus;
    if (choice < 70) begin
      int rtt;
      case ($urandom_range(
          9
      ))
        0: rtt = $urandom_range(80000);  // saturates
        1: rtt = -$urandom_range(50);  // echo from the future
        default: rtt = rtt_mean[dest] + $urandom_range(rtt_mean[dest] / 2);
      endcase
      s_sample_valid <= 1'b1;
      s_sample_dest  <= dest[4:0];
      s_sample_echo  <= s_time_us - rtt;
    end else if (choice < 74) begin
      s_session_valid <= 1'b1;
      s_session_dest  <= dest[4:0];
    end else if (choice < 78) begin
      int minimum = 1 + $urandom_range(400);
      cfg_dest_we <= 1'b1;
      cfg_dest_index <= dest[4:0];
      cfg_dest_enable <= ($urandom_range(2) != 0);
      cfg_dest_rto_min <= minimum[15:0];
      cfg_dest_rto_max <= 16'(minimum + $urandom_range(30000));
    end
    @(negedge clk);
  endtask

  // ROUND TRIPS AGAINST THE FIRING MARGIN
  // A frame sent at a phase p of its tick with a round trip r gives the sample floor(p + r). Its
  // timer fires READ_AHEAD_US ticks before the deadline, and it fires after the ack while the RTO
  // is above the sample + READ_AHEAD_US. The check takes the largest sample since the warm-up.
  task automatic round_trips(int dest, int rtt_ns, int jitter_ns, int count);
    string phase = $sformatf("round trip %0d ns, jitter %0d ns", rtt_ns, jitter_ns);
    int largest = 0;
    int closest = 1 << 30;
    int rto_low = 1 << 30;
    int rto_high = 0;
    row(dest, 1'b1, 1, 65535);
    s_session_valid <= 1'b1;
    s_session_dest  <= dest[4:0];
    @(negedge clk);
    settle_and_compare({phase, ": session start"});
    for (int index = 0; index < count; index++) begin
      int sample = (int'($urandom_range(999)) + rtt_ns + int'($urandom_range(jitter_ns))) / 1000;
      int rto;
      s_sample_valid <= 1'b1;
      s_sample_dest  <= dest[4:0];
      s_sample_echo  <= s_time_us - 32'(sample);
      @(negedge clk);
      settle_and_compare(phase);
      if (index < WARM_SAMPLES) continue;
      rto = int'(m_dest_rto[dest*16+:16]);
      if (sample > largest) largest = sample;
      if (rto - largest < closest) closest = rto - largest;
      if (rto < rto_low) rto_low = rto;
      if (rto > rto_high) rto_high = rto;
      if (rto <= largest + READ_AHEAD_US) begin
        fail(
            $sformatf(
            "%s: RTO %0d not above the largest sample %0d + %0d", phase, rto, largest, READ_AHEAD_US
            ));
      end
    end
    $display("%s: RTO %0d to %0d after %0d samples, RTO less the largest sample at least %0d",
             phase, rto_low, rto_high, WARM_SAMPLES, closest);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST rtt FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // MAIN
  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("rtt test seed %0d", seed);
    for (int dest = 0; dest < NUM_DESTS; dest++) rtt_mean[dest] = 5 + $urandom_range(3000);
    repeat (4) @(negedge clk);
    rst <= 1'b0;
    // a sample in the first cycle after the reset
    s_sample_valid <= 1'b1;
    s_sample_dest <= 5'd0;
    s_sample_echo <= s_time_us - 32'd77;
    @(negedge clk);
    settle_and_compare("after reset");

    // defaults before the first sample, then rows
    for (int dest = 0; dest < NUM_DESTS; dest++) row(dest, 1'b1, 50 + dest, 20000 + dest);
    settle_and_compare("rows");

    // back-to-back samples of one destination
    for (int index = 0; index < 200; index++) begin
      s_sample_valid <= 1'b1;
      s_sample_dest <= 5'd3;
      s_sample_echo <= s_time_us - 32'(100 + $urandom_range(900));
      s_time_us <= s_time_us + 1;
      @(negedge clk);
    end
    settle_and_compare("back to back");

    // random traffic, compared at quiet points
    for (int burst = 0; burst < 3000; burst++) begin
      int focus = $urandom_range(NUM_DESTS - 1);
      repeat (1 + $urandom_range(12)) random_cycle(focus);
      settle_and_compare("random");
    end

    // a steady round trip whose samples alternate between two floors
    round_trips(7, 470300, 0, 400);
    round_trips(8, 300000, 0, 400);

    // jitter of 1 to 3 us
    for (int jitter = 1; jitter <= 3; jitter++) begin
      round_trips(9, 470300, 1000 * jitter, 600);
      round_trips(10, 300000, 1000 * jitter, 600);
    end

    // reset in the middle of traffic
    repeat (20) random_cycle(4);
    rst <= 1'b1;
    @(negedge clk);
    s_sample_valid <= 1'b0;
    repeat (2) @(negedge clk);
    rst <= 1'b0;
    s_sample_valid <= 1'b1;
    s_sample_dest <= 5'd4;
    s_sample_echo <= s_time_us - 32'd300;
    @(negedge clk);
    settle_and_compare("after a second reset");

    $display("samples %0d applied, %0d dropped by a clear", samples, dropped);
    if (errors == 0) $display("TEST rtt PASS");
    else $display("TEST rtt FAIL %0d errors", errors);
    $finish;
  end

endmodule
