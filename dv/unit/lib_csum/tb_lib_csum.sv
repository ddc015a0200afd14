// Test of bru_csum_add against a plain integer one's-complement sum, with a running frame sum.

// One adder with its stimulus and model.
module lib_csum_lane #(
    parameter int WORDS = 16
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned valid_percent,
    input  int unsigned pattern,
    output int unsigned errors,
    output int unsigned sums
);

  localparam int BYTES = 2 * WORDS;
  localparam int LATENCY = 2;

  typedef struct {
    logic        valid;
    logic [15:0] sum;
  } result_t;

  logic               s_valid;
  logic [8*BYTES-1:0] s_data;
  logic               m_valid;
  logic [       15:0] m_sum;

  bru_csum_add #(
      .WORDS(WORDS)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_sum  (m_sum)
  );

  // MODEL
  // Word j is {byte 2j, byte 2j + 1}; the plain sum is folded until it fits 16 bits.
  function automatic logic [15:0] ones_sum(input logic [8*BYTES-1:0] data);
    longint unsigned total = 0;
    for (int word = 0; word < WORDS; word++) begin
      total += {data[16*word+:8], data[16*word+8+:8]};
    end
    while (total > 'hffff) total = (total & 'hffff) + (total >> 16);
    return 16'(total);
  endfunction

  function automatic logic [7:0] pattern_byte(input int unsigned kind);
    case (kind)
      0: return 8'($urandom);
      1: return 8'h00;
      2: return 8'hff;
      default: return ($urandom_range(1) == 0) ? 8'hff : 8'($urandom_range(1));
    endcase
  endfunction

  result_t                pipeline                          [$];
  result_t                entry;
  result_t                idle = '{valid: 1'b0, sum: 16'h0};
  // Running frame sum from the adder's results and from the model, added with end-around carry.
  longint unsigned        frame_model;
  logic            [15:0] frame_sum;
  logic            [16:0] frame_plain;

  initial begin
    errors = 0;
    sums = 0;
    s_valid = 1'b0;
    s_data = '0;
    frame_model = 0;
    frame_sum = 16'h0;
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
        if (m_valid !== entry.valid || (entry.valid && m_sum !== entry.sum)) begin
          errors <= errors + 1;
          $display("%0t csum %0d words: valid %b sum %h, expected valid %b sum %h", $time, WORDS,
                   m_valid, m_sum, entry.valid, entry.sum);
        end
        if (entry.valid) begin
          sums <= sums + 1;
          frame_plain = {1'b0, frame_sum} + {1'b0, m_sum};
          frame_sum   = frame_plain[15:0] + {15'h0, frame_plain[16]};
          frame_model += entry.sum;
          while (frame_model > 'hffff) frame_model = (frame_model & 'hffff) + (frame_model >> 16);
          if (frame_sum !== 16'(frame_model)) begin
            errors <= errors + 1;
            $display("%0t csum %0d words: running sum %h, expected %h", $time, WORDS, frame_sum,
                     16'(frame_model));
          end
        end
      end
      pipeline.push_back('{valid: s_valid, sum: ones_sum(s_data)});
      // STIMULUS
      s_valid <= $urandom_range(99) < valid_percent;
      for (int position = 0; position < BYTES; position++) begin
        s_data[8*position+:8] <= pattern_byte(pattern);
      end
    end
  end

endmodule

module tb_lib_csum;

  localparam int LANES = 7;
  localparam int WATCHDOG_CYCLES = 100000;

  logic        clk = 1'b0;
  logic        rst = 1'b1;
  int unsigned seed;
  int unsigned valid_percent = 0;
  int unsigned pattern = 0;
  int unsigned errors            [LANES];
  int unsigned sums              [LANES];
  int unsigned words             [LANES] = '{1, 3, 8, 9, 16, 32, 64};
  int unsigned cycle = 0;
  string       failure = "";

  always #5 clk = !clk;

  lib_csum_lane #(
      .WORDS(1)
  ) lane0 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[0]),
      .sums  (sums[0])
  );
  lib_csum_lane #(
      .WORDS(3)
  ) lane1 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[1]),
      .sums  (sums[1])
  );
  lib_csum_lane #(
      .WORDS(8)
  ) lane2 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[2]),
      .sums  (sums[2])
  );
  lib_csum_lane #(
      .WORDS(9)
  ) lane3 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[3]),
      .sums  (sums[3])
  );
  lib_csum_lane #(
      .WORDS(16)
  ) lane4 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[4]),
      .sums  (sums[4])
  );
  lib_csum_lane #(
      .WORDS(32)
  ) lane5 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[5]),
      .sums  (sums[5])
  );
  lib_csum_lane #(
      .WORDS(64)
  ) lane6 (
      .clk,
      .rst,
      .valid_percent,
      .pattern,
      .errors(errors[6]),
      .sums  (sums[6])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST lib_csum FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned valid, input int unsigned kind);
    valid_percent = valid;
    pattern = kind;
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

    // DIRECTED: ZERO, ALL ONES, CARRY-HEAVY PATTERNS, BACK TO BACK
    run(20, 100, 1);
    run(20, 100, 2);
    run(500, 100, 3);
    run(500, 100, 0);

    // RANDOM WITH GAPS AND RESET UNDER TRAFFIC
    for (int round = 0; round < 40; round++) begin
      run($urandom_range(200, 20), $urandom_range(100, 0), $urandom_range(3));
      if ($urandom_range(3) == 0) begin
        reset_pulse($urandom_range(3, 1));
      end
    end
    run(5, 0, 0);

    foreach (errors[lane]) begin
      $display("csum %0d words: %0d sums checked", words[lane], sums[lane]);
      if (errors[lane] != 0 && failure == "") begin
        failure = $sformatf("%0d words: %0d mismatches", words[lane], errors[lane]);
      end
      if (sums[lane] < 1000 && failure == "") begin
        failure = $sformatf("%0d words: only %0d sums checked", words[lane], sums[lane]);
      end
    end
    if (failure == "") begin
      $display("TEST lib_csum PASS");
    end else begin
      $display("TEST lib_csum FAIL %s", failure);
    end
    $finish;
  end

endmodule
