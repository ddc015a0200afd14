// Test of bru_rotator against a byte-by-byte rotation model.

// One rotator with its stimulus and model.
module lib_rotator_lane #(
    parameter int BYTES = 32
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned valid_percent,
    output int unsigned errors,
    output int unsigned words
);

  localparam int SHIFT_W = $clog2(BYTES);
  localparam int LATENCY = 2;

  typedef struct {
    logic               valid;
    logic [8*BYTES-1:0] data;
  } result_t;

  logic               s_valid;
  logic [8*BYTES-1:0] s_data;
  logic [SHIFT_W-1:0] s_shift;
  logic               m_valid;
  logic [8*BYTES-1:0] m_data;

  bru_rotator #(
      .BYTES(BYTES)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_data (s_data),
      .s_shift(s_shift),
      .m_valid(m_valid),
      .m_data (m_data)
  );

  // MODEL
  function automatic logic [8*BYTES-1:0] rotate(input logic [8*BYTES-1:0] data, input int shift);
    logic [8*BYTES-1:0] result;
    for (int position = 0; position < BYTES; position++) begin
      result[8*position+:8] = data[8*((position+shift)%BYTES)+:8];
    end
    return result;
  endfunction

  result_t pipeline[$];
  result_t entry;
  result_t idle = '{valid: 1'b0, data: '0};

  initial begin
    errors  = 0;
    words   = 0;
    s_valid = 1'b0;
    s_data  = '0;
    s_shift = '0;
  end

  always @(posedge clk) begin
    if (rst) begin
      pipeline.delete();
      repeat (LATENCY) pipeline.push_back(idle);
      s_valid <= 1'b0;
    end else begin
      // CHECK
      if (pipeline.size() == LATENCY) begin
        entry = pipeline.pop_front();
        if (m_valid !== entry.valid || (entry.valid && m_data !== entry.data)) begin
          errors <= errors + 1;
          $display("%0t rotator %0d bytes: valid %b data %h, expected valid %b data %h", $time,
                   BYTES, m_valid, m_data, entry.valid, entry.data);
        end
        if (entry.valid) begin
          words <= words + 1;
        end
      end
      pipeline.push_back('{valid: s_valid, data: rotate(s_data, int'(s_shift))});
      // STIMULUS
      s_valid <= $urandom_range(99) < valid_percent;
      s_shift <= SHIFT_W'($urandom);
      for (int position = 0; position < BYTES; position++) begin
        s_data[8*position+:8] <= 8'($urandom);
      end
    end
  end

endmodule

module tb_lib_rotator;

  localparam int LANES = 5;
  localparam int WATCHDOG_CYCLES = 100000;

  logic        clk = 1'b0;
  logic        rst = 1'b1;
  int unsigned seed;
  int unsigned valid_percent = 0;
  int unsigned errors            [LANES];
  int unsigned words             [LANES];
  int unsigned widths            [LANES] = '{4, 8, 16, 32, 64};
  int unsigned cycle = 0;
  string       failure = "";

  always #5 clk = !clk;

  lib_rotator_lane #(
      .BYTES(4)
  ) lane0 (
      .clk,
      .rst,
      .valid_percent,
      .errors(errors[0]),
      .words (words[0])
  );
  lib_rotator_lane #(
      .BYTES(8)
  ) lane1 (
      .clk,
      .rst,
      .valid_percent,
      .errors(errors[1]),
      .words (words[1])
  );
  lib_rotator_lane #(
      .BYTES(16)
  ) lane2 (
      .clk,
      .rst,
      .valid_percent,
      .errors(errors[2]),
      .words (words[2])
  );
  lib_rotator_lane #(
      .BYTES(32)
  ) lane3 (
      .clk,
      .rst,
      .valid_percent,
      .errors(errors[3]),
      .words (words[3])
  );
  lib_rotator_lane #(
      .BYTES(64)
  ) lane4 (
      .clk,
      .rst,
      .valid_percent,
      .errors(errors[4]),
      .words (words[4])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST lib_rotator FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned valid);
    valid_percent = valid;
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

    // BACK TO BACK, THEN RANDOM GAPS WITH RESET UNDER TRAFFIC
    run(1000, 100);
    for (int round = 0; round < 40; round++) begin
      run($urandom_range(200, 20), $urandom_range(100, 0));
      if ($urandom_range(3) == 0) begin
        reset_pulse($urandom_range(3, 1));
      end
    end
    run(5, 0);

    foreach (errors[lane]) begin
      $display("rotator %0d bytes: %0d words checked", widths[lane], words[lane]);
      if (errors[lane] != 0 && failure == "") begin
        failure = $sformatf("%0d bytes: %0d mismatches", widths[lane], errors[lane]);
      end
      if (words[lane] < 1000 && failure == "") begin
        failure = $sformatf("%0d bytes: only %0d words checked", widths[lane], words[lane]);
      end
    end
    if (failure == "") begin
      $display("TEST lib_rotator PASS");
    end else begin
      $display("TEST lib_rotator FAIL %s", failure);
    end
    $finish;
  end

endmodule
