// Random push and pop test of bru_fifo in flop and RAM storage against a queue model, and
// a read-during-write test of bru_ram_1r1w.

// One FIFO with its source, sink and queue model.
module lib_fifo_lane #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned push_percent,
    input  int unsigned pop_percent,
    output int unsigned errors,
    output int unsigned pops,
    output int unsigned occupancy
);

  logic                       s_valid;
  logic                       s_ready;
  logic [          WIDTH-1:0] s_data;
  logic                       m_valid;
  logic                       m_ready;
  logic [          WIDTH-1:0] m_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  bru_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] expected;

  initial begin
    errors = 0;
    pops = 0;
    s_valid = 1'b0;
    m_ready = 1'b0;
    s_data = '0;
  end

  assign occupancy = model.size();

  // Outputs are sampled before the edge and inputs change after it, like registers.
  always @(posedge clk) begin
    if (rst) begin
      model.delete();
      s_valid <= 1'b0;
      m_ready <= 1'b0;
    end else begin
      // MODEL CHECK
      if (count != model.size()) begin
        errors <= errors + 1;
        $display("%0t fifo depth %0d: count %0d, model holds %0d", $time, DEPTH, count,
                 model.size());
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end
      if (m_valid && m_ready) begin
        pops <= pops + 1;
        if (model.size() == 0) begin
          errors <= errors + 1;
          $display("%0t fifo depth %0d: pop with the model empty", $time, DEPTH);
        end else begin
          expected = model.pop_front();
          if (m_data !== expected) begin
            errors <= errors + 1;
            $display("%0t fifo depth %0d: popped %h, expected %h", $time, DEPTH, m_data, expected);
          end
        end
      end
      // SOURCE
      if (!s_valid || s_ready) begin
        s_valid <= $urandom_range(99) < push_percent;
        s_data  <= WIDTH'({$urandom, $urandom});
      end
      // SINK
      m_ready <= $urandom_range(99) < pop_percent;
    end
  end

endmodule

// One RAM with random writes and reads, same-address collisions included, against an array.
module lib_ram_lane #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 24
) (
    input  logic        clk,
    input  logic        rst,
    output int unsigned errors,
    output int unsigned reads,
    output int unsigned collisions
);

  localparam int ADDRESS_W = $clog2(DEPTH);

  logic                 write_enable;
  logic [ADDRESS_W-1:0] write_address;
  logic [    WIDTH-1:0] write_data;
  logic                 read_enable;
  logic [ADDRESS_W-1:0] read_address;
  logic [    WIDTH-1:0] read_data;

  bru_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  // MODEL
  // A read returns the word held before this cycle's write; read_data holds between reads.
  logic [    WIDTH-1:0] model              [DEPTH];
  logic                 written            [DEPTH];
  logic [    WIDTH-1:0] expected;
  logic                 expected_known;
  logic [ADDRESS_W-1:0] next_write_address;

  initial begin
    errors = 0;
    reads = 0;
    collisions = 0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    expected_known = 1'b0;
    foreach (written[address]) written[address] = 1'b0;
  end

  always @(posedge clk) begin
    if (expected_known && read_data !== expected) begin
      errors <= errors + 1;
      $display("%0t ram depth %0d: read %h, expected %h", $time, DEPTH, read_data, expected);
    end
    if (read_enable) begin
      reads <= reads + 1;
      expected = model[read_address];
      expected_known = written[read_address];
      if (write_enable && write_address == read_address) begin
        collisions <= collisions + 1;
      end
    end
    if (write_enable) begin
      model[write_address]   = write_data;
      written[write_address] = 1'b1;
    end
    next_write_address = ADDRESS_W'($urandom_range(DEPTH - 1));
    write_enable <= $urandom_range(99) < 60;
    write_address <= next_write_address;
    write_data <= WIDTH'($urandom);
    read_enable <= $urandom_range(99) < 60;
    // A third of the cycles read the address being written.
    read_address <= ($urandom_range(
        2
    ) == 0) ? next_write_address : ADDRESS_W'($urandom_range(
        DEPTH - 1
    ));
  end

endmodule

module tb_lib_fifo;

  localparam int LANES = 8;
  localparam int STREAM_CYCLES = 200;
  localparam int WATCHDOG_CYCLES = 200000;

  logic        clk = 1'b0;
  logic        rst = 1'b1;
  int unsigned seed;
  int unsigned push_percent = 0;
  int unsigned pop_percent = 0;
  int unsigned errors           [LANES];
  int unsigned pops             [LANES];
  int unsigned occupancy        [LANES];
  int unsigned depths           [LANES] = '{1, 2, 5, 16, 17, 37, 64, 128};
  int unsigned pops_before      [LANES];
  int unsigned cycle = 0;
  string       failure = "";
  int unsigned ram_errors;
  int unsigned ram_reads;
  int unsigned ram_collisions;

  always #5 clk = !clk;

  lib_fifo_lane #(
      .WIDTH(8),
      .DEPTH(1)
  ) lane0 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[0]),
      .pops(pops[0]),
      .occupancy(occupancy[0])
  );
  lib_fifo_lane #(
      .WIDTH(16),
      .DEPTH(2)
  ) lane1 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[1]),
      .pops(pops[1]),
      .occupancy(occupancy[1])
  );
  lib_fifo_lane #(
      .WIDTH(16),
      .DEPTH(5)
  ) lane2 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[2]),
      .pops(pops[2]),
      .occupancy(occupancy[2])
  );
  lib_fifo_lane #(
      .WIDTH(32),
      .DEPTH(16)
  ) lane3 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[3]),
      .pops(pops[3]),
      .occupancy(occupancy[3])
  );
  lib_fifo_lane #(
      .WIDTH(32),
      .DEPTH(17)
  ) lane4 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[4]),
      .pops(pops[4]),
      .occupancy(occupancy[4])
  );
  lib_fifo_lane #(
      .WIDTH(24),
      .DEPTH(37)
  ) lane5 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[5]),
      .pops(pops[5]),
      .occupancy(occupancy[5])
  );
  lib_fifo_lane #(
      .WIDTH(40),
      .DEPTH(64)
  ) lane6 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[6]),
      .pops(pops[6]),
      .occupancy(occupancy[6])
  );
  lib_fifo_lane #(
      .WIDTH(64),
      .DEPTH(128)
  ) lane7 (
      .clk,
      .rst,
      .push_percent,
      .pop_percent,
      .errors(errors[7]),
      .pops(pops[7]),
      .occupancy(occupancy[7])
  );

  lib_ram_lane #(
      .WIDTH(32),
      .DEPTH(24)
  ) ram_lane (
      .clk,
      .rst,
      .errors    (ram_errors),
      .reads     (ram_reads),
      .collisions(ram_collisions)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST lib_fifo FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned push, input int unsigned pop);
    push_percent = push;
    pop_percent  = pop;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_pulse(input int unsigned cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic check_empty(input string phase);
    for (int lane = 0; lane < LANES; lane++) begin
      if (occupancy[lane] != 0 && failure == "") begin
        failure =
            $sformatf("%s: depth %0d still holds %0d words", phase, depths[lane], occupancy[lane]);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // DIRECTED: FILL, DRAIN, STREAM
    run(200, 100, 0);
    run(200, 0, 100);
    check_empty("drain after fill");
    foreach (pops[lane]) pops_before[lane] = pops[lane];
    run(STREAM_CYCLES, 100, 100);
    for (int lane = 0; lane < LANES; lane++) begin
      // One cycle of latency from an empty FIFO; depth 1 moves one word every two cycles.
      if (depths[lane] > 1 && pops[lane] - pops_before[lane] < STREAM_CYCLES - 2 && failure == "") begin
        failure = $sformatf(
            "depth %0d moved %0d words in %0d streaming cycles",
            depths[lane],
            pops[lane] - pops_before[lane],
            STREAM_CYCLES
        );
      end
    end

    // RANDOM WITH BACKPRESSURE AND RESET UNDER TRAFFIC
    for (int round = 0; round < 40; round++) begin
      run($urandom_range(400, 50), $urandom_range(100, 10), $urandom_range(100, 10));
      if ($urandom_range(3) == 0) begin
        reset_pulse($urandom_range(3, 1));
      end
    end

    run(400, 0, 100);
    check_empty("final drain");

    foreach (errors[lane]) begin
      $display("depth %0d: %0d words popped", depths[lane], pops[lane]);
      if (errors[lane] != 0 && failure == "") begin
        failure = $sformatf("depth %0d: %0d mismatches", depths[lane], errors[lane]);
      end
    end
    $display("ram: %0d reads, %0d during a write to the same address", ram_reads, ram_collisions);
    if (ram_errors != 0 && failure == "") begin
      failure = $sformatf("ram: %0d mismatches", ram_errors);
    end
    if (ram_collisions < 1000 && failure == "") begin
      failure = $sformatf("ram: only %0d same-address reads", ram_collisions);
    end
    if (failure == "") begin
      $display("TEST lib_fifo PASS");
    end else begin
      $display("TEST lib_fifo FAIL %s", failure);
    end
    $finish;
  end

endmodule
