// Common part of the scheduler testbenches.
// The including testbench declares TEST_NAME and WATCHDOG_CYCLES first.

  // PARAMETERS
  localparam int PORT = 1;
  localparam int OTHER_PORT = 2;
  localparam int NUM_DESTS = 32;
  localparam int CLK_MHZ = 533;
  localparam int QUEUE_WORDS = 576;
  localparam int QUEUE_FRAMES = 32;
  localparam int OVERHEAD = 98;
  localparam int MAX_PAYLOAD = 8940;
  localparam int RESERVE_WORDS = 281;
  localparam int MIX_FRAME = 1400 + OVERHEAD;  // largest frame of the event mix
  localparam int RATE_25G = 3125;  // bytes per microsecond
  localparam int RATE_10G = 1250;
  localparam int FULL_INTAKE = 65535;

  // PORTS
  logic                    clk = 1'b0;
  logic                    rst = 1'b1;
  logic                    cfg_port_rate_25g;
  logic                    cfg_dest_we;
  logic [             4:0] cfg_dest_index;
  logic                    cfg_dest_enable;
  logic [             1:0] cfg_dest_port;
  logic [             7:0] cfg_port_retx_share;
  logic [             7:0] cfg_dest_weight;
  logic [            15:0] cfg_dest_intake_rate;
  logic [            15:0] cfg_dest_intake_burst;
  logic [            15:0] cfg_dest_retx_rate;
  logic [NUM_DESTS*16-1:0] s_dest_intake_rate;
  logic [   NUM_DESTS-1:0] s_dest_ready;
  logic [   NUM_DESTS-1:0] s_dest_window_room;
  logic [   NUM_DESTS-1:0] s_dest_quota_room;
  logic [   NUM_DESTS-1:0] s_dest_resolved;
  logic [   NUM_DESTS-1:0] s_dest_halted;
  logic                    m_cut_valid;
  logic                    m_cut_ready;
  logic [             4:0] m_cut_dest;
  logic                    s_cut_done_valid;
  logic                    s_cut_done_ok;
  logic [             4:0] s_cut_done_dest;
  logic [            13:0] s_cut_done_length;
  logic                    s_queue_credit_valid;
  logic [             8:0] s_queue_credit_words;
  logic                    s_retx_sent_valid;
  logic [             4:0] s_retx_sent_dest;
  logic [            13:0] s_retx_sent_length;
  logic                    s_tick;
  logic                    s_refill_valid = 1'b0;
  logic [             4:0] s_refill_dest = '0;
  logic                    s_expiry_valid = 1'b0;
  logic [             4:0] s_expiry_dest = '0;
  logic [   NUM_DESTS-1:0] m_dest_cut_busy;
  logic [   NUM_DESTS-1:0] m_dest_pop_allow;

  always #5 clk = !clk;

  // SURROUNDINGS
  `include "sched_cycle_model.svh"

  // UNIT UNDER TEST
  bru_egress_sched #(
      .PORT        (PORT),
      .NUM_DESTS   (NUM_DESTS),
      .CLK_MHZ     (CLK_MHZ),
      .QUEUE_WORDS (QUEUE_WORDS),
      .QUEUE_FRAMES(QUEUE_FRAMES)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_port_rate_25g    (cfg_port_rate_25g),
      .cfg_port_retx_share  (cfg_port_retx_share),
      .cfg_dest_we          (cfg_dest_we),
      .cfg_dest_index       (cfg_dest_index),
      .cfg_dest_enable      (cfg_dest_enable),
      .cfg_dest_port        (cfg_dest_port),
      .cfg_dest_weight      (cfg_dest_weight),
      .cfg_dest_intake_burst(cfg_dest_intake_burst),
      .cfg_dest_retx_rate   (cfg_dest_retx_rate),
      .s_dest_intake_rate   (s_dest_intake_rate),
      .s_dest_ready         (s_dest_ready),
      .s_dest_window_room   (s_dest_window_room),
      .s_dest_quota_room    (s_dest_quota_room),
      .s_dest_resolved      (s_dest_resolved),
      .s_dest_halted        (s_dest_halted),
      .m_cut_valid          (m_cut_valid),
      .m_cut_ready          (m_cut_ready),
      .m_cut_dest           (m_cut_dest),
      .s_cut_done_valid     (s_cut_done_valid),
      .s_cut_done_ok        (s_cut_done_ok),
      .s_cut_done_dest      (s_cut_done_dest),
      .s_cut_done_length    (s_cut_done_length),
      .s_queue_credit_valid (s_queue_credit_valid),
      .s_queue_credit_words (s_queue_credit_words),
      .s_retx_sent_valid    (s_retx_sent_valid),
      .s_retx_sent_length   (s_retx_sent_length),
      .s_pop_valid          (s_pop_valid),
      .s_pop_dest           (s_pop_dest),
      .s_pop_length         (s_pop_length),
      .s_pop_retries        (s_pop_retries),
      .s_expiry_valid       (s_expiry_valid),
      .s_expiry_dest        (s_expiry_dest),
      .s_tick               (s_tick),
      .s_refill_valid       (s_refill_valid),
      .s_refill_dest        (s_refill_dest),
      .m_dest_cut_busy      (m_dest_cut_busy),
      .m_dest_pop_allow     (m_dest_pop_allow)
  );

  assign pop_gate = m_dest_pop_allow;

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST %s FAIL watchdog after %0d cycles", TEST_NAME, WATCHDOG_CYCLES);
    $finish;
  end

  // WEIGHTED TRAFFIC
  // The eight destinations of a phase are backlogged with unequal weights until they have
  // taken target_frames frames between them, and then the traffic drains. Cuts are refused
  // at weighted_refuse per mille.
  int unsigned weighted_refuse = 20;
  int weighted_stop_cycle = 0;
  int weighted_latency_high = 60;  // the cycle in which the destinations stopped being ready
  task automatic weighted_traffic(int which, string name, bit fast, int dests[8],
                                  int weights[8], int target_frames, output int counted);
    int counted_start = 0;
    int waited = 0;
    phase = which + 1;
    foreach (dests[index]) counted_start += frames_ok[dests[index]];
    rate_25g = fast;
    p_cut_ready = 70;
    latency_low = 8;
    latency_high = weighted_latency_high;
    p_refuse = weighted_refuse;
    p_stall = 0;
    for (int index = 0; index < 8; index++) begin
      int dest = dests[index];
      streams[dest] = new();
      set_inputs(dest, 1'b1);
      write_row(dest, 1'b1, PORT, weights[index], FULL_INTAKE, FULL_INTAKE);
    end
    // Ready destinations elsewhere or disabled must never be granted.
    write_row(3, 1'b1, OTHER_PORT, 16, FULL_INTAKE, FULL_INTAKE);
    set_inputs(3, 1'b1);
    set_inputs(4, 1'b1);
    wait_rows();
    counted = 0;
    while (counted < target_frames && waited < 4_000_000) begin
      @(posedge clk);
      waited++;
      counted = -counted_start;
      foreach (dests[index]) counted += frames_ok[dests[index]];
    end
    if (waited >= 4_000_000) fail($sformatf("%s: phase did not finish", name));
    weighted_stop_cycle = cycle;
    quiet_all();
    drain(100_000);
  endtask

  // START AND VERDICT
  // The seed goes to the generator of the calling thread, which draws the streams.
  task automatic start_test();
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      streams[dest] = new();
      frames_ok[dest] = 0;
      retx_bytes[dest] = 0;
    end
    retx_total = 0;
    reset_models();
    quiet_all();
    cfg_dest_we = 1'b0;
    cfg_port_rate_25g = 1'b1;
    cfg_port_retx_share = 8'd26;
    m_cut_ready = 1'b0;
    s_cut_done_valid = 1'b0;
    s_queue_credit_valid = 1'b0;
    s_retx_sent_valid = 1'b0;
    s_tick = 1'b0;
    s_dest_ready = '0;
    s_dest_window_room = '0;
    s_dest_quota_room = '0;
    s_dest_resolved = '0;
    s_dest_halted = '0;
    while (rst) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic finish_test();
    if (failures.size() == 0) begin
      $display("TEST %s PASS", TEST_NAME);
    end else begin
      $display("TEST %s FAIL %s (%0d errors)", TEST_NAME, failures[0], failures.size());
    end
    $finish;
  endtask
