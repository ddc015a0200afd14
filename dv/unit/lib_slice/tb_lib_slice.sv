// Random valid and ready test of bru_axis_slice against a queue model.

// One slice with its source, sink and queue model.
module lib_slice_lane #(
    parameter int WIDTH = 32
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned valid_percent,
    input  int unsigned ready_percent,
    output int unsigned errors,
    output int unsigned transfers,
    output int unsigned occupancy
);

  // A register and a skid register
  localparam int CAPACITY = 2;

  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;

  bru_axis_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  logic [WIDTH-1:0] model             [$];
  logic [WIDTH-1:0] expected;
  logic             first_after_reset;

  initial begin
    errors = 0;
    transfers = 0;
    s_valid = 1'b0;
    m_ready = 1'b0;
    s_data = '0;
    first_after_reset = 1'b1;
  end

  assign occupancy = model.size();

  always @(posedge clk) begin
    if (rst) begin
      model.delete();
      s_valid <= 1'b0;
      m_ready <= 1'b0;
      first_after_reset <= 1'b1;
    end else begin
      first_after_reset <= 1'b0;
      // MODEL CHECK
      // The slice is ready exactly when its skid register is empty, except in the first cycle
      // after reset, when ready is still low.
      if (s_ready !== (!first_after_reset && model.size() < CAPACITY)) begin
        errors <= errors + 1;
        $display("%0t slice %0d bits: s_ready %b with %0d words held", $time, WIDTH, s_ready,
                 model.size());
      end
      if (m_valid !== (model.size() != 0)) begin
        errors <= errors + 1;
        $display("%0t slice %0d bits: m_valid %b with %0d words held", $time, WIDTH, m_valid,
                 model.size());
      end
      if (m_valid && m_ready) begin
        transfers <= transfers + 1;
        if (model.size() == 0) begin
          errors <= errors + 1;
        end else begin
          expected = model.pop_front();
          if (m_data !== expected) begin
            errors <= errors + 1;
            $display("%0t slice %0d bits: sent %h, expected %h", $time, WIDTH, m_data, expected);
          end
        end
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end
      // SOURCE
      if (!s_valid || s_ready) begin
        s_valid <= $urandom_range(99) < valid_percent;
        s_data  <= WIDTH'({$urandom, $urandom, $urandom});
      end
      // SINK
      m_ready <= $urandom_range(99) < ready_percent;
    end
  end

endmodule

module tb_lib_slice;

  localparam int LANES = 3;
  localparam int STREAM_CYCLES = 200;
  localparam int WATCHDOG_CYCLES = 100000;

  logic        clk = 1'b0;
  logic        rst = 1'b1;
  int unsigned seed;
  int unsigned valid_percent = 0;
  int unsigned ready_percent = 0;
  int unsigned errors            [LANES];
  int unsigned transfers         [LANES];
  int unsigned occupancy         [LANES];
  int unsigned widths            [LANES] = '{1, 32, 80};
  int unsigned transfers_before  [LANES];
  int unsigned cycle = 0;
  string       failure = "";

  always #5 clk = !clk;

  lib_slice_lane #(
      .WIDTH(1)
  ) lane0 (
      .clk,
      .rst,
      .valid_percent,
      .ready_percent,
      .errors(errors[0]),
      .transfers(transfers[0]),
      .occupancy(occupancy[0])
  );
  lib_slice_lane #(
      .WIDTH(32)
  ) lane1 (
      .clk,
      .rst,
      .valid_percent,
      .ready_percent,
      .errors(errors[1]),
      .transfers(transfers[1]),
      .occupancy(occupancy[1])
  );
  lib_slice_lane #(
      .WIDTH(80)
  ) lane2 (
      .clk,
      .rst,
      .valid_percent,
      .ready_percent,
      .errors(errors[2]),
      .transfers(transfers[2]),
      .occupancy(occupancy[2])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST lib_slice FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned valid, input int unsigned ready);
    valid_percent = valid;
    ready_percent = ready;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_pulse(input int unsigned cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // DIRECTED: STREAM, STALL, RELEASE
    foreach (transfers[lane]) transfers_before[lane] = transfers[lane];
    run(STREAM_CYCLES, 100, 100);
    foreach (transfers[lane]) begin
      // A cycle of ready low after reset and a cycle of latency
      if (transfers[lane] - transfers_before[lane] < STREAM_CYCLES - 3 && failure == "") begin
        failure = $sformatf(
            "%0d bits: %0d transfers in %0d streaming cycles",
            widths[lane],
            transfers[lane] - transfers_before[lane],
            STREAM_CYCLES
        );
      end
    end
    run(20, 100, 0);
    run(20, 100, 100);
    run(20, 0, 100);

    // RANDOM WITH BACKPRESSURE AND RESET UNDER TRAFFIC
    for (int round = 0; round < 60; round++) begin
      run($urandom_range(300, 20), $urandom_range(100, 0), $urandom_range(100, 0));
      if ($urandom_range(3) == 0) begin
        reset_pulse($urandom_range(3, 1));
      end
    end
    run(20, 0, 100);

    foreach (errors[lane]) begin
      $display("slice %0d bits: %0d transfers", widths[lane], transfers[lane]);
      if (errors[lane] != 0 && failure == "") begin
        failure = $sformatf("%0d bits: %0d mismatches", widths[lane], errors[lane]);
      end
      if (occupancy[lane] != 0 && failure == "") begin
        failure =
            $sformatf("%0d bits: %0d words left after the drain", widths[lane], occupancy[lane]);
      end
    end
    if (failure == "") begin
      $display("TEST lib_slice PASS");
    end else begin
      $display("TEST lib_slice FAIL %s", failure);
    end
    $finish;
  end

endmodule
