// Unit test of bru_ctrl at full and reduced size against an independent register model.
module tb_ctrl;
  import bru_regs_pkg::*;
  import ctrl_env_pkg::*;
  import ctrl_tests_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SMALL_DESTS = 8;
  localparam int SMALL_FRAME_STATE = 1024;
  localparam int SMALL_STAGING = 16;
  localparam int SMALL_CLK_MHZ = 10;

  logic clk = 1'b0;
  always #5 clk = !clk;

  ctrl_if full_bus (clk);
  ctrl_if small_bus (clk);

  ctrl_dut #(.NUM_DESTS(32)) full (.bus(full_bus));

  ctrl_dut #(
      .NUM_DESTS          (SMALL_DESTS),
      .FRAME_STATE_ENTRIES(SMALL_FRAME_STATE),
      .STAGING_PAGES      (SMALL_STAGING),
      .CLK_MHZ            (SMALL_CLK_MHZ)
  ) reduced (
      .bus(small_bus)
  );

  ctrl_model   full_model;
  ctrl_model   small_model;
  ctrl_env     full_env;
  ctrl_env     small_env;
  ctrl_tests   full_tests;
  ctrl_tests   small_tests;
  int unsigned seed;
  longint      cycles = 0;

  // COMMIT LATENCY
  // Cycles from the cycle a write is taken to the cycle of a row write.
  longint      write_taken_cycle = 0;
  longint      stream_latency = 0;
  longint      dest_latency = 0;

  always @(posedge clk) begin
    if (full_bus.awvalid && full_bus.awready) write_taken_cycle <= cycles;
    if (full_bus.stream_we) stream_latency <= cycles - write_taken_cycle;
    if (full_bus.dest_we) dest_latency <= cycles - write_taken_cycle;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST ctrl FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // HIGH HALF AND LATCH
  // The low halves of two counters are loaded near their carry by writing the
  // counter RAM from the testbench, since the block cannot count that far in a
  // simulation. The slot of a counter is {row, counter} with rows as in bru_stats.
  task automatic preload(int address, longint unsigned count);
    int row;
    int slot;
    if (address >= BRU_STAT_DEST_BASE) begin
      row = 10 + (address - BRU_STAT_DEST_BASE) / BRU_STAT_DEST_STRIDE;
    end else if (address >= BRU_STAT_PORT_BASE) begin
      row = 6 + (address - BRU_STAT_PORT_BASE) / BRU_STAT_PORT_STRIDE;
    end else if (address >= BRU_STAT_LINK_BASE) begin
      row = 2 + (address - BRU_STAT_LINK_BASE) / BRU_STAT_LINK_STRIDE;
    end else begin
      row = (address - BRU_STAT_GLOBAL_BASE) / 64;
    end
    slot = row * 8 + (address % 64) / 8;
    // A sweep write-back of the slot may land just after the deposit, so it is
    // repeated until the RAM keeps it.
    for (int attempt = 0; attempt < 8; attempt++) begin
      @(negedge clk);
      full.dut.stats.counters.memory[slot] = count;
      repeat (4) @(negedge clk);
      if (full.dut.stats.counters.memory[slot] == count) break;
    end
    if (full.dut.stats.counters.memory[slot] != count) full_env.error("counter preload failed");
    full_model.count[address] = count;
  endtask

  task automatic test_high_half();
    bit [31:0] data;
    bit [1:0] resp;
    int bytes_counter = full_env.port_counter(1, 1);
    int frames_counter = full_env.port_counter(1, 0);
    int retry_counter = BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO;
    full_tests.wait_cycles(800);
    preload(bytes_counter, 64'h0000_0001_ffff_f000);
    preload(frames_counter, 64'hffff_ffff_ffff_ffff);
    preload(retry_counter, 64'h0000_0002_ffff_ffff);
    full_env.bytes_only = 1;
    full_env.traffic_percent = 100;
    full_env.traffic_on = 1;
    for (int step = 0; step < 4000; step++) begin
      @(posedge clk);
      if (full_model.counter(
              bytes_counter
          ) >= 64'h0000_0002_0000_1000 && full_model.counter(
              frames_counter
          ) > 0 && full_model.counter(
              frames_counter
          ) < 64'h0000_0000_0000_1000) begin
        break;
      end
    end
    full_env.traffic_on = 0;
    full_env.bytes_only = 0;
    full_tests.wait_cycles(8);
    if (full_model.counter(bytes_counter) < 64'h0000_0002_0000_0000) begin
      full_env.error("byte traffic did not carry into the high half");
    end
    if (full_model.counter(frames_counter) > 64'h0000_0000_0000_1000) begin
      full_env.error("frame counter did not wrap");
    end
    full_env.counter_check(bytes_counter);
    full_env.counter_check(frames_counter);
    // One pulse carries the retry counter into its high half.
    full_env.vif.write_retry <= 1;
    @(posedge clk);
    full_env.vif.write_retry <= 0;
    full_tests.wait_cycles(4);
    full_env.counter_check(retry_counter);
    // Every high half read returns the latch of the last low half read.
    full_env.read(bytes_counter, data, resp);
    full_env.read(retry_counter, data, resp);
    full_env.read(bytes_counter + 4, data, resp);
    if (data !== 32'h0000_0003)
      full_env.error($sformatf("latch holds %08h after two low reads", data));
    full_env.read(frames_counter + 4, data, resp);
    if (data !== 32'h0000_0003)
      full_env.error($sformatf("high read of another counter gave %08h", data));
    full_env.read(BRU_STAT_GLOBAL_BASE + 'h80, data, resp);
    full_env.read(frames_counter + 4, data, resp);
    if (data !== 32'h0000_0003) full_env.error("a hole read changed the latch");
  endtask

  // SEQUENCE
  task automatic run_full(ctrl_tests tests);
    tests.reset_block(5);
    tests.test_reset_values();
    tests.test_global_checks();
    tests.test_port_commits();
    tests.test_stream_commits();
    tests.test_stream_held();
    tests.test_dest_commits();
    tests.test_deferred();
    tests.test_failover();
    tests.test_failover_burst();
    tests.test_restart();
    tests.test_restart_end();
    tests.test_swap_in_commit();
    tests.test_swap_priority();
    tests.test_epoch();
    tests.test_stream_quota();
    tests.test_concurrent();
    tests.measure_latency();
    $display("full: stream commit to row write %0d cycles, destination %0d cycles", stream_latency,
             dest_latency);
    tests.test_live();
    tests.test_interrupts();
    tests.test_same_cycle();
    tests.test_counters(6);
    test_high_half();
    tests.test_random_commits(150);
    tests.test_reset_traffic();
    tests.test_unmapped();
    tests.test_strobes(60);
    tests.env.gap_max = 1;
    tests.test_walk();
    tests.env.gap_max = 3;
    tests.test_time();
  endtask

  task automatic run_small(ctrl_tests tests);
    tests.reset_block(4);
    tests.test_reset_values();
    tests.test_port_commits();
    tests.test_stream_commits();
    tests.test_stream_held();
    tests.test_dest_commits();
    tests.test_epoch();
    tests.test_live();
    tests.test_counters(3);
    tests.test_random_commits(80);
    tests.test_reset_traffic();
    tests.env.gap_max = 1;
    tests.test_walk();
    tests.env.gap_max = 3;
    tests.test_time();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    full_model = new(32, 16384, 256, 533);
    small_model = new(SMALL_DESTS, SMALL_FRAME_STATE, SMALL_STAGING, SMALL_CLK_MHZ);
    full_env = new(full_bus, full_model, "full");
    small_env = new(small_bus, small_model, "small");
    full_tests = new(full_env);
    small_tests = new(small_env);
    full_bus.rst = 1'b1;
    small_bus.rst = 1'b1;
    full_env.clear_inputs();
    small_env.clear_inputs();
    fork
      full_env.run();
      small_env.run();
    join_none
    fork
      run_full(full_tests);
      run_small(small_tests);
    join
    if (full_env.errors + small_env.errors == 0) begin
      $display("TEST ctrl PASS");
    end else begin
      $display("TEST ctrl FAIL %0d errors, first: %s", full_env.errors + small_env.errors,
               (full_env.first_error != "") ? full_env.first_error : small_env.first_error);
    end
    $finish;
  end

endmodule
