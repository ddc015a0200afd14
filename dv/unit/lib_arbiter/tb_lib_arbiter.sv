// Random request and advance test of bru_rr_arbiter against a round-robin pointer model.

// One arbiter with its request source and pointer model.
module lib_arbiter_lane #(
    parameter int COUNT = 4
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned request_percent,
    input  int unsigned advance_percent,
    output int unsigned errors,
    output int unsigned grants
);

  localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;

  logic [  COUNT-1:0] request;
  logic               advance;
  logic [  COUNT-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  bru_rr_arbiter #(
      .COUNT(COUNT)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // MODEL
  // The pointer is the first requester to look at; the grant is the first request at or
  // after it, wrapping around, and an accepted grant moves the pointer just past the winner.
  int unsigned             pointer;
  int                      winner;
  logic        [COUNT-1:0] expected_grant;
  logic        [COUNT-1:0] next_request;

  initial begin
    errors  = 0;
    grants  = 0;
    pointer = 0;
    request = '0;
    advance = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      pointer <= 0;
      request <= '0;
      advance <= 1'b0;
    end else begin
      // CHECK
      winner = -1;
      for (int step = 0; step < COUNT; step++) begin
        if (winner < 0 && request[(pointer+step)%COUNT]) begin
          winner = (pointer + step) % COUNT;
        end
      end
      expected_grant = '0;
      if (winner >= 0) begin
        expected_grant[winner] = 1'b1;
      end
      if (grant_valid !== (winner >= 0) || grant !== expected_grant ||
          (winner >= 0 && grant_index !== INDEX_W'(winner))) begin
        errors <= errors + 1;
        $display(
            "%0t arbiter %0d: request %h pointer %0d, grant %h index %0d valid %b, expected %h",
            $time, COUNT, request, pointer, grant, grant_index, grant_valid, expected_grant);
      end
      if (advance && winner >= 0) begin
        pointer <= (winner + 1) % COUNT;
        grants  <= grants + 1;
      end
      // STIMULUS
      for (int position = 0; position < COUNT; position++) begin
        next_request[position] = $urandom_range(99) < request_percent;
      end
      request <= next_request;
      advance <= $urandom_range(99) < advance_percent;
    end
  end

endmodule

module tb_lib_arbiter;

  localparam int LANES = 7;
  localparam int WATCHDOG_CYCLES = 100000;

  logic        clk = 1'b0;
  logic        rst = 1'b1;
  int unsigned seed;
  int unsigned request_percent = 0;
  int unsigned advance_percent = 0;
  int unsigned errors              [LANES];
  int unsigned grants              [LANES];
  int unsigned counts              [LANES] = '{1, 2, 3, 8, 13, 32, 64};
  int unsigned cycle = 0;
  string       failure = "";

  always #5 clk = !clk;

  lib_arbiter_lane #(
      .COUNT(1)
  ) lane0 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[0]),
      .grants(grants[0])
  );
  lib_arbiter_lane #(
      .COUNT(2)
  ) lane1 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[1]),
      .grants(grants[1])
  );
  lib_arbiter_lane #(
      .COUNT(3)
  ) lane2 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[2]),
      .grants(grants[2])
  );
  lib_arbiter_lane #(
      .COUNT(8)
  ) lane3 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[3]),
      .grants(grants[3])
  );
  lib_arbiter_lane #(
      .COUNT(13)
  ) lane4 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[4]),
      .grants(grants[4])
  );
  lib_arbiter_lane #(
      .COUNT(32)
  ) lane5 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[5]),
      .grants(grants[5])
  );
  lib_arbiter_lane #(
      .COUNT(64)
  ) lane6 (
      .clk,
      .rst,
      .request_percent,
      .advance_percent,
      .errors(errors[6]),
      .grants(grants[6])
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST lib_arbiter FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic run(input int unsigned cycles, input int unsigned request,
                     input int unsigned advance);
    request_percent = request;
    advance_percent = advance;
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

    // DIRECTED: ALL REQUESTING, ONE REQUESTER, NONE
    run(300, 100, 100);
    run(300, 3, 100);
    run(50, 0, 100);
    run(300, 100, 50);

    // RANDOM DENSITIES WITH RESET UNDER TRAFFIC
    for (int round = 0; round < 60; round++) begin
      run($urandom_range(300, 20), $urandom_range(100, 0), $urandom_range(100, 0));
      if ($urandom_range(3) == 0) begin
        reset_pulse($urandom_range(3, 1));
      end
    end

    foreach (errors[lane]) begin
      $display("arbiter %0d: %0d grants accepted", counts[lane], grants[lane]);
      if (errors[lane] != 0 && failure == "") begin
        failure = $sformatf("arbiter %0d: %0d mismatches", counts[lane], errors[lane]);
      end
      if (grants[lane] < 1000 && failure == "") begin
        failure = $sformatf("arbiter %0d: only %0d grants accepted", counts[lane], grants[lane]);
      end
    end
    if (failure == "") begin
      $display("TEST lib_arbiter PASS");
    end else begin
      $display("TEST lib_arbiter FAIL %s", failure);
    end
    $finish;
  end

endmodule
